// Frame packer: slot 0, element slots into beats, frame ends, and the beat register to the MAC.
//
// A frame opens by building slot 0 into the hold register. Each cycle up to four slots of the
// head element join the held slots, and a full beat is pushed only once a later slot of the frame
// exists, so the held slots can still become the last beat. The first beat of a longer frame waits
// in the output until the frame has a lead of a few beats. Once a frame is on the wire we close it
// whenever the output would run dry, which keeps TVALID high inside every frame without ever
// waiting for data that is not yet fetched. A replayed frame gets a fresh slot 0 and reads the
// rest of its lines from the replay buffer, one a cycle, as fast as the output drains. A due
// control frame (slot 0 alone) opens ahead of any other frame at a frame boundary, and control
// frames can follow each other every cycle. Every acknowledgement must reach the wire within a
// fixed age, so slot 0 is sampled again while a frame's first beat waits, and frames end early
// when the age of what they carry, or of what waits for them, leaves no more time.
module hsk_tx_pack
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t,
    localparam int unsigned ElemSlots = 2 + SlotsPerBlock,
    localparam int unsigned SeqW = Cfg.SeqW,
    localparam int unsigned NumPeers = Cfg.NumPeers,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    localparam int unsigned StreamW = PeerIdxW + 1,
    localparam int unsigned AgeW = AckAgeW
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // only the link enable and the addressing fields are used
    input  csr_cfg_t                               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ MaxPeers-1:0]            sess_up_i,
    input  logic                                   restart_valid_i,
    input  logic        [    PeerW-1:0]            restart_peer_i,
    // rx's session restart as it happens, for the slot 0 completed in its cycle
    input  logic                                   sess_restart_valid_i,
    input  logic        [    PeerW-1:0]            sess_restart_peer_i,
    // element queue head
    input  logic                                   elem_valid_i,
    output logic                                   elem_ready_o,
    input  logic                                   elem_more_i,
    input  logic        [    PeerW-1:0]            elem_peer_i,
    input  fclass_e                                elem_class_i,
    input  logic                                   elem_first_i,
    input  logic        [          3:0]            elem_slots_i,
    input  logic        [          1:0]            elem_rsv_i,
    input  logic                                   elem_skip_i,
    input  logic        [ElemSlots-1:0][SlotW-1:0] elem_data_i,
    // oldest element still being fetched
    input  logic                                   stage_valid_i,
    input  logic        [    PeerW-1:0]            stage_peer_i,
    input  fclass_e                                stage_class_i,
    input  logic                                   stage_follows_i,
    // control frame due, and whether it is the only one
    input  logic                                   ctrl_valid_i,
    input  logic        [    PeerW-1:0]            ctrl_peer_i,
    input  logic                                   ctrl_alone_i,
    input  logic                                   ctrl_young_i,
    input  logic                                   ctrl_recent_i,
    output logic                                   ctrl_start_o,
    input  logic                                   ctrl_pending_i,
    input  logic                                   due_other_i,
    input  logic        [ NumPeers-1:0]            ctrl_late_i,
    // per peer: owed a frame, age of the news no frame carries yet, and a stall of MAC TX
    input  logic        [ NumPeers-1:0]            owed_i,
    input  logic        [ NumPeers-1:0][ AgeW-1:0] age_i,
    output logic                                   stall_o,
    // the frame end that rx's streams take in this cycle, whose news is pending from the next
    input  logic                                   ack_next_valid_i,
    input  logic        [    PeerW-1:0]            ack_next_peer_i,
    // link state for slot 0, a cycle after the frame choice, and that choice for the picks
    output logic        [    PeerW-1:0]            link_peer_o,
    input  link_state_t                            link_state_i,
    output logic                                   ack_sent_valid_o,
    output logic        [    PeerW-1:0]            ack_sent_peer_o,
    output logic                                   choice_valid_o,
    output logic        [    PeerW-1:0]            choice_peer_o,
    output logic                                   choice_later_o,
    // replay control
    output logic                                   start_valid_o,
    output logic                                   start_cancel_o,
    output logic        [  StreamW-1:0]            start_stream_o,
    input  logic        [     SeqW-1:0]            start_seq_i,
    output logic                                   beat_valid_o,
    output logic                                   beat_first_o,
    output logic                                   beat_last_o,
    output logic                                   beat_long_o,
    output logic        [    DataW-1:0]            beat_data_o,
    output logic                                   release_valid_o,
    output logic                                   release_rsp_o,
    output logic        [          6:0]            release_lines_o,
    output logic        [          1:0]            beat_slots_o,
    // replay frames
    input  logic                                   rp_active_i,
    input  logic        [  StreamW-1:0]            rp_stream_i,
    input  logic                                   rp_valid_i,
    input  logic                                   rp_long_i,
    input  logic        [     SeqW-1:0]            rp_seq_i,
    input  logic                                   rsp_first_i,
    output logic                                   rp_start_o,
    output logic                                   rp_read_o,
    input  logic                                   rp_eof_i,
    input  logic        [          1:0]            rp_slots_i,
    input  logic        [    DataW-1:0]            rp_data_i,
    // MAC TX
    output axis_req_t                              mac_tx_req_o,
    input  axis_rsp_t                              mac_tx_rsp_i
);

  // slot 0 bits that come from the link state
  function automatic logic [SlotW-1:0] state_bits();
    eth_hdr_t  eth;
    link_hdr_t link;
    eth = '0;
    link = '0;
    link.src_sess = '1;
    link.echo_sess = '1;
    link.echo_valid = 1'b1;
    link.ask = 1'b1;
    link.req_ack_kind = AckBusy;
    link.req_ack_seq = '1;
    link.rsp_ack_kind = AckBusy;
    link.rsp_ack_seq = '1;
    return pack_slot0(eth, link);
  endfunction

  // slot 0 bits of the class and the sequence number, and their values in a control frame
  function automatic logic [SlotW-1:0] kind_bits(input logic ctrl);
    eth_hdr_t  eth;
    link_hdr_t link;
    eth  = '0;
    link = '0;
    if (ctrl) begin
      link.fclass = ClassCtrl;
    end else begin
      link.fclass = fclass_e'('1);
      link.seq = '1;
    end
    return pack_slot0(eth, link);
  endfunction

  localparam logic [SlotW-1:0] StateMask = state_bits();
  // Slot 0 bits of the acknowledgement fields, which are sampled again, and of their two kinds.
  // The link header fills slot 0 above the Ethernet header.
  localparam int unsigned EthBits = SlotW - $bits(link_hdr_t);
  localparam link_hdr_t AckFields = '{
      req_ack_kind: AckBusy,
      req_ack_seq: '1,
      rsp_ack_kind: AckBusy,
      rsp_ack_seq: '1,
      fclass: ClassReq,
      default: '0
  };
  localparam link_hdr_t AckKindFields = '{
      req_ack_kind: AckBusy,
      rsp_ack_kind: AckBusy,
      fclass: ClassReq,
      default: '0
  };
  localparam link_hdr_t AckKindsAck = '{
      req_ack_kind: AckAck,
      rsp_ack_kind: AckAck,
      fclass: ClassReq,
      default: '0
  };
  localparam logic [SlotW-1:0] AckMask = {AckFields, EthBits'(0)};
  localparam logic [SlotW-1:0] AckKindMask = {AckKindFields, EthBits'(0)};
  localparam logic [SlotW-1:0] AckKinds = {AckKindsAck, EthBits'(0)};
  localparam logic [SlotW-1:0] KindMask = kind_bits(1'b0);
  localparam logic [SlotW-1:0] CtrlKind = kind_bits(1'b1);
  localparam logic [15:0] ZeroCrc = crc16_tree('0);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned LeadBeats = 2;
  // a replay opens only with this many beats queued at most, so it never queues behind a frame
  localparam int unsigned ReplayQueue = 2;

  // frame state
  logic open_q;
  logic fresh_q;
  logic on_wire_q;
  logic [1:0] quad_q;
  logic [2:0] hold_count_q;
  logic [SlotsPerBeat-1:0][SlotW-1:0] hold_q;
  logic slot0_pending_q;
  logic [PeerW-1:0] slot0_peer_q;
  logic slot0_stale;
  logic void_q;
  logic void_frame;
  logic void_push;
  logic [SlotW-1:0] slot0_raw_q;
  logic [PeerW-1:0] frame_peer_q;
  logic ctrl_q;
  fclass_e frame_class_q;
  logic [6:0] frame_rsv_q;
  logic [3:0] frame_beats_q;

  // output queue
  axis_t out_beat;
  axis_t out_in;
  logic out_show;
  logic out_go;
  logic out_held;
  logic out_youngest_head;
  logic out_offer_first;
  logic out_leaving;
  logic out_room;
  logic [OutCountW-1:0] out_count;
  logic must_push;

  // acknowledgement deadlines of the open frame
  logic [AgeW-1:0] carry_age;
  logic first_due;
  logic first_close;
  logic own_cut;
  logic own_close;
  logic stall;

  // slot 0 sampled again
  logic refresh_ok;
  logic refresh_alone;
  logic refresh;
  logic refresh_done;
  logic refresh_q;
  logic ack_sent_q;
  logic [PeerW-1:0] ack_peer_q;
  logic [SlotW-1:0] slot0_state;
  logic [SlotW-1:0] slot0_new;
  logic [15:0] crc_again;

  // candidate for the next frame
  logic cand_valid;
  logic [PeerW-1:0] cand_peer;
  fclass_e cand_class;
  logic cand_drop;
  logic cand_blocked;
  logic cand_ok;

  // news of another peer than the replay's that appears in this cycle or the next
  logic now_q;
  logic [PeerW-1:0] now_peer_q;
  logic now_other;
  logic next_other;
  logic long_next;
  logic early_go;

  // control frame
  logic rp_first_wins;
  logic same_if_ok;
  logic same_if_not;
  logic ctrl_go;
  logic ctrl_start;
  logic ctrl_push;

  // replay frame
  logic [PeerW-1:0] rp_peer;
  fclass_e rp_class;
  logic rp_open;
  logic rp_wins;
  logic rp_valid_q;
  logic rp_read_q;
  logic rp_long_q;
  logic rp_clear;
  logic rp_held_back;
  logic rp_now;
  logic rp_last_q;
  logic rp_go;
  logic rp_ready;
  logic rp_start;
  logic rp_read;
  logic rp_room;
  logic rp_push;
  axis_t rp_beat;
  logic rp_frame_q;
  logic rp_more_q;
  logic rp_read_done_q;
  logic rp_void_q;
  logic rp_void;
  logic rp_pend_q;
  logic rp_pend_first_q;
  logic rp_pend_last_q;
  logic [1:0] rp_pend_slots_q;
  logic [PeerW-1:0] s0_peer;
  fclass_e s0_class;

  // slots of this cycle
  logic [3:0] head_slots;
  logic [3:0] remaining;
  logic [2:0] new_count;
  logic more;
  logic [3:0] total;
  logic [7:0][SlotW-1:0] combined;

  // actions
  logic start;
  logic take;
  logic take_open;
  logic open_fits;
  logic pop;
  logic drop;
  logic push;
  logic push_last;
  logic [2:0] push_count;
  logic push_from_hold;
  logic close;
  logic cut;
  logic hold_load;
  logic hold_shift;
  logic [SlotW-1:0] slot0_raw;
  logic [SlotW-1:0] slot0_built;
  logic [15:0] crc_fixed;
  logic [15:0] crc_fixed_q;
  logic [15:0] crc_state;

  assign out_room = out_count < OutCountW'(OutDepth);
  assign must_push = (on_wire_q || out_offer_first) && out_count == OutCountW'(1) && out_leaving;
  assign stall = out_show && !mac_tx_rsp_i.tready;
  assign stall_o = stall;

  // -------------------------------------------------------------------------
  // Next frame
  // -------------------------------------------------------------------------

  assign cand_valid = elem_valid_i || stage_valid_i;
  assign cand_peer = elem_valid_i ? elem_peer_i : stage_peer_i;
  assign cand_class = elem_valid_i ? elem_class_i : stage_class_i;
  assign cand_drop = !cfg_i.link_en || !sess_up_i[cand_peer] || (elem_valid_i && elem_skip_i);
  assign cand_blocked = (restart_valid_i && restart_peer_i == cand_peer) ||
      (rp_active_i && rp_peer == cand_peer && rp_class == cand_class);
  assign cand_ok = cand_valid && !cand_drop && !cand_blocked;

  // A replayed frame goes ahead of a new frame of its own side of the link, and of the other side
  // when its side is behind. Replayed and new frames alternate while both wait, so a long replay
  // never holds up the element queue for more than one frame. Replays wait while the link is
  // disabled, like every other frame.
  assign rp_open = rp_valid_i && cfg_i.link_en;
  assign rp_peer = PeerW'(rp_stream_i[StreamW-1:1]);
  assign rp_class = rp_stream_i[0] ? ClassRsp : ClassReq;
  assign rp_first_wins = !rp_last_q &&
      ((cand_class != ClassReq) == rp_stream_i[0] || rp_stream_i[0] == rsp_first_i);
  assign rp_wins = !cand_ok || rp_first_wins;

  // The replay buffer marks the first line of every frame of AckLongBeats or more. The mark is
  // read at rp_line and registered, so it is current from the second cycle that the line stays.
  // News of another peer that such a frame meets in its first two cycles would wait for all of it
  // and leave too late, so the frame opens only when every news of this cycle and the next is
  // sampled ahead of it. rx tells us a cycle ahead which peer may have news, and while the long
  // replay is next we send that peer an early control frame, which samples the news in the cycle
  // it appears. The replay then needs a single cycle in which rx takes no frame end of another
  // peer. News for the replay's own peer goes into the replay's slot 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q      <= 1'b0;
      now_peer_q <= '0;
      rp_valid_q <= 1'b0;
      rp_read_q  <= 1'b0;
      rp_long_q  <= 1'b0;
    end else begin
      now_q      <= ack_next_valid_i;
      now_peer_q <= ack_next_peer_i;
      rp_valid_q <= rp_valid_i;
      rp_read_q  <= rp_read;
      rp_long_q  <= rp_long_i;
    end
  end

  assign next_other = ack_next_valid_i && ack_next_peer_i != rp_peer;
  assign now_other = now_q && now_peer_q != rp_peer && !(ack_sent_q && ack_peer_q == now_peer_q);
  assign rp_held_back = rp_long_q && (next_other || now_other || due_other_i);

  assign rp_clear = rp_valid_q && !rp_read_q && !rp_held_back;
  // A replay opens only when the output holds few beats, so its first beat never waits behind an
  // older frame and what falls due meanwhile waits for it alone. A control frame pushed in the
  // opening cycle counts as queued.
  assign rp_ready = out_count + OutCountW'(ctrl_q) <= OutCountW'(ReplayQueue);
  assign rp_now = rp_open && rp_ready && rp_clear;

  // A due control frame opens first. When it is the only one due, it gives way to a frame for the
  // same peer that shows its slot 0 as early: a replayed frame that opens in this cycle, or a data
  // frame whose first element joins slot 0 as it opens. A data frame whose queued element is
  // larger shows its first beat a cycle later, and one whose element is still being fetched up to
  // three cycles later, so each takes the control frame's place only while the news is young
  // enough for its delay (ctrl_recent_i, ctrl_young_i). That test is formed for both values of
  // cand_ok, which comes from sess_up_i, so the input only selects between two terms from flops on
  // its way to ack_sent_valid_o. The slot count is taken before the generation check, which is too
  // deep for this path. An element that is skipped packs nothing, and its frame then waits like
  // one whose element is still being fetched.
  logic head_small;
  assign head_small = elem_valid_i && elem_slots_i < 4'd4;
  assign same_if_ok = (rp_open && rp_first_wins) ? rp_now && rp_peer == ctrl_peer_i :
      cand_peer == ctrl_peer_i && (head_small || (elem_valid_i && ctrl_recent_i) || ctrl_young_i);
  assign same_if_not = rp_now && rp_peer == ctrl_peer_i;

  // In the cycle a replayed frame pushes its last line, a due control frame opens, so that its
  // slot 0 follows the replay with no gap. No data frame can open in that cycle, so the control
  // frame goes even when a frame to the same peer would carry the acknowledgement later.
  logic rp_tail;
  logic ctrl_alone;
  assign rp_tail = rp_frame_q && rp_pend_q && rp_pend_last_q;
  assign ctrl_alone = ctrl_alone_i && !rp_tail;
  // The early control frame goes only when the pick shows none, and only while the long replay
  // would be next. Its turn is judged without sess_up_i, which keeps that input off the term: a
  // new frame on offer whose session is down would also give the replay its turn, but then we
  // just wait a cycle more.
  logic [PeerW-1:0] ctrl_peer;
  assign long_next = rp_open && rp_long_q && rp_valid_q && !rp_read_q &&
      (rp_first_wins || !cand_valid || cand_blocked);
  assign early_go = long_next && next_other && !ctrl_valid_i && (!slot0_pending_q || ctrl_q) &&
      !(restart_valid_i && restart_peer_i == ack_next_peer_i);
  assign ctrl_peer = ctrl_valid_i ? ctrl_peer_i : ack_next_peer_i;

  assign ctrl_go = early_go || (ctrl_valid_i && (!slot0_pending_q || ctrl_q) &&
      !(ctrl_alone && (cand_ok ? same_if_ok : same_if_not)));
  assign rp_go = rp_now && rp_wins && (!slot0_pending_q || ctrl_q) && !ctrl_go;
  assign s0_peer = ctrl_go ? ctrl_peer : (rp_go ? rp_peer : cand_peer);
  assign s0_class = ctrl_go ? ClassCtrl : (rp_go ? rp_class : cand_class);

  // While the first beat of a data frame has not been shown, news for its peer is sampled into
  // its slot 0 rather than left to the next frame: the frame's peer is named to rx, which takes
  // the news as sent, and the acknowledgement fields are loaded again. Sessions, class and
  // sequence number stay as at open. rx has turned a NAK or BUSY that it showed into an ACK with
  // the same number, so a slot 0 that carries one is not sampled again.
  //
  // The sample goes through the frame choice unchanged: it is taken only in a cycle in which
  // every frame that could open is for the same peer (the head element's, a control frame's, no
  // replay), so the peer named to rx needs no new select. A frame that opens in that cycle takes
  // the sample itself.
  assign refresh_ok = open_q && !slot0_pending_q && !void_q && !on_wire_q &&
      !out_offer_first && (slot0_raw_q & AckKindMask) == AckKinds;
  assign refresh_alone = cand_peer == frame_peer_q && !rp_open &&
      (!ctrl_valid_i || ctrl_peer_i == frame_peer_q);
  assign refresh_done = refresh && !start && !ctrl_start;
  // A frame that ends in the cycle of a second sample of its slot 0 opens no frame after it in
  // that cycle: rx is told of the sample at once, and of a new frame's a cycle later, and two
  // samples must not meet. The next frame opens a cycle later.
  logic ctrl_close;
  assign ctrl_close = ctrl_go && !refresh;

  // Slot 0 is rebuilt a cycle after it is sampled again: into the hold register while the first
  // beat is there, else over lane 0 of that beat in the output queue. A frame whose slot 0 is
  // sampled again opened cycles before, so the rebuilt slot 0 leaves out the session-restart
  // change.
  logic slot0_load;
  logic rewrite;
  logic [SlotW-1:0] slot0_again;
  assign slot0_load = slot0_pending_q || (refresh_q && frame_beats_q == '0);
  assign rewrite = refresh_q && frame_beats_q != '0;
  assign slot0_again = {crc_fixed_q ^ crc_again ^ ZeroCrc, slot0_raw_q[SlotW-17:0]};
  assign slot0_new = slot0_pending_q ? slot0_built : slot0_again;

  // slot 0
  always_comb begin
    eth_hdr_t  eth;
    link_hdr_t link;
    eth.dst = peer_mac(cfg_i.mac_prefix, s0_peer);
    eth.src = peer_mac(cfg_i.mac_prefix, cfg_i.own_peer);
    eth.etype = cfg_i.etype;
    link = '0;
    link.version = 4'(LinkVersion);
    link.fclass = s0_class;
    link.src_peer = cfg_i.own_peer;
    link.dst_peer = s0_peer;
    if (ctrl_go) link.seq = '0;
    else if (rp_go) link.seq = SeqWireW'(rp_seq_i);
    else link.seq = SeqWireW'(start_seq_i);
    slot0_raw = pack_slot0(eth, link);
  end

  // link state fields, for the peer named to rx in this cycle
  always_comb begin
    eth_hdr_t  eth;
    link_hdr_t link;
    eth = '0;
    link = '0;
    link.src_sess = link_state_i.own_sess;
    link.echo_sess = link_state_i.peer_sess;
    link.echo_valid = link_state_i.peer_sess_valid;
    link.ask = !link_state_i.sess_up;
    link.req_ack_kind = link_state_i.req_kind;
    link.req_ack_seq = link_state_i.req_seq;
    link.rsp_ack_kind = link_state_i.rsp_kind;
    link.rsp_ack_seq = link_state_i.rsp_seq;
    slot0_state = pack_slot0(eth, link);
  end

  // Slot 0 is registered in the opening cycle with the CRC of everything but the link state. rx
  // returns the link state in the next cycle, which completes slot 0 and adds its share of the CRC.
  // The CRC is linear, so the two shares and the CRC of an all-zero slot combine by XOR. A rebuild
  // after a second sample takes the state's share from the stored slot with a tree of its own, so
  // that lane 0, which can go straight to MAC TX, does not start at link_state_i.
  assign crc_fixed = crc16_tree(slot0_raw & ~StateMask);
  assign crc_state = crc16_tree(slot0_state & StateMask);
  assign crc_again = crc16_tree(slot0_raw_q & StateMask);

  // rx shows a peer's new session from the cycle of its sess_restart pulse, and our own new
  // session from the cycle after our restart. Our streams to the peer restart a cycle after either
  // pulse. A data or replayed frame whose slot 0 is completed in the pulse cycle or the next has the
  // new session but a sequence number and elements of the old stream. We turn it into a control
  // frame as slot 0 is completed: the class and sequence fields are rewritten, the CRC is corrected
  // by the share of the changed bits, and none of its elements or replayed lines are sent.
  logic [SlotW-1:0] kind_change;
  logic [SlotW-17:0] slot0_body;
  logic [15:0] crc_change;

  assign slot0_stale = slot0_pending_q && !ctrl_q &&
      ((restart_valid_i && restart_peer_i == slot0_peer_q) ||
       (sess_restart_valid_i && sess_restart_peer_i == slot0_peer_q));
  assign kind_change = slot0_stale ? (slot0_raw_q & KindMask) ^ CtrlKind : '0;
  assign crc_change = crc16_tree(kind_change) ^ ZeroCrc;
  assign slot0_body = (slot0_raw_q[SlotW-17:0] | slot0_state[SlotW-17:0]) ^ kind_change[SlotW-17:0];

  assign slot0_built = {crc_fixed_q ^ crc_state ^ ZeroCrc ^ crc_change, slot0_body};

  assign void_frame = open_q && (void_q || slot0_stale);
  assign rp_void = rp_frame_q && (rp_void_q || slot0_stale);

  // rx is named the peer of a new frame a cycle after the frame choice, from flops, so that
  // neither the choice nor sess_up_i reaches these ports. A second sample of an open frame's slot 0
  // is taken in the cycle it is decided, from terms that do not pass through the frame choice: it
  // never meets a new frame's sample, which comes only in the cycle after an opening.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_sent_q <= 1'b0;
      ack_peer_q <= '0;
    end else begin
      ack_sent_q <= start || rp_start || ctrl_start;
      ack_peer_q <= s0_peer;
    end
  end

  assign choice_valid_o = start || rp_start || ctrl_start || refresh;
  assign choice_peer_o = s0_peer;
  assign choice_later_o = !refresh;
  assign link_peer_o = refresh ? frame_peer_q : ack_peer_q;
  assign ack_sent_valid_o = ack_sent_q || refresh;
  assign ack_sent_peer_o = refresh ? frame_peer_q : ack_peer_q;
  // early control frames are not the pick's, so its round robin does not move for them
  assign ctrl_start_o = ctrl_start && ctrl_valid_i;
  assign start_valid_o = start;
  assign start_stream_o = {PeerIdxW'(cand_peer), cand_class == ClassRsp};

  // -------------------------------------------------------------------------
  // Slots of this cycle
  // -------------------------------------------------------------------------

  // An element that may not be sent packs no slots, and its lines go back when the frame ends. The
  // check is made before its first slot is packed and kept to its end.
  assign head_slots = (elem_skip_i && quad_q == '0) ? 4'd0 : elem_slots_i;
  assign remaining = head_slots - {quad_q, 2'b00};
  assign more = remaining > 4'd4;
  assign new_count = more ? 3'd4 : remaining[2:0];
  assign total = 4'(hold_count_q) + 4'(new_count);

  // An element of up to three slots joins slot 0 in the cycle its frame opens.
  assign open_fits = elem_valid_i && head_slots != '0 && head_slots < 4'd4;

  // A control frame to another peer that has waited too long ends the data frame at the next
  // element boundary.
  logic ctrl_urgent;
  assign ctrl_urgent = (ctrl_late_i & ~(NumPeers'(1) << PeerIdxW'(frame_peer_q))) != '0;

  // An acknowledgement for the frame's own peer, or the one its slot 0 carries, ends the frame
  // only when it would otherwise reach the wire too late. Cutting for every acknowledgement would
  // halve the frames of a one-way load, whose answers come back from the same peer all the time.
  hsk_tx_ack #(
      .NumPeers(NumPeers),
      .Budget  (AckBudget),
      .CountW  (OutCountW)
  ) u_ack (
      .clk_i,
      .rst_ni,
      .owed_i,
      .age_i,
      .stall_i      (stall),
      .start_i      (start),
      .start_peer_i (cand_peer),
      .open_i       (open_q),
      .frame_peer_i (frame_peer_q),
      .first_held_i (frame_beats_q == '0),
      .hold_count_i (hold_count_q),
      .head_slots_i (head_slots),
      .out_count_i  (out_count),
      .restart_valid_i,
      .restart_peer_i,
      .sample_ok_i  (refresh_ok),
      .peer_alone_i (refresh_alone),
      .own_cut_o    (own_cut),
      .own_close_o  (own_close),
      .first_close_o(first_close),
      .first_due_o  (first_due),
      .sample_o     (refresh),
      .carry_age_o  (carry_age)
  );

  assign cut = (ctrl_urgent || own_cut || first_close) && quad_q == '0 && !fresh_q;

  // held slots first, then slots of the head element from the current group of four
  always_comb begin
    for (int unsigned lane = 0; lane < 8; lane++) begin
      int unsigned index;
      index = 4 * int'(quad_q) + lane - int'(hold_count_q);
      if (lane < int'(hold_count_q)) combined[lane] = hold_q[lane[1:0]];
      else if (index < ElemSlots) combined[lane] = elem_data_i[index];
      else combined[lane] = '0;
    end
  end

  // -------------------------------------------------------------------------
  // Decision
  // -------------------------------------------------------------------------

  always_comb begin
    start = 1'b0;
    take = 1'b0;
    take_open = 1'b0;
    pop = 1'b0;
    drop = 1'b0;
    push = 1'b0;
    push_last = 1'b0;
    push_count = 3'd4;
    push_from_hold = 1'b0;
    close = 1'b0;
    hold_load = 1'b0;
    hold_shift = 1'b0;
    rp_start = 1'b0;
    rp_read = 1'b0;
    ctrl_start = 1'b0;
    ctrl_push = 1'b0;
    void_push = 1'b0;

    if (rp_frame_q) begin
      // replayed frame: next line while the output keeps room for the line in flight
      rp_read = rp_more_q && rp_room;
      ctrl_start = rp_tail && ctrl_go;
    end else if (ctrl_q) begin
      // control frame: slot 0 alone, and the next control frame or a replay may open behind it
      if (out_room) begin
        push = 1'b1;
        push_last = 1'b1;
        push_count = 3'd1;
        push_from_hold = 1'b1;
        ctrl_push = 1'b1;
        ctrl_start = ctrl_go;
        rp_start = rp_go;
        rp_read = rp_go && rp_room;
      end
    end else if (void_frame) begin
      // frame opened as its peer's new session appeared: slot 0 goes alone as a control frame,
      // from the cycle after it was completed, when the replay control sees the restart
      if (out_room && !slot0_pending_q) begin
        push = 1'b1;
        push_last = 1'b1;
        push_count = 3'd1;
        push_from_hold = 1'b1;
        void_push = 1'b1;
        close = 1'b1;
      end
    end else if (!open_q) begin
      // idle: drop what may not be sent, else open a control frame, a replayed frame or one for
      // the next element
      if (elem_valid_i && cand_drop && !ctrl_go) begin
        drop = 1'b1;
        pop  = 1'b1;
      end else if (ctrl_go) begin
        ctrl_start = 1'b1;
      end else if (rp_open && rp_wins) begin
        rp_start = rp_go;
        rp_read  = rp_go && rp_room;
      end else if (cand_ok) begin
        start = 1'b1;
        take_open = open_fits;
        pop = open_fits;
      end
    end else if (!cut && (quad_q != '0 || (elem_valid_i && (fresh_q || !elem_first_i)))) begin
      // the head element belongs to this frame
      if (total > 4'd4 || (total == 4'd4 && more)) begin
        if (out_room) begin
          take = 1'b1;
          push = 1'b1;
          hold_shift = 1'b1;
          pop = !more;
        end
      end else if (ctrl_urgent && out_room) begin
        // a control frame has waited too long, so the frame ends with this element
        take = 1'b1;
        pop = 1'b1;
        push = 1'b1;
        push_last = 1'b1;
        push_count = total[2:0];
        close = 1'b1;
        ctrl_start = ctrl_close;
      end else if ((must_push || (!on_wire_q && !elem_more_i && !stage_follows_i)) && out_room)
          begin
        take = 1'b1;
        pop = 1'b1;
        push = 1'b1;
        push_last = 1'b1;
        push_count = total[2:0];
        close = 1'b1;
        ctrl_start = ctrl_close;
      end else begin
        take = 1'b1;
        pop = 1'b1;
        hold_load = 1'b1;
      end
    end else if (elem_valid_i) begin
      // the head element starts a new run, or a control frame cuts this one
      if (out_room) begin
        push = 1'b1;
        push_last = 1'b1;
        push_count = hold_count_q;
        push_from_hold = 1'b1;
        close = 1'b1;
        ctrl_start = ctrl_close;
        start = cand_ok && !(rp_open && rp_wins) && !ctrl_go && !slot0_pending_q && !refresh;
        take_open = start && open_fits;
        pop = take_open;
      end
    end else if (!fresh_q && (ctrl_urgent || own_close || first_close) && out_room) begin
      // an acknowledgement has waited too long
      push = 1'b1;
      push_last = 1'b1;
      push_count = hold_count_q;
      push_from_hold = 1'b1;
      close = 1'b1;
      ctrl_start = ctrl_close;
    end else if (!fresh_q && (must_push || (!on_wire_q && !stage_follows_i)) && out_room) begin
      // nothing more for this frame in time
      push = 1'b1;
      push_last = 1'b1;
      push_count = hold_count_q;
      push_from_hold = 1'b1;
      close = 1'b1;
      ctrl_start = ctrl_close;
    end
  end

  assign elem_ready_o = pop;

  // -------------------------------------------------------------------------
  // Replayed frames
  // -------------------------------------------------------------------------

  // A line read now is pushed next cycle, so it needs room after this cycle's push. The beat that
  // may leave in this cycle is not counted, so that TREADY stays off the read and the replay
  // control. Reads then go on every cycle with two or three beats queued, which keeps TVALID high
  // from the first line to the last.
  assign rp_room = int'(out_count) + int'(rp_pend_q) < int'(OutDepth);
  // Of a replayed frame turned into a control frame only the first line goes, cut to slot 0. The
  // other lines are still read, so that the replay control sees the frame end.
  assign rp_push = rp_pend_q && (!rp_void || rp_pend_first_q);
  assign rp_start_o = rp_start;
  assign rp_read_o = rp_read;

  always_comb begin
    int unsigned count;
    count = (rp_pend_last_q && rp_pend_slots_q != '0) ? int'(rp_pend_slots_q) : SlotsPerBeat;
    rp_beat = '0;
    rp_beat.data = rp_void ? '0 : rp_data_i;
    if (rp_void) count = 1;
    if (rp_pend_first_q) rp_beat.data[SlotW-1:0] = slot0_pending_q ? slot0_built : hold_q[0];
    for (int unsigned lane = 0; lane < SlotsPerBeat; lane++) begin
      if (lane < count) rp_beat.keep[lane*SlotBytes+:SlotBytes] = '1;
    end
    rp_beat.last = rp_pend_last_q || rp_void;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp_last_q <= 1'b0;
      rp_frame_q <= 1'b0;
      rp_more_q <= 1'b0;
      rp_read_done_q <= 1'b0;
      rp_pend_q <= 1'b0;
      rp_pend_first_q <= 1'b0;
      rp_pend_last_q <= 1'b0;
      rp_pend_slots_q <= '0;
      rp_void_q <= 1'b0;
    end else begin
      rp_pend_q <= rp_read;
      if (rp_start) rp_last_q <= 1'b1;
      else if (start) rp_last_q <= 1'b0;
      if (rp_read) begin
        rp_pend_first_q <= rp_start || !rp_read_done_q;
        rp_pend_last_q  <= rp_eof_i;
        rp_pend_slots_q <= rp_slots_i;
      end
      if (rp_start) begin
        rp_frame_q <= 1'b1;
        rp_more_q <= !(rp_read && rp_eof_i);
        rp_read_done_q <= rp_read;
      end else begin
        if (rp_read) rp_read_done_q <= 1'b1;
        if (rp_read && rp_eof_i) rp_more_q <= 1'b0;
        if (rp_pend_q && rp_pend_last_q) rp_frame_q <= 1'b0;
      end
      if (rp_pend_q && rp_pend_last_q) rp_void_q <= 1'b0;
      else if (rp_void) rp_void_q <= 1'b1;
    end
  end

  // beat to the output
  always_comb begin
    out_beat = '0;
    for (int unsigned lane = 0; lane < SlotsPerBeat; lane++) begin
      if (lane < int'(push_count)) begin
        out_beat.data[lane*SlotW+:SlotW] = push_from_hold ? hold_q[lane] : combined[lane];
        out_beat.keep[lane*SlotBytes+:SlotBytes] = '1;
      end
    end
    if (slot0_load) out_beat.data[SlotW-1:0] = slot0_new;
    out_beat.last = push_last;
    out_beat.user = !ctrl_push && !void_push && frame_beats_q == '0;
  end

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      fresh_q <= 1'b0;
      on_wire_q <= 1'b0;
      quad_q <= '0;
      hold_count_q <= '0;
      frame_peer_q <= '0;
      frame_class_q <= ClassReq;
      frame_rsv_q <= '0;
      frame_beats_q <= '0;
      slot0_pending_q <= 1'b0;
      slot0_peer_q <= '0;
      ctrl_q <= 1'b0;
      void_q <= 1'b0;
    end else begin
      slot0_pending_q <= start || rp_start || ctrl_start;
      if (start || rp_start || ctrl_start) slot0_peer_q <= s0_peer;
      if (ctrl_start) ctrl_q <= 1'b1;
      else if (ctrl_push) ctrl_q <= 1'b0;
      void_q <= void_frame && !close;
      if (take) begin
        fresh_q <= 1'b0;
        quad_q  <= pop ? '0 : quad_q + 1'b1;
        if (pop) frame_rsv_q <= frame_rsv_q + 7'(elem_rsv_i);
      end
      if (out_offer_first) on_wire_q <= 1'b1;
      if (push && !ctrl_push) frame_beats_q <= frame_beats_q + 1'b1;
      if (hold_shift) hold_count_q <= 3'(total - 4'd4);
      if (hold_load) hold_count_q <= total[2:0];
      if (close) begin
        open_q <= 1'b0;
        on_wire_q <= 1'b0;
        hold_count_q <= '0;
      end
      // a close and a start in one cycle hand the hold straight to the next frame
      if (start) begin
        open_q <= 1'b1;
        fresh_q <= 1'b1;
        on_wire_q <= 1'b0;
        quad_q <= '0;
        hold_count_q <= 3'd1;
        frame_peer_q <= cand_peer;
        frame_class_q <= cand_class;
        frame_rsv_q <= '0;
        frame_beats_q <= '0;
        if (take_open) begin
          fresh_q <= 1'b0;
          hold_count_q <= 3'd1 + 3'(head_slots);
          frame_rsv_q <= 7'(elem_rsv_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start || rp_start || ctrl_start) begin
      hold_q <= '0;
      if (take_open) begin
        for (int unsigned lane = 1; lane < SlotsPerBeat; lane++)
        hold_q[lane] <= elem_data_i[lane-1];
      end
    end else if (hold_shift) begin
      for (int unsigned lane = 0; lane < SlotsPerBeat; lane++) hold_q[lane] <= combined[4+lane];
    end else if (hold_load) begin
      for (int unsigned lane = 0; lane < SlotsPerBeat; lane++) hold_q[lane] <= combined[lane];
      if (slot0_load) hold_q[0] <= slot0_new;
    end else if (slot0_load) begin
      hold_q[0] <= slot0_new;
    end
  end

  // Slot 0 as sampled: the frame's own fields in the opening cycle, the link state in the next. A
  // new sample for the open frame loads only the acknowledgement fields, which come from rx
  // unchanged, so the sample adds no logic after link_state_i.
  always_ff @(posedge clk_i) begin
    if (start || rp_start || ctrl_start) begin
      slot0_raw_q <= slot0_raw;
      crc_fixed_q <= crc_fixed;
    end else if (slot0_pending_q) begin
      slot0_raw_q <= slot0_raw_q | slot0_state;
    end else if (refresh) begin
      slot0_raw_q <= (slot0_raw_q & ~AckMask) | (slot0_state & AckMask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) refresh_q <= 1'b0;
    else refresh_q <= refresh_done;
  end

  // replay and line accounting
  assign beat_valid_o = push && !ctrl_push && !void_push;
  assign start_cancel_o = void_push;
  assign beat_first_o = frame_beats_q == '0;
  assign beat_last_o = push_last;
  assign beat_long_o = frame_beats_q == 4'(AckLongBeats - 1);
  assign beat_data_o = out_beat.data;
  assign beat_slots_o = push_count[1:0];

  always_comb begin
    release_valid_o = 1'b0;
    release_rsp_o   = 1'b0;
    release_lines_o = '0;
    if (drop) begin
      release_valid_o = 1'b1;
      release_rsp_o   = elem_class_i == ClassRsp;
      release_lines_o = 7'(elem_rsv_i);
    end else if (void_push) begin
      release_valid_o = 1'b1;
      release_rsp_o   = frame_class_q == ClassRsp;
      release_lines_o = frame_rsv_q;
    end else if (close) begin
      release_valid_o = 1'b1;
      release_rsp_o = frame_class_q == ClassRsp;
      release_lines_o = frame_rsv_q + ((take && pop) ? 7'(elem_rsv_i) : 7'd0) -
          7'(frame_beats_q) - 7'd1;
    end
  end

  // -------------------------------------------------------------------------
  // Output
  // -------------------------------------------------------------------------

  // A held first beat goes without its lead when nothing more can join its frame, when a control
  // frame was picked a cycle before, or when the news it carries has reached the budget.
  assign out_in = rp_push ? rp_beat : out_beat;
  assign out_go = (!elem_more_i && !stage_follows_i) || ctrl_pending_i || first_due;

  hsk_tx_out #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .Depth     (OutDepth),
      .LeadBeats (LeadBeats)
  ) u_out (
      .clk_i,
      .rst_ni,
      .push_valid_i   (push || rp_push),
      .push_beat_i    (out_in),
      .count_o        (out_count),
      .go_i           (out_go),
      .rewrite_valid_i(rewrite),
      .rewrite_slot_i (slot0_again),
      .show_o         (out_show),
      .leaving_o      (out_leaving),
      .held_o         (out_held),
      .youngest_head_o(out_youngest_head),
      .mac_tx_req_o,
      .mac_tx_rsp_i
  );

  // the open frame's first beat is the youngest marked beat
  assign out_offer_first = out_show && out_youngest_head && open_q && frame_beats_q != '0;

`ifndef SYNTHESIS
  logic wire_in_frame_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wire_in_frame_q <= 1'b0;
    else if (out_leaving) wire_in_frame_q <= !mac_tx_req_o.t.last;
  end

  // A held first beat is the open frame's, and its carried age grows in every held cycle, so no
  // beat is held longer than the budget.
  localparam int unsigned HoldBound = AckBudget + 1;
  logic [4:0] held_cycles_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_cycles_q <= '0;
    else held_cycles_q <= out_held ? held_cycles_q + 1'b1 : '0;
  end

  // A frame that opens with news too old to reach the wire in time (behind a replay, say) is
  // exempt from the age check of its first beat: it is pushed and released at once instead.
  logic late_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) late_open_q <= 1'b0;
    else if (start) begin
      late_open_q <= int'(age_i[PeerIdxW'(cand_peer)]) + ((out_count > 2) ? int'(out_count) : 2) +
          2 > int'(AckBudget);
    end
  end

  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(held_cycles_q) < int'(HoldBound))
  else $error("hsk_tx_pack: first beat held back too long");
  a_held_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_held |-> out_count < OutCountW'(LeadBeats) && open_q && !on_wire_q)
  else $error("hsk_tx_pack: held beat is not the open frame's only queued beat");
  a_held_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_held |-> carry_age < AgeW'(AckBudget))
  else $error("hsk_tx_pack: first beat held past the age of what it carries");
  a_carry_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_offer_first && !late_open_q |-> int'(carry_age) <= int'(AckBudget))
  else $error("hsk_tx_pack: first beat shown after the age budget of its slot 0");
  a_first_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && !fresh_q && !ctrl_q && !rp_frame_q && first_close && out_room |-> close)
  else $error("hsk_tx_pack: first beat kept in the hold register past its time");
  a_own_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && quad_q == '0 && !fresh_q |-> !own_cut)
  else $error("hsk_tx_pack: element taken that makes the peer's acknowledgement late");
  a_refresh_unshown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refresh |-> open_q && !on_wire_q && !out_offer_first && !slot0_pending_q)
  else $error("hsk_tx_pack: slot 0 sampled again after its beat was shown");
  a_refresh_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refresh |-> s0_peer == frame_peer_q && (!start || cand_peer == frame_peer_q))
  else $error("hsk_tx_pack: slot 0 sample names another peer");
  a_again_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refresh_q |-> !slot0_pending_q)
  else $error("hsk_tx_pack: slot 0 sampled again while a new frame's slot 0 is completed");
  a_replay_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_start |-> out_count + OutCountW'(ctrl_q) <= OutCountW'(ReplayQueue))
  else $error("hsk_tx_pack: replayed frame opened behind a long output");
  a_long_replay_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_start && rp_long_q |-> rp_valid_q && !rp_read_q && !next_other && !now_other &&
          !due_other_i && (!ctrl_valid_i || ctrl_peer_i == rp_peer))
  else $error("hsk_tx_pack: long replayed frame opened as news of another peer may appear");
  a_replay_after_ctrl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_start && ctrl_q |-> ctrl_push && !ctrl_start)
  else $error("hsk_tx_pack: replayed frame opened beside a control frame that is not pushed");
  a_early_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      early_go |-> long_next && !ctrl_valid_i && ack_next_valid_i && ack_next_peer_i != rp_peer)
  else $error("hsk_tx_pack: early control frame without a long replay next");
  a_early_no_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_go |-> !refresh)
  else $error("hsk_tx_pack: early control frame in the cycle of a second slot 0 sample");
  a_early_samples_news :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_start && early_go |=> ack_sent_valid_o && ack_sent_peer_o == now_peer_q && now_q)
  else $error("hsk_tx_pack: early control frame does not sample the news it was opened for");

  a_replay_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_frame_q |-> !open_q && !ctrl_q && !start && !push && !drop)
  else $error("hsk_tx_pack: new frame activity inside a replayed frame");
  a_replay_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_push |-> out_room)
  else $error("hsk_tx_pack: replayed beat without room");
  a_tvalid_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wire_in_frame_q |-> out_show)
  else $error("hsk_tx_pack: TVALID dropped inside a frame");
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> out_room)
  else $error("hsk_tx_pack: output overflow");
  a_push_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_count != '0 && push_count <= 3'd4)
  else $error("hsk_tx_pack: beat with no slots");
  a_frame_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !ctrl_push |-> int'(frame_beats_q) < int'(MaxFrameBeats) &&
               (!push_last || 4 * int'(frame_beats_q) + int'(push_count) <= int'(MaxFrameSlots)))
  else $error("hsk_tx_pack: frame longer than the maximum");
  a_release_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close && !void_push |->
          int'(frame_rsv_q) + ((take && pop) ? int'(elem_rsv_i) : 0) >= int'(frame_beats_q) + 1)
  else $error("hsk_tx_pack: frame wrote more lines than it reserved");
  a_element_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_q != '0 |-> elem_valid_i && elem_peer_i == frame_peer_q && elem_class_i == frame_class_q)
  else $error("hsk_tx_pack: element changed while partly packed");
  a_slot0_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start || ((rp_start || ctrl_start) && !ctrl_q) |-> !slot0_pending_q)
  else $error("hsk_tx_pack: frame opened while slot 0 is completed");
  a_same_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> elem_peer_i == frame_peer_q && elem_class_i == frame_class_q)
  else $error("hsk_tx_pack: element packed into a frame of another stream");
  a_open_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_open |-> start && !take && quad_q == '0 && elem_peer_i == cand_peer &&
          elem_class_i == cand_class && 4'd1 + head_slots <= 4'd4)
  else $error("hsk_tx_pack: element taken into an opening frame that it does not fit");
  a_void_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      void_push |-> frame_beats_q == '0 && !take && !start)
  else $error("hsk_tx_pack: frame turned into a control frame after its first beat");
  a_no_start_link_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start || rp_start || ctrl_start |-> cfg_i.link_en)
  else $error("hsk_tx_pack: frame opened with the link disabled");
  a_ctrl_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_q |-> !open_q && !start && !take && !drop)
  else $error("hsk_tx_pack: other activity while a control frame is pushed");
`endif

endmodule
