// Frame builder, class arbiter and send side of the sessions of the link transmitter.
//
// We build one frame at a time for one peer and class and stream it to the MAC as it is built. A
// run continues for one stream while the shaper or the target offers more for the same peer, a
// deficit counter splits the link between requests and the response side at run boundaries, and a
// due control frame opens ahead of any data frame. Sequenced frames stay in the replay buffer until
// acknowledged and are replayed go-back-N. Every abandonment of a peer's streams advances its stream
// generation, so nothing taken before it is sent after it.
module hsk_tx
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  csr_cfg_t                                      cfg_i,
    // MAC TX
    output axis_req_t                                     mac_tx_req_o,
    input  axis_rsp_t                                     mac_tx_rsp_i,
    // shaper grants
    input  logic                                          grant_valid_i,
    output logic                                          grant_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // kind and partition come again with the descriptor
    input  grant_t                                        grant_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [     MaxPeers-1:0]               peer_blocked_o,
    input  logic        [     MaxPeers-1:0]               peer_wanted_i,
    // ingress request table and write-data buffer (data on the next cycle)
    output logic                                          desc_rd_valid_o,
    output logic        [         QidW-1:0]               desc_rd_qid_o,
    input  req_desc_t                                     desc_rd_i,
    output logic        [  SlotsPerBlock:0]               wdb_rd_valid_o,
    output logic        [  SlotsPerBlock:0][  WrTagW-1:0] wdb_rd_wtag_o,
    input  logic        [  SlotsPerBlock:0][   SlotW-1:0] wdb_rd_data_i,
    // target responses and response data buffer (data on the next cycle)
    input  logic                                          rsp_valid_i,
    output logic                                          rsp_ready_o,
    input  rsp_desc_t                                     rsp_i,
    output logic        [SlotsPerBlock-1:0]               rsb_rd_valid_o,
    output logic        [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit_o,
    input  logic        [SlotsPerBlock-1:0][   SlotW-1:0] rsb_rd_data_i,
    output logic                                          rsp_release_valid_o,
    output logic        [     RspUnitW-1:0]               rsp_release_unit_o,
    // link state from rx
    output logic        [        PeerW-1:0]               link_peer_o,
    input  link_state_t                                   link_state_i,
    input  logic        [     MaxPeers-1:0]               ack_pending_i,
    input  logic        [     MaxPeers-1:0]               sess_up_i,
    output logic                                          ack_sent_valid_o,
    output logic        [        PeerW-1:0]               ack_sent_peer_o,
    input  logic                                          ack_in_valid_i,
    input  ack_in_t                                       ack_in_i,
    input  logic                                          sess_answer_valid_i,
    input  logic        [        PeerW-1:0]               sess_answer_peer_i,
    input  logic                                          sess_restart_valid_i,
    input  logic        [        PeerW-1:0]               sess_restart_peer_i,
    output logic                                          peer_down_valid_o,
    output logic        [        PeerW-1:0]               peer_down_peer_o,
    // sessions: restart command from csr, abandonment to complete and target, generations to ingress
    input  peer_event_t                                   restart_cmd_i,
    output peer_event_t                                   abandon_o,
    output stream_gen_t [     MaxPeers-1:0]               stream_gen_o,
    // counter events to csr
    output tx_count_t                                     count_o,
    // complete
    output logic                                          lerr_valid_o,
    output cpl_lerr_t                                     lerr_o,
    // fault log
    output logic                                          fault_valid_o,
    output fault_t                                        fault_o
);

  localparam int unsigned NumPeers = Cfg.NumPeers;
  localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1;
  localparam int unsigned NumStreams = 2 * NumPeers;
  localparam int unsigned StreamW = PeerIdxW + 1;
  localparam int unsigned FetchDepth = 4;
  localparam int unsigned InflightW = $clog2(FetchDepth + 1);
  localparam int unsigned ElemSlots = 2 + SlotsPerBlock;
  localparam int unsigned LineW = $clog2(Cfg.NumReplayLines);
  localparam int unsigned LineCountW = $clog2(Cfg.NumReplayLines + 1);
  localparam int unsigned MaxRunSlots = MaxFrameSlots - 1;
  localparam int unsigned MaxElemLines = (ElemSlots + 4) / 4;
  // slot 0, FCS, preamble and gap, counted in slots
  localparam int unsigned FrameOverheadSlots = 2;
  localparam int signed DeficitLimit = 64;
  // a side that is ahead by a full frame and its overhead gives way within its run
  localparam int signed RunAhead = int'(MaxFrameSlots) + int'(FrameOverheadSlots);
  localparam int unsigned DeficitW = 8;
  // interval ticks since a peer's last session frame
  localparam logic [1:0] AgeReady = 2'd2;
  // Sixteenth-interval ticks since a peer's last own restart. Seventeen ticks span more than one
  // interval and at most 17/16 of it.
  localparam int unsigned SpacingTicks = 17;
  localparam int unsigned SpacingW = $clog2(SpacingTicks + 1);

  // -------------------------------------------------------------------------
  // Declarations
  // -------------------------------------------------------------------------

  // replay control
  logic [1:0][LineCountW-1:0] avail;
  logic [NumStreams-1:0] win_ok;
  logic [InflightW-1:0] inflight;
  logic start_valid;
  logic [StreamW-1:0] start_stream;
  logic [Cfg.SeqW-1:0] start_seq;
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic [DataW-1:0] beat_data;
  logic release_valid;
  logic release_rsp;
  logic [6:0] release_lines;
  logic [1:0] beat_slots;
  logic [NumStreams-1:0] hold;
  logic [NumPeers-1:0] expired;
  logic [NumPeers-1:0] expiry;
  logic restart_valid;
  logic [PeerW-1:0] restart_peer;

  // replay frames
  logic rp_active;
  logic [StreamW-1:0] rp_stream;
  logic rp_valid;
  logic [Cfg.SeqW-1:0] rp_seq;
  logic [LineW-1:0] rp_line;
  logic rp_start;
  logic rp_read;
  logic [LineW-1:0] rp_next;
  logic rp_eof;
  logic [1:0] rp_slots;
  logic [DataW-1:0] rp_data;

  // timers
  logic [TimerW-1:0] rtx_quarter_q;
  logic [TimerW-1:0] backoff_quarter_q;
  logic [TimerW-1:0] spacing_count_q;
  logic rtx_tick;
  logic spacing_tick;
  logic backoff_tick;

  // restarts, peers down and stream generations
  logic [NumPeers-1:0] sess_ok;
  logic [MaxPeers-1:0] sess_ok_wide;
  logic [NumPeers-1:0] down_q;
  logic [NumPeers-1:0] up_seen_q;
  logic [NumPeers-1:0][RetryW-1:0] probes_q;
  logic [NumPeers-1:0] probes_out_q;
  logic [NumPeers-1:0] down_want;
  logic [NumPeers-1:0] command_q;
  logic [NumPeers-1:0][SpacingW-1:0] spacing_q;
  logic [NumPeers-1:0] restart_want;
  logic restart_cand_valid_q;
  logic [PeerIdxW-1:0] restart_cand_q;
  logic own_restart;
  logic own_down;
  logic [NumPeers-1:0][StreamGenW-1:0] gen_q;
  peer_event_t abandon_q;
  logic take_lerr;
  logic lerr_valid_q;
  cpl_lerr_t lerr_q;
  logic fault_valid_q;
  fault_t fault_q;

  // counters
  logic [NumPeers-1:0] expiry_pend_q;
  logic [NumPeers-1:0] expiry_first;
  logic [PeerIdxW-1:0] expiry_peer;
  tx_count_t count_q;

  // replay buffer
  logic alloc_valid;
  logic [LineW-1:0] alloc_line;
  logic alloc_eof;
  logic link_valid;
  logic [LineW-1:0] link_line;
  logic free_valid;
  logic [LineW-1:0] free_line;
  logic [LineCountW-1:0] free_count;
  logic [LineW-1:0] look_line;
  logic [LineW-1:0] look_next;
  logic look_eof;

  // fetch and packer
  logic fetch_room;
  logic void_valid;
  logic [QidW-1:0] void_qid;
  logic stage_valid;
  logic [PeerW-1:0] stage_peer;
  fclass_e stage_class;
  logic stage_follows;
  logic elem_valid;
  logic elem_ready;
  logic elem_more;
  logic [PeerW-1:0] elem_peer;
  fclass_e elem_class;
  logic elem_first;
  logic [3:0] elem_slots;
  logic [1:0] elem_rsv;
  logic elem_void;
  logic [StreamGenW-1:0] elem_gen;
  logic elem_skip;
  logic [ElemSlots-1:0][SlotW-1:0] elem_data;
  logic pack_ack_sent;
  logic [PeerW-1:0] pack_ack_peer;
  logic pack_ctrl_start;

  // front end
  logic req_ok;
  logic rsp_ok;
  logic [3:0] grant_slots;
  logic [3:0] rsp_slots;
  logic [1:0] grant_rsv;
  logic [1:0] rsp_rsv;
  logic cont_req;
  logic cont_rsp;
  logic req_seen_q;
  logic rsp_seen_q;
  logic run_gap;
  logic pick_rsp_side;
  logic take_req;
  logic take_rsp;
  logic take_first;
  logic take_valid;
  fclass_e take_class;
  logic [PeerW-1:0] take_peer;
  logic [3:0] take_slots;
  logic [1:0] take_rsv;
  logic [StreamGenW-1:0] take_gen;

  logic running_q;
  logic run_active_q;
  fclass_e run_class_q;
  logic [PeerW-1:0] run_peer_q;
  logic [5:0] run_slots_q;
  logic signed [DeficitW-1:0] deficit_q;
  logic signed [DeficitW-1:0] deficit;
  logic charge_take_q;
  logic charge_req_q;
  logic charge_first_q;
  logic [3:0] charge_slots_q;
  logic charge_rp_start_q;
  logic charge_rp_read_q;
  logic charge_rp_rsp_q;
  logic charge_ctrl_q;

  // control frames
  logic [TimerW-1:0] interval_q;
  logic tick;
  logic [NumPeers-1:0][1:0] sess_age_q;
  logic [NumPeers-1:0] answer_q;
  logic [NumPeers-1:0] ctrl_due;
  logic ctrl_pick_valid_q;
  logic [PeerIdxW-1:0] ctrl_pick_q;
  logic ctrl_alone_q;
  logic [PeerIdxW-1:0] ctrl_last_q;
  logic [NumPeers-1:0] ctrl_lowest;
  logic [PeerIdxW-1:0] ctrl_pick;
  logic ctrl_valid;

  logic [MaxPeers-1:0] peer_blocked_q;

  function automatic logic [StreamW-1:0] stream_of(input logic [PeerW-1:0] peer, input logic rsp);
    return {PeerIdxW'(peer), rsp};
  endfunction

  function automatic logic peer_in_range(input logic [PeerW-1:0] peer);
    return int'(peer) < NumPeers;
  endfunction

  // lowest set bit as an index
  function automatic logic [PeerIdxW-1:0] index_of(input logic [NumPeers-1:0] onehot);
    logic [PeerIdxW-1:0] index;
    index = '0;
    for (int unsigned peer = 0; peer < NumPeers; peer++) begin
      if (onehot[peer]) index = index | PeerIdxW'(peer);
    end
    return index;
  endfunction

  // -------------------------------------------------------------------------
  // Candidates
  // -------------------------------------------------------------------------

  assign grant_slots = grant_i.req_slots;
  assign grant_rsv = 2'((grant_slots + 4'd4) >> 2);
  assign rsp_slots = rsp_i.has_data ? 4'd1 + 4'(data_slots(
      rsp_i.first_byte, rsp_i.last_byte
  )) : 4'd1;
  assign rsp_rsv = 2'((rsp_slots + 4'd4) >> 2);

  // Nothing is taken before the first edge after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // A peer that is down counts as out of session until its session comes up again.
  assign sess_ok = sess_up_i[NumPeers-1:0] & ~down_q;
  always_comb begin
    sess_ok_wide = '0;
    sess_ok_wide[NumPeers-1:0] = sess_ok;
  end

  assign req_ok = running_q && grant_valid_i && cfg_i.link_en && fetch_room && peer_in_range(
      grant_i.peer
  ) && sess_ok_wide[grant_i.peer] && win_ok[stream_of(
      grant_i.peer, 1'b0
  )] && !hold[stream_of(
      grant_i.peer, 1'b0
  )] && avail[0] >= LineCountW'(grant_rsv);

  // A response to a peer that is down is taken and then dropped at the packer, which releases its
  // data unit.
  assign rsp_ok = running_q && rsp_valid_i && cfg_i.link_en && fetch_room && peer_in_range(
      rsp_i.peer
  ) && (sess_ok_wide[rsp_i.peer] || down_q[PeerIdxW'(rsp_i.peer)]) && win_ok[stream_of(
      rsp_i.peer, 1'b1
  )] && !hold[stream_of(
      rsp_i.peer, 1'b1
  )] && avail[1] >= LineCountW'(rsp_rsv);

  // Grants to a peer that is down complete here. They wait in a cycle in which the fetch reports a
  // grant of an old stream generation, because both use the one local error port.
  assign take_lerr = running_q && grant_valid_i && cfg_i.link_en && peer_in_range(
      grant_i.peer
  ) && down_q[PeerIdxW'(grant_i.peer)] && !void_valid;

  // -------------------------------------------------------------------------
  // Runs and class arbitration
  // -------------------------------------------------------------------------

  // A run also ends when its side is a frame ahead in the deficit and the other side waits, so that
  // a long run of small elements, which the packer may cut into several frames, cannot keep the
  // other side off the link.
  assign cont_req = run_active_q && run_class_q == ClassReq && req_ok &&
      grant_i.peer == run_peer_q && 6'(run_slots_q) + 6'(grant_slots) <= 6'(MaxRunSlots) &&
      !(rsp_ok && deficit >= DeficitW'(RunAhead));
  assign cont_rsp = run_active_q && run_class_q == ClassRsp && rsp_ok &&
      rsp_i.peer == run_peer_q && 6'(run_slots_q) + 6'(rsp_slots) <= 6'(MaxRunSlots) &&
      !(req_ok && deficit <= -DeficitW'(RunAhead));

  // A run waits out one cycle in which its side offers nothing, when that side offered an element
  // for the run's peer in the cycle before. The shaper can miss a cycle between two grants, and
  // taking a response then would end the request frame after one element.
  assign run_gap = run_active_q &&
      ((run_class_q == ClassReq && !grant_valid_i && req_seen_q) ||
       (run_class_q == ClassRsp && !rsp_valid_i && rsp_seen_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seen_q <= 1'b0;
      rsp_seen_q <= 1'b0;
    end else begin
      req_seen_q <= grant_valid_i && grant_i.peer == run_peer_q;
      rsp_seen_q <= rsp_valid_i && rsp_i.peer == run_peer_q;
    end
  end

  // The response side wins a run boundary unless requests are behind in the deficit.
  assign pick_rsp_side = rsp_ok && (!req_ok || deficit >= 0);

  always_comb begin
    take_req = 1'b0;
    take_rsp = 1'b0;
    if (cont_req) begin
      take_req = 1'b1;
    end else if (cont_rsp) begin
      take_rsp = 1'b1;
    end else if (!run_gap) begin
      if (pick_rsp_side) take_rsp = 1'b1;
      else if (req_ok) take_req = 1'b1;
    end
  end

  assign take_first = !(cont_req || cont_rsp);
  assign take_valid = take_req || take_rsp;
  assign take_class = take_req ? ClassReq : ClassRsp;
  assign take_peer = take_req ? grant_i.peer : rsp_i.peer;
  assign take_slots = take_req ? grant_slots : rsp_slots;
  assign take_rsv = take_req ? grant_rsv : rsp_rsv;
  assign take_gen = take_req ? gen_q[PeerIdxW'(grant_i.peer)] : gen_q[PeerIdxW'(rsp_i.peer)];

  assign grant_ready_o = take_req || take_lerr;
  assign rsp_ready_o = take_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_active_q <= 1'b0;
      run_class_q  <= ClassReq;
      run_peer_q   <= '0;
      run_slots_q  <= '0;
    end else if (take_valid) begin
      run_active_q <= 1'b1;
      run_class_q  <= take_class;
      run_peer_q   <= take_peer;
      run_slots_q  <= take_first ? 6'(take_slots) : run_slots_q + 6'(take_slots);
    end
  end

  // The charges of a cycle are registered and added at the start of the next, from flops, so the
  // take decision and the packer's frame choice stay off the counter's adder. The sum is the same
  // deficit as with the adder at the end of the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_take_q <= 1'b0;
      charge_req_q <= 1'b0;
      charge_first_q <= 1'b0;
      charge_slots_q <= '0;
      charge_rp_start_q <= 1'b0;
      charge_rp_read_q <= 1'b0;
      charge_rp_rsp_q <= 1'b0;
      charge_ctrl_q <= 1'b0;
    end else begin
      charge_take_q <= take_valid;
      charge_req_q <= take_req;
      charge_first_q <= take_first;
      charge_slots_q <= take_slots;
      charge_rp_start_q <= rp_start;
      charge_rp_read_q <= rp_read;
      charge_rp_rsp_q <= rp_stream[0];
      charge_ctrl_q <= pack_ctrl_start;
    end
  end

  // byte deficit in slots, positive when requests are ahead
  always_comb begin
    int signed cost;
    int signed replay_cost;
    int signed next;
    cost = charge_take_q ?
        int'(charge_slots_q) + (charge_first_q ? int'(FrameOverheadSlots) : 0) : 0;
    next = charge_req_q ? int'(deficit_q) + cost : int'(deficit_q) - cost;
    // replayed frames count for their class, a whole line at a time
    replay_cost = (charge_rp_start_q ? int'(FrameOverheadSlots) : 0) +
        (charge_rp_read_q ? int'(SlotsPerBeat) : 0);
    next = charge_rp_rsp_q ? next - replay_cost : next + replay_cost;
    if (charge_ctrl_q) next = next - 1 - int'(FrameOverheadSlots);
    if (next > DeficitLimit) next = DeficitLimit;
    if (next < -DeficitLimit) next = -DeficitLimit;
    deficit = DeficitW'(next);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit;
    end
  end

  // -------------------------------------------------------------------------
  // Ticks
  // -------------------------------------------------------------------------

  assign tick = interval_q >= cfg_i.rtx_timeout;

  // quarter-interval ticks for the stream timers and the BUSY backoff
  assign rtx_tick = rtx_quarter_q >= (cfg_i.rtx_timeout >> 2);
  assign backoff_tick = backoff_quarter_q >= (cfg_i.busy_backoff >> 2);
  assign spacing_tick = spacing_count_q >= (cfg_i.rtx_timeout >> 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtx_quarter_q <= '0;
      backoff_quarter_q <= '0;
      spacing_count_q <= '0;
      interval_q <= '0;
    end else begin
      rtx_quarter_q <= rtx_tick ? '0 : rtx_quarter_q + 1'b1;
      backoff_quarter_q <= backoff_tick ? '0 : backoff_quarter_q + 1'b1;
      spacing_count_q <= spacing_tick ? '0 : spacing_count_q + 1'b1;
      interval_q <= tick ? '0 : interval_q + 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Control frames
  // -------------------------------------------------------------------------

  // An acknowledgement is due as soon as rx reports it. A session frame may go once the interval
  // has ticked twice since the last frame to that peer, so two of them are always more than one
  // interval apart. Any frame to the peer serves both. A peer whose frame opens in this cycle
  // still counts as due here, which keeps the packer's frame choice out of the pick. The pick
  // registered from it is never used, because no frame opens in the cycle after another opens.
  for (genvar peer = 0; peer < NumPeers; peer++) begin : gen_ctrl
    logic sent;
    logic sess_due;
    logic probing;

    // A peer that is down is probed even with nothing waiting for it, so that its return is seen.
    assign sent = pack_ack_sent && pack_ack_peer == PeerW'(peer);
    assign probing = peer_wanted_i[peer] && !sess_up_i[peer] && !down_q[peer];
    assign sess_due = sess_age_q[peer] == AgeReady &&
        (((peer_wanted_i[peer] || down_q[peer]) && !sess_up_i[peer]) || answer_q[peer]);
    assign ctrl_due[peer] = cfg_i.link_en && (ack_pending_i[peer] || sess_due);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sess_age_q[peer] <= AgeReady;
        answer_q[peer] <= 1'b0;
      end else begin
        if (sent) sess_age_q[peer] <= '0;
        else if (tick && sess_age_q[peer] != AgeReady) sess_age_q[peer] <= sess_age_q[peer] + 1'b1;

        if (sess_answer_valid_i && sess_answer_peer_i == PeerW'(peer)) answer_q[peer] <= 1'b1;
        else if (sent) answer_q[peer] <= 1'b0;
      end
    end

    // Unanswered session probes. A control frame sent only for an acknowledgement is no probe.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        probes_q[peer] <= '0;
        probes_out_q[peer] <= 1'b0;
      end else if (sess_up_i[peer] || down_q[peer] ||
                   (own_restart && restart_cand_q == PeerIdxW'(peer))) begin
        probes_q[peer] <= '0;
        probes_out_q[peer] <= 1'b0;
      end else if (sent && probing && sess_age_q[peer] == AgeReady) begin
        if (probes_q[peer] == cfg_i.retry_limit) probes_out_q[peer] <= 1'b1;
        else probes_q[peer] <= probes_q[peer] + 1'b1;
      end
    end
  end

  // round robin after the peer served last
  always_comb begin
    logic [NumPeers-1:0] upper;
    upper = ctrl_due & (({NumPeers{1'b1}} << ctrl_last_q) << 1);
    if (upper != '0) ctrl_lowest = upper & (~upper + 1'b1);
    else ctrl_lowest = ctrl_due & (~ctrl_due + 1'b1);
  end

  assign ctrl_pick = index_of(ctrl_lowest);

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
      if (pack_ctrl_start) ctrl_last_q <= ctrl_pick_q;
    end
  end

  assign ctrl_valid = ctrl_pick_valid_q && cfg_i.link_en &&
      !(restart_valid && PeerIdxW'(restart_peer) == ctrl_pick_q);

  // -------------------------------------------------------------------------
  // Restarts and peers down
  // -------------------------------------------------------------------------

  // Our own restarts (a peer given up, or the restart command) advance the restart count that rx
  // keeps for the peer, at most once per interval. A request that comes sooner waits in its flag
  // until the peer's spacing count is full. One restart goes a cycle, never in a cycle with a
  // session restart from rx, because both reach the replay control through its one restart port.
  // The peer is chosen a cycle ahead and checked again when it goes, so the 64-way choice stays off
  // the restart path.
  assign down_want = (expired | probes_out_q) & ~down_q;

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
        else if (spacing_tick && spacing_q[peer] != SpacingW'(SpacingTicks))
          spacing_q[peer] <= spacing_q[peer] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_cand_valid_q <= 1'b0;
      restart_cand_q <= '0;
    end else begin
      restart_cand_valid_q <= restart_want != '0;
      restart_cand_q <= index_of(restart_want & (~restart_want + 1'b1));
    end
  end

  assign own_restart = restart_cand_valid_q && restart_want[restart_cand_q] &&
      !sess_restart_valid_i;
  assign own_down = own_restart && down_want[restart_cand_q];

  assign restart_valid = sess_restart_valid_i || own_restart;
  assign restart_peer = sess_restart_valid_i ? sess_restart_peer_i : PeerW'(restart_cand_q);

  // A peer stays down until its session comes up again, which rx shows as a rising sess_up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
      up_seen_q <= '0;
    end else begin
      up_seen_q <= sess_up_i[NumPeers-1:0];
      for (int unsigned peer = 0; peer < NumPeers; peer++) begin
        if (own_down && restart_cand_q == PeerIdxW'(peer)) down_q[peer] <= 1'b1;
        else if (sess_up_i[peer] && !up_seen_q[peer]) down_q[peer] <= 1'b0;
      end
    end
  end

  // rx advances the restart count and resets the receive streams on this port.
  assign peer_down_valid_o = own_restart;
  assign peer_down_peer_o  = PeerW'(restart_cand_q);

  // Every abandonment advances the peer's stream generation. The event and the new generation
  // appear together on the next cycle, so the event covers every grant taken before it, and a
  // grant taken from then on carries an old stamp only if it was accepted before the abandonment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      abandon_q <= '0;
    end else begin
      abandon_q.valid <= restart_valid && peer_in_range(restart_peer);
      abandon_q.peer <= restart_peer;
      if (restart_valid && peer_in_range(restart_peer)) begin
        gen_q[PeerIdxW'(restart_peer)] <= gen_q[PeerIdxW'(restart_peer)] + 1'b1;
      end
    end
  end

  assign abandon_o = abandon_q;

  always_comb begin
    stream_gen_o = '0;
    for (int unsigned peer = 0; peer < NumPeers; peer++) stream_gen_o[peer] = gen_q[peer];
  end

  // local errors and fault reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lerr_valid_q <= 1'b0;
      lerr_q <= '0;
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      lerr_valid_q <= take_lerr || void_valid;
      if (take_lerr || void_valid) begin
        lerr_q.qid <= void_valid ? void_qid : grant_i.qid;
        lerr_q.status <= RespSlvErr;
      end
      fault_valid_q <= restart_valid;
      if (restart_valid) begin
        fault_q <= '0;
        fault_q.code <= own_down ? FaultPeerDown : FaultSessRestart;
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
  assign expiry_peer  = index_of(expiry_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expiry_pend_q <= '0;
      count_q <= '0;
    end else begin
      expiry_pend_q <= (expiry_pend_q & ~expiry_first) | expiry;
      count_q.rtx_expire.valid <= expiry_pend_q != '0;
      count_q.rtx_expire.peer <= PeerW'(expiry_peer);
      count_q.nak_rx.valid <= ack_in_valid_i && peer_in_range(ack_in_i.peer) &&
          (ack_in_i.req_kind == AckNak || ack_in_i.rsp_kind == AckNak);
      count_q.nak_rx.peer <= ack_in_i.peer;
      count_q.busy_rx.valid <= ack_in_valid_i && peer_in_range(ack_in_i.peer) &&
          (ack_in_i.req_kind == AckBusy || ack_in_i.rsp_kind == AckBusy);
      count_q.busy_rx.peer <= ack_in_i.peer;
      count_q.replay_frame.valid <= rp_start;
      count_q.replay_frame.peer <= PeerW'(rp_stream[StreamW-1:1]);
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
          peer_blocked_q[peer] <= !cfg_i.link_en || (!down_q[peer] && (!sess_up_i[peer] ||
              !win_ok[stream_of(PeerW'(peer), 1'b0)] || hold[stream_of(PeerW'(peer), 1'b0)] ||
              avail[0] < LineCountW'(MaxElemLines)));
        end else begin
          peer_blocked_q[peer] <= 1'b1;
        end
      end
    end
  end

  assign peer_blocked_o = peer_blocked_q;

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------

  // An element taken before its peer's last abandonment is never sent.
  assign elem_skip = elem_void || elem_gen != gen_q[PeerIdxW'(elem_peer)];

  hsk_tx_fetch #(
      .Depth(FetchDepth)
  ) u_fetch (
      .clk_i,
      .rst_ni,
      .take_valid_i   (take_valid),
      .take_class_i   (take_class),
      .take_first_i   (take_first),
      .take_peer_i    (take_peer),
      .take_slots_i   (take_slots),
      .take_rsv_i     (take_rsv),
      .take_gen_i     (take_gen),
      .take_qid_i     (grant_i.qid),
      .take_rsp_i     (rsp_i),
      .room_o         (fetch_room),
      .inflight_o     (inflight),
      .void_valid_o   (void_valid),
      .void_qid_o     (void_qid),
      .stage_valid_o  (stage_valid),
      .stage_peer_o   (stage_peer),
      .stage_class_o  (stage_class),
      .stage_follows_o(stage_follows),
      .desc_rd_valid_o,
      .desc_rd_qid_o,
      .desc_rd_i,
      .wdb_rd_valid_o,
      .wdb_rd_wtag_o,
      .wdb_rd_data_i,
      .rsb_rd_valid_o,
      .rsb_rd_unit_o,
      .rsb_rd_data_i,
      .rsp_release_valid_o,
      .rsp_release_unit_o,
      .elem_valid_o   (elem_valid),
      .elem_ready_i   (elem_ready),
      .elem_more_o    (elem_more),
      .elem_peer_o    (elem_peer),
      .elem_class_o   (elem_class),
      .elem_first_o   (elem_first),
      .elem_slots_o   (elem_slots),
      .elem_rsv_o     (elem_rsv),
      .elem_void_o    (elem_void),
      .elem_gen_o     (elem_gen),
      .elem_data_o    (elem_data)
  );

  hsk_tx_pack #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_pack (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .sess_up_i       (sess_ok_wide),
      .restart_valid_i (restart_valid),
      .restart_peer_i  (restart_peer),
      .elem_valid_i    (elem_valid),
      .elem_ready_o    (elem_ready),
      .elem_more_i     (elem_more),
      .elem_peer_i     (elem_peer),
      .elem_class_i    (elem_class),
      .elem_first_i    (elem_first),
      .elem_slots_i    (elem_slots),
      .elem_rsv_i      (elem_rsv),
      .elem_skip_i     (elem_skip),
      .elem_data_i     (elem_data),
      .stage_valid_i   (stage_valid),
      .stage_peer_i    (stage_peer),
      .stage_class_i   (stage_class),
      .stage_follows_i (stage_follows),
      .ctrl_valid_i    (ctrl_valid),
      .ctrl_peer_i     (PeerW'(ctrl_pick_q)),
      .ctrl_alone_i    (ctrl_alone_q),
      .ctrl_start_o    (pack_ctrl_start),
      .link_peer_o,
      .link_state_i,
      .ack_sent_valid_o(pack_ack_sent),
      .ack_sent_peer_o (pack_ack_peer),
      .start_valid_o   (start_valid),
      .start_stream_o  (start_stream),
      .start_seq_i     (start_seq),
      .beat_valid_o    (beat_valid),
      .beat_first_o    (beat_first),
      .beat_last_o     (beat_last),
      .beat_data_o     (beat_data),
      .release_valid_o (release_valid),
      .release_rsp_o   (release_rsp),
      .release_lines_o (release_lines),
      .beat_slots_o    (beat_slots),
      .rp_active_i     (rp_active),
      .rp_stream_i     (rp_stream),
      .rp_valid_i      (rp_valid),
      .rp_seq_i        (rp_seq),
      .rsp_first_i     (deficit >= 0),
      .rp_start_o      (rp_start),
      .rp_read_o       (rp_read),
      .rp_eof_i        (rp_eof),
      .rp_slots_i      (rp_slots),
      .rp_data_i       (rp_data),
      .mac_tx_req_o,
      .mac_tx_rsp_i
  );

  assign ack_sent_valid_o = pack_ack_sent;
  assign ack_sent_peer_o  = pack_ack_peer;

  hsk_tx_replay #(
      .Cfg        (Cfg),
      .MaxInflight(FetchDepth)
  ) u_replay (
      .clk_i,
      .rst_ni,
      .rsv_valid_i    (take_valid),
      .rsv_rsp_i      (take_rsp),
      .rsv_lines_i    (take_rsv),
      .release_valid_i(release_valid),
      .release_rsp_i  (release_rsp),
      .release_lines_i(release_lines),
      .avail_o        (avail),
      .inflight_i     (inflight),
      .win_ok_o       (win_ok),
      .start_valid_i  (start_valid),
      .start_stream_i (start_stream),
      .start_seq_o    (start_seq),
      .beat_valid_i   (beat_valid),
      .beat_first_i   (beat_first),
      .beat_last_i    (beat_last),
      .ack_in_valid_i,
      .ack_in_i,
      .restart_valid_i(restart_valid),
      .restart_peer_i (restart_peer),
      .rtx_tick_i     (rtx_tick),
      .backoff_tick_i (backoff_tick),
      .retry_limit_i  (cfg_i.retry_limit),
      .hold_o         (hold),
      .expired_o      (expired),
      .expiry_o       (expiry),
      .rp_active_o    (rp_active),
      .rp_stream_o    (rp_stream),
      .rp_valid_o     (rp_valid),
      .rp_seq_o       (rp_seq),
      .rp_line_o      (rp_line),
      .rp_start_i     (rp_start),
      .rp_read_i      (rp_read),
      .rp_next_i      (rp_next),
      .rp_eof_i       (rp_eof),
      .alloc_valid_o  (alloc_valid),
      .alloc_line_i   (alloc_line),
      .alloc_eof_o    (alloc_eof),
      .link_valid_o   (link_valid),
      .link_line_o    (link_line),
      .free_valid_o   (free_valid),
      .free_line_o    (free_line),
      .free_count_i   (free_count),
      .look_line_o    (look_line),
      .look_next_i    (look_next),
      .look_eof_i     (look_eof)
  );

  hsk_tx_replay_buf #(
      .Cfg(Cfg)
  ) u_replay_buf (
      .clk_i,
      .rst_ni,
      .alloc_valid_i(alloc_valid),
      .alloc_line_o (alloc_line),
      .alloc_eof_i  (alloc_eof),
      .alloc_slots_i(beat_slots),
      .alloc_data_i (beat_data),
      .link_valid_i (link_valid),
      .link_line_i  (link_line),
      .free_valid_i (free_valid),
      .free_line_i  (free_line),
      .free_count_o (free_count),
      .look_line_i  (look_line),
      .look_next_o  (look_next),
      .look_eof_o   (look_eof),
      .rd_valid_i   (rp_read),
      .rd_line_i    (rp_line),
      .rd_next_o    (rp_next),
      .rd_eof_o     (rp_eof),
      .rd_slots_o   (rp_slots),
      .rd_data_o    (rp_data)
  );

`ifndef SYNTHESIS
  a_grant_in_session :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_ready_o && !take_lerr |-> grant_valid_i && sess_up_i[grant_i.peer])
  else $error("hsk_tx: grant accepted for a peer without session");
  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_req && take_rsp))
  else $error("hsk_tx: more than one element taken in a cycle");
  // The target withdraws a waiting response of a peer whose streams are abandoned.
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && !rsp_ready_o && !abandon_q.valid |=> rsp_valid_i && $stable(
      rsp_i
  ))
  else $error("hsk_tx: response changed while not accepted");
  a_no_take_link_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_valid |-> cfg_i.link_en)
  else $error("hsk_tx: element taken with the link disabled");
  a_lerr_only_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_lerr |-> !take_req)
  else $error("hsk_tx: grant both sent and completed locally");
  a_restart_not_with_rx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(own_restart && sess_restart_valid_i))
  else $error("hsk_tx: own restart in a cycle with a session restart");
  a_restart_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_restart |-> spacing_q[restart_cand_q] == SpacingW'(SpacingTicks))
  else $error("hsk_tx: restart count advanced twice within an interval");
  a_no_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_req && hold[stream_of(
      grant_i.peer, 1'b0
  )]) && !(take_rsp && hold[stream_of(
      rsp_i.peer, 1'b1
  )]))
  else $error("hsk_tx: element taken for a stream waiting for its replay");
  a_one_lerr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_lerr && void_valid))
  else $error("hsk_tx: two local errors in one cycle");
  a_run_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_active_q |-> int'(run_slots_q) <= int'(MaxRunSlots))
  else $error("hsk_tx: run longer than a frame");
`endif

endmodule
