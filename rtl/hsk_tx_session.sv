// Send side of the sessions: restarts, peers given up, stream generations, and the unit's local
// errors, fault reports, counter events and blocked peers.
//
// Our own restarts (a peer given up, or the restart command) advance the restart count that rx
// keeps for the peer, at most once per interval, and share the replay control's one restart port
// with the session restarts from rx. Every restart advances the peer's stream generation, so
// nothing taken before it is sent after it.
module hsk_tx_session
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumPeers = Cfg.NumPeers,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    localparam int unsigned NumStreams = 2 * NumPeers,
    localparam int unsigned StreamW = PeerIdxW + 1,
    localparam int unsigned LineCountW = $clog2(Cfg.NumReplayLines + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         link_en_i,
    input  logic        [  MaxPeers-1:0]                 sess_up_i,
    // restarts
    input  logic                                         sess_restart_valid_i,
    input  logic        [     PeerW-1:0]                 sess_restart_peer_i,
    input  peer_event_t                                  restart_cmd_i,
    input  logic        [  NumPeers-1:0]                 expired_i,
    input  logic        [  NumPeers-1:0]                 probes_out_i,
    input  logic                                         spacing_tick_i,
    output logic                                         restart_valid_o,
    output logic        [     PeerW-1:0]                 restart_peer_o,
    output logic                                         own_restart_o,
    output logic        [  PeerIdxW-1:0]                 own_restart_peer_o,
    output logic                                         peer_down_valid_o,
    output logic        [     PeerW-1:0]                 peer_down_peer_o,
    // peers down and stream generations
    output logic        [  NumPeers-1:0]                 down_o,
    output logic        [  NumPeers-1:0][StreamGenW-1:0] gen_o,
    output peer_event_t                                  abandon_o,
    output stream_gen_t [  MaxPeers-1:0]                 stream_gen_o,
    // local errors
    input  logic                                         take_lerr_i,
    input  logic        [      QidW-1:0]                 grant_qid_i,
    input  logic                                         void_valid_i,
    input  logic        [      QidW-1:0]                 void_qid_i,
    output logic                                         lerr_valid_o,
    output cpl_lerr_t                                    lerr_o,
    output logic                                         fault_valid_o,
    output fault_t                                       fault_o,
    // counter events
    input  logic        [  NumPeers-1:0]                 expiry_i,
    input  logic                                         ack_in_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the peer and the two kinds are counted
    input  ack_in_t                                      ack_in_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                         rp_start_i,
    input  logic        [     PeerW-1:0]                 rp_peer_i,
    output tx_count_t                                    count_o,
    // peers blocked at the shaper
    input  logic        [NumStreams-1:0]                 win_ok_i,
    input  logic        [NumStreams-1:0]                 hold_i,
    input  logic        [LineCountW-1:0]                 avail_req_i,
    output logic        [  MaxPeers-1:0]                 peer_blocked_o
);

  localparam int unsigned ElemSlots = 2 + SlotsPerBlock;
  localparam int unsigned MaxElemLines = (ElemSlots + 4) / 4;
  // Sixteenth-interval ticks since a peer's last own restart. Seventeen ticks span more than one
  // interval and at most 17/16 of it.
  localparam int unsigned SpacingTicks = 17;
  localparam int unsigned SpacingW = $clog2(SpacingTicks + 1);

  logic [NumPeers-1:0] down_q;
  logic [NumPeers-1:0] up_seen_q;
  logic [NumPeers-1:0] down_want;
  logic [NumPeers-1:0] command_q;
  logic [NumPeers-1:0][SpacingW-1:0] spacing_q;
  logic [NumPeers-1:0] restart_want;
  logic restart_cand_valid_q;
  logic [PeerIdxW-1:0] restart_cand_q;
  logic [NumPeers-1:0] restart_cand_onehot_q;
  logic own_restart;
  logic own_down;
  logic rx_restart_q;
  logic [PeerW-1:0] rx_restart_peer_q;
  logic own_restart_q;
  logic own_down_q;
  logic [PeerIdxW-1:0] own_restart_peer_q;
  logic restart_valid;
  logic [PeerW-1:0] restart_peer;
  logic [NumPeers-1:0][StreamGenW-1:0] gen_q;
  peer_event_t abandon_q;
  logic lerr_valid_q;
  cpl_lerr_t lerr_q;
  logic fault_valid_q;
  fault_t fault_q;
  logic [NumPeers-1:0] expiry_pend_q;
  logic [NumPeers-1:0] expiry_first;
  logic [PeerIdxW-1:0] expiry_peer;
  logic [NumPeers-1:0] restart_first;
  logic [PeerIdxW-1:0] restart_first_peer;
  tx_count_t count_q;
  logic [MaxPeers-1:0] peer_blocked_q;

  function automatic logic [StreamW-1:0] stream_of(input logic [PeerW-1:0] peer, input logic rsp);
    return {PeerIdxW'(peer), rsp};
  endfunction

  function automatic logic peer_in_range(input logic [PeerW-1:0] peer);
    return int'(peer) < NumPeers;
  endfunction

  // -------------------------------------------------------------------------
  // Restarts and peers down
  // -------------------------------------------------------------------------

  // A restart request that comes within an interval of the peer's last one waits in its flag until
  // the peer's spacing count is full. One restart goes a cycle, never in a cycle with a session
  // restart from rx, because both reset rx's receive streams. The peer is chosen a cycle ahead and
  // checked again when it goes, so the 64-way choice stays off the restart path.
  assign down_want = (expired_i | probes_out_i) & ~down_q;

  for (genvar peer = 0; peer < NumPeers; peer++) begin : gen_restart
    logic fired;
    assign fired = own_restart && restart_cand_q == PeerIdxW'(peer);
    assign restart_want[peer] = (down_want[peer] || command_q[peer]) &&
        spacing_q[peer] == SpacingW'(SpacingTicks);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        command_q[peer] <= 1'b0;
        spacing_q[peer] <= SpacingW'(SpacingTicks);
      end else begin
        if (restart_cmd_i.valid && restart_cmd_i.peer == PeerW'(peer)) command_q[peer] <= 1'b1;
        else if (fired) command_q[peer] <= 1'b0;

        if (fired) spacing_q[peer] <= '0;
        else if (spacing_tick_i && spacing_q[peer] != SpacingW'(SpacingTicks))
          spacing_q[peer] <= spacing_q[peer] + 1'b1;
      end
    end
  end

  assign restart_first = restart_want & (~restart_want + 1'b1);

  hsk_onehot_index #(
      .Width(NumPeers)
  ) u_restart_index (
      .onehot_i(restart_first),
      .index_o (restart_first_peer)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_cand_valid_q <= 1'b0;
      restart_cand_q <= '0;
      restart_cand_onehot_q <= '0;
    end else begin
      restart_cand_valid_q <= restart_want != '0;
      restart_cand_q <= restart_first_peer;
      restart_cand_onehot_q <= restart_first;
    end
  end

  assign own_restart = restart_cand_valid_q && restart_want[restart_cand_q] &&
      !sess_restart_valid_i;
  assign own_down = own_restart && down_want[restart_cand_q];

  // Both kinds of restart act inside tx one cycle after rx sees them, from flops, so that no path
  // runs from sess_restart_valid_i to the frame choice and the handshakes. The spacing above keeps
  // the two apart here too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_restart_q <= 1'b0;
      rx_restart_peer_q <= '0;
      own_restart_q <= 1'b0;
      own_down_q <= 1'b0;
      own_restart_peer_q <= '0;
    end else begin
      rx_restart_q <= sess_restart_valid_i;
      rx_restart_peer_q <= sess_restart_peer_i;
      own_restart_q <= own_restart;
      own_down_q <= own_down;
      own_restart_peer_q <= restart_cand_q;
    end
  end

  assign restart_valid = rx_restart_q || own_restart_q;
  assign restart_peer = rx_restart_q ? rx_restart_peer_q : PeerW'(own_restart_peer_q);

  assign restart_valid_o = restart_valid;
  assign restart_peer_o = restart_peer;
  assign own_restart_o = own_restart;
  assign own_restart_peer_o = restart_cand_q;

  // A peer stays down until its session comes up again, which rx shows as a rising sess_up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
      up_seen_q <= '0;
    end else begin
      up_seen_q <= sess_up_i[NumPeers-1:0];
      for (int unsigned peer = 0; peer < NumPeers; peer++) begin
        if (own_restart_q && own_down_q && own_restart_peer_q == PeerIdxW'(peer))
          down_q[peer] <= 1'b1;
        else if (sess_up_i[peer] && !up_seen_q[peer]) down_q[peer] <= 1'b0;
      end
    end
  end

  assign down_o = down_q;

  // rx advances the restart count and resets the receive streams on this port. The port has its
  // own copy of the restart, selected by a one-hot copy of the candidate, because the internal
  // restart net drives over a hundred loads and its buffer tree put the port past the slow
  // corner's setup.
  assign peer_down_valid_o = |(restart_cand_onehot_q & restart_want) && !sess_restart_valid_i;
  assign peer_down_peer_o = PeerW'(restart_cand_q);

  // -------------------------------------------------------------------------
  // Stream generations
  // -------------------------------------------------------------------------

  // The abandonment event and the new generation appear together on the next cycle, so the event
  // covers every grant taken before it, and a grant taken from then on carries an old stamp only
  // if it was accepted before the abandonment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      abandon_q <= '0;
    end else begin
      abandon_q.valid <= restart_valid && peer_in_range(restart_peer);
      abandon_q.peer  <= restart_peer;
      if (restart_valid && peer_in_range(restart_peer)) begin
        gen_q[PeerIdxW'(restart_peer)] <= gen_q[PeerIdxW'(restart_peer)] + 1'b1;
      end
    end
  end

  assign gen_o = gen_q;
  assign abandon_o = abandon_q;

  always_comb begin
    stream_gen_o = '0;
    for (int unsigned peer = 0; peer < NumPeers; peer++) stream_gen_o[peer] = gen_q[peer];
  end

  // -------------------------------------------------------------------------
  // Local errors and fault reports
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lerr_valid_q <= 1'b0;
      lerr_q <= '0;
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      lerr_valid_q <= take_lerr_i || void_valid_i;
      if (take_lerr_i || void_valid_i) begin
        lerr_q.qid <= void_valid_i ? void_qid_i : grant_qid_i;
        lerr_q.status <= RespSlvErr;
      end
      fault_valid_q <= restart_valid;
      if (restart_valid) begin
        fault_q <= '0;
        fault_q.code <= (own_restart_q && own_down_q) ? FaultPeerDown : FaultSessRestart;
        fault_q.peer <= restart_peer;
      end
    end
  end

  assign lerr_valid_o = lerr_valid_q;
  assign lerr_o = lerr_q;
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;

  // -------------------------------------------------------------------------
  // Counter events
  // -------------------------------------------------------------------------

  // Expiries come on the shared quarter tick, so several peers can expire in one cycle. They are
  // kept per peer and reported one a cycle, well within the next tick.
  assign expiry_first = expiry_pend_q & (~expiry_pend_q + 1'b1);

  hsk_onehot_index #(
      .Width(NumPeers)
  ) u_expiry_index (
      .onehot_i(expiry_first),
      .index_o (expiry_peer)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expiry_pend_q <= '0;
      count_q <= '0;
    end else begin
      expiry_pend_q <= (expiry_pend_q & ~expiry_first) | expiry_i;
      count_q.rtx_expire.valid <= expiry_pend_q != '0;
      count_q.rtx_expire.peer <= PeerW'(expiry_peer);
      count_q.nak_rx.valid <= ack_in_valid_i && peer_in_range(
          ack_in_i.peer
      ) && (ack_in_i.req_kind == AckNak || ack_in_i.rsp_kind == AckNak);
      count_q.nak_rx.peer <= ack_in_i.peer;
      count_q.busy_rx.valid <= ack_in_valid_i && peer_in_range(
          ack_in_i.peer
      ) && (ack_in_i.req_kind == AckBusy || ack_in_i.rsp_kind == AckBusy);
      count_q.busy_rx.peer <= ack_in_i.peer;
      count_q.replay_frame.valid <= rp_start_i;
      count_q.replay_frame.peer <= rp_peer_i;
    end
  end

  assign count_o = count_q;

  // -------------------------------------------------------------------------
  // Peers blocked at the shaper
  // -------------------------------------------------------------------------

  // Grants to a peer that is down are taken at once, so that peer is not blocked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_blocked_q <= '1;
    end else begin
      for (int unsigned peer = 0; peer < MaxPeers; peer++) begin
        if (peer < NumPeers) begin
          peer_blocked_q[peer] <= !link_en_i || (!down_q[peer] && (!sess_up_i[peer] ||
              !win_ok_i[stream_of(PeerW'(peer), 1'b0)] || hold_i[stream_of(PeerW'(peer), 1'b0)] ||
              avail_req_i < LineCountW'(MaxElemLines)));
        end else begin
          peer_blocked_q[peer] <= 1'b1;
        end
      end
    end
  end

  assign peer_blocked_o = peer_blocked_q;

`ifndef SYNTHESIS
  a_down_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peer_down_valid_o == own_restart)
  else $error("hsk_tx_session: restart port differs from the restart taken");
  a_restart_not_with_rx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(own_restart && sess_restart_valid_i))
  else $error("hsk_tx_session: own restart in a cycle with a session restart");
  a_restart_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_restart |-> spacing_q[restart_cand_q] == SpacingW'(SpacingTicks))
  else $error("hsk_tx_session: restart count advanced twice within an interval");
  a_down_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_down |-> !down_q[restart_cand_q])
  else $error("hsk_tx_session: peer given up while it is down");
  a_restarts_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rx_restart_q && own_restart_q))
  else $error("hsk_tx_session: own restart and session restart reach the replay control together");
`endif

endmodule
