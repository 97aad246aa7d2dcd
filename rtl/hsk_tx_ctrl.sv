// Transmit timers and control frames: the unit's interval ticks, which peer is owed a control frame,
// and the count of unanswered session probes.
//
// An acknowledgement is due as soon as rx reports it, and a session frame on the fifth
// quarter-interval tick since the last frame to that peer. Any frame to the peer serves both. The
// peer that has waited longest is picked a cycle ahead of the packer, together with the longest
// waiting of the others, so that control frames can open back to back. Peers that have waited too
// long are reported to the packer, which then ends a data frame it is building for another peer.
// Waits count only cycles in which MAC TX does not stall, and the packer reads them as the age of
// the news that no frame carries yet.
module hsk_tx_ctrl
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumPeers = Cfg.NumPeers,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    localparam int unsigned WaitW = AckAgeW
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // only the link enable, the intervals and the retry limit are used
    input  csr_cfg_t                           cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [MaxPeers-1:0]            peer_wanted_i,
    input  logic     [MaxPeers-1:0]            ack_pending_i,
    input  logic     [MaxPeers-1:0]            sess_up_i,
    input  logic                               sess_answer_valid_i,
    input  logic     [   PeerW-1:0]            sess_answer_peer_i,
    input  logic     [NumPeers-1:0]            down_i,
    input  logic                               own_restart_i,
    input  logic     [PeerIdxW-1:0]            own_restart_peer_i,
    input  logic                               restart_valid_i,
    input  logic     [   PeerW-1:0]            restart_peer_i,
    // slot 0 samples of the packer, and whether rx sees the sample a cycle later (a new frame)
    input  logic                               ack_sent_valid_i,
    input  logic     [   PeerW-1:0]            ack_sent_peer_i,
    input  logic                               ack_sent_later_i,
    input  logic                               ctrl_start_i,
    // peer of the replay that the packer has next
    input  logic     [PeerIdxW-1:0]            replay_peer_i,
    // MAC TX holds a beat back this cycle
    input  logic                               stall_i,
    // ticks
    output logic                               rtx_tick_o,
    output logic                               backoff_tick_o,
    output logic                               spacing_tick_o,
    // control frame due
    output logic                               ctrl_valid_o,
    output logic     [PeerIdxW-1:0]            ctrl_peer_o,
    output logic                               ctrl_alone_o,
    output logic                               ctrl_young_o,
    output logic                               ctrl_recent_o,
    output logic                               ctrl_pending_o,
    // a peer other than the replay's was due in the cycle before
    output logic                               due_other_o,
    output logic     [NumPeers-1:0]            ctrl_late_o,
    // per peer: owed a frame, and the age of the news that no frame carries yet
    output logic     [NumPeers-1:0]            owed_o,
    output logic     [NumPeers-1:0][WaitW-1:0] age_o,
    // peers whose probes ran out
    output logic     [NumPeers-1:0]            probes_out_o
);

  // quarter-interval ticks since a peer's last session frame
  localparam logic [2:0] AgeReady = 3'd5;
  // cycles a control frame has been due, and the wait after which the open data frame is ended
  localparam logic [WaitW-1:0] WaitMax = '1;
  localparam logic [WaitW-1:0] CutWait = WaitW'(2);
  localparam int unsigned NumWaits = 2 ** WaitW;
  // Waits at the pick whose news is still young when shown a cycle later. The pick's wait is read
  // from the longest-wait value, which is ready well before the pick itself. A pick among peers
  // that have just become due is young too.
  localparam logic [NumWaits-1:0] YoungWaits = NumWaits'((1 << AckStageAge) - 1);
  localparam logic [NumWaits-1:0] RecentWaits = NumWaits'((1 << AckLargeAge) - 1);

  logic [TimerW-1:0] rtx_quarter_q;
  logic [TimerW-1:0] backoff_quarter_q;
  logic [TimerW-1:0] spacing_count_q;

  logic [NumPeers-1:0][2:0] sess_age_q;
  logic [NumPeers-1:0] answer_q;
  logic [NumPeers-1:0][RetryW-1:0] probes_q;
  logic [NumPeers-1:0] probes_out_q;
  logic [NumPeers-1:0] ctrl_due;
  logic [NumPeers-1:0] due_q;
  logic due_other_q;
  logic [NumPeers-1:0] pickable;
  logic [NumPeers-1:0] fresh;
  logic [NumPeers-1:0][WaitW-1:0] wait_q;
  logic [NumPeers-1:0] late_q;
  logic sent_later_q;
  logic stall_q;
  logic link_en_q;

  // picks of the last cycle: the longest waiting peer, and the longest waiting but the one shown
  logic [NumPeers-1:0] first_pick;
  logic [NumPeers-1:0] next_pick;
  logic [NumPeers-1:0] first_q;
  logic [NumPeers-1:0] next_q;
  logic first_alone_q;
  logic next_alone_q;
  logic first_young_q;
  logic next_young_q;
  logic first_recent_q;
  logic next_recent_q;
  logic [NumPeers-1:0] sent_q;
  logic [NumPeers-1:0] upper_q;
  logic start_q;
  logic [PeerIdxW-1:0] start_index_q;
  logic first_ok;
  logic next_ok;
  logic [NumPeers-1:0] pickable_q;
  logic [NumPeers-1:0] sent_now;
  logic [NumPeers-1:0] pick_less_first;
  logic [NumPeers-1:0] pick_less_next;
  logic [NumPeers-1:0] shown;
  logic [PeerIdxW-1:0] shown_index;

  // wait decode, and the longest waits as one-hot wait values
  logic [NumWaits-1:0][NumPeers-1:0] at_wait;
  logic [NumWaits-1:0] longest_all;
  logic [NumWaits-1:0] longest_less_first;
  logic [NumWaits-1:0] longest_less_next;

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
  // packer's frame choice out of the pick. The link enable reaches the due terms from a register,
  // because it fans out across the unit. ctrl_valid_o takes it directly, so no control frame opens
  // while the link is disabled.
  for (genvar peer = 0; peer < NumPeers; peer++) begin : gen_ctrl
    logic sent;
    logic sess_due;
    logic wanted_q;
    logic up_q;
    logic probing;
    logic probe_q;

    // A peer that is down is probed even with nothing waiting for it, so that its return is seen.
    // Whether a session frame is due goes by peer_wanted_i and sess_up_i of the cycle before
    // (registers), which keeps these inputs off the picks. Session frames have no latency bound.
    assign sent = ack_sent_valid_i && ack_sent_peer_i == PeerW'(peer);
    assign sent_now[peer] = sent;
    assign probing = peer_wanted_i[peer] && !sess_up_i[peer] && !down_i[peer];
    assign sess_due = sess_age_q[peer] == AgeReady &&
        (((wanted_q || down_i[peer]) && !up_q) || answer_q[peer]);
    // For a new frame rx clears what it showed a cycle after the frame choice, so ack_pending_i
    // still shows it in the cycle after the choice. The news of that cycle is in the sample itself.
    assign ctrl_due[peer] = link_en_q &&
        ((ack_pending_i[peer] && !(sent_q[peer] && sent_later_q)) || sess_due);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        probe_q <= 1'b0;
        wanted_q <= 1'b0;
        up_q <= 1'b0;
      end else begin
        wanted_q <= peer_wanted_i[peer];
        up_q <= sess_up_i[peer];
        probe_q <= probing && sess_age_q[peer] == AgeReady &&
            !(own_restart_i && own_restart_peer_i == PeerIdxW'(peer));
      end
    end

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

    // The wait is the age of what no frame to the peer carries yet, in cycles that MAC TX does not
    // stall, as the acknowledgement bound counts them. It and the late flag see a frame to the peer
    // a cycle late, from flops, which keeps them off the packer's frame choice. A peer still due in
    // the cycle after its frame opened has news of that cycle, so its wait starts again from there.
    // A session frame alone has no latency bound, so its wait stops at 1: any acknowledgement that
    // has waited 2 goes first, and it never ends a data frame.
    //
    // Stalls are taken a cycle late from a register, which keeps TREADY off every peer's wait. A
    // wait starts at 1 as though its first cycle were not stalled, so it reads one more than the
    // unstalled cycles after a stalled cycle and never less.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[peer] <= '0;
        late_q[peer] <= 1'b0;
      end else begin
        if (!ctrl_due[peer]) wait_q[peer] <= '0;
        else if (sent_q[peer]) wait_q[peer] <= WaitW'(1);
        else if (wait_q[peer] == '0) wait_q[peer] <= WaitW'(1);
        else if (!stall_q && wait_q[peer] != WaitMax && ack_pending_i[peer])
          wait_q[peer] <= wait_q[peer] + 1'b1;
        late_q[peer] <= ctrl_due[peer] && !sent_q[peer] && wait_q[peer] >= CutWait;
      end
    end

    // Unanswered session probes. A control frame sent only for an acknowledgement is no probe.
    // A probe is counted a cycle after its frame opens, from the registered frame choice.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        probes_q[peer] <= '0;
        probes_out_q[peer] <= 1'b0;
      end else if (sess_up_i[peer] || down_i[peer] ||
                   (own_restart_i && own_restart_peer_i == PeerIdxW'(peer))) begin
        probes_q[peer] <= '0;
        probes_out_q[peer] <= 1'b0;
      end else if (sent_q[peer] && probe_q) begin
        if (probes_q[peer] == cfg_i.retry_limit) probes_out_q[peer] <= 1'b1;
        else probes_q[peer] <= probes_q[peer] + 1'b1;
      end
    end
  end

  assign probes_out_o = probes_out_q;

  // the lowest set bit after a position, wrapping to the lowest of all, through one prefix OR tree
  function automatic logic [NumPeers-1:0] round_robin(input logic [NumPeers-1:0] bits,
                                                      input logic [NumPeers-1:0] after);
    logic [2*NumPeers-1:0] both;
    logic [2*NumPeers-1:0] below;
    logic [2*NumPeers-1:0] first;
    both  = {bits, bits & after};
    below = both << 1;
    for (int shift = 1; shift < 2 * NumPeers; shift *= 2) below |= below << shift;
    first = both & ~below;
    return first[NumPeers-1:0] | first[2*NumPeers-1:NumPeers];
  endfunction

  // at most one bit set, through one prefix OR tree
  function automatic logic at_most_one(input logic [NumPeers-1:0] bits);
    logic [NumPeers-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NumPeers; shift *= 2) below |= below << shift;
    return (bits & below) == '0;
  endfunction

  // Longest wait first, round robin among equal waits. Every wait value has its own OR tree over
  // the peers, which leaves only a 16-bit priority pick in series.
  function automatic logic [NumWaits-1:0] longest(input logic [NumPeers-1:0] due,
                                                  input logic [NumWaits-1:0][NumPeers-1:0] by_wait);
    logic [NumWaits-1:0] present;
    logic [NumWaits-1:0] above;
    for (int value = 0; value < NumWaits; value++) present[value] = |(due & by_wait[value]);
    above = present >> 1;
    for (int shift = 1; shift < NumWaits; shift *= 2) above |= above >> shift;
    return present & ~above;
  endfunction

  // the longest wait among the candidates is within the given waits, or there is none
  function automatic logic short_wait(input logic [NumWaits-1:0] wait_longest,
                                      input logic [NumWaits-1:0] waits);
    return (wait_longest & waits) != '0 || wait_longest == '0;
  endfunction

  function automatic logic [NumPeers-1:0] oldest(
      input logic [NumPeers-1:0] due, input logic [NumPeers-1:0][WaitW-1:0] waits,
      input logic [NumWaits-1:0] wait_longest, input logic [NumPeers-1:0] after);
    logic [NumPeers-1:0] keep;
    for (int peer = 0; peer < NumPeers; peer++) keep[peer] = due[peer] && wait_longest[waits[peer]];
    return round_robin(keep, after);
  endfunction

  // rx clears an acknowledgement a cycle after the frame that carries it opens, so the first pick
  // of a cycle in which a frame opened for that peer is stale. The second pick leaves out the peer
  // shown in that cycle and stands in for it when that peer was the one served.
  assign first_ok = first_q != '0 && (first_q & sent_q) == '0;
  assign next_ok = next_q != '0 && (next_q & sent_q) == '0;
  assign shown = first_ok ? first_q : (next_ok ? next_q : '0);

  // The waits are compared among the peers that were due in the cycle before (a register), so that
  // ack_pending_i and cfg_i do not run through the wide comparison. The others that are due now
  // have waited least, and one of them is picked round robin only when no peer of the first kind
  // is. A peer whose frame opened in the cycle before counts among them if it is due again.
  assign pickable = pickable_q;
  assign fresh = ctrl_due & ~pickable;

  for (genvar value = 0; value < NumWaits; value++) begin : gen_at_wait
    for (genvar peer = 0; peer < NumPeers; peer++) begin : gen_peer
      assign at_wait[value][peer] = wait_q[peer] == WaitW'(value);
    end
  end

  // The second pick leaves out the peer shown, which is known late in the cycle. It is formed
  // whole for each peer that can be shown, from flops only, and the shown peer selects one at the
  // end. With none shown it is the first pick.
  assign longest_all = longest(pickable, at_wait);
  assign longest_less_first = longest(pickable & ~first_q, at_wait);
  assign longest_less_next = longest(pickable & ~next_q, at_wait);

  assign first_pick = (pickable != '0) ? oldest(
      pickable, wait_q, longest_all, upper_q
  ) : round_robin(
      fresh, upper_q
  );
  assign pick_less_first = (longest_less_first != '0) ? oldest(
      pickable & ~first_q, wait_q, longest_less_first, upper_q
  ) : round_robin(
      fresh & ~first_q, upper_q
  );
  assign pick_less_next = (longest_less_next != '0) ? oldest(
      pickable & ~next_q, wait_q, longest_less_next, upper_q
  ) : round_robin(
      fresh & ~next_q, upper_q
  );
  assign next_pick = first_ok ? pick_less_first : (next_ok ? pick_less_next : first_pick);

  // The index is encoded here rather than by hsk_onehot_index, whose immediate one-hot check
  // would fire on the picks' flops before reset when they start from random values. The check
  // is kept as a concurrent assertion under reset at the end of the module.
  function automatic logic [PeerIdxW-1:0] index_of(input logic [NumPeers-1:0] bits);
    logic [PeerIdxW-1:0] index;
    index = '0;
    for (int peer = 0; peer < NumPeers; peer++) begin
      if (bits[peer]) index |= PeerIdxW'(peer);
    end
    return index;
  endfunction

  assign shown_index = first_ok ? index_of(first_q) : (next_ok ? index_of(next_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
      due_other_q <= 1'b0;
      pickable_q <= '0;
      first_q <= '0;
      next_q <= '0;
      first_alone_q <= 1'b0;
      next_alone_q <= 1'b0;
      first_young_q <= 1'b0;
      next_young_q <= 1'b0;
      first_recent_q <= 1'b0;
      next_recent_q <= 1'b0;
      sent_q <= '0;
      sent_later_q <= 1'b0;
      stall_q <= 1'b0;
      link_en_q <= 1'b0;
      start_q <= 1'b0;
      start_index_q <= '0;
      upper_q <= {NumPeers{1'b1}} << 1;
    end else begin
      due_q <= ctrl_due;
      due_other_q <= (ctrl_due & ~(NumPeers'(1) << replay_peer_i)) != '0;
      // the candidates that due_q and sent_q give in the next cycle, formed ahead
      pickable_q <= ctrl_due & ~sent_now;
      first_q <= first_pick;
      next_q <= next_pick;
      first_alone_q <= at_most_one(pickable | fresh);
      next_alone_q <= first_ok ? at_most_one(
          (pickable | fresh) & ~first_q
      ) : (next_ok ? at_most_one(
          (pickable | fresh) & ~next_q
      ) : at_most_one(
          pickable | fresh
      ));
      first_young_q <= short_wait(longest_all, YoungWaits);
      next_young_q <= first_ok ? short_wait(
          longest_less_first, YoungWaits
      ) : (next_ok ? short_wait(
          longest_less_next, YoungWaits
      ) : short_wait(
          longest_all, YoungWaits
      ));
      first_recent_q <= short_wait(longest_all, RecentWaits);
      next_recent_q <= first_ok ? short_wait(
          longest_less_first, RecentWaits
      ) : (next_ok ? short_wait(
          longest_less_next, RecentWaits
      ) : short_wait(
          longest_all, RecentWaits
      ));
      sent_q <= sent_now;
      sent_later_q <= ack_sent_later_i;
      stall_q <= stall_i;
      link_en_q <= cfg_i.link_en;
      start_q <= ctrl_start_i;
      start_index_q <= shown_index;
      if (start_q) upper_q <= ({NumPeers{1'b1}} << start_index_q) << 1;
    end
  end

  assign ctrl_valid_o = (first_ok || next_ok) && cfg_i.link_en &&
      !(restart_valid_i && PeerIdxW'(restart_peer_i) == shown_index);
  assign ctrl_peer_o = shown_index;
  assign ctrl_alone_o = first_ok ? first_alone_q : next_alone_q;
  assign ctrl_young_o = first_ok ? first_young_q : next_young_q;
  assign ctrl_recent_o = first_ok ? first_recent_q : next_recent_q;
  assign ctrl_pending_o = first_q != '0;
  assign due_other_o = due_other_q;
  assign ctrl_late_o = late_q & ~sent_q;
  assign owed_o = due_q & ~sent_q;

  for (genvar peer = 0; peer < NumPeers; peer++) begin : gen_age
    assign age_o[peer] = sent_q[peer] ? '0 : wait_q[peer];
  end

`ifndef SYNTHESIS
  // the pick takes one of the candidates, so "alone" needs no pick
  a_first_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_most_one(
      pickable | fresh
  ) == (((pickable | fresh) & ~first_pick) == '0));
  a_next_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_most_one(
      (pickable | fresh) & ~shown
  ) == (((pickable | fresh) & ~shown & ~next_pick) == '0));

  // no candidate has waited longer than the pick
  function automatic logic waited_longest(input logic [NumPeers-1:0] pick,
                                          input logic [NumPeers-1:0] candidates,
                                          input logic [NumPeers-1:0][WaitW-1:0] waits);
    int unsigned pick_wait;
    pick_wait = 0;
    for (int peer = 0; peer < NumPeers; peer++) if (pick[peer]) pick_wait = int'(waits[peer]);
    for (int peer = 0; peer < NumPeers; peer++) begin
      if (candidates[peer] && int'(waits[peer]) > pick_wait) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic first_longest;
  logic next_longest;
  assign first_longest = waited_longest(first_pick, pickable, wait_q);
  assign next_longest  = waited_longest(next_pick, pickable & ~shown, wait_q);

  a_pick_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pickable | fresh) != '0 |-> $onehot(
      first_pick
  ) && (first_pick & ~(pickable | fresh)) == '0)
  else $error("hsk_tx_ctrl: picked a peer with no control frame due");
  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_longest)
  else $error("hsk_tx_ctrl: a due peer has waited longer than the one picked");
  a_next_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_longest)
  else $error("hsk_tx_ctrl: second pick has not waited longest apart from the peer shown");
  a_shown_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(shown))
  else $error("hsk_tx_ctrl: more than one peer shown");
  a_start_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_start_i |-> shown != '0)
  else $error("hsk_tx_ctrl: control frame opened with none picked");
  a_pickable_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pickable_q == (due_q & ~sent_q))
  else $error("hsk_tx_ctrl: registered candidates differ from the due and served peers");
  a_not_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (shown & sent_q) == '0)
  else $error("hsk_tx_ctrl: peer shown again in the cycle after its frame opened");
`endif

endmodule
