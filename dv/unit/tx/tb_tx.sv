// Unit testbench of hsk_tx: shaper, ingress, target, rx and MAC models around one transmitter.
`timescale 1ns / 1ps
module tb_tx;
  import hsk_pkg::*;

`ifdef TB_SEQ3
  localparam int unsigned TbSeqW = 3;
`else
  localparam int unsigned TbSeqW = 16;
`endif
`ifdef TB_FULL
  localparam int unsigned TbPeers = 64;
  localparam int unsigned TbLines = 512;
`else
  localparam int unsigned TbPeers = 4;
  localparam int unsigned TbLines = 64;
`endif

  localparam hsk_cfg_t TbCfg = '{
      NumPeers: TbPeers,
      NumParts: MaxParts,
      NumRdTags: MaxRdTags,
      NumWrTags: MaxWrTags,
      SeqW: TbSeqW,
      NumFabWindows: FabWindows,
      NumReplayLines: TbLines,
      NumLandLines: LandLines,
      NumRspUnits: RspUnits,
      NumRspEntries: RspEntries,
      NumHazardEntries: HazardEntries,
      RdElemDepth: 64,
      WrElemDepth: 16,
      AckDelay: 16
  };

  localparam int unsigned OwnPeer = 9;
  localparam int unsigned Interval = 300;
`ifdef TB_FULL
  localparam int unsigned AckBound = 100;
