// Test plan cover points, bound into every hsk_top of the testbench
module hsk_tb_cover
  import hsk_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input fab_req_t        fab_req_i,
    input fab_rsp_t        fab_rsp_o,
    input hbm_req_t        hbm_req_o,
    input hbm_rsp_t        hbm_rsp_i,
    input axis_req_t       mac_rx_req_i,
    input axis_rsp_t       mac_rx_rsp_o,
    input logic            rd_elem_valid,
    input tgt_rd_elem_t    rd_elem,
    input logic            wr_elem_valid,
    input tgt_wr_elem_t    wr_elem,
    input logic            fend_valid,
    input tgt_fend_t       fend,
    input logic            ack_in_valid,
    input ack_in_t         ack_in,
    input logic            peer_down_valid,
    input logic            sess_restart_valid,
    input logic [1:0]      guard_rsp_valid,
    input guard_rsp_t [1:0] guard_rsp,
    input guard_commit_t   guard_commit,
    input logic [2**EpochW-1:0] epoch_busy,
    input logic            complete_fault_valid,
    input fault_t          complete_fault,
    input logic            ingress_fault_valid,
    input fault_t          ingress_fault,
    input logic            rsp_hdr_valid,
    input logic            rsp_hdr_ok
);

  localparam int unsigned Frames = 2 ** FnumW;

  // Request frames that handed a read or a write to the target before they ended
  logic [Frames-1:0] frame_read_q;
  logic [Frames-1:0] frame_write_q;
  logic discard_after_read;
  logic discard_with_write;

  assign discard_after_read = fend_valid && !fend.accept && frame_read_q[fend.fnum];
  assign discard_with_write = fend_valid && !fend.accept && frame_write_q[fend.fnum];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_read_q  <= '0;
      frame_write_q <= '0;
    end else begin
      if (fend_valid) begin
        frame_read_q[fend.fnum]  <= 1'b0;
        frame_write_q[fend.fnum] <= 1'b0;
      end
      if (rd_elem_valid) frame_read_q[rd_elem.fnum] <= 1'b1;
      if (wr_elem_valid) frame_write_q[wr_elem.fnum] <= 1'b1;
    end
  end

  // Fabric requests open when the node's reset falls
  int unsigned open_requests;
  logic reset_in_traffic;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      open_requests <= 0;
    end else begin
      open_requests <= open_requests
          + ((fab_req_i.ar_valid && fab_rsp_o.ar_ready) ? 1 : 0)
          + ((fab_req_i.aw_valid && fab_rsp_o.aw_ready) ? 1 : 0)
          - ((fab_rsp_o.r_valid && fab_req_i.r_ready && fab_rsp_o.r.last) ? 1 : 0)
          - ((fab_rsp_o.b_valid && fab_req_i.b_ready) ? 1 : 0);
    end
  end

  assign reset_in_traffic = !rst_ni && open_requests != 0;

  // Acknowledged sequence numbers that wrapped
  logic [SeqWireW-1:0] acked_seq_q[MaxPeers];
  logic ack_wrapped;

  assign ack_wrapped = ack_in_valid && ack_in.req_kind == AckAck &&
      ack_in.req_seq < acked_seq_q[ack_in.peer];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < MaxPeers; p++) acked_seq_q[p] <= '0;
    end else if (ack_in_valid && ack_in.req_kind == AckAck) begin
      acked_seq_q[ack_in.peer] <= ack_in.req_seq;
    end
  end

  // Point events
  logic fab_response;
  logic [1:0] fab_resp;
  logic hbm_atomic;
  logic [5:0] atop;

  assign fab_response = (fab_rsp_o.r_valid && fab_req_i.r_ready) ||
      (fab_rsp_o.b_valid && fab_req_i.b_ready);
  assign fab_resp = (fab_rsp_o.r_valid && fab_req_i.r_ready) ? fab_rsp_o.r.resp : fab_rsp_o.b.resp;
  assign hbm_atomic = hbm_req_o.aw_valid && hbm_rsp_i.aw_ready && hbm_req_o.aw.atop != '0;
  assign atop = hbm_req_o.aw.atop;

  typedef struct packed {
    logic fabric_slverr;
    logic fabric_decerr;
    logic fabric_backpressure;
    logic hbm_backpressure;
    logic atomic_store;
    logic atomic_load;
    logic atomic_swap;
    logic atomic_compare;
    logic rx_bad_frame;
    logic discard_after_read;
    logic discard_with_write;
    logic nak_received;
    logic busy_received;
    logic sequence_wrap;
    logic peer_down;
    logic session_restart;
    logic guard_refused;
    logic guard_commit_in_flight;
    logic acl_denied;
    logic timeout;
    logic late_response;
    logic reset_in_traffic;
  } plan_hits_t;

  plan_hits_t hits;

  assign hits.fabric_slverr = fab_response && fab_resp == 2'b10;
  assign hits.fabric_decerr = fab_response && fab_resp == 2'b11;
  assign hits.fabric_backpressure = fab_req_i.ar_valid && !fab_rsp_o.ar_ready && rst_ni;
  assign hits.hbm_backpressure = hbm_req_o.ar_valid && !hbm_rsp_i.ar_ready && rst_ni;
  assign hits.atomic_store = hbm_atomic && atop[5:4] == 2'b01;
  assign hits.atomic_load = hbm_atomic && atop[5:4] == 2'b10;
  assign hits.atomic_swap = hbm_atomic && atop == 6'b110000;
  assign hits.atomic_compare = hbm_atomic && atop == 6'b110001;
  assign hits.rx_bad_frame = mac_rx_req_i.tvalid && mac_rx_rsp_o.tready && mac_rx_req_i.t.last &&
      mac_rx_req_i.t.user;
  assign hits.discard_after_read = discard_after_read;
  assign hits.discard_with_write = discard_with_write;
  assign hits.nak_received = ack_in_valid &&
      (ack_in.req_kind == AckNak || ack_in.rsp_kind == AckNak);
  assign hits.busy_received = ack_in_valid &&
      (ack_in.req_kind == AckBusy || ack_in.rsp_kind == AckBusy);
  assign hits.sequence_wrap = ack_wrapped;
  assign hits.peer_down = peer_down_valid;
  assign hits.session_restart = sess_restart_valid;
  assign hits.guard_refused = (guard_rsp_valid[0] && !guard_rsp[0].ok) ||
      (guard_rsp_valid[1] && !guard_rsp[1].ok);
  assign hits.guard_commit_in_flight = guard_commit.valid && epoch_busy != '0;
  assign hits.acl_denied = ingress_fault_valid && ingress_fault.code == FaultAcl;
  assign hits.timeout = complete_fault_valid && complete_fault.code == FaultTimeout;
  assign hits.late_response = rsp_hdr_valid && !rsp_hdr_ok;
  assign hits.reset_in_traffic = reset_in_traffic;

  // Sampled through arguments: Verilator builds a clocked covergroup of a bound module once, on
  // the nets of its first instance, so the other nodes' events were never counted.
  covergroup cg_plan with function sample (plan_hits_t hit);
    cp_fabric_slverr: coverpoint hit.fabric_slverr {bins hit = {1'b1};}
    cp_fabric_decerr: coverpoint hit.fabric_decerr {bins hit = {1'b1};}
    cp_fabric_backpressure: coverpoint hit.fabric_backpressure {bins hit = {1'b1};}
    cp_hbm_backpressure: coverpoint hit.hbm_backpressure {bins hit = {1'b1};}
    cp_atomic_store: coverpoint hit.atomic_store {bins hit = {1'b1};}
    cp_atomic_load: coverpoint hit.atomic_load {bins hit = {1'b1};}
    cp_atomic_swap: coverpoint hit.atomic_swap {bins hit = {1'b1};}
    cp_atomic_compare: coverpoint hit.atomic_compare {bins hit = {1'b1};}
    cp_rx_bad_frame: coverpoint hit.rx_bad_frame {bins hit = {1'b1};}
    cp_discard_after_read: coverpoint hit.discard_after_read {bins hit = {1'b1};}
    cp_discard_with_write: coverpoint hit.discard_with_write {bins hit = {1'b1};}
    cp_nak_received: coverpoint hit.nak_received {bins hit = {1'b1};}
    cp_busy_received: coverpoint hit.busy_received {bins hit = {1'b1};}
    cp_sequence_wrap: coverpoint hit.sequence_wrap {bins hit = {1'b1};}
    cp_peer_down: coverpoint hit.peer_down {bins hit = {1'b1};}
    cp_session_restart: coverpoint hit.session_restart {bins hit = {1'b1};}
    cp_guard_refused: coverpoint hit.guard_refused {bins hit = {1'b1};}
    cp_guard_commit_in_flight: coverpoint hit.guard_commit_in_flight {bins hit = {1'b1};}
    cp_acl_denied: coverpoint hit.acl_denied {bins hit = {1'b1};}
    cp_timeout: coverpoint hit.timeout {bins hit = {1'b1};}
    cp_late_response: coverpoint hit.late_response {bins hit = {1'b1};}
    cp_reset_in_traffic: coverpoint hit.reset_in_traffic {bins hit = {1'b1};}
  endgroup

  cg_plan plan = new();

  always @(posedge clk_i) plan.sample(hits);

endmodule

bind hsk_top hsk_tb_cover u_plan_cover (
    .clk_i,
    .rst_ni,
    .fab_req_i,
    .fab_rsp_o,
    .hbm_req_o,
    .hbm_rsp_i,
    .mac_rx_req_i,
    .mac_rx_rsp_o,
    .rd_elem_valid,
    .rd_elem,
    .wr_elem_valid,
    .wr_elem,
    .fend_valid,
    .fend,
    .ack_in_valid,
    .ack_in,
    .peer_down_valid,
    .sess_restart_valid,
    .guard_rsp_valid,
    .guard_rsp,
    .guard_commit,
    .epoch_busy,
    .complete_fault_valid,
    .complete_fault,
    .ingress_fault_valid,
    .ingress_fault,
    .rsp_hdr_valid,
    .rsp_hdr_ok
);
