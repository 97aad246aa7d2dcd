// Transmit timers and control frames: the unit's interval ticks, which peer is owed a control frame,
// and the count of unanswered session probes.
//
// An acknowledgement is due as soon as rx reports it, and a session frame on the fifth
// quarter-interval tick since the last frame to that peer. Any frame to the peer serves both. The
// due peers are picked round robin a cycle ahead of the packer, which opens the control frame at a
// frame boundary.
module hsk_tx_ctrl
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumPeers = Cfg.NumPeers,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // only the link enable, the intervals and the retry limit are used
    input  csr_cfg_t                cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [MaxPeers-1:0] peer_wanted_i,
    input  logic     [MaxPeers-1:0] ack_pending_i,
    input  logic     [MaxPeers-1:0] sess_up_i,
    input  logic                    sess_answer_valid_i,
    input  logic     [   PeerW-1:0] sess_answer_peer_i,
    input  logic     [NumPeers-1:0] down_i,
    input  logic                    own_restart_i,
    input  logic     [PeerIdxW-1:0] own_restart_peer_i,
    input  logic                    restart_valid_i,
    input  logic     [   PeerW-1:0] restart_peer_i,
    // frames opened by the packer
    input  logic                    ack_sent_valid_i,
    input  logic     [   PeerW-1:0] ack_sent_peer_i,
    input  logic                    ctrl_start_i,
    // ticks
    output logic                    rtx_tick_o,
    output logic                    backoff_tick_o,
    output logic                    spacing_tick_o,
    // control frame due
    output logic                    ctrl_valid_o,
    output logic     [PeerIdxW-1:0] ctrl_peer_o,
    output logic                    ctrl_alone_o,
    output logic                    ctrl_pending_o,
    // peers whose probes ran out
    output logic     [NumPeers-1:0] probes_out_o
);

  // quarter-interval ticks since a peer's last session frame
  localparam logic [2:0] AgeReady = 3'd5;

  logic [TimerW-1:0] rtx_quarter_q;
  logic [TimerW-1:0] backoff_quarter_q;
  logic [TimerW-1:0] spacing_count_q;

  logic [NumPeers-1:0][2:0] sess_age_q;
  logic [NumPeers-1:0] answer_q;
  logic [NumPeers-1:0][RetryW-1:0] probes_q;
  logic [NumPeers-1:0] probes_out_q;
  logic [NumPeers-1:0] ctrl_due;
  logic ctrl_pick_valid_q;
  logic [PeerIdxW-1:0] ctrl_pick_q;
  logic ctrl_alone_q;
  logic [PeerIdxW-1:0] ctrl_last_q;
  logic [NumPeers-1:0] ctrl_lowest;
  logic [PeerIdxW-1:0] ctrl_pick;

  // -------------------------------------------------------------------------
  // Ticks
  // -------------------------------------------------------------------------

  // quarter-interval ticks for the stream timers and the BUSY backoff
  assign rtx_tick_o = rtx_quarter_q >= (cfg_i.rtx_timeout >> 2);
  assign backoff_tick_o = backoff_quarter_q >= (cfg_i.busy_backoff >> 2);
  assign spacing_tick_o = spacing_count_q >= (cfg_i.rtx_timeout >> 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtx_quarter_q <= '0;
      backoff_quarter_q <= '0;
      spacing_count_q <= '0;
    end else begin
      rtx_quarter_q <= rtx_tick_o ? '0 : rtx_quarter_q + 1'b1;
      backoff_quarter_q <= backoff_tick_o ? '0 : backoff_quarter_q + 1'b1;
      spacing_count_q <= spacing_tick_o ? '0 : spacing_count_q + 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Control frames due
  // -------------------------------------------------------------------------

  // Two session frames to one peer are more than one interval and at most five quarter ticks
  // apart. A peer whose frame opens in this cycle still counts as due here, which keeps the
  // packer's frame choice out of the pick. The pick registered from it is never used, because no
  // frame opens in the cycle after another opens.
  for (genvar peer = 0; peer < NumPeers; peer++) begin : gen_ctrl
    logic sent;
    logic sess_due;
    logic probing;

    // A peer that is down is probed even with nothing waiting for it, so that its return is seen.
    assign sent = ack_sent_valid_i && ack_sent_peer_i == PeerW'(peer);
    assign probing = peer_wanted_i[peer] && !sess_up_i[peer] && !down_i[peer];
    assign sess_due = sess_age_q[peer] == AgeReady &&
        (((peer_wanted_i[peer] || down_i[peer]) && !sess_up_i[peer]) || answer_q[peer]);
    assign ctrl_due[peer] = cfg_i.link_en && (ack_pending_i[peer] || sess_due);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sess_age_q[peer] <= AgeReady;
        answer_q[peer]   <= 1'b0;
      end else begin
        if (sent) sess_age_q[peer] <= '0;
        else if (rtx_tick_o && sess_age_q[peer] != AgeReady)
          sess_age_q[peer] <= sess_age_q[peer] + 1'b1;

        if (sess_answer_valid_i && sess_answer_peer_i == PeerW'(peer)) answer_q[peer] <= 1'b1;
        else if (sent) answer_q[peer] <= 1'b0;
      end
    end

    // Unanswered session probes. A control frame sent only for an acknowledgement is no probe.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        probes_q[peer] <= '0;
        probes_out_q[peer] <= 1'b0;
      end else if (sess_up_i[peer] || down_i[peer] ||
                   (own_restart_i && own_restart_peer_i == PeerIdxW'(peer))) begin
        probes_q[peer] <= '0;
        probes_out_q[peer] <= 1'b0;
      end else if (sent && probing && sess_age_q[peer] == AgeReady) begin
        if (probes_q[peer] == cfg_i.retry_limit) probes_out_q[peer] <= 1'b1;
        else probes_q[peer] <= probes_q[peer] + 1'b1;
      end
    end
  end

  assign probes_out_o = probes_out_q;

  // round robin after the peer served last
  always_comb begin
    logic [NumPeers-1:0] upper;
    upper = ctrl_due & (({NumPeers{1'b1}} << ctrl_last_q) << 1);
    if (upper != '0) ctrl_lowest = upper & (~upper + 1'b1);
    else ctrl_lowest = ctrl_due & (~ctrl_due + 1'b1);
  end

  hsk_onehot_index #(
      .Width(NumPeers)
  ) u_pick_index (
      .onehot_i(ctrl_lowest),
      .index_o (ctrl_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_pick_valid_q <= 1'b0;
      ctrl_pick_q <= '0;
      ctrl_alone_q <= 1'b0;
      ctrl_last_q <= '0;
    end else begin
      ctrl_pick_valid_q <= ctrl_due != '0;
      ctrl_pick_q <= ctrl_pick;
      ctrl_alone_q <= (ctrl_due & ~ctrl_lowest) == '0;
      if (ctrl_start_i) ctrl_last_q <= ctrl_pick_q;
    end
  end

  assign ctrl_valid_o = ctrl_pick_valid_q && cfg_i.link_en &&
      !(restart_valid_i && PeerIdxW'(restart_peer_i) == ctrl_pick_q);
  assign ctrl_peer_o = ctrl_pick_q;
  assign ctrl_alone_o = ctrl_alone_q;
  assign ctrl_pending_o = ctrl_pick_valid_q;

`ifndef SYNTHESIS
  a_pick_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_due != '0 |-> ctrl_due[ctrl_pick])
  else $error("hsk_tx_ctrl: picked a peer with no control frame due");
  a_start_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_start_i |-> ctrl_pick_valid_q)
  else $error("hsk_tx_ctrl: control frame opened with none picked");
`endif

endmodule
