// Receive path: parses MAC frames as they arrive, checks sessions and sequence numbers, lands write
// data and hands request elements to the target and response elements to complete.
module hsk_rx
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t
) (
    input  logic                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // tready follows the reset directly, so that the first beat after reset is taken
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  csr_cfg_t                         cfg_i,
    // MAC RX
    input  axis_req_t                        mac_rx_req_i,
    output axis_rsp_t                        mac_rx_rsp_o,
    // link state to tx
    input  logic         [        PeerW-1:0] link_peer_i,
    output link_state_t                      link_state_o,
    output logic         [     MaxPeers-1:0] ack_pending_o,
    output logic                             ack_next_valid_o,
    output logic         [        PeerW-1:0] ack_next_peer_o,
    output logic         [     MaxPeers-1:0] sess_up_o,
    input  logic                             ack_sent_valid_i,
    input  logic         [        PeerW-1:0] ack_sent_peer_i,
    output logic                             ack_in_valid_o,
    output ack_in_t                          ack_in_o,
    output logic                             sess_answer_valid_o,
    output logic         [        PeerW-1:0] sess_answer_peer_o,
    output logic                             sess_restart_valid_o,
    output logic         [        PeerW-1:0] sess_restart_peer_o,
    input  logic                             peer_down_valid_i,
    input  logic         [        PeerW-1:0] peer_down_peer_i,
    // response elements to complete
    output logic                             rsp_hdr_valid_o,
    output cpl_rsp_t                         rsp_hdr_o,
    input  logic                             rsp_hdr_ok_i,
    output logic                             rsp_fend_valid_o,
    output logic                             rsp_fend_accept_o,
    output rdb_wr_t      [SlotsPerBlock-1:0] rdb_wr_o,
    // guard lookups, port 0 for reads and port 1 for writes
    output logic         [              1:0] guard_req_valid_o,
    output guard_req_t   [              1:0] guard_req_o,
    input  logic         [              1:0] guard_rsp_valid_i,
    input  guard_rsp_t   [              1:0] guard_rsp_i,
    input  logic                             guard_hold_i,
    output logic                             frame_boundary_o,
    // request elements to the target
    output logic                             rd_elem_valid_o,
    output tgt_rd_elem_t                     rd_elem_o,
    output logic                             wr_elem_valid_o,
    output tgt_wr_elem_t                     wr_elem_o,
    output logic                             fend_valid_o,
    output tgt_fend_t                        fend_o,
    output logic                             fdec_valid_o,
    output tgt_fend_t                        fdec_o,
    input  tgt_rsv_t                         rsv_i,
    input  tgt_claim_t                       claim_i,
    output tgt_refusal_t                     refusal_o,
    // landing buffer read by the target (data on the next cycle)
    input  logic                             land_rd_valid_i,
    input  logic         [    LandLineW-1:0] land_rd_line_i,
    output logic                             land_rd_ready_o,
    output land_line_t                       land_rd_data_o,
    // counter events
    output rx_count_t                        count_o
);
  import hsk_rx_pkg::*;

  localparam int unsigned BankLines = Cfg.NumLandLines / 2;
  localparam int unsigned BankIdxW = $clog2(BankLines);
  localparam int unsigned BankCountW = $clog2(BankLines + 1);

  // The receive path never applies backpressure, and takes nothing in reset.
  always_comb begin
    mac_rx_rsp_o = '0;
    mac_rx_rsp_o.tready = rst_ni;
  end

  // Configuration is registered here, so that no path starts in the CSR block.
  csr_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // parser
  logic [SlotsPerBeat-1:0] item_push;
  rx_item_t [SlotsPerBeat-1:0] item_new;
  logic [RspItemCountW-1:0] rsp_free;
  logic req_open;
  logic hdr_crc_bad;
  logic wr_look_valid;
  logic [LaneIdxW-1:0] wr_look_lane;
  guard_req_t wr_look;
  logic [1:0][BankCountW-1:0] land_free;
  logic [1:0][1:0][BankIdxW-1:0] land_head;
  logic [1:0][1:0] land_pop;
  logic s2_valid;
  logic [DataW-1:0] s2_data;
  logic [SlotsPerBeat-1:0] s2_mask;
  logic [SlotsPerBeat-1:0] s2_land;
  logic [SlotsPerBeat-1:0][SlotIdxW-1:0] s2_block_slot;
  logic [SlotsPerBeat-1:0][LandLineW-1:0] s2_line;
  logic [SlotsPerBeat-1:0] s2_line_start;
  logic [SlotsPerBeat-1:0] s2_line_last;
  logic s2_frame_last;
  logic [RspRingCountW-1:0] ring_free;
  logic s2_ring_valid;
  rx_rsp_beat_t s2_ring_beat;

  hsk_rx_parse #(
      .Cfg(Cfg),
      .axis_req_t(axis_req_t)
  ) u_parse (
      .clk_i,
      .rst_ni,
      .cfg_i(cfg_q),
      .mac_rx_req_i,
      .item_valid_o(item_push),
      .item_o(item_new),
      .rsp_free_i(rsp_free),
      .req_open_o(req_open),
      .hdr_crc_bad_o(hdr_crc_bad),
      .wr_look_valid_o(wr_look_valid),
      .wr_look_lane_o(wr_look_lane),
      .wr_look_o(wr_look),
      .land_free_i(land_free),
      .land_head_i(land_head),
      .land_pop_o(land_pop),
      .s2_valid_o(s2_valid),
      .s2_data_o(s2_data),
      .s2_mask_o(s2_mask),
      .s2_land_o(s2_land),
      .s2_block_slot_o(s2_block_slot),
      .s2_line_o(s2_line),
      .s2_line_start_o(s2_line_start),
      .s2_line_last_o(s2_line_last),
      .s2_frame_last_o(s2_frame_last),
      .ring_free_i(ring_free),
      .s2_ring_valid_o(s2_ring_valid),
      .s2_ring_beat_o(s2_ring_beat)
  );

  // frame stage
  logic [SlotsPerBeat-1:0] req_elem;
  logic [SlotsPerBeat-1:0] reserve;
  rx_elem_t [SlotsPerBeat-1:0] elem;
  logic [PeerW-1:0] elem_src;
  logic [FnumW-1:0] elem_fnum;
  logic fnum_alloc;
  logic [NumFnums-1:0] fnum_open;
  logic [1:0][1:0] land_unused_valid;
  logic [1:0][1:0][LandLineW-1:0] land_unused_line;
  logic [SlotsPerBeat-1:0] rsp_push;
  rx_rsp_item_t [SlotsPerBeat-1:0] rsp_item_new;
  logic [MaxPeers-1:0][ResetGenW-1:0] reset_gen;

  hsk_rx_frame #(
      .Cfg(Cfg)
  ) u_frame (
      .clk_i,
      .rst_ni,
      .cfg_i(cfg_q),
      .item_valid_i(item_push),
      .item_i(item_new),
      .hdr_crc_bad_i(hdr_crc_bad),
      .req_elem_o(req_elem),
      .reserve_o(reserve),
      .elem_o(elem),
      .elem_src_o(elem_src),
      .elem_fnum_o(elem_fnum),
      .fnum_alloc_o(fnum_alloc),
      .fnum_open_i(fnum_open),
      .rd_push_i(rd_elem_valid_o),
      .rd_push_lines_i(unit_lines(rd_elem_o.first_byte, rd_elem_o.last_byte)),
      .wr_push_i(wr_elem_valid_o),
      .wr_push_atomic_i(wr_elem_o.is_atomic),
      .wr_push_lines_i(unit_lines(wr_elem_o.first_byte, wr_elem_o.last_byte)),
      .fdec_valid_o,
      .fdec_o,
      .rsv_i,
      .claim_i,
      .refusal_o,
      .land_free_valid_o(land_unused_valid),
      .land_free_line_o(land_unused_line),
      .rsp_push_o(rsp_push),
      .rsp_item_o(rsp_item_new),
      .reset_gen_o(reset_gen),
      .link_peer_i,
      .link_state_o,
      .ack_pending_o,
      .ack_next_valid_o,
      .ack_next_peer_o,
      .sess_up_o,
      .ack_sent_valid_i,
      .ack_sent_peer_i,
      .ack_in_valid_o,
      .ack_in_o,
      .sess_answer_valid_o,
      .sess_answer_peer_o,
      .sess_restart_valid_o,
      .sess_restart_peer_o,
      .peer_down_valid_i,
      .peer_down_peer_i,
      .count_o
  );

  // request lanes
  hsk_rx_req #(
      .Cfg(Cfg)
  ) u_req (
      .clk_i,
      .rst_ni,
      .req_open_i(req_open),
      .wr_look_valid_i(wr_look_valid),
      .wr_look_lane_i(wr_look_lane),
      .wr_look_i(wr_look),
      .req_elem_i(req_elem),
      .reserve_i(reserve),
      .elem_i(elem),
      .elem_src_i(elem_src),
      .elem_fnum_i(elem_fnum),
      .fnum_alloc_i(fnum_alloc),
      .fnum_open_o(fnum_open),
      .fdec_valid_i(fdec_valid_o),
      .fdec_i(fdec_o),
      .guard_req_valid_o,
      .guard_req_o,
      .guard_rsp_valid_i,
      .guard_rsp_i,
      .guard_hold_i,
      .frame_boundary_o,
      .rd_elem_valid_o,
      .rd_elem_o,
      .wr_elem_valid_o,
      .wr_elem_o,
      .fend_valid_o,
      .fend_o
  );

  // response lane
  logic rsp_item_valid;
  logic rsp_item_ready;
  rx_rsp_item_t rsp_item;
  logic rsp_begin;
  logic [RspTagW-1:0] rsp_tag;
  logic resolve_valid;
  logic [ElemIdxW-1:0] resolve_idx;
  logic resolve_ok;
  logic [RdTagW-1:0] resolve_rtag;
  logic resolve_all;
  logic [RingBeatsW-1:0] rsp_ring_beats;
  logic rsp_busy;

  // A frame end that comes in a beat without headers is written into the frame's newest item in
  // the queue, so that it costs the lane no cycle of its own. The write is made a cycle later, to
  // keep the frame decision's accept off the queue's banks. The beat pushes nothing, so the newest
  // item is still the frame's then, and with three items held now the lane cannot have taken it.
  // With fewer the end goes in as an item, which the lane then has the time to take.
  logic rsp_end_only;
  logic rsp_amend;
  logic rsp_amend_q;
  logic rsp_amend_ok;
  logic [SlotsPerBeat-1:0] rsp_store;
  rx_rsp_item_t rsp_end_item;
  rx_rsp_item_t rsp_end_item_q;
  rx_rsp_item_t rsp_end_mask;

  always_comb begin
    rsp_end_only = (rsp_push != '0);
    rsp_end_item = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      if (rsp_push[j]) begin
        rsp_end_only = rsp_end_only && rsp_item_new[j].is_end && !rsp_item_new[j].is_elem &&
            !rsp_item_new[j].is_start;
        rsp_end_item = rsp_item_new[j];
      end
    end
    rsp_end_mask = '0;
    rsp_end_mask.is_end = 1'b1;
    rsp_end_mask.accept = 1'b1;
    rsp_end_mask.ring_beats = '1;
  end

  assign rsp_amend = rsp_end_only && rsp_amend_ok;
  assign rsp_store = rsp_amend ? '0 : rsp_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_amend_q <= 1'b0;
    end else begin
      rsp_amend_q <= rsp_amend;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_amend) rsp_end_item_q <= rsp_end_item;
  end

  hsk_rx_rsp_queue #(
      .item_t(rx_rsp_item_t),
      .Depth (RspItemDepth)
  ) u_rsp_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(rsp_store),
      .push_item_i(rsp_item_new),
      .pop_ready_i(rsp_item_ready),
      .pop_valid_o(rsp_item_valid),
      .pop_item_o(rsp_item),
      .free_o(rsp_free),
      .amend_ok_o(rsp_amend_ok),
      .amend_valid_i(rsp_amend_q),
      .amend_mask_i(rsp_end_mask),
      .amend_item_i(rsp_end_item_q)
  );

  hsk_rx_elem u_elem (
      .clk_i,
      .rst_ni,
      .item_valid_i(rsp_item_valid),
      .item_i(rsp_item),
      .item_ready_o(rsp_item_ready),
      .reset_gen_i(reset_gen),
      .rsp_hdr_valid_o,
      .rsp_hdr_o,
      .rsp_hdr_ok_i,
      .rsp_fend_valid_o,
      .rsp_fend_accept_o,
      .rsp_begin_o(rsp_begin),
      .rsp_tag_o(rsp_tag),
      .resolve_valid_o(resolve_valid),
      .resolve_idx_o(resolve_idx),
      .resolve_ok_o(resolve_ok),
      .resolve_rtag_o(resolve_rtag),
      .resolve_all_o(resolve_all),
      .ring_beats_o(rsp_ring_beats),
      .rsp_busy_i(rsp_busy)
  );

  // response data
  hsk_rx_rspdata #(
      .RingDepth(RspRingDepth)
  ) u_rspdata (
      .clk_i,
      .rst_ni,
      .wr_valid_i(s2_ring_valid),
      .wr_data_i(s2_data),
      .wr_beat_i(s2_ring_beat),
      .free_o(ring_free),
      .begin_i(rsp_begin),
      .tag_i(rsp_tag),
      .resolve_valid_i(resolve_valid),
      .resolve_idx_i(resolve_idx),
      .resolve_ok_i(resolve_ok),
      .resolve_rtag_i(resolve_rtag),
      .resolve_all_i(resolve_all),
      .end_i(rsp_fend_valid_o),
      .end_beats_i(rsp_ring_beats),
      .busy_o(rsp_busy),
      .rdb_wr_o
  );

  // landing buffer
  hsk_rx_land #(
      .Cfg(Cfg)
  ) u_land (
      .clk_i,
      .rst_ni,
      .free_o(land_free),
      .head_o(land_head),
      .pop_i(land_pop),
      .free_valid_i(land_unused_valid),
      .free_line_i(land_unused_line),
      .s2_valid_i(s2_valid),
      .s2_data_i(s2_data),
      .s2_mask_i(s2_mask),
      .s2_land_i(s2_land),
      .s2_block_slot_i(s2_block_slot),
      .s2_line_i(s2_line),
      .s2_line_start_i(s2_line_start),
      .s2_line_last_i(s2_line_last),
      .s2_frame_last_i(s2_frame_last),
      .rd_valid_i(land_rd_valid_i),
      .rd_line_i(land_rd_line_i),
      .rd_ready_o(land_rd_ready_o),
      .rd_data_o(land_rd_data_o)
  );

  if (2 ** RspTagW <= RspItemDepth + 4) begin : g_tag_check
    $error("response frame numbers can repeat within the item queue");
  end

`ifndef SYNTHESIS
  a_tready_out_of_reset :
  assert property (@(posedge clk_i) rst_ni |-> mac_rx_rsp_o.tready);
`endif

endmodule