`else
  localparam int unsigned AckBound = 60;
`endif
  // The specification puts every acknowledgement on the wire within 16 cycles of the end of the
  // frame it answers, leaving out cycles in which MAC TX holds TREADY low against TVALID. rx
  // raises ack_pending_i 4 cycles after that frame's last beat, which leaves tx the rest.
  localparam int unsigned AckWireBound = 16;
  localparam int unsigned RxAckLatency = 4;
  localparam int unsigned AckAgeBound = AckWireBound - RxAckLatency;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT ports
  csr_cfg_t cfg;
  axis_req_t mac_req;
  axis_rsp_t mac_rsp;
  logic grant_valid;
  logic grant_ready;
  grant_t grant;
  logic [MaxPeers-1:0] peer_blocked;
  logic [MaxPeers-1:0] peer_wanted;
  logic desc_rd_valid;
  logic [QidW-1:0] desc_rd_qid;
  req_desc_t desc_rd;
  logic [SlotsPerBlock:0] wdb_rd_valid;
  logic [SlotsPerBlock:0][WrTagW-1:0] wdb_rd_wtag;
  logic [SlotsPerBlock:0][SlotW-1:0] wdb_rd_data;
  logic rsp_valid;
  logic rsp_ready;
  rsp_desc_t rsp;
  logic [SlotsPerBlock-1:0] rsb_rd_valid;
  logic [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit;
  logic [SlotsPerBlock-1:0][SlotW-1:0] rsb_rd_data;
  logic rsp_release_valid;
  logic [RspUnitW-1:0] rsp_release_unit;
  logic [PeerW-1:0] link_peer;
  link_state_t link_state;
  logic [MaxPeers-1:0] ack_pending;
  logic ack_next_valid;
  logic [PeerW-1:0] ack_next_peer;
  logic [MaxPeers-1:0] sess_up;
  logic ack_sent_valid;
  logic [PeerW-1:0] ack_sent_peer;
  peer_event_t restart_cmd;
  peer_event_t abandon_event;
  stream_gen_t [MaxPeers-1:0] stream_gen;
  tx_count_t tx_count;
  logic ack_in_valid;
  ack_in_t ack_in;
  logic sess_answer_valid;
  logic [PeerW-1:0] sess_answer_peer;
  logic sess_restart_valid;
  logic [PeerW-1:0] sess_restart_peer;
  logic peer_down_valid;
  logic [PeerW-1:0] peer_down_peer;
  logic lerr_valid;
  cpl_lerr_t lerr;
  logic fault_valid;
  fault_t fault;

  hsk_tx #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .mac_tx_req_o(mac_req),
      .mac_tx_rsp_i(mac_rsp),
      .grant_valid_i(grant_valid),
      .grant_ready_o(grant_ready),
      .grant_i(grant),
      .peer_blocked_o(peer_blocked),
      .peer_wanted_i(peer_wanted),
      .desc_rd_valid_o(desc_rd_valid),
      .desc_rd_qid_o(desc_rd_qid),
      .desc_rd_i(desc_rd),
      .wdb_rd_valid_o(wdb_rd_valid),
      .wdb_rd_wtag_o(wdb_rd_wtag),
      .wdb_rd_data_i(wdb_rd_data),
      .rsp_valid_i(rsp_valid),
      .rsp_ready_o(rsp_ready),
      .rsp_i(rsp),
      .rsb_rd_valid_o(rsb_rd_valid),
      .rsb_rd_unit_o(rsb_rd_unit),
      .rsb_rd_data_i(rsb_rd_data),
      .rsp_release_valid_o(rsp_release_valid),
      .rsp_release_unit_o(rsp_release_unit),
      .link_peer_o(link_peer),
      .link_state_i(link_state),
      .ack_pending_i(ack_pending),
      .ack_next_valid_i(ack_next_valid),
      .ack_next_peer_i(ack_next_peer),
      .sess_up_i(sess_up),
      .ack_sent_valid_o(ack_sent_valid),
      .ack_sent_peer_o(ack_sent_peer),
      .ack_in_valid_i(ack_in_valid),
      .ack_in_i(ack_in),
      .sess_answer_valid_i(sess_answer_valid),
      .sess_answer_peer_i(sess_answer_peer),
      .sess_restart_valid_i(sess_restart_valid),
      .sess_restart_peer_i(sess_restart_peer),
      .peer_down_valid_o(peer_down_valid),
      .peer_down_peer_o(peer_down_peer),
      .restart_cmd_i(restart_cmd),
      .abandon_o(abandon_event),
      .stream_gen_o(stream_gen),
      .count_o(tx_count),
      .lerr_valid_o(lerr_valid),
      .lerr_o(lerr),
      .fault_valid_o(fault_valid),
      .fault_o(fault)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // A missed latency target names its MEASURE figure, so that a known issue can waive that figure
  // and nothing else.
  function automatic void rate_miss(input string figure, input string msg);
    errors++;
    $display("ERROR [%0d] rate miss %s: %s", cycle, figure, msg);
  endfunction

  function automatic logic [SlotW-1:0] pattern(input int a, input int b, input int c);
    logic [SlotW-1:0] value;
    int unsigned word;
    word = 32'(a) * 32'd2654435761 ^ 32'(b) * 32'd40503 ^ 32'(c) * 32'd97 ^ 32'h5a5a1234;
    for (int i = 0; i < 8; i++) begin
      word = word ^ (word << 13);
      word = word ^ (word >> 17);
      word = word ^ (word << 5);
      value[32*i+:32] = word;
    end
    return value;
  endfunction

  typedef logic [SlotW-1:0] slot_q_t[$];

  // expected elements per stream (peer * 2 + class)
  slot_q_t expect_q[2*TbPeers][$];
  // cycle each expected element was taken in; one taken in or before the cycle of its peer's last
  // restart belongs to the abandoned streams and may be missing from the wire
  longint expect_at[2*TbPeers][$];

  // knobs
  int tready_pct = 70;
  int grant_pct = 50;
  int rsp_pct = 30;
  bit traffic_on = 0;
  bit restarts_on = 0;
  bit pending_on = 0;
  bit answers_on = 0;
  bit ack_on = 1;
  bit force_first = 0;
  bit bogus_on = 0;
  int ack_max = 200;
  int only_peer = -1;
  int rsp_peer = -1;
  // requests, answers and frame ends from peers 0 to peer_limit - 1 only
  int peer_limit = 0;
  int frame_end_pct = 0;
  bit full_writes = 0;
  // writes of this many bytes from block byte 0 (0 for the mix), and answers to writes only
  int write_bytes = 0;
  bit write_answers = 0;
  bit reads_only = 0;
  // share of the link state changes that draw any acknowledgement kind rather than ACK
  int kind_pct = 100;

  // switch and far end: losses per mille, refusals, unreachable peers
  int loss_pm = 0;
  int ack_loss_pm = 0;
  int busy_pm = 0;
  bit auto_return = 0;
  bit unreachable[TbPeers];
  // first frame lost to an unreachable peer, where its retransmit timers start
  longint first_lost_at[TbPeers];
  bit lose_next[2*TbPeers];
  bit refuse_next[2*TbPeers];

  localparam int unsigned SeqMod = 1 << TbSeqW;
  localparam int unsigned TbWindow = ((SeqMod / 2) < TbLines) ? SeqMod / 2 : TbLines;

  typedef struct {
    int seq;
    slot_q_t slots;
    bit accepted;
  } sent_t;

  // far end of each stream and what the sender has sent on it
  int rx_expect[2*TbPeers];
  bit rx_nak_sent[2*TbPeers];
  bit rx_busy_hold[2*TbPeers];
  int tx_next[2*TbPeers];
  int old_tx_next[2*TbPeers];
  sent_t history[2*TbPeers][$];

  // peers given up by the DUT, as the testbench sees them
  bit down_model[TbPeers];
  bit down_clear[TbPeers];
  logic [TbPeers-1:0] up_seen = '0;
  longint down_at[TbPeers];
  int downs_seen = 0;

  // replay measurements
  longint nak_at[2*TbPeers];
  int nak_seq[2*TbPeers];
  longint busy_at[2*TbPeers];
  int busy_seq[2*TbPeers];
  int nak_max = 0;
  int busy_min = 1 << 30;
  int busy_max = 0;
  int naks = 0;
  int busys = 0;
  longint replays = 0;
  longint timer_phase_at = -1;
  int timer_replays = 0;
  int timer_first_min = 1 << 30;
  longint lost_frames = 0;
  longint lost_acks = 0;

  // ---------------------------------------------------------------------------
  // Ingress: request table and write data
  // ---------------------------------------------------------------------------

  req_desc_t table_q[NumQids];
  bit qid_busy[NumQids];
  int wdb_version[MaxWrTags];

  always @(posedge clk) begin
    if (desc_rd_valid) desc_rd <= table_q[desc_rd_qid];
    for (int m = 0; m <= SlotsPerBlock; m++) begin
      if (wdb_rd_valid[m]) begin
        wdb_rd_data[m] <= pattern(wdb_rd_wtag[m], m, wdb_version[wdb_rd_wtag[m]]);
      end else begin
        wdb_rd_data[m] <= 'x;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shaper
  // ---------------------------------------------------------------------------

  int pending_qids[$];
  int grant_version = 0;

  function automatic logic [3:0] touched(input logic [7:0] first_byte, input logic [7:0] last_byte);
    return 4'(last_byte[7:5]) - 4'(first_byte[7:5]) + 4'd1;
  endfunction

  function automatic slot_q_t expected_request(input int qid);
    slot_q_t   slots;
    req_desc_t d;
    elem_hdr_t h;
    d = table_q[qid];
    h = '0;
    h.kind = (d.kind == ReqRead) ? ElemRdReq : (d.kind == ReqWrite) ? ElemWrReq : ElemAtReq;
    h.part = d.part;
    h.wtag = d.wtag;
    h.wgen = d.wgen;
    h.rtag = d.rtag;
    h.rgen = d.rgen;
    h.block = d.block;
    h.first_byte = d.first_byte;
    h.last_byte = d.last_byte;
    h.atop = d.atop;
    h.asize = d.asize;
    h.crc = crc16_slot(SlotW'(h));
    slots.push_back(SlotW'(h));
    if (d.kind != ReqRead) begin
      slots.push_back(pattern(d.wtag, SlotsPerBlock, wdb_version[d.wtag]));
      for (int s = d.first_byte[7:5]; s <= d.last_byte[7:5]; s++) begin
        slots.push_back(pattern(d.wtag, s, wdb_version[d.wtag]));
      end
    end
    return slots;
  endfunction

  task automatic new_request();
    int qid;
    req_desc_t d;
    int kind;
    int tries;
    kind = (full_writes || write_bytes > 0) ? 5 : reads_only ? 0 : $urandom_range(0, 9);
    d = '0;
    d.kind = (kind < 5) ? ReqRead : (kind < 9) ? ReqWrite : ReqAtomic;
    tries = 0;
    do begin
      if (d.kind == ReqRead) qid = MaxWrTags + $urandom_range(0, MaxRdTags - 1);
      else qid = $urandom_range(0, MaxWrTags - 1);
      tries++;
    end while (qid_busy[qid] && tries < 50);
    if (qid_busy[qid]) return;
    d.part = $urandom;
    d.peer = (only_peer >= 0) ? only_peer :
        $urandom_range(0, ((peer_limit > 0) ? peer_limit : TbPeers) - 1);
    d.block = {$urandom, $urandom};
    d.first_byte = full_writes ? 8'd0 : 8'($urandom);
    d.last_byte = full_writes ? 8'd255 : d.first_byte + $urandom_range(0, 255 - d.first_byte);
    if (write_bytes > 0) begin
      d.first_byte = 8'd0;
      d.last_byte  = 8'(write_bytes - 1);
    end
    if (d.kind == ReqAtomic) d.last_byte = d.first_byte + $urandom_range(0, 7 - d.first_byte[2:0]);
    d.atop  = (d.kind == ReqAtomic) ? AtopSwap : 6'd0;
    d.asize = $urandom;
    if (d.kind == ReqRead) begin
      d.rtag = RdTagW'(qid - MaxWrTags);
      d.rgen = $urandom;
    end else begin
      d.wtag = WrTagW'(qid);
      d.wgen = $urandom;
      if (d.kind == ReqAtomic) begin
        d.rtag = $urandom;
        d.rgen = $urandom;
      end
      wdb_version[qid] = grant_version++;
    end
    // ingress stamps the peer's stream generation at acceptance
    d.stream_gen = stream_gen[d.peer];
    table_q[qid]  = d;
    qid_busy[qid] = 1;
    pending_qids.push_back(qid);
  endtask

  function automatic grant_t grant_of(input int qid);
    grant_t g;
    req_desc_t d;
    d = table_q[qid];
    g.qid = QidW'(qid);
    g.kind = d.kind;
    g.part = d.part;
    g.peer = d.peer;
    g.req_slots = (d.kind == ReqRead) ? 4'd1 : 4'd2 + touched(d.first_byte, d.last_byte);
    return g;
  endfunction

  int grant_pick;
  longint req_offer, req_wait, rsp_offer, rsp_wait;
  always @(posedge clk) begin
    req_offer += grant_valid;
    req_wait += grant_valid && !grant_ready;
    rsp_offer += rsp_valid;
    rsp_wait += rsp_valid && !rsp_ready;
  end
  longint granted_at;
  // The shaper may change its pick while it is not accepted.
  always @(posedge clk) begin
    if (!rst_n && !force_first) begin
      grant_valid <= 1'b0;
    end else begin
      if (grant_valid && grant_ready) begin
        int qid;
        qid = int'(grant.qid);
        // A locally completed qid stays busy until its local error, as in ingress. Freed here, it
        // could be drawn again in this edge and overwrite the descriptor that tx reads at it.
        if (down_model[grant.peer]) begin
          lerr_expect.push_back(qid);
          lerr_expect_at.push_back(cycle);
        end else if (table_q[qid].stream_gen != stream_gen[grant.peer]) begin
          // accepted before the peer's last abandonment: completed locally, never sent
          lerr_expect.push_back(qid);
          lerr_expect_at.push_back(cycle + 2);
          voids_expected++;
        end else begin
          expect_q[2*int'(grant.peer)].push_back(expected_request(qid));
          expect_at[2*int'(grant.peer)].push_back(cycle);
        end
        if (pending_qids[grant_pick] != qid) fail("shaper model lost its pick");
        pending_qids.delete(grant_pick);
        granted_at = cycle;
      end
      if (traffic_on && pending_qids.size() < 24 && $urandom_range(0, 99) < 60) new_request();
      if (traffic_on && grant_pct == 100 && pending_qids.size() < 24) new_request();
      grant_valid <= 1'b0;
      if (pending_qids.size() != 0 && $urandom_range(0, 99) < grant_pct) begin
        int candidates[$];
        candidates.delete();
        foreach (pending_qids[i]) begin
          if ((force_first || !peer_blocked[table_q[pending_qids[i]].peer]) && i < 6) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0) begin
          grant_pick = candidates[$urandom_range(0, candidates.size()-1)];
          grant <= grant_of(pending_qids[grant_pick]);
          grant_valid <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Local errors and fault reports
  // ---------------------------------------------------------------------------

  // expectations carry the cycle they were raised in, since the DUT answers on the next
  int lerr_expect[$];
  longint lerr_expect_at[$];
  fault_t fault_expect[$];
  longint fault_expect_at[$];
  int lerrs_seen = 0;
  int voids_expected = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lerr_valid) begin
        // local errors for peers down and for old generations can pass each other
        int found;
        found = -1;
        foreach (lerr_expect[i]) if (found < 0 && lerr_expect[i] == int'(lerr.qid)) found = i;
        if (found < 0) begin
          fail($sformatf("local error for qid %0d, which was sent or never granted", lerr.qid));
        end else begin
          if (lerr.status != RespSlvErr) fail("local error status is not SLVERR");
          qid_busy[lerr_expect[found]] = 0;
          lerr_expect.delete(found);
          lerr_expect_at.delete(found);
          lerrs_seen++;
        end
      end
      if (lerr_expect.size() != 0 && lerr_expect_at[0] < cycle - 1) begin
        fail("local completion later than expected");
        foreach (lerr_expect[i]) qid_busy[lerr_expect[i]] = 0;
        lerr_expect.delete();
        lerr_expect_at.delete();
      end
      if (fault_valid) begin
        if (fault_expect.size() == 0) begin
          fail("unexpected fault report");
        end else begin
          fault_t want;
          want = fault_expect.pop_front();
          void'(fault_expect_at.pop_front());
          if (fault !== want)
            fail($sformatf(
                 "fault code %0d peer %0d, expected code %0d peer %0d",
                 fault.code,
                 fault.peer,
                 want.code,
                 want.peer
                 ));
        end
      end else if (fault_expect.size() != 0 && fault_expect_at[0] < cycle) begin
        fail("fault report missing");
        fault_expect.delete();
        fault_expect_at.delete();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Target: responses and response data
  // ---------------------------------------------------------------------------

  bit unit_busy[RspUnits];
  bit unit_sent[RspUnits];
  int unit_version[RspUnits];

  always @(posedge clk) begin
    for (int m = 0; m < SlotsPerBlock; m++) begin
      if (rsb_rd_valid[m])
        rsb_rd_data[m] <= pattern(1000 + rsb_rd_unit[m], m, unit_version[rsb_rd_unit[m]]);
      else rsb_rd_data[m] <= 'x;
    end
  end

  function automatic slot_q_t expected_response(input rsp_desc_t r);
    slot_q_t   slots;
    elem_hdr_t h;
    h = '0;
    h.kind = r.kind;
    h.part = r.part;
    h.wtag = r.wtag;
    h.wgen = r.wgen;
    h.rtag = r.rtag;
    h.rgen = r.rgen;
    h.status = r.status;
    h.first_byte = r.first_byte;
    h.last_byte = r.last_byte;
    h.crc = crc16_slot(SlotW'(h));
    slots.push_back(SlotW'(h));
    if (r.has_data) begin
      for (int s = r.first_byte[7:5]; s <= r.last_byte[7:5]; s++) begin
        slots.push_back(pattern(1000 + r.unit, s, unit_version[r.unit]));
      end
    end
    return slots;
  endfunction

  int rsp_version = 0;
  int rsp_withdrawn = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      // like the target, withdraw a waiting answer of a peer whose streams were abandoned
      if (rsp_valid && !rsp_ready && abandon_event.valid && abandon_event.peer == rsp.peer) begin
        if (rsp.has_data) unit_busy[rsp.unit] = 0;
        rsp_withdrawn++;
        rsp_valid <= 1'b0;
      end else if (rsp_valid && rsp_ready) begin
        if (abandon_event.valid && abandon_event.peer == rsp.peer) begin
          fail($sformatf("answer to peer %0d taken in the cycle its streams were abandoned",
                         rsp.peer));
        end
        if (!down_model[rsp.peer]) begin
          expect_q[2*int'(rsp.peer)+1].push_back(expected_response(rsp));
          expect_at[2*int'(rsp.peer)+1].push_back(cycle);
        end
        if (rsp.has_data) unit_sent[rsp.unit] = 1;
        rsp_valid <= 1'b0;
      end
      if ((!rsp_valid || rsp_ready) && traffic_on && $urandom_range(0, 99) < rsp_pct) begin
        rsp_desc_t r;
        int unit;
        int kind;
        unit = $urandom_range(0, RspUnits - 1);
        kind = write_answers ? 1 : $urandom_range(0, 2);
        r = '0;
        r.peer = (rsp_peer >= 0) ? rsp_peer :
            $urandom_range(0, ((peer_limit > 0) ? peer_limit : TbPeers) - 1);
        r.kind = (kind == 0) ? ElemRdRsp : (kind == 1) ? ElemWrRsp : ElemAtRsp;
        r.part = $urandom;
        r.wtag = $urandom;
        r.wgen = $urandom;
        r.rtag = $urandom;
        r.rgen = $urandom;
        r.status = ($urandom_range(0, 9) == 0) ? RespSlvErr : RespOkay;
        r.first_byte = $urandom;
        r.last_byte = r.first_byte + $urandom_range(0, 255 - r.first_byte);
        r.has_data = r.kind != ElemWrRsp && r.status == RespOkay && !unit_busy[unit];
        r.unit = unit;
        if (r.has_data) begin
          unit_busy[unit] = 1;
          unit_sent[unit] = 0;
          unit_version[unit] = rsp_version++;
        end
        if (sess_up[r.peer]) begin
          rsp <= r;
          rsp_valid <= 1'b1;
        end else if (r.has_data) begin
          unit_busy[unit] = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rsp_release_valid) begin
      if (!unit_busy[rsp_release_unit] || !unit_sent[rsp_release_unit]) begin
        fail($sformatf("release of unit %0d that is not sent", rsp_release_unit));
      end
      unit_busy[rsp_release_unit] = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // rx: link state, pending acks, sessions
  // ---------------------------------------------------------------------------

  link_state_t state_table[TbPeers];
  longint pending_since[TbPeers];
  int ack_delay_max = 0;
  int pend_once = -1;
  int force_restart = -1;
  int trace_stream = -1;

  assign link_state = (int'(link_peer) < TbPeers) ? state_table[link_peer] : '0;

  typedef struct {
    int peer;
    link_state_t state;
    bit up;
    longint at;
    int due_other;
    bit data;
    longint pend_since;
    // oldest news carried, the cycle rx reported it and the stalled cycles before it
    longint news_at;
    longint news_stalls;
    longint end_stalls;
  } sample_t;
  sample_t samples[$];
  // the cycle from which tx's streams to a peer are restarted, and the cycle of rx's last session
  // restart of the peer
  longint restart_at[TbPeers];
  longint rx_restart_at[TbPeers];
  int stale_frames = 0;
  longint slot0_taken_at = -1;
  longint slot0_taken_stalls = 0;
  int ack_wire_max = 0;
  int ack_wire_limit = 0;
  int ack_wire_late = 0;
  // News of each peer that no frame carries yet: the cycle of its oldest frame end in rx, and the
  // stalled cycles of MAC TX up to then. Ages leave the stalled cycles out, as the bound does.
  longint news_at[TbPeers];
  longint news_stalls[TbPeers];
  // stalled cycles up to the last beat of the answered frame on MAC RX, for the wire age
  longint end_stalls[TbPeers];
  longint stall_count = 0;
  int news_peer = -1;
  int age_max = 0;
  int wire_age_max = 0;
  int age_limit = 0;
  int age_late = 0;
  int age_hist[33];
  int refreshes = 0;
  // Like rx, a frame end decided in one cycle is taken by the streams in the next, which is when
  // ack_next_valid_i names its peer, and its news is pending in the cycle after that. rx decides
  // at most one frame end a cycle, and some frame ends bring no news (a bad FCS, say).
  int end_prev = -1;
  int no_news_pct = 0;
  bit news_d1[TbPeers];
  bit news_d2[TbPeers];
  longint stalls_d1[TbPeers];
  longint stalls_d2[TbPeers];
  // frame ends in rx in the cycles after a NAK reaches tx, to meet the replay it causes
  longint nak_news_until = -1;
  int nak_news_pct = 0;
  // storm of frame ends at the wire's rate
  localparam int WireBytes = 75;
  localparam int RxCredit = 256;
  localparam int StormFrameBytes = 88;
  localparam int StormCycles = 200;
  bit storm_on = 0;
  longint storm_until = -1;
  int rx_credit = 0;
  longint storm_ends = 0;

  always @(posedge clk) begin
    if (!rst_n) stall_count <= 0;
    else stall_count <= stall_count + longint'(mac_req.tvalid && !mac_rsp.tready);
  end

  // tx names a new frame's peer to rx, and samples the link state, a cycle after it chose the
  // frame. A second sample of an open frame's slot 0 is taken in the cycle it is decided.
  bit opened_q = 0;
  bit data_opened_q = 0;
  always @(posedge clk) begin
    opened_q <= dut.u_pack.start || dut.u_pack.rp_start || dut.u_pack.ctrl_start;
    data_opened_q <= dut.u_pack.start || dut.u_pack.rp_start;
  end

  // acknowledgement kinds of a slot 0 sampled again for the same frame: a NAK or BUSY already
  // counted as sent stays, unless the stream has moved on since
  function automatic link_state_t merge_acks(input link_state_t old_state,
                                             input link_state_t new_state);
    link_state_t merged;
    merged = old_state;
    merged.req_seq = new_state.req_seq;
    merged.rsp_seq = new_state.rsp_seq;
    merged.req_kind = (new_state.req_kind == AckAck && new_state.req_seq == old_state.req_seq) ?
        old_state.req_kind : new_state.req_kind;
    merged.rsp_kind = (new_state.rsp_kind == AckAck && new_state.rsp_seq == old_state.rsp_seq) ?
        old_state.rsp_kind : new_state.rsp_kind;
    return merged;
  endfunction
  longint command_return[TbPeers];

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_pending <= '0;
      ack_next_valid <= 1'b0;
      ack_next_peer <= '0;
      end_prev = -1;
      news_d1 = '{default: 0};
      news_d2 = '{default: 0};
      sess_answer_valid <= 1'b0;
      sess_restart_valid <= 1'b0;
    end else begin
      sample_t sample;
      if (ack_sent_valid && !opened_q) begin
        // the link state sampled again for the open data frame, whose first beat waits
        int last;
        last = samples.size() - 1;
        refreshes++;
        if (last < 0 || samples[last].peer != int'(ack_sent_peer) || !samples[last].data) begin
          fail("acknowledgement sampled again with no open data frame to that peer");
        end else begin
          samples[last].state = merge_acks(samples[last].state, state_table[ack_sent_peer]);
          if (samples[last].news_at < 0) begin
            samples[last].news_at = news_at[ack_sent_peer];
            samples[last].news_stalls = news_stalls[ack_sent_peer];
            samples[last].end_stalls = end_stalls[ack_sent_peer];
          end
        end
        news_at[ack_sent_peer] = -1;
        if (link_peer != ack_sent_peer) fail("link_peer differs from ack_sent_peer");
      end else if (ack_sent_valid) begin
        sample.peer = ack_sent_peer;
        sample.state = state_table[ack_sent_peer];
        sample.up = sess_up[ack_sent_peer];
        sample.at = cycle;
        // an acknowledgement counts as due from the second cycle it is pending
        sample.due_other = -1;
        sample.data = data_opened_q;
        sample.pend_since = ack_pending[ack_sent_peer] ? pending_since[ack_sent_peer] : -1;
        sample.news_at = news_at[ack_sent_peer];
        sample.news_stalls = news_stalls[ack_sent_peer];
        sample.end_stalls = end_stalls[ack_sent_peer];
        news_at[ack_sent_peer] = -1;
        for (int p = 0; p < TbPeers; p++) begin
          if (p != int'(ack_sent_peer) && ack_pending[p] && cycle - pending_since[p] >= 3 &&
              cycle - restart_at[p] > 4)
            sample.due_other = p;
        end
        samples.push_back(sample);
        if (link_peer != ack_sent_peer) fail("link_peer differs from ack_sent_peer");
      end
      // a frame ends in rx just as a replayed frame may open, from its peer or another one
      if (news_on_replay && dut.u_pack.rp_open && !dut.u_pack.rp_frame_q && pend_once < 0 &&
          $urandom_range(0, 1) == 0) begin
        pend_once = ($urandom_range(0, 1) == 0) ? int'(dut.u_pack.rp_peer) :
            (int'(dut.u_pack.rp_peer) + 1) % peer_limit;
      end
      if (cycle <= nak_news_until && pend_once < 0 && $urandom_range(0, 99) < nak_news_pct) begin
        pend_once = $urandom_range(0, peer_limit - 1);
      end
      // a frame from one of the first peers ends in rx and leaves an acknowledgement pending
      if (frame_end_pct > 0 && pend_once < 0 && $urandom_range(0, 99) < frame_end_pct)
        pend_once = (news_peer >= 0) ? news_peer : $urandom_range(0, peer_limit - 1);
      // one-beat frames from peers 0 to peer_limit - 1 as fast as the wire brings them, in the
      // bursts that a MAC RX credit of RxCredit bytes allows
      if (storm_on) begin
        if (cycle <= storm_until && rx_credit > 0 && pend_once < 0) begin
          pend_once = $urandom_range(0, peer_limit - 1);
          rx_credit -= StormFrameBytes;
          storm_ends++;
        end
        rx_credit = (rx_credit + WireBytes > RxCredit) ? RxCredit : rx_credit + WireBytes;
      end
      ack_next_valid <= end_prev >= 0;
      ack_next_peer <= PeerW'((end_prev >= 0) ? end_prev : 0);
      end_prev = -1;
      for (int p = 0; p < TbPeers; p++) begin
        logic set;
        logic decided;
        decided = pending_on && $urandom_range(0, 250 * TbPeers - 1) < 3;
        if (pend_once == p) begin
          decided = 1'b1;
          pend_once = -1;
        end
        if (end_prev >= 0) decided = 1'b0;
        if (decided) begin
          end_prev = p;
          if ($urandom_range(0, 99) < no_news_pct) decided = 1'b0;
        end
        set = news_d2[p];
        // the frame's last beat left MAC RX in the cycle before the announcement is decided
        if (set && news_at[p] < 0) end_stalls[p] = stalls_d2[p];
        news_d2[p] = news_d1[p];
        news_d1[p] = decided;
        stalls_d2[p] = stalls_d1[p];
        stalls_d1[p] = stall_count;
        if (ack_pending[p] && ack_sent_valid && ack_sent_peer == p &&
            cycle - pending_since[p] > ack_delay_max) begin
          ack_delay_max = int'(cycle - pending_since[p]);
        end
        if (ack_pending[p] && cycle - pending_since[p] > AckBound) begin
          fail($sformatf("ack pending for peer %0d since %0d", p, pending_since[p]));
          pending_since[p] = cycle;
        end
        if (set && (!ack_pending[p] || (ack_sent_valid && ack_sent_peer == p)))
          pending_since[p] = cycle;
        if (set && news_at[p] < 0) begin
          news_at[p] = cycle;
          news_stalls[p] = stall_count + longint'(mac_req.tvalid && !mac_rsp.tready);
        end
        if (set) ack_pending[p] <= 1'b1;
        else if (ack_sent_valid && ack_sent_peer == p) ack_pending[p] <= 1'b0;
        // like rx, a NAK or BUSY that tx has sampled turns back into an ACK of the same number
        if (ack_sent_valid && ack_sent_peer == p) begin
          if (state_table[p].req_kind != AckAck) state_table[p].req_kind <= AckAck;
          if (state_table[p].rsp_kind != AckAck) state_table[p].rsp_kind <= AckAck;
        end
        if ($urandom_range(0, 99) == 0) begin
          state_table[p].req_kind <= ($urandom_range(0, 99) < kind_pct) ? ack_kind_e'($urandom) :
              AckAck;
          state_table[p].req_seq <= $urandom;
          state_table[p].rsp_kind <= ($urandom_range(0, 99) < kind_pct) ? ack_kind_e'($urandom) :
              AckAck;
          state_table[p].rsp_seq <= $urandom;
          state_table[p].peer_sess <= $urandom;
          state_table[p].peer_sess_valid <= $urandom;
        end
      end
      sess_answer_valid  <= answers_on && $urandom_range(0, 9) == 0;
      sess_answer_peer   <= $urandom_range(0, TbPeers - 1);
      sess_restart_valid <= 1'b0;
      if (force_restart >= 0) begin
        sess_restart_valid <= 1'b1;
        sess_restart_peer  <= force_restart;
        force_restart = -1;
      end else if (restarts_on && $urandom_range(0, 1999) == 0) begin
        int p;
        p = $urandom_range(0, TbPeers - 1);
        sess_restart_valid <= 1'b1;
        sess_restart_peer  <= p;
      end
      if (sess_restart_valid) begin
        fault_t f;
        restart_at[sess_restart_peer] = cycle + 1;
        rx_restart_at[sess_restart_peer] = cycle;
        flush_acks(sess_restart_peer);
        abandon(sess_restart_peer, 0);
        f = '0;
        f.code = FaultSessRestart;
        f.peer = sess_restart_peer;
        fault_expect.push_back(f);
        fault_expect_at.push_back(cycle + 1);
      end
      if (peer_down_valid && command_left[peer_down_peer] != 0) begin
        // restart command carried out: streams abandoned, the session waits for the new echo
        fault_t f;
        int p;
        p = int'(peer_down_peer);
        command_left[p]--;
        if (own_restart_at[p] >= 0 && cycle - own_restart_at[p] < own_restart_gap_min)
          own_restart_gap_min = int'(cycle - own_restart_at[p]);
        own_restart_at[p] = cycle;
        restart_at[p] = cycle + 1;
        flush_acks(p);
        abandon(p, 0);
        f = '0;
        f.code = FaultSessRestart;
        f.peer = peer_down_peer;
        fault_expect.push_back(f);
        fault_expect_at.push_back(cycle + 1);
        sess_up[p] <= 1'b0;
        command_return[p] = cycle + 50;
      end else if (peer_down_valid) begin
        fault_t f;
        int p;
        p = int'(peer_down_peer);
        if (p >= TbPeers || down_model[p]) fail("peer given up twice or out of range");
        own_restart_at[p] = cycle;
        restart_at[p] = cycle + 1;
        flush_acks(p);
        abandon(p, 1);
        f = '0;
        f.code = FaultPeerDown;
        f.peer = peer_down_peer;
        fault_expect.push_back(f);
        fault_expect_at.push_back(cycle + 1);
        down_model[p] <= 1'b1;
        down_clear[p] <= 1'b1;
        down_at[p] = cycle;
        downs_seen++;
        $display("[%0d] peer %0d given up", cycle, p);
        // rx advances its restart count, so the session goes down
        sess_up[p] <= 1'b0;
      end
      for (int p = 0; p < TbPeers; p++) begin
        if (command_return[p] >= 0 && cycle >= command_return[p]) begin
          sess_up[p] <= 1'b1;
          command_return[p] = -1;
        end
      end
      for (int p = 0; p < TbPeers; p++) begin
        if (down_clear[p]) down_clear[p] <= 1'b0;
        // Elements of abandoned streams that did not make it into a frame by now never will.
        for (int c = 0; c < 2; c++) begin
          while (expect_at[2*p+c].size() != 0 && expect_at[2*p+c][0] <= restart_at[p] &&
                 cycle > restart_at[p] + 200) begin
            release_element(2 * p + c, expect_q[2*p+c].pop_front());
            void'(expect_at[2*p+c].pop_front());
          end
        end
        if (sess_up[p] && !up_seen[p]) down_model[p] <= 1'b0;
        if (down_model[p] && auto_return && !unreachable[p] && !sess_up[p] &&
            cycle > down_at[p] + 300) begin
          sess_up[p] <= 1'b1;
        end
      end
      up_seen <= sess_up[TbPeers-1:0];
    end
  end


  function automatic void release_element(input int stream, input slot_q_t slots);
    elem_hdr_t h;
    if (stream % 2 != 0) return;
    h = elem_hdr_t'(slots[0]);
    if (h.kind == ElemRdReq) qid_busy[MaxWrTags+h.rtag] = 0;
    else qid_busy[h.wtag] = 0;
  endfunction

  task automatic abandon(input int peer, input bit down);
    for (int c = 0; c < 2; c++) begin
      int s;
      s = 2 * peer + c;
      old_tx_next[s] = down ? -1 : tx_next[s];
      tx_next[s] = 0;
      rx_expect[s] = 0;
      rx_nak_sent[s] = 0;
      rx_busy_hold[s] = 0;
      history[s].delete();
      nak_at[s] = -1;
      busy_at[s] = -1;
      lose_next[s] = 0;
      refuse_next[s] = 0;
    end
  endtask

  // session restarts of peer 1 now and then
  longint next_restart_at = 0;
  always @(posedge clk) begin
    if (rst_n && restart_period > 0 && cycle >= next_restart_at) begin
      if (force_restart < 0 && next_restart_at != 0) force_restart = 1;
      next_restart_at = cycle + restart_period - 50 + $urandom_range(0, 100);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter events, abandonments, stream generations and the restart command
  // ---------------------------------------------------------------------------

  int naks_in = 0;
  int busys_in = 0;
  int nak_events = 0;
  int busy_events = 0;
  int expiry_events[TbPeers];
  longint replay_events = 0;
  stream_gen_t gen_model[TbPeers];
  int abandon_expect[$];
  longint abandon_expect_at[$];
  int abandons_seen = 0;
  // restart commands written and not yet carried out, and the last own restart of each peer
  int command_left[TbPeers];
  longint own_restart_at[TbPeers];
  int own_restart_gap_min = 1 << 30;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_model = '{default: '0};
      abandon_expect.delete();
      abandon_expect_at.delete();
    end else begin
      if (ack_in_valid && int'(ack_in.peer) < TbPeers) begin
        naks_in += int'(ack_in.req_kind == AckNak || ack_in.rsp_kind == AckNak);
        busys_in += int'(ack_in.req_kind == AckBusy || ack_in.rsp_kind == AckBusy);
      end
      nak_events += int'(tx_count.nak_rx.valid);
      busy_events += int'(tx_count.busy_rx.valid);
      if (tx_count.rtx_expire.valid) expiry_events[tx_count.rtx_expire.peer]++;
      replay_events += int'(tx_count.replay_frame.valid);

      // every restart, from rx or the transmitter's own, is an abandonment two cycles later
      if (sess_restart_valid || peer_down_valid) begin
        abandon_expect.push_back(sess_restart_valid ? int'(sess_restart_peer) :
                                 int'(peer_down_peer));
        abandon_expect_at.push_back(cycle);
      end
      if (abandon_event.valid) begin
        if (abandon_expect.size() == 0 || abandon_expect_at[0] != cycle - 2 ||
            abandon_expect[0] != int'(abandon_event.peer)) begin
          fail($sformatf("abandonment of peer %0d not two cycles after its restart",
                         abandon_event.peer));
        end else begin
          void'(abandon_expect.pop_front());
          void'(abandon_expect_at.pop_front());
          gen_model[abandon_event.peer] = gen_model[abandon_event.peer] + 1'b1;
          abandons_seen++;
        end
      end else if (abandon_expect.size() != 0 && abandon_expect_at[0] < cycle - 2) begin
        fail("abandonment event missing");
        abandon_expect.delete();
        abandon_expect_at.delete();
      end
      for (int p = 0; p < TbPeers; p++) begin
        if (stream_gen[p] !== gen_model[p]) begin
          fail($sformatf("peer %0d stream generation %0d, expected %0d", p, stream_gen[p],
                         gen_model[p]));
          gen_model[p] = stream_gen[p];
        end
      end
      if (restart_cmd.valid) command_left[restart_cmd.peer]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledgements returned by the far end
  // ---------------------------------------------------------------------------

  typedef struct {
    longint due;
    int peer;
    int cls;
    int kind;
    int next;
  } ack_t;
  ack_t acks[$];

  task automatic flush_acks(input int peer);
    for (int i = acks.size() - 1; i >= 0; i--) begin
      if (acks[i].peer == peer) acks.delete(i);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_in_valid <= 1'b0;
    end else begin
      ack_in_valid <= 1'b0;
      if (bogus_on && TbSeqW > 3 && $urandom_range(0, 99) == 0 && !sess_restart_valid) begin
        // an acknowledgement of frames never sent, or of frames long gone, must be ignored
        ack_in_t a;
        int s;
        s = $urandom_range(0, 2 * TbPeers - 1);
        a = '0;
        a.peer = s / 2;
        if (s % 2 == 0) begin
          a.req_kind = AckAck;
          a.req_seq = ($urandom_range(0, 1) == 0) ? rx_expect[s] +
              $urandom_range(TbLines + 1, TbLines + 9) : rx_expect[s] - 1 - 16 * TbLines;
        end else begin
          a.rsp_kind = AckAck;
          a.rsp_seq = ($urandom_range(0, 1) == 0) ? rx_expect[s] +
              $urandom_range(TbLines + 1, TbLines + 9) : rx_expect[s] - 1 - 16 * TbLines;
        end
        ack_in <= a;
        ack_in_valid <= 1'b1;
      end else if (acks.size() != 0 && acks[0].due <= cycle && !sess_restart_valid &&
                   !peer_down_valid) begin
        ack_in_t a;
        int s;
        a = '0;
        a.peer = acks[0].peer;
        s = 2 * acks[0].peer + acks[0].cls;
        if (acks[0].cls == 0) begin
          a.req_kind = ack_kind_e'(acks[0].kind);
          a.req_seq  = acks[0].next;
        end else begin
          a.rsp_kind = ack_kind_e'(acks[0].kind);
          a.rsp_seq  = acks[0].next;
        end
        if (acks[0].kind == AckNak) begin
          nak_at[s]  = cycle;
          nak_seq[s] = acks[0].next;
          if (nak_news_pct > 0) nak_news_until = cycle + 48;
          if (storm_on) storm_until = cycle + StormCycles;
        end
        if (acks[0].kind == AckBusy) begin
          busy_at[s]  = cycle;
          busy_seq[s] = acks[0].next;
        end
        ack_in <= a;
        ack_in_valid <= 1'b1;
        acks.pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MAC and frame checker
  // ---------------------------------------------------------------------------

  logic [SlotW-1:0] frame_slots[$];
  bit in_frame = 0;
  longint frames_seen[3];
  int ctrl_frames[TbPeers];
  longint last_ctrl_at[TbPeers];
  longint first_tvalid_at;
  int elements_seen = 0;
  longint slots_seen[3];
  int max_slots = 0;

  // MAC TX takes beats at random, or at the wire's rate behind a FIFO of tx_fifo_bytes (of
  // storm_fifo_bytes while a storm of frame ends lasts, if set). A frame costs its bytes, padded to
  // 60, and 24 more for FCS, preamble and gap.
  localparam int TakeAll = 1 << 20;
  int tx_fifo_bytes = 0;
  int storm_fifo_bytes = 0;
  int tx_fill = 0;
  int tx_frame_bytes = 0;
  always @(posedge clk) begin
    int fifo_bytes;
    fifo_bytes = (storm_fifo_bytes > 0 && storm_on && cycle <= storm_until) ? storm_fifo_bytes :
        tx_fifo_bytes;
    if (!rst_n) begin
      mac_rsp.tready <= 1'b0;
      tx_fill = 0;
      tx_frame_bytes = 0;
    end else if (fifo_bytes > 0) begin
      if (mac_req.tvalid && mac_rsp.tready) begin
        int kept;
        kept = 0;
        for (int s = 0; s < SlotsPerBeat; s++) kept += int'(mac_req.t.keep[s*SlotBytes]);
        tx_frame_bytes += kept * SlotBytes;
        tx_fill += kept * SlotBytes;
        if (mac_req.t.last) begin
          tx_fill += ((tx_frame_bytes < 60) ? 60 - tx_frame_bytes : 0) + 24;
          tx_frame_bytes = 0;
        end
      end
      tx_fill = (tx_fill > WireBytes) ? tx_fill - WireBytes : 0;
      // a FIFO this large stands for a MAC that takes every beat, and leaves no backlog behind
      if (fifo_bytes >= TakeAll) tx_fill = 0;
      mac_rsp.tready <= tx_fill + DataW / 8 <= fifo_bytes;
    end else begin
      mac_rsp.tready <= $urandom_range(0, 99) < tready_pct;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (mac_req.tvalid || grant_ready || rsp_ready)) fail("transfer during reset");
    if (rst_n) begin
      if (in_frame && !mac_req.tvalid) fail("TVALID low inside a frame");
      if (mac_req.tvalid && first_tvalid_at < 0) first_tvalid_at = cycle;
      if (mac_req.tvalid && mac_rsp.tready && !in_frame) begin
        slot0_taken_at = cycle;
        slot0_taken_stalls = stall_count;
      end
      if (mac_req.tvalid && mac_req.t.user) fail("TUSER set");
      if (!cfg.link_en && mac_req.tvalid && !in_frame) fail("frame started with the link disabled");
      if (mac_req.tvalid && mac_rsp.tready) begin
        int kept;
        kept = 0;
        for (int s = 0; s < SlotsPerBeat; s++) begin
          logic [SlotBytes-1:0] k;
          k = mac_req.t.keep[s*SlotBytes+:SlotBytes];
          if (k == '1 && kept == s) kept++;
          else if (k != '0) fail("TKEEP does not mark whole leading slots");
        end
        if (kept == 0) fail("beat with no slots");
        if (!mac_req.t.last && kept != SlotsPerBeat) fail("partial beat before the last");
        for (int s = 0; s < kept; s++) frame_slots.push_back(mac_req.t.data[s*SlotW+:SlotW]);
        in_frame = !mac_req.t.last;
        if (mac_req.t.last) begin
          check_frame();
          frame_slots.delete();
        end
      end
    end
  end

  // Slots after slot 0. A frame whose elements were all skipped has none, and Verilator returns
  // slot 0 for the slice [1:$] of a one-slot queue, so we copy them one by one.
  function automatic slot_q_t frame_body();
    slot_q_t body;
    for (int index = 1; index < frame_slots.size(); index++) body.push_back(frame_slots[index]);
    return body;
  endfunction

  task automatic check_frame();
    eth_hdr_t eth;
    link_hdr_t link;
    sample_t sample;
    int peer;
    int cls;
    int stream;
    int seq;
    int found;
    bit crc_ok;
    bit stale;
    eth  = unpack_eth(frame_slots[0]);
    link = unpack_link(frame_slots[0]);
    peer = link.dst_peer;
    cls  = link.fclass;
    if (frame_slots.size() > MaxFrameSlots) fail("frame too long");
    crc_ok = link.crc == crc16_slot(frame_slots[0]);
    if (eth.dst != peer_mac(cfg.mac_prefix, link.dst_peer)) fail("destination MAC");
    if (eth.src != peer_mac(cfg.mac_prefix, cfg.own_peer)) fail("source MAC");
    if (eth.etype != cfg.etype) fail("EtherType");
    if (link.version != LinkVersion || link.src_peer != cfg.own_peer) fail("link header constants");
    if (samples.size() == 0) begin
      fail("frame without an ack_sent pulse");
      return;
    end
    sample = samples.pop_front();
    if (sample.peer != peer) fail($sformatf("ack_sent peer %0d, frame to %0d", sample.peer, peer));
    // A data frame whose slot 0 is sampled in the cycle of rx's session restart or the next, or in
    // the cycle after our own restart, samples a new session with an old sequence number. It may
    // only leave as a control frame, with none of its elements.
    stale = sample.data && (sample.at == rx_restart_at[peer] || sample.at == rx_restart_at[peer] + 1 ||
                            sample.at == own_restart_at[peer] + 1);
    if (stale && cls != ClassCtrl) begin
      fail($sformatf("data frame to peer %0d opened at its session restart went out", peer));
    end
    if (sample.data && cls == ClassCtrl && !stale) fail("data frame turned into a control frame");
    stale_frames += int'(stale);
    if (!crc_ok) fail("slot 0 CRC");
    // Oldest acknowledgement in this slot 0, from rx's report to the first beat taken by the MAC,
    // and from the answered frame's last beat on MAC RX as the specification counts it. The
    // second is checked: stalls in rx's own cycles count there too.
    if (sample.news_at >= 0) begin
      int age;
      int wire_age;
      age = int'(slot0_taken_at - sample.news_at - 1 - (slot0_taken_stalls - sample.news_stalls));
      wire_age = int'(slot0_taken_at - (sample.news_at + 1 - RxAckLatency) -
                      (slot0_taken_stalls - sample.end_stalls));
      age_hist[(age > 32) ? 32 : age]++;
      if (age > age_max) age_max = age;
      if (wire_age > wire_age_max) wire_age_max = wire_age;
      if (age_limit > 0 && wire_age > int'(AckWireBound)) begin
        age_late++;
        if (age_late <= 10) begin
          $display("[%0d] acknowledgement to peer %0d reported at %0d, frame opened at %0d, first beat at %0d: age %0d, %0d from its frame",
                   cycle, peer, sample.news_at + 1, sample.at, slot0_taken_at, age, wire_age);
        end
      end
    end
    // acknowledgement pending to its slot 0 taken by the MAC
    if (sample.pend_since >= 0) begin
      int wire_delay;
      wire_delay = int'(slot0_taken_at - sample.pend_since - 1);
      if (wire_delay > ack_wire_max) ack_wire_max = wire_delay;
      if (ack_wire_limit > 0 && wire_delay > ack_wire_limit) begin
        ack_wire_late++;
        fail($sformatf("acknowledgement to peer %0d on the wire %0d cycles after it was pending",
                       peer, wire_delay));
      end
    end
    if (link.src_sess != sample.state.own_sess || link.echo_sess != sample.state.peer_sess ||
        link.echo_valid != sample.state.peer_sess_valid ||
        link.req_ack_kind != sample.state.req_kind || link.req_ack_seq != sample.state.req_seq ||
        link.rsp_ack_kind != sample.state.rsp_kind || link.rsp_ack_seq != sample.state.rsp_seq) begin
      fail("slot 0 link state differs from the state sampled at ack_sent");
    end
    frames_seen[cls]++;
    slots_seen[cls] += frame_slots.size();
    if (frame_slots.size() > max_slots) max_slots = frame_slots.size();
    if (cls == ClassCtrl) begin
      if (frame_slots.size() != 1) fail("control frame longer than slot 0");
      if (link.seq != 0) fail("control frame sequence");
      ctrl_frames[peer]++;
      last_ctrl_at[peer] = cycle;
      return;
    end
    if (!sample.up) fail($sformatf("sequenced frame to peer %0d without session", peer));
    if (sample.due_other >= 0) begin
      fail($sformatf("data frame to peer %0d opened while an acknowledgement to peer %0d was due",
                     peer, sample.due_other));
    end
    stream = 2 * peer + cls;
    seq = int'(link.seq);
    if (seq >= SeqMod) fail("sequence number beyond its width");

    if (trace_stream == stream) begin
      elem_hdr_t h;
      h = elem_hdr_t'(frame_slots.size() > 1 ? frame_slots[1] : '0);
      $display(
          "[%0d] trace s%0d seq %0d at %0d restart %0d tx_next %0d old %0d rx_expect %0d slots %0d first rtag %0d wtag %0d",
          cycle, stream, seq, sample.at, restart_at[peer], tx_next[stream], old_tx_next[stream],
          rx_expect[stream], frame_slots.size(), h.rtag, h.wtag);
    end
    // a frame opened before the session restarted is dropped by the far end
    if (sample.at <= restart_at[peer]) begin
      if (old_tx_next[stream] >= 0 && seq == old_tx_next[stream]) begin
        old_tx_next[stream] = (old_tx_next[stream] + 1) % SeqMod;
        void'(take_elements(stream, 1));
      end
      return;
    end

    // new frame: its elements come off the expected queue; a replay must match its original
    found = -1;
    if (seq == tx_next[stream]) begin
      sent_t entry;
      entry.seq = seq;
      entry.slots = frame_body();
      entry.accepted = 0;
      if (!take_elements(stream, 0)) return;
      history[stream].push_back(entry);
      found = history[stream].size() - 1;
      tx_next[stream] = (tx_next[stream] + 1) % SeqMod;
      if (history[stream].size() > TbWindow) begin
        if (!history[stream][0].accepted)
          fail($sformatf("stream %0d sent past its window", stream));
        void'(history[stream].pop_front());
        found--;
      end
    end else begin
      for (int i = history[stream].size() - 1; i >= 0 && found < 0; i--) begin
        if (history[stream][i].seq == seq) found = i;
      end
      if (found < 0) begin
        fail($sformatf("stream %0d frame %0d is neither new nor a replay", stream, seq));
        return;
      end
      if (history[stream][found].slots !== frame_body()) begin
        fail($sformatf("stream %0d replay of frame %0d differs from the original", stream, seq));
      end
      replays++;
      if (timer_phase_at >= 0) begin
        timer_replays++;
        if (sample.at - timer_phase_at < timer_first_min)
          timer_first_min = int'(sample.at - timer_phase_at);
      end
      if (nak_at[stream] >= 0 && seq == nak_seq[stream] && sample.at > nak_at[stream] + 1) begin
        if (sample.at - nak_at[stream] > nak_max) nak_max = int'(sample.at - nak_at[stream]);
        naks++;
        nak_at[stream] = -1;
      end
      if (busy_at[stream] >= 0 && seq == busy_seq[stream] && sample.at > busy_at[stream] + 1) begin
        int wait_cycles_seen;
        wait_cycles_seen = int'(sample.at - busy_at[stream]);
        if (wait_cycles_seen < busy_min) busy_min = wait_cycles_seen;
        if (wait_cycles_seen > busy_max) busy_max = wait_cycles_seen;
        if (wait_cycles_seen < int'(cfg.busy_backoff)) begin
          fail($sformatf(
               "stream %0d replayed %0d cycles after BUSY, backoff %0d",
               stream,
               wait_cycles_seen,
               cfg.busy_backoff
               ));
        end
        busys++;
        busy_at[stream] = -1;
      end
    end
    far_end(stream, found, seq);
  endtask

  // go-back-N receiver behind the switch
  task automatic far_end(input int stream, input int found, input int seq);
    int off;
    int kind;
    int peer;
    peer = stream / 2;
    if (unreachable[peer] && first_lost_at[peer] < 0) first_lost_at[peer] = cycle;
    if (unreachable[peer] || lose_next[stream] || $urandom_range(0, 999) < loss_pm ||
        (peer == replay_loss_peer && $urandom_range(0, 99) < 8)) begin
      lose_next[stream] = 0;
      lost_frames++;
      return;
    end
    kind = -1;
    off  = (seq - rx_expect[stream] + SeqMod) % SeqMod;
    if (off == 0) begin
      rx_busy_hold[stream] = 0;
      if (refuse_next[stream] || $urandom_range(0, 999) < busy_pm) begin
        refuse_next[stream] = 0;
        rx_busy_hold[stream] = 1;
        kind = AckBusy;
      end else begin
        history[stream][found].accepted = 1;
        rx_expect[stream] = (rx_expect[stream] + 1) % SeqMod;
        rx_nak_sent[stream] = 0;
        kind = AckAck;
      end
    end else if (off < SeqMod / 2) begin
      if (!rx_nak_sent[stream] && !rx_busy_hold[stream]) begin
        rx_nak_sent[stream] = 1;
        kind = AckNak;
      end
    end else begin
      kind = AckAck;
    end
    if (kind >= 0 && ack_on) begin
      ack_t a;
      a.due = cycle + $urandom_range(10, ack_max);
      if (acks.size() != 0 && acks[$].due > a.due) a.due = acks[$].due;
      a.peer = peer;
      a.cls  = stream % 2;
      a.kind = kind;
      a.next = rx_expect[stream];
      if ($urandom_range(0, 999) < ack_loss_pm) lost_acks++;
      else acks.push_back(a);
    end
  endtask

  function automatic bit take_elements(input int stream, input bit old_session);
    int index;
    index = 1;
    while (index < frame_slots.size()) begin
      slot_q_t want;
      // An element of the abandoned streams is skipped if it was not packed before the restart:
      // never in a frame of the new session, and possibly in a frame still built in the old one.
      while (expect_q[stream].size() != 0 && expect_at[stream][0] <= restart_at[stream/2] &&
             (!old_session || frame_slots[index] !== expect_q[stream][0][0])) begin
        release_element(stream, expect_q[stream].pop_front());
        void'(expect_at[stream].pop_front());
      end
      if (expect_q[stream].size() == 0) begin
        fail($sformatf("unexpected element in stream %0d", stream));
        return 0;
      end
      want = expect_q[stream].pop_front();
      void'(expect_at[stream].pop_front());
      elements_seen++;
      foreach (want[i]) begin
        if (index + i >= frame_slots.size()) begin
          fail("element cut by the frame end");
          return 0;
        end
        if (frame_slots[index+i] !== want[i]) begin
          elem_hdr_t got_h;
          elem_hdr_t want_h;
          got_h  = elem_hdr_t'(frame_slots[index]);
          want_h = elem_hdr_t'(want[0]);
          fail($sformatf(
               "stream %0d element slot %0d differs (got kind %0d wtag %0d rtag %0d, want kind %0d wtag %0d rtag %0d)",
               stream,
               i,
               got_h.kind,
               got_h.wtag,
               got_h.rtag,
               want_h.kind,
               want_h.wtag,
               want_h.rtag
               ));
        end
      end
      release_element(stream, want);
      index += want.size();
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    int guard;
    traffic_on = 0;
    pending_on = 0;
    answers_on = 0;
    restarts_on = 0;
    loss_pm = 0;
    ack_loss_pm = 0;
    busy_pm = 0;
    guard = 0;
    while (guard < 20000) begin
      int left;
      left = pending_qids.size() + acks.size() + int'(rsp_valid);
      foreach (expect_q[s]) left += expect_q[s].size();
      foreach (history[s]) begin
        foreach (history[s][i]) left += int'(!history[s][i].accepted);
      end
      left += int'(dut.u_replay_buf.count_q != TbLines);
      if (left == 0 && !in_frame && !mac_req.tvalid) break;
      @(negedge clk);
      guard++;
    end
    wait_cycles(200);
    if (pending_qids.size() != 0) fail("grants left pending");
    foreach (expect_q[s]) begin
      if (expect_q[s].size() != 0)
        fail($sformatf("stream %0d has %0d elements not sent", s, expect_q[s].size()));
    end
    foreach (history[s]) begin
      foreach (history[s][i]) begin
        if (!history[s][i].accepted)
          fail($sformatf("stream %0d frame %0d never delivered", s, history[s][i].seq));
      end
    end
  endtask

  task automatic check_lines_returned();
    if (dut.u_replay_buf.count_q != TbLines) begin
      fail($sformatf("%0d replay lines free, %0d expected", dut.u_replay_buf.count_q, TbLines));
    end
    if (dut.u_replay.held_q[0] != 0 || dut.u_replay.held_q[1] != 0) fail("lines still held");
  endtask


  // ---------------------------------------------------------------------------
  // Directed tests (+test=NAME)
  // ---------------------------------------------------------------------------

  // A read's frame goes to a peer that never answers, and the link is disabled 40 cycles later.
  // Nothing may start while it stays disabled: no replay, no control frame, and no expiry that
  // counts toward giving the peer up. Once enabled again the frame is replayed and delivered.
  task automatic test_link_off();
    longint frames0;
    int expiries0;
    int downs0;
    longint replays0;
    unreachable[1] = 1;
    only_peer = 1;
    grant_pct = 100;
    rsp_pct = 0;
    frames0 = frames_seen[0];
    new_request();
    while (frames_seen[0] == frames0) @(negedge clk);
    wait_cycles(40);
    cfg.link_en = 1'b0;
    expiries0 = expiry_events[1];
    downs0 = downs_seen;
    replays0 = replay_events;
    wait_cycles(8 * Interval);
    $display("MEASURE tx_link_off_expiries=%0d replays=%0d downs=%0d", expiry_events[1] - expiries0,
             replay_events - replays0, downs_seen - downs0);
    if (expiry_events[1] != expiries0) fail("retransmit timer expired while the link was disabled");
    if (replay_events != replays0) fail("frame replayed while the link was disabled");
    if (downs_seen != downs0) fail("peer given up while the link was disabled");
    unreachable[1] = 0;
    cfg.link_en = 1'b1;
    wait_cycles(2 * Interval);
    if (replay_events == replays0) fail("no replay once the link was enabled again");
    only_peer = -1;
    drain();
    wait_cycles(200);
    check_lines_returned();
  endtask

  // rx records a newer session of peer 1 in exactly the cycle a data or replayed frame to peer 1
  // opens. Such a frame may only leave as a control frame with a good CRC, and none of its
  // elements may leave after the restart.
  task automatic test_session_open();
    int hits;
    int replay_hits;
    longint last_hit;
    hits = 0;
    replay_hits = 0;
    last_hit = 0;
    only_peer = 1;
    rsp_peer = 1;
    grant_pct = 100;
    rsp_pct = 50;
    tready_pct = 80;
    loss_pm = 30;
    traffic_on = 1;
    while ((hits < 8 || replay_hits < 2) && cycle < 60000) begin
      @(negedge clk);
      if ((dut.u_pack.start || dut.u_pack.rp_start) && dut.u_pack.s0_peer == PeerW'(1) &&
          cycle > last_hit + 400 && !sess_restart_valid && !peer_down_valid &&
          (dut.u_pack.rp_start || hits < 8)) begin
        // rx's pulse in the cycle of the frame choice, or in the next one, as slot 0 is completed
        if ((hits + replay_hits) % 2 == 0) begin
          sess_restart_valid = 1'b1;
          sess_restart_peer  = PeerW'(1);
        end else begin
          force_restart = 1;
        end
        hits += int'(dut.u_pack.start);
        replay_hits += int'(dut.u_pack.rp_start);
        last_hit = cycle;
      end
    end
    $display("MEASURE tx_session_open_hits=%0d replay_hits=%0d control_frames_sent=%0d", hits,
             replay_hits, stale_frames);
    if (hits < 8 || replay_hits < 1) fail("frames opened at a session restart not exercised");
    loss_pm = 0;
    only_peer = -1;
    rsp_peer = -1;
    drain();
    wait_cycles(200);
    check_lines_returned();
  endtask

  // Answers to peer 1 wait at tx while rx records newer sessions of peer 1. No answer may be
  // taken in the cycle of the abandonment event, where it would join the new stream.
  task automatic test_abandon_take();
    int withdrawn0;
    withdrawn0 = rsp_withdrawn;
    rsp_peer = 1;
    grant_pct = 0;
    rsp_pct = 50;
    tready_pct = 100;
    traffic_on = 1;
    for (int round = 0; round < 40; round++) begin
      wait_cycles(100 + $urandom_range(0, 20));
      force_restart = 1;
    end
    wait_cycles(100);
    $display("MEASURE tx_abandon_withdrawn=%0d", rsp_withdrawn - withdrawn0);
    if (rsp_withdrawn == withdrawn0) fail("no answer was waiting at an abandonment");
    rsp_peer = -1;
    grant_pct = 70;
    drain();
    wait_cycles(200);
    check_lines_returned();
  endtask

  // Six peers exchange requests and answers with the node, MAC TX ready every cycle, and frames
  // from them end in rx in about half the cycles. Every acknowledgement must be taken by the MAC
  // within 12 cycles of ack_pending_i rising, which rx raises 4 cycles after the frame's last
  // beat, so 16 cycles from that beat.
  task automatic test_ack_age();
    peer_limit = 6;
    grant_pct = 100;
    rsp_pct = 60;
    tready_pct = 100;
    ack_max = 30;
    if (!$value$plusargs("frame_end_pct=%d", frame_end_pct)) frame_end_pct = 50;
    ack_wire_limit = 12;
    traffic_on = 1;
    wait_cycles(20000);
    traffic_on = 0;
    frame_end_pct = 0;
    wait_cycles(50);
    ack_wire_limit = 0;
    $display("MEASURE tx_ack_pending_to_wire_max=%0d late=%0d", ack_wire_max, ack_wire_late);
    peer_limit = 0;
    drain();
  endtask

  // Runs the load set up by the caller and checks that every acknowledgement that rx reports is
  // in a slot 0 that the MAC takes within AckWireBound cycles of the answered frame's end, stalled
  // cycles left out. The age from rx's report, against tx's own AckAgeBound, is reported too.
  task automatic run_ack_load(input string label, input int cycles);
    string hist;
    int refreshes0;
    refreshes0 = refreshes;
    age_max = 0;
    wire_age_max = 0;
    age_late = 0;
    foreach (age_hist[a]) age_hist[a] = 0;
    age_limit = AckAgeBound;
    kind_pct = 5;
    traffic_on = 1;
    wait_cycles(cycles);
    traffic_on = 0;
    frame_end_pct = 0;
    wait_cycles(100);
    age_limit = 0;
    kind_pct = 100;
    hist = "";
    foreach (age_hist[a]) if (age_hist[a] != 0) hist = {hist, $sformatf(" %0d:%0d", a, age_hist[a])};
    $display("ages %s:%s", label, hist);
    $display("MEASURE tx_%s_ack_age_max=%0d bound=%0d wire_max=%0d late=%0d bound=%0d resampled=%0d",
             label, age_max, AckAgeBound, wire_age_max, age_late, AckWireBound,
             refreshes - refreshes0);
    if (age_late != 0) begin
      rate_miss($sformatf("tx_%s_ack_wire_max", label), $sformatf(
                "%0d acknowledgements later than %0d cycles after their frame, the worst %0d",
                age_late, AckWireBound, wire_age_max));
    end
  endtask

  // A frame to the peer whose first beat waits in the output for a lead, while frames from that
  // peer end in rx: requests and answers to peer 1 trickle in, so first beats are held back.
  task automatic test_ack_hold();
    only_peer = 1;
    rsp_peer = 1;
    peer_limit = 4;
    news_peer = 1;
    reads_only = 1;
    tready_pct = 100;
    ack_max = 30;
    foreach (hold_rate[i]) begin
      grant_pct = hold_rate[i];
      rsp_pct = 50 - hold_rate[i];
      frame_end_pct = 10;
      run_ack_load($sformatf("hold_%0d", hold_rate[i]), 6000);
    end
    reads_only = 0;
    news_peer = -1;
    peer_limit = 0;
    only_peer = -1;
    rsp_peer = -1;
    drain();
  endtask
  int hold_rate[3] = '{30, 40, 50};

  // Long request frames to peer 1 (four 256-byte writes, 11 beats) while frames from peer 1 end
  // in rx at random times, with the MAC at 200 Gb/s and then taking a beat every cycle.
  task automatic test_ack_long_frame();
    only_peer = 1;
    peer_limit = 4;
    news_peer = 1;
    full_writes = 1;
    grant_pct = 100;
    rsp_pct = 0;
    ack_max = 30;
    tready_pct = 59;
    frame_end_pct = 8;
    run_ack_load("long_59", 8000);
    tready_pct = 100;
    frame_end_pct = 8;
    run_ack_load("long_100", 8000);
    // answers to peer 1 between the writes, and news from peers 0 to 3
    news_peer = -1;
    rsp_peer = 1;
    rsp_pct = 30;
    tready_pct = 70;
    frame_end_pct = 20;
    run_ack_load("long_mixed", 8000);
    full_writes = 0;
    news_peer = -1;
    peer_limit = 0;
    only_peer = -1;
    rsp_peer = -1;
    drain();
  endtask

  // Long frames to peers 1 and 2 are lost on the way to peer 2 and replayed go-back-N, while
  // frames from peers 0 to 2 end in rx at random times and in the cycle a replayed frame opens.
  // A replayed frame cannot be ended early, so news that comes in its first cycles waits for up
  // to 12 beats.
  task automatic test_ack_replay();
    news_on_replay = 1;
    peer_limit = 3;
    full_writes = 1;
    grant_pct = 100;
    rsp_pct = 0;
    ack_max = 30;
    tready_pct = 70;
    frame_end_pct = 10;
    replay_loss_peer = 2;
    run_ack_load("replay_writes", 8000);
    // reads pile up behind a slow MAC into frames of up to 47 slots
    full_writes = 0;
    reads_only = 1;
    tready_pct = 30;
    frame_end_pct = 6;
    run_ack_load("replay_reads", 8000);
    replay_loss_peer = -1;
    news_on_replay = 0;
    reads_only = 0;
    peer_limit = 0;
    drain();
  endtask
  int replay_loss_peer = -1;
  bit news_on_replay = 0;

  // Case of a long replayed frame: four 256-byte writes to peer 1 (11 beats) back to back, one
  // frame in eight lost and replayed go-back-N, and for 48 cycles after each NAK reaches tx a frame
  // from one of peers 0 to 2 ending in rx in 15% of cycles, so that news falls due as replayed
  // frames open. The MAC takes a beat in 59% of cycles, as at 200 Gb/s.
  task automatic test_ack_replay_open();
    peer_limit = 3;
    only_peer = 1;
    full_writes = 1;
    grant_pct = 100;
    rsp_pct = 0;
    ack_max = 30;
    tready_pct = 59;
    nak_news_pct = 15;
    frame_end_pct = 2;
    replay_loss_peer = 1;
    run_ack_load("replay_open", 20000);
    nak_news_pct = 0;
    replay_loss_peer = -1;
    full_writes = 0;
    only_peer = -1;
    peer_limit = 0;
    drain();
  endtask

  // Waits of long replays, from the first cycle one is offered to the packer to the cycle it
  // opens, in all cycles and in cycles without a MAC TX stall.
  localparam int unsigned LongReplayWait = 80;
  bit long_watch = 0;
  longint long_offered_at = -1;
  longint long_offered_stalls = 0;
  int long_wait_max = 0;
  int long_wait_unstalled_max = 0;
  int long_replays = 0;
  always @(posedge clk) begin
    if (rst_n && long_watch) begin
      if (dut.u_pack.rp_open && dut.u_pack.rp_long_q && !dut.u_pack.rp_frame_q &&
          long_offered_at < 0) begin
        long_offered_at = cycle;
        long_offered_stalls = stall_count;
      end
      if (dut.u_pack.rp_start || !dut.u_pack.rp_open) begin
        if (dut.u_pack.rp_start && long_offered_at >= 0) begin
          int waited;
          int unstalled;
          waited = int'(cycle - long_offered_at);
          unstalled = waited - int'(stall_count - long_offered_stalls);
          long_replays += int'(dut.u_pack.rp_long_q);
          if (waited > long_wait_max) long_wait_max = waited;
          if (unstalled > long_wait_unstalled_max) long_wait_unstalled_max = unstalled;
        end
        long_offered_at = -1;
      end
    end
  end

  // A storm of frame ends: for 200 cycles after each NAK rx takes one in nearly every cycle, as
  // fast as the wire brings one-beat frames from peers 0 to 3 and in the bursts that the MAC RX
  // credit allows (runs of about 20), and one in ten brings no news. The NAKs come from peer 1, to
  // which frames of writes are lost one in eight and replayed go-back-N. Every acknowledgement is
  // checked against the bound, and every long replay must open within LongReplayWait cycles of
  // being offered, the bound that the packer kept before with a 64-cycle cap and 16 cycles for its
  // turn.
  task automatic run_storm(input int bytes, input int fifo_bytes);
    // string variables, because Verilator pads a literal chosen by ?: to the other arm's width
    string fifo_name;
    string fast_name;
    full_writes = bytes == 256;
    write_bytes = (bytes == 256) ? 0 : bytes;
    tx_fifo_bytes = fifo_bytes;
    storm_on = 1;
    fifo_name = $sformatf("%0d", fifo_bytes);
    if (fifo_bytes >= TakeAll) fifo_name = "all";
    fast_name = "";
    if (storm_fifo_bytes > 0) fast_name = "_fast";
    run_ack_load($sformatf("storm_%0d_%s%s", bytes, fifo_name, fast_name), 6000);
    storm_on = 0;
    wait_cycles(200);
  endtask

  task automatic test_storm(input int bytes, input int fifo_bytes[$]);
    only_peer = 1;
    peer_limit = 4;
    grant_pct = 100;
    rsp_pct = 0;
    ack_max = 30;
    replay_loss_peer = 1;
    no_news_pct = 10;
    long_watch = 1;
    foreach (fifo_bytes[i]) run_storm(bytes, fifo_bytes[i]);
    tx_fifo_bytes = 0;
    long_watch = 0;
    $display("MEASURE tx_long_replay_wait_max=%0d unstalled=%0d bound=%0d long_replays=%0d replays=%0d storm_ends=%0d",
             long_wait_max, long_wait_unstalled_max, LongReplayWait, long_replays, replays,
             storm_ends);
    if (long_replays == 0) fail("no long replay in the storm");
    if (long_offered_at >= 0 || long_wait_max > int'(LongReplayWait)) begin
      fail($sformatf("long replay held back %0d cycles", long_offered_at >= 0 ?
                     int'(cycle - long_offered_at) : long_wait_max));
    end
    no_news_pct = 0;
    replay_loss_peer = -1;
    full_writes = 0;
    write_bytes = 0;
    only_peer = -1;
    peer_limit = 0;
    drain();
  endtask

  // Replays of four 256-byte writes (11 beats), MAC TX at the wire's rate behind a FIFO of 3,200
  // bytes, then of 256, then taking every beat.
  task automatic test_ack_soon_always();
    test_storm(256, '{3200, 256, TakeAll});
  endtask

  // Replays of 15 writes of 32 bytes (12 beats), MAC TX taking every beat while the storm lasts
  // and at the wire's rate behind 256 bytes between storms, so that frames fill to 12 beats.
  task automatic test_ack_storm_12();
    storm_fifo_bytes = TakeAll;
    test_storm(32, '{256});
    storm_fifo_bytes = 0;
  endtask

  // Replays of 12 beats with MAC TX at the wire's rate, whose stalls between a replay's opening
  // and the end of a frame answered behind it are not left out for that frame.
  task automatic test_ack_storm_stall();
    test_storm(32, '{3200, 256});
  endtask

  // Case of a long frame to a peer and then one whose element is still being fetched: the node
  // and peer 1 write 64-byte blocks to each other, so long request frames to peer 1 alternate
  // with its one-slot write answers, while frames from peer 1 end in rx in 15% of cycles. The MAC
  // takes every beat.
  task automatic test_ack_stage();
    only_peer = 1;
    rsp_peer = 1;
    peer_limit = 4;
    news_peer = 1;
    write_answers = 1;
    grant_pct = 100;
    rsp_pct = 10;
    ack_max = 30;
    tready_pct = 100;
    frame_end_pct = 15;
    write_bytes = 64;
    run_ack_load("stage", 20000);
    write_bytes = 0;
    write_answers = 0;
    news_peer = -1;
    peer_limit = 0;
    only_peer = -1;
    rsp_peer = -1;
    drain();
  endtask

  // Many peers owe control frames at once: news, requests and answers of 24 peers, and a quarter
  // of the peers out of session and probed on the same ticks.
  task automatic test_ack_many();
    peer_limit = 24;
    grant_pct = 100;
    rsp_pct = 60;
    ack_max = 30;
    tready_pct = 100;
    for (int p = TbPeers - TbPeers / 4; p < TbPeers; p++) begin
      sess_up[p] = 1'b0;
      peer_wanted[p] = 1'b1;
    end
    frame_end_pct = 70;
    run_ack_load("many_100", 8000);
    tready_pct = 70;
    frame_end_pct = 50;
    run_ack_load("many_70", 8000);
    for (int p = TbPeers - TbPeers / 4; p < TbPeers; p++) begin
      peer_wanted[p] = 1'b0;
      sess_up[p] = 1'b1;
    end
    peer_limit = 0;
    drain();
  endtask

  // Session restarts of peer 1 every 150 to 250 cycles while requests, answers and news for it
  // keep coming.
  task automatic test_ack_restart();
    only_peer = 1;
    rsp_peer = 1;
    peer_limit = 4;
    news_peer = 1;
    grant_pct = 70;
    rsp_pct = 40;
    ack_max = 30;
    tready_pct = 80;
    frame_end_pct = 10;
    restart_period = 200;
    run_ack_load("restart", 8000);
    restart_period = 0;
    news_peer = -1;
    peer_limit = 0;
    only_peer = -1;
    rsp_peer = -1;
    drain();
  endtask
  int restart_period = 0;

  initial begin
    string test;
    int latency;
    longint release_at;
    int seed;
    longint start;
    cfg = '0;
    cfg.own_peer = OwnPeer;
    cfg.mac_prefix = 42'h00_8000_1234;
    cfg.etype = 16'h88B5;
    cfg.rtx_timeout = Interval;
    cfg.incarnation = 16'h1234;
    peer_wanted = '0;
    sess_up = '0;
    for (int p = 0; p < TbPeers; p++) begin
      state_table[p] = '0;
      state_table[p].own_sess = {16'h1234, 4'(p)};
      state_table[p].peer_sess = {16'h4321, 4'(p)};
      state_table[p].peer_sess_valid = 1'b1;
      restart_at[p] = -1;
      rx_restart_at[p] = -1;
      last_ctrl_at[p] = -1;
      own_restart_at[p] = -1;
      command_return[p] = -1;
      first_lost_at[p] = -1;
      news_at[p] = -1;
    end
    foreach (nak_at[s]) begin
      nak_at[s] = -1;
      busy_at[s] = -1;
      old_tx_next[s] = -1;
    end
    cfg.retry_limit = 4;
    cfg.busy_backoff = 200;
    first_tvalid_at = -1;
    grant_valid = 1'b0;
    rsp_valid = 1'b0;
    ack_in_valid = 1'b0;
    ack_pending = '0;
    restart_cmd = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace_stream)) trace_stream = -1;
    void'($urandom(seed));

    wait_cycles(5);
    rst_n = 1'b1;

    if ($value$plusargs("test=%s", test)) begin
      sess_up[TbPeers-1:0] = '1;
      cfg.link_en = 1'b1;
      wait_cycles(100);
      case (test)
        "link_off": test_link_off();
        "session_open": test_session_open();
        "abandon_take": test_abandon_take();
        "ack_age": test_ack_age();
        "ack_hold": test_ack_hold();
        "ack_long_frame": test_ack_long_frame();
        "ack_replay": test_ack_replay();
        "ack_replay_open": test_ack_replay_open();
        "ack_stage": test_ack_stage();
        "ack_soon_always": test_ack_soon_always();
        "ack_storm_12": test_ack_storm_12();
        "ack_storm_stall": test_ack_storm_stall();
        "ack_many": test_ack_many();
        "ack_restart": test_ack_restart();
        default: fail($sformatf("no test %s", test));
      endcase
      $display("frames req=%0d rsp=%0d ctrl=%0d elements=%0d", frames_seen[0], frames_seen[1],
               frames_seen[2], elements_seen);
      if (errors == 0) begin
        $display("TEST PASSED tb_tx %s", test);
      end else begin
        $display("TEST tx_%s FAILED with %0d errors (%0d cycles)", test, errors, cycle);
        $fatal(1, "test failed");
      end
      $finish;
    end

    // link disabled: nothing taken, nothing sent
    sess_up[TbPeers-1:0] = '1;
    traffic_on = 1;
    wait_cycles(300);
    traffic_on = 0;
    if (frames_seen[0] + frames_seen[1] + frames_seen[2] != 0)
      fail("frames sent with the link disabled");
    if (first_tvalid_at >= 0) fail("TVALID with the link disabled");
    cfg.link_en = 1'b1;
    wait_cycles(300);
    drain();

    // idle latency, grant handshake to TVALID
    tready_pct = 100;
    wait_cycles(50);
    first_tvalid_at = -1;
    grant_pct = 100;
    pending_qids.delete();
    new_request();
    while (first_tvalid_at < 0) @(negedge clk);
    latency = int'(first_tvalid_at - granted_at);
    $display("MEASURE tx_grant_to_tvalid=%0d", latency);
    if (latency > 4) fail($sformatf("grant to TVALID %0d cycles, target 4", latency));
    drain();

    // random traffic with acknowledgements, restarts, pending acks and session answers
    tready_pct = 60;
    grant_pct = 70;
    rsp_pct = 40;
    traffic_on = 1;
    pending_on = 1;
    answers_on = 1;
    restarts_on = 1;
    bogus_on = 1;
    wait_cycles(20000);
    bogus_on = 0;
    drain();
    wait_cycles(500);
    check_lines_returned();

    // no acknowledgements: replay space runs out and grants stop, then acks free it all; the
    // retry limit is raised so that the timer replays do not give the peers up
    cfg.retry_limit = 15;
    ack_on = 0;
    traffic_on = 1;
    tready_pct = 90;
    wait_cycles(3000);
    traffic_on = 0;
    wait_cycles(500);
    if (dut.u_replay_buf.count_q > TbLines / 4 + 4) begin
      $display("note: %0d lines free with no acks", dut.u_replay_buf.count_q);
    end
    ack_on = 1;
    for (int s = 0; s < 2 * TbPeers; s++) begin
      ack_t a;
      a.due  = cycle + 5;
      a.peer = s / 2;
      a.cls  = s % 2;
      a.kind = AckAck;
      a.next = rx_expect[s];
      acks.push_back(a);
    end
    drain();
    wait_cycles(500);
    check_lines_returned();
    cfg.retry_limit = 4;

    // one peer at full grant rate with the MAC at 200 Gb/s
    begin
      longint frames0;
      longint slots0;
      longint start_cycle;
      frames0 = frames_seen[0];
      slots0 = slots_seen[0];
      only_peer = 1;
      grant_pct = 100;
      rsp_pct = 0;
      tready_pct = 59;
      traffic_on = 1;
      start_cycle = cycle;
      wait_cycles(4000);
      $display("MEASURE tx_req_slots_per_frame_x100=%0d req_bytes_per_cycle_x100=%0d",
               100 * (slots_seen[0] - slots0) / (frames_seen[0] - frames0),
               100 * 32 * (slots_seen[0] - slots0) / (cycle - start_cycle));
      only_peer = -1;
      rsp_pct   = 40;
      drain();
    end

    // 256-byte writes for one peer, granted back to back with the MAC at 200 Gb/s: a request frame
    // keeps taking them while they fit, four (41 slots) a frame. Prompt acknowledgements keep the
    // replay lines free; with 3-bit sequence numbers the window of four frames limits the frames
    // instead.
    begin
      longint frames0;
      longint slots0;
      int per_frame_x100;
      drain();
      frames0 = frames_seen[0];
      slots0 = slots_seen[0];
      only_peer = 1;
      full_writes = 1;
      grant_pct = 100;
      rsp_pct = 0;
      tready_pct = 59;
      ack_max = 30;
      traffic_on = 1;
      wait_cycles(3000);
      traffic_on = 0;
      per_frame_x100 = int'(100 * (slots_seen[0] - slots0) / (frames_seen[0] - frames0));
      $display("MEASURE tx_full_write_slots_per_frame_x100=%0d", per_frame_x100);
      if (TbSeqW > 3 && per_frame_x100 < 3600) begin
        fail("request frames of 256-byte writes hold fewer than 3.5 writes");
      end
      ack_max = 200;
      full_writes = 0;
      only_peer = -1;
      rsp_pct = 40;
      drain();
    end

    // both classes backlogged: each gets about half the slots
    begin
      longint req0;
      longint rsp0;
      grant_pct = 100;
      rsp_pct = 100;
      tready_pct = 100;
      ack_max = 30;
      traffic_on = 1;
      wait_cycles(500);
      req0 = slots_seen[0];
      req_offer = 0;
      req_wait = 0;
      rsp_offer = 0;
      rsp_wait = 0;
      rsp0 = slots_seen[1];
      wait_cycles(4000);
      $display("req offered %0d waited %0d, rsp offered %0d waited %0d, lines free %0d", req_offer,
               req_wait, rsp_offer, rsp_wait, dut.u_replay_buf.count_q);
      $display("MEASURE tx_req_share_pct=%0d",
               100 * (slots_seen[0] - req0) / (slots_seen[0] - req0 + slots_seen[1] - rsp0));
      if (100 * (slots_seen[0] - req0) < 40 * (slots_seen[0] - req0 + slots_seen[1] - rsp0) ||
          100 * (slots_seen[1] - rsp0) < 40 * (slots_seen[0] - req0 + slots_seen[1] - rsp0)) begin
        fail("class share below 40 percent");
      end
      rsp_pct = 40;
      ack_max = 200;
      drain();
    end

    // reset in mid-traffic, then a grant in the first cycle after it
    grant_pct  = 70;
    tready_pct = 60;
    traffic_on = 1;
    pending_on = 1;
    wait_cycles(2000);
    traffic_on = 0;
    pending_on = 0;
    rst_n = 1'b0;
    wait_cycles(3);
    foreach (expect_q[s]) expect_q[s].delete();
    foreach (expect_at[s]) expect_at[s].delete();
    pending_qids.delete();
    foreach (qid_busy[q]) qid_busy[q] = 0;
    foreach (unit_busy[u]) unit_busy[u] = 0;
    foreach (tx_next[s]) begin
      tx_next[s] = 0;
      rx_expect[s] = 0;
      rx_nak_sent[s] = 0;
      rx_busy_hold[s] = 0;
      history[s].delete();
      old_tx_next[s] = -1;
    end
    acks.delete();
    samples.delete();
    foreach (news_at[p]) news_at[p] = -1;
    frame_slots.delete();
    lerr_expect.delete();
    lerr_expect_at.delete();
    fault_expect.delete();
    fault_expect_at.delete();
    foreach (down_model[p]) down_model[p] = 0;
    in_frame = 0;
    new_request();
    force_first = 1;
    grant_pct   = 100;
    wait_cycles(2);
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    release_at = cycle;
    repeat (2) @(posedge clk);
    #0.1 force_first = 0;
    if (granted_at < release_at || granted_at > release_at + 1) begin
      fail("grant offered from the first cycle after reset not taken in two cycles");
    end
    grant_pct  = 70;
    traffic_on = 1;
    wait_cycles(2000);
    drain();
    wait_cycles(500);
    check_lines_returned();

    // session probes and answers to a peer without session
    sess_up[TbPeers-1] = 1'b0;
    peer_wanted[TbPeers-1] = 1'b1;
    ctrl_frames[TbPeers-1] = 0;
    start = cycle;
    wait_cycles(10 * Interval);
    $display("MEASURE tx_probe_frames_in_10_intervals=%0d", ctrl_frames[TbPeers-1]);
    if (ctrl_frames[TbPeers-1] < 8 || ctrl_frames[TbPeers-1] > 10) fail("session probe rate");
    peer_wanted[TbPeers-1] = 1'b0;
    answers_on = 1;
    ctrl_frames[TbPeers-1] = 0;
    wait_cycles(10 * Interval);
    answers_on = 0;
    $display("MEASURE tx_answer_frames_in_10_intervals=%0d", ctrl_frames[TbPeers-1]);
    if (ctrl_frames[TbPeers-1] > 10) fail("session answers not rate limited");
    sess_up[TbPeers-1] = 1'b1;
    drain();

    // random traffic through a lossy switch: lost frames, lost acks, BUSY refusals, restarts
    tready_pct = 70;
    grant_pct = 70;
    rsp_pct = 40;
    auto_return = 1;
    traffic_on = 1;
    pending_on = 1;
    restarts_on = 1;
    bogus_on = 1;
    loss_pm = 20;
    ack_loss_pm = 30;
    busy_pm = 10;
    wait_cycles(30000);
    bogus_on = 0;
    drain();
    wait_cycles(500);
    check_lines_returned();
    auto_return = 0;
    $display("MEASURE tx_lossy_frames_lost=%0d acks_lost=%0d replays=%0d downs=%0d", lost_frames,
             lost_acks, replays, downs_seen);
    if (replays == 0) fail("no replays under loss");

    // NAK: one lost frame, the next one shows the gap, the replay goes at once
    begin
      int naks0;
      naks0 = naks;
      tready_pct = 100;
      only_peer = 1;
      grant_pct = 100;
      rsp_pct = 0;
      nak_max = 0;
      lose_next[2] = 1;
      traffic_on = 1;
      wait_cycles(1000);
      only_peer = -1;
      rsp_pct   = 40;
      drain();
      $display("MEASURE tx_nak_to_replay_max=%0d", nak_max);
      if (naks == naks0) fail("no replay after NAK");
      if (nak_max > 100) fail("replay after NAK took over 100 cycles");
    end

    // BUSY: one refused frame, replayed only after the backoff
    begin
      int busys0;
      busys0 = busys;
      busy_min = 1 << 30;
      busy_max = 0;
      only_peer = 1;
      grant_pct = 100;
      rsp_pct = 0;
      refuse_next[2] = 1;
      traffic_on = 1;
      wait_cycles(1500);
      only_peer = -1;
      rsp_pct   = 40;
      drain();
      $display("MEASURE tx_busy_to_replay_min=%0d max=%0d backoff=%0d", busy_min, busy_max,
               cfg.busy_backoff);
      if (busys == busys0) fail("no replay after BUSY");
      if (busy_max > 5 * int'(cfg.busy_backoff) / 4 + 150) fail("replay after BUSY too late");
    end

    // retransmit timer: every acknowledgement lost, the streams replay after the interval
    only_peer = 1;
    grant_pct = 100;
    rsp_pct = 30;
    ack_loss_pm = 1000;
    timer_replays = 0;
    timer_first_min = 1 << 30;
    timer_phase_at = cycle;
    traffic_on = 1;
    wait_cycles(200);
    traffic_on = 0;
    wait_cycles(2 * Interval);
    timer_phase_at = -1;
    only_peer = -1;
    $display("MEASURE tx_timer_replays=%0d first_after=%0d interval=%0d", timer_replays,
             timer_first_min, Interval);
    if (timer_replays == 0) fail("no timer replay with every ack lost");
    if (timer_first_min < Interval) fail("timer replay before the retransmit interval");
    drain();
    wait_cycles(200);
    check_lines_returned();

    // a peer that stops answering is given up after the retry limit, and its grants then
    // complete with SLVERR until it returns
    begin
      longint t0;
      int lerrs0;
      int ctrl0;
      int took;
      lerrs0 = lerrs_seen;
      tready_pct = 80;
      grant_pct = 70;
      rsp_pct = 40;
      unreachable[2] = 1;
      traffic_on = 1;
      t0 = cycle;
      while (!down_model[2] && cycle < t0 + 20 * Interval) @(negedge clk);
      took = int'(down_at[2] - ((first_lost_at[2] >= 0) ? first_lost_at[2] : t0));
      $display("MEASURE tx_unreachable_to_down=%0d retry_limit=%0d interval=%0d", took,
               cfg.retry_limit, Interval);
      if (!down_model[2]) fail("unreachable peer not given up");
      if (took < (cfg.retry_limit + 1) * Interval ||
          took > (cfg.retry_limit + 1) * Interval * 5 / 4 + Interval) begin
        fail("peer given up outside the retry limit window");
      end
      ctrl0 = ctrl_frames[2];
      wait_cycles(4 * Interval);
      $display("MEASURE tx_down_lerrs=%0d probes_while_down=%0d", lerrs_seen - lerrs0,
               ctrl_frames[2] - ctrl0);
      if (lerrs_seen == lerrs0) fail("no SLVERR completion for a peer that is down");
      if (ctrl_frames[2] == ctrl0) fail("no session probes to a peer that is down");
      // the peer returns: its session comes up again and traffic resumes from sequence 0
      unreachable[2] = 0;
      sess_up[2] = 1'b1;
      wait_cycles(2000);
      if (down_model[2]) fail("peer still down after its session came up");
      drain();
      if (history[4].size() == 0 && history[5].size() == 0) fail("no traffic to the returned peer");
      wait_cycles(200);
      check_lines_returned();
    end

    // a peer that never comes into session while requests for it wait is given up, and the
    // requests complete with SLVERR
    begin
      longint t0;
      int lerrs0;
      lerrs0 = lerrs_seen;
      sess_up[2] = 1'b0;
      peer_wanted[2] = 1'b1;
      only_peer = 2;
      grant_pct = 100;
      for (int i = 0; i < 6; i++) new_request();
      t0 = cycle;
      while (!down_model[2] && cycle < t0 + 40 * Interval) @(negedge clk);
      wait_cycles(50);
      $display("MEASURE tx_probe_down_after=%0d lerrs=%0d", int'(down_at[2] - t0),
               lerrs_seen - lerrs0);
      if (!down_model[2]) fail("peer without session not given up");
      if (pending_qids.size() != 0) fail("requests to a peer that is down still wait");
      if (lerrs_seen - lerrs0 != 6) fail("not every waiting request completed with SLVERR");
      peer_wanted[2] = 1'b0;
      only_peer = -1;
      sess_up[2] = 1'b1;
      wait_cycles(100);
      drain();
    end

    $display("MEASURE tx_ack_pending_to_slot0_max=%0d", ack_delay_max);

    // restart command: two writes for one peer in mid-traffic; the second waits until an
    // interval has passed since the first, and traffic resumes in the new session
    begin
      longint t0;
      tready_pct = 70;
      grant_pct = 70;
      rsp_pct = 40;
      traffic_on = 1;
      wait_cycles(2 * Interval);
      @(negedge clk);
      restart_cmd = '{valid: 1'b1, peer: PeerW'(1)};
      @(negedge clk);
      restart_cmd = '0;
      wait_cycles(20);
      restart_cmd = '{valid: 1'b1, peer: PeerW'(1)};
      @(negedge clk);
      restart_cmd = '0;
      t0 = cycle;
      while (command_left[1] != 0 && cycle < t0 + 4 * Interval) @(negedge clk);
      $display("MEASURE tx_restart_command_gap_min=%0d interval=%0d", own_restart_gap_min,
               Interval);
      if (command_left[1] != 0) fail("restart command not carried out");
      if (own_restart_gap_min <= Interval) fail("restart count advanced twice within an interval");
      // requests for peer 1 only, so that the new session carries some with 64 peers too
      only_peer = 1;
      wait_cycles(500);
      only_peer = -1;
      drain();
      if (history[2].size() == 0 && history[3].size() == 0)
        fail("no traffic to peer 1 after the restart command");
      wait_cycles(200);
      check_lines_returned();
    end

    // requests accepted before a session restart of their peer and granted after it are completed
    // with SLVERR and never sent
    begin
      int voids0;
      int lerrs0;
      voids0 = voids_expected;
      lerrs0 = lerrs_seen;
      grant_pct = 0;
      only_peer = 3;
      for (int i = 0; i < 8; i++) new_request();
      @(negedge clk);
      force_restart = 3;
      wait_cycles(20);
      grant_pct = 100;
      while (pending_qids.size() != 0) @(negedge clk);
      wait_cycles(20);
      $display("MEASURE tx_old_generation_lerrs=%0d", lerrs_seen - lerrs0);
      if (voids_expected - voids0 != 8 || lerrs_seen - lerrs0 != 8) begin
        fail("grants of an old stream generation not completed locally");
      end
      for (int i = 0; i < 8; i++) new_request();
      wait_cycles(200);
      only_peer = -1;
      drain();
      if (history[6].size() == 0) fail("no request sent to peer 3 after its restart");
    end

    $display("MEASURE tx_responses_withdrawn_after_abandon=%0d", rsp_withdrawn);
    $display("MEASURE tx_frames_opened_at_session_restart=%0d", stale_frames);

    // counter events against what the far end sent and what the wire shows
    $display("MEASURE tx_count_naks=%0d busys=%0d replays=%0d abandons=%0d", nak_events,
             busy_events, replay_events, abandons_seen);
    if (nak_events != naks_in) fail($sformatf("%0d NAK events for %0d NAKs", nak_events, naks_in));
    if (busy_events != busys_in) begin
      fail($sformatf("%0d BUSY events for %0d BUSYs", busy_events, busys_in));
    end
    if (replay_events < replays) begin
      fail($sformatf("%0d replay events for %0d replayed frames", replay_events, replays));
    end
    if (expiry_events[1] == 0) fail("no retransmit-timer expiry counted for peer 1");
    if (expiry_events[2] < int'(cfg.retry_limit) + 1) begin
      fail("expiries of the unreachable peer not counted");
    end
    if (abandons_seen == 0) fail("no abandonment events");

    // acknowledgement control frame at idle: pending raised to TVALID of its frame
    begin
      longint raised;
      tready_pct = 100;
      wait_cycles(50);
      first_tvalid_at = -1;
      pend_once = 1;
      @(posedge clk);
      // the rx model raises the pending flag two cycles after it announces the news
      raised = cycle + 2;
      while (first_tvalid_at < 0 && cycle < raised + 200) @(negedge clk);
      $display("MEASURE tx_ack_pending_to_tvalid_idle=%0d", int'(first_tvalid_at - raised));
      if (first_tvalid_at - raised > 16) fail("acknowledgement frame later than 16 cycles at idle");
      wait_cycles(50);
    end
    $display("frames req=%0d rsp=%0d ctrl=%0d elements=%0d slots req=%0d rsp=%0d longest=%0d",
             frames_seen[0], frames_seen[1], frames_seen[2], elements_seen, slots_seen[0],
             slots_seen[1], max_slots);
    if (errors == 0) $display("TEST PASSED tb_tx");
    else $fatal(1, "TEST FAILED tb_tx: %0d errors", errors);
    $finish;
  end

  initial begin
    #(3ns * 200000);
    $fatal(1, "TEST FAILED tb_tx: watchdog");
  end

endmodule
