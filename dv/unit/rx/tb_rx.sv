// Unit testbench of hsk_rx with behavioural guard, target and complete
`timescale 1ns / 1ps
module tb_rx;
  import hsk_pkg::*;

  localparam time ClkPeriod = 3ns;
  localparam int unsigned OwnPeer = 5;
  localparam logic [47:PeerW] MacPrefix = 42'h02_00_5e_10_20_3;
  localparam logic [15:0] EType = 16'h88b5;
  localparam logic [IncW-1:0] OwnInc = 16'h0101;
  localparam int unsigned MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(ClkPeriod / 2) clk = ~clk;

  // -------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------

  csr_cfg_t cfg;
  axis_req_t mac;
  axis_rsp_t mac_rsp;
  logic [PeerW-1:0] link_peer;
  link_state_t link_state;
  logic [MaxPeers-1:0] ack_pending;
  logic ack_next_valid;
  logic [PeerW-1:0] ack_next_peer;
  logic [MaxPeers-1:0] sess_up;
  logic ack_sent_valid;
  logic [PeerW-1:0] ack_sent_peer;
  logic ack_in_valid;
  ack_in_t ack_in;
  logic sess_answer_valid;
  logic [PeerW-1:0] sess_answer_peer;
  logic sess_restart_valid;
  logic [PeerW-1:0] sess_restart_peer;
  logic peer_down_valid;
  logic [PeerW-1:0] peer_down_peer;
  logic rsp_hdr_valid;
  cpl_rsp_t rsp_hdr;
  logic rsp_hdr_ok;
  logic rsp_fend_valid;
  logic rsp_fend_accept;
  rdb_wr_t [SlotsPerBlock-1:0] rdb_wr;
  logic [1:0] guard_req_valid;
  guard_req_t [1:0] guard_req;
  logic [1:0] guard_rsp_valid;
  guard_rsp_t [1:0] guard_rsp;
  logic frame_boundary;
  logic guard_hold;
  logic rd_elem_valid;
  tgt_rd_elem_t rd_elem;
  logic wr_elem_valid;
  tgt_wr_elem_t wr_elem;
  logic fend_valid;
  tgt_fend_t fend;
  logic fdec_valid;
  tgt_fend_t fdec;
  rx_count_t rx_count;
  tgt_claim_t claim = '0;
  tgt_refusal_t refusal;
  tgt_rsv_t rsv;
  logic land_rd_valid;
  logic [LandLineW-1:0] land_rd_line;
  logic land_rd_ready;
  land_line_t land_rd_data;

  hsk_rx dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .mac_rx_req_i(mac),
      .mac_rx_rsp_o(mac_rsp),
      .link_peer_i(link_peer),
      .link_state_o(link_state),
      .ack_pending_o(ack_pending),
      .ack_next_valid_o(ack_next_valid),
      .ack_next_peer_o(ack_next_peer),
      .sess_up_o(sess_up),
      .ack_sent_valid_i(ack_sent_valid),
      .ack_sent_peer_i(ack_sent_peer),
      .ack_in_valid_o(ack_in_valid),
      .ack_in_o(ack_in),
      .sess_answer_valid_o(sess_answer_valid),
      .sess_answer_peer_o(sess_answer_peer),
      .sess_restart_valid_o(sess_restart_valid),
      .sess_restart_peer_o(sess_restart_peer),
      .peer_down_valid_i(peer_down_valid),
      .peer_down_peer_i(peer_down_peer),
      .rsp_hdr_valid_o(rsp_hdr_valid),
      .rsp_hdr_o(rsp_hdr),
      .rsp_hdr_ok_i(rsp_hdr_ok),
      .rsp_fend_valid_o(rsp_fend_valid),
      .rsp_fend_accept_o(rsp_fend_accept),
      .rdb_wr_o(rdb_wr),
      .guard_req_valid_o(guard_req_valid),
      .guard_req_o(guard_req),
      .guard_rsp_valid_i(guard_rsp_valid),
      .guard_rsp_i(guard_rsp),
      .guard_hold_i(guard_hold),
      .frame_boundary_o(frame_boundary),
      .rd_elem_valid_o(rd_elem_valid),
      .rd_elem_o(rd_elem),
      .wr_elem_valid_o(wr_elem_valid),
      .wr_elem_o(wr_elem),
      .fend_valid_o(fend_valid),
      .fend_o(fend),
      .fdec_valid_o(fdec_valid),
      .fdec_o(fdec),
      .rsv_i(rsv),
      .claim_i(claim),
      .refusal_o(refusal),
      .land_rd_valid_i(land_rd_valid),
      .land_rd_line_i(land_rd_line),
      .land_rd_ready_o(land_rd_ready),
      .land_rd_data_o(land_rd_data),
      .count_o(rx_count)
  );

  int unsigned cycle = 0;
  bit land_pause = 0;
  bit fnum_all_busy = 0;
  bit trace = 0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace) begin
      if (mac.tvalid) $display("[%0d] beat last=%0d user=%0d", cycle, mac.t.last, mac.t.user);
      if (guard_hold) $display("[%0d]   guard hold", cycle);
      for (int j = 0; j < 4; j++) if (dut.u_frame.valid_q[j]) $display("[%0d]   c2 lane %0d start=%0d elem=%0d end=%0d req=%0d rsp=%0d crc=%0d fin=%b reserve=%0d", cycle, j,
          dut.u_frame.item_q[j].is_start, dut.u_frame.item_q[j].is_elem, dut.u_frame.item_q[j].is_end,
          dut.u_frame.item_q[j].req_frame, dut.u_frame.item_q[j].rsp_frame, dut.u_frame.item_q[j].crc_ok, dut.u_frame.item_q[j].fin,
          dut.u_frame.reserve[j]);
      if (fdec_valid) $display("[%0d]   fdec %0d accept %0d", cycle, fdec.fnum, fdec.accept);
      if (fend_valid) $display("[%0d]   fend %0d accept %0d land free %0d %0d", cycle, fend.fnum, fend.accept,
          dut.u_land.free_o[0], dut.u_land.free_o[1]);
      if (rsp_fend_valid) $display("[%0d]   rsp_fend accept %0d", cycle, rsp_fend_accept);
      if (rd_elem_valid) $display("[%0d]   rd rtag %0d", cycle, rd_elem.rtag);
      if (wr_elem_valid) $display("[%0d]   wr wtag %0d", cycle, wr_elem.wtag);
      if (rsp_hdr_valid) $display("[%0d]   rsp_hdr rtag %0d rot %0d", cycle, rsp_hdr.rtag, rsp_hdr.rot);
      for (int b = 0; b < 8; b++) if (rdb_wr[b].valid) $display("[%0d]   rdb bank %0d rtag %0d", cycle, b, rdb_wr[b].rtag);
      if (dut.u_rspdata.wr_valid_i) $display("[%0d]   ring wr base %0d lanes %b tag %0d", cycle, dut.u_rspdata.wr_beat_i.slot_base, dut.u_rspdata.wr_beat_i.lane_data, dut.u_rspdata.wr_beat_i.rsp_tag);
      if (dut.u_rspdata.read) $display("[%0d]   ring rd", cycle);
      if (dut.u_rspdata.hold_retire) $display("[%0d]   ring retire base %0d", cycle, dut.u_rspdata.hold_meta_q.slot_base);
    end
  end
  int unsigned errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // tx samples a peer's news in the cycle after ack_next names it, so every pending bit that rises
  // must have been named for its peer in the cycle before
  logic [MaxPeers-1:0] pending_before = '0;
  logic next_before = 1'b0;
  logic [PeerW-1:0] next_peer_before = '0;
  int unsigned pending_rises = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < MaxPeers; p++) begin
        if (ack_pending[p] && !pending_before[p]) begin
          pending_rises++;
          if (!next_before || int'(next_peer_before) != p) begin
            fail($sformatf("pending bit of peer %0d rose without ack_next naming it a cycle before",
                           p));
          end
        end
      end
    end
    pending_before <= rst_n ? ack_pending : '0;
    next_before <= rst_n && ack_next_valid;
    next_peer_before <= ack_next_peer;
  end

  // -------------------------------------------------------------------------
  // Frame building
  // -------------------------------------------------------------------------

  typedef logic [SlotW-1:0] slot_t;

  typedef struct {
    elem_hdr_t hdr;
    logic [255:0] mask;
    slot_t data[8];
  } elem_t;

  typedef struct {
    fclass_e fclass;
    int unsigned src;
    sess_t src_sess;
    logic echo_valid;
    sess_t echo_sess;
    int unsigned seq;
    elem_t elems[$];
    bit fcs_bad;
    int unsigned cut_slots;
    int unsigned cut_bytes;
    int unsigned elem_crc_bad;
    int unsigned link_fault;
    int unsigned bad_kind;
  } frame_t;

  function automatic slot_t seal(input slot_t slot);
    slot_t sealed;
    sealed = slot;
    sealed[SlotW-1-:16] = crc16_slot(slot);
    return sealed;
  endfunction

  function automatic slot_t make_slot0(input frame_t f);
    eth_hdr_t eth;
    link_hdr_t link;
    slot_t slot;
    eth.dst = peer_mac(MacPrefix, PeerW'(OwnPeer));
    eth.src = peer_mac(MacPrefix, PeerW'(f.src));
    eth.etype = (f.link_fault == 3) ? ~EType : EType;
    if (f.link_fault == 2) eth.dst[0] = ~eth.dst[0];
    link = '0;
    link.version = 4'(LinkVersion);
    link.fclass = f.fclass;
    link.src_peer = PeerW'(f.src);
    link.dst_peer = PeerW'(OwnPeer) ^ PeerW'(f.link_fault == 4);
    link.src_sess = f.src_sess;
    link.echo_sess = f.echo_sess;
    link.echo_valid = f.echo_valid;
    link.seq = 16'(f.seq);
    link.req_ack_kind = AckAck;
    link.req_ack_seq = 16'(f.seq * 3);
    link.rsp_ack_kind = AckNak;
    link.rsp_ack_seq = 16'(f.seq + 7);
    slot = seal(pack_slot0(eth, link));
    if (f.link_fault == 1) slot[200] = ~slot[200];
    return slot;
  endfunction

  function automatic int unsigned touched(input elem_hdr_t h);
    return int'(h.last_byte[7:5]) - int'(h.first_byte[7:5]) + 1;
  endfunction

  function automatic bit rsp_has_data(input elem_hdr_t h);
    if (h.kind == ElemRdRsp) return h.status == RespOkay;
    if (h.kind == ElemAtRsp) return h.status == RespOkay && h.atop[5:4] != 2'b01;
    return 0;
  endfunction

  function automatic void frame_slots(input frame_t f, ref slot_t slots[$]);
    slots.delete();
    slots.push_back(make_slot0(f));
    foreach (f.elems[i]) begin
      elem_hdr_t h;
      slot_t s;
      h = f.elems[i].hdr;
      s = seal(slot_t'(h));
      if (f.bad_kind == i + 1) begin
        h.kind = elem_kind_e'(4'd9);
        s = seal(slot_t'(h));
      end
      if (f.elem_crc_bad == i + 1) s[3] = ~s[3];
      slots.push_back(s);
      if (h.kind == ElemWrReq || h.kind == ElemAtReq) begin
        slots.push_back(f.elems[i].mask);
        for (int k = 0; k < touched(h); k++) slots.push_back(f.elems[i].data[k]);
      end else if (rsp_has_data(h)) begin
        for (int k = 0; k < touched(h); k++) slots.push_back(f.elems[i].data[k]);
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // MAC driver
  // -------------------------------------------------------------------------

  int unsigned gap_max = 0;
  bit first_after_reset = 0;
  int unsigned last_hdr_beat_cycle;

  task automatic send(input frame_t f, input bit idle_after = 1);
    slot_t slots[$];
    int unsigned n;
    int unsigned beats;
    frame_slots(f, slots);
    n = slots.size();
    if (f.cut_slots != 0 && f.cut_slots < n) n = f.cut_slots;
    if (f.cut_bytes != 0) n = (f.cut_bytes + SlotBytes - 1) / SlotBytes;
    if (n < 2) n = 2;
    while (slots.size() < n) slots.push_back('0);
    beats = (n + 3) / 4;
    for (int b = 0; b < beats; b++) begin
      if (b != 0 || !first_after_reset) @(negedge clk);
      first_after_reset = 0;
      mac.tvalid = 1'b1;
      mac.t.data = '0;
      mac.t.keep = '0;
      for (int j = 0; j < 4; j++) begin
        if (b * 4 + j < n) begin
          mac.t.data[SlotW*j+:SlotW] = slots[b*4+j];
          mac.t.keep[SlotBytes*j+:SlotBytes] = '1;
        end
      end
      // the bytes after a cut are not kept, a partial last slot included
      if (f.cut_bytes != 0) begin
        for (int k = 0; k < StrbW; k++) begin
          if (b * StrbW + k >= f.cut_bytes) begin
            mac.t.keep[k] = 1'b0;
            mac.t.data[8*k+:8] = $urandom;
          end
        end
      end
      mac.t.last = (b == beats - 1);
      mac.t.user = (b == beats - 1) && f.fcs_bad;
      if (gap_max != 0 && b != beats - 1) begin
        int unsigned gap;
        gap = $urandom_range(0, gap_max);
        repeat (gap) begin
          @(negedge clk);
          mac.tvalid = 1'b0;
        end
      end
    end
    if (idle_after) begin
      @(negedge clk);
      mac.tvalid = 1'b0;
    end
  endtask

  // -------------------------------------------------------------------------
  // Guard model: partition 63 has no window, relocation adds a fixed page
  // -------------------------------------------------------------------------

  localparam logic [HbmAddrW-ByteIdxW-1:0] Reloc = 'h1000;
  guard_req_t guard_pipe[2][2];
  logic [1:0][1:0] guard_pipe_valid;

  for (genvar p = 0; p < 2; p++) begin : g_guard
    always @(posedge clk) begin
      guard_pipe_valid[p] <= {guard_pipe_valid[p][0], guard_req_valid[p]};
      guard_pipe[p][1] <= guard_pipe[p][0];
      guard_pipe[p][0] <= guard_req[p];
    end

    always_comb begin
      guard_rsp_valid[p] = guard_pipe_valid[p][1];
      guard_rsp[p].ok = (guard_pipe[p][1].part != 6'd63);
      guard_rsp[p].block = guard_pipe[p][1].block + Reloc;
      guard_rsp[p].epoch = 2'd1;
    end
  end

  // The guard asks for a cycle without lookups now and then, as when it writes a row. The idle
  // latency probes switch the holds off, because a hold in the lookup cycle sends the read through
  // the queue and adds two cycles. The draws go on, so the random sequence stays the same.
  bit guard_hold_off = 0;
  bit guard_hold_draw;
  always @(negedge clk) begin
    guard_hold_draw = rst_n && ($urandom_range(0, 31) == 0);
    guard_hold = guard_hold_draw && !guard_hold_off;
  end

  // every lookup on the write port is for a write, on the read port for a read
  always @(posedge clk iff rst_n) begin
    if (guard_hold && guard_req_valid != '0) fail("guard lookup in a hold cycle");
    if (guard_req_valid[0] && guard_req[0].kind != ReqRead) fail("write looked up on the read port");
    if (guard_req_valid[1] && guard_req[1].kind == ReqRead) fail("read looked up on the write port");
  end

  // -------------------------------------------------------------------------
  // Target model: counts reservations as rx pushes and fends free them
  // -------------------------------------------------------------------------

  int rsv_entries = 256;
  int rsv_units[LinesPerBlock] = '{128, 128};
  int rsv_hazards = 64;
  int rsv_rd_queue = 64;
  int rsv_wr_queue = 16;
  bit [15:0] fnum_busy = '0;
  int pend_entries[16];
  int pend_units[16][LinesPerBlock];
  int pend_hazards[16];
  int pend_rdq[16];
  int pend_wrq[16];
  bit decided[16] = '{default: 0};

  task automatic free_wr_slot();
    fork
      begin
        repeat (2) @(posedge clk);
        if (rst_n) rsv_wr_queue++;
      end
    join_none
  endtask

  always @(posedge clk iff rst_n) begin
    if (fdec_valid) begin
      decided[fdec.fnum] = 1;
      repeat (pend_wrq[fdec.fnum]) free_wr_slot();
      pend_wrq[fdec.fnum] = 0;
    end
  end

  always_comb begin
    rsv.rsp_entries = (RspEntryW + 1)'(rsv_entries);
    for (int h = 0; h < LinesPerBlock; h++) rsv.rsp_units[h] = RspUnitW'(rsv_units[h]);
    rsv.hazards = ($clog2(HazardEntries) + 1)'(rsv_hazards);
    rsv.rd_queue = 8'(rsv_rd_queue);
    rsv.wr_queue = 8'(rsv_wr_queue);
    rsv.fnum_busy = fnum_busy;
  end

  tgt_rd_elem_t got_rd[$];
  tgt_wr_elem_t got_wr[$];
  int unsigned got_order[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_elem_valid) begin
        got_rd.push_back(rd_elem);
        got_order.push_back(0);
        rsv_entries--;
        rsv_rd_queue--;
        pend_entries[rd_elem.fnum]++;
        // a response unit in each 128-byte line the read touches
        for (int h = 0; h < LinesPerBlock; h++) begin
          if (unit_lines(rd_elem.first_byte, rd_elem.last_byte) >> h & 1) begin
            rsv_units[h]--;
            pend_units[rd_elem.fnum][h]++;
          end
        end
        // the target issues a read from its queue shortly after the push
        fork
          begin
            repeat (2) @(posedge clk);
            if (rst_n) rsv_rd_queue++;
          end
        join_none
        fnum_busy[rd_elem.fnum] <= 1'b1;
      end
      if (wr_elem_valid) begin
        got_wr.push_back(wr_elem);
        got_order.push_back(1);
        rsv_entries--;
        rsv_hazards--;
        rsv_wr_queue--;
        pend_entries[wr_elem.fnum]++;
        pend_hazards[wr_elem.fnum]++;
        // a write leaves the target's queue when its frame is decided, or at once if it already is
        if (decided[wr_elem.fnum]) free_wr_slot();
        else pend_wrq[wr_elem.fnum]++;
        // an atomic takes a response unit in both lines
        if (wr_elem.is_atomic) begin
          for (int h = 0; h < LinesPerBlock; h++) begin
            rsv_units[h]--;
            pend_units[wr_elem.fnum][h]++;
          end
        end
        fnum_busy[wr_elem.fnum] <= 1'b1;
      end
    end
  end

  // frees the frame's reservations a little after its end
  task automatic release_fnum(input int unsigned fnum);
    repeat (3) @(posedge clk);
    rsv_entries += pend_entries[fnum];
    for (int h = 0; h < LinesPerBlock; h++) rsv_units[h] += pend_units[fnum][h];
    rsv_hazards += pend_hazards[fnum];
    rsv_rd_queue += pend_rdq[fnum];
    decided[fnum] = 0;
    pend_entries[fnum] = 0;
    pend_units[fnum] = '{0, 0};
    pend_hazards[fnum] = 0;
    pend_rdq[fnum] = 0;
    pend_wrq[fnum] = 0;
    fnum_busy[fnum] = 1'b0;
  endtask

  // -------------------------------------------------------------------------
  // Landing reads: the target model drains every pushed write after its fend
  // -------------------------------------------------------------------------

  typedef struct {
    logic [LandLineW-1:0] line;
    bit check;
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } land_read_t;

  land_read_t land_queue[$];
  land_read_t land_inflight;
  bit land_inflight_valid = 0;
  int unsigned land_lines_read = 0;

  always @(negedge clk) begin
    land_rd_valid = 1'b0;
    land_rd_line = '0;
    if (!land_pause && land_queue.size() != 0 && $urandom_range(0, 3) != 0) begin
      land_rd_valid = 1'b1;
      land_rd_line = land_queue[0].line;
    end
  end

  always @(posedge clk) begin
    if (land_inflight_valid) begin
      land_inflight_valid <= 0;
      if (land_inflight.check && (land_rd_data.data !== land_inflight.data ||
                                  land_rd_data.strb !== land_inflight.strb)) begin
        fail($sformatf("landing line %0d content mismatch", land_inflight.line));
      end
    end
    if (land_rd_valid && land_rd_ready) begin
      land_inflight <= land_queue.pop_front();
      land_inflight_valid <= 1;
      land_lines_read++;
    end
  end

  // -------------------------------------------------------------------------
  // Complete model: read tags below 200 await a response
  // -------------------------------------------------------------------------

  cpl_rsp_t got_rsp[$];
  logic [SlotW-1:0] rdb_data[256][SlotsPerBlock];
  bit rsp_fend_seen[$];

  always @(posedge clk iff rst_n) begin
    rsp_hdr_ok <= rsp_hdr_valid && (rsp_hdr.rtag < 200 || rsp_hdr.kind == ElemWrRsp);
    if (rsp_hdr_valid) got_rsp.push_back(rsp_hdr);
    if (rsp_fend_valid) rsp_fend_seen.push_back(rsp_fend_accept);
    for (int b = 0; b < SlotsPerBlock; b++) begin
      if (rdb_wr[b].valid) rdb_data[rdb_wr[b].rtag][b] <= rdb_wr[b].data;
    end
  end

  // -------------------------------------------------------------------------
  // Link state sampling as tx would
  // -------------------------------------------------------------------------

  ack_in_t got_ack_in[$];
  int unsigned answers[$];
  int unsigned restarts[$];

  always @(posedge clk iff rst_n) begin
    if (ack_in_valid) got_ack_in.push_back(ack_in);
    if (sess_answer_valid) answers.push_back(sess_answer_peer);
    if (sess_restart_valid) restarts.push_back(sess_restart_peer);
  end

  task automatic sample_link(input int unsigned peer, output link_state_t state);
    @(negedge clk);
    link_peer = PeerW'(peer);
    ack_sent_valid = 1'b1;
    ack_sent_peer = PeerW'(peer);
    #0.1ns;
    state = link_state;
    @(negedge clk);
    ack_sent_valid = 1'b0;
  endtask

  // -------------------------------------------------------------------------
  // Reference model of acceptance: sessions, streams and pushes
  // -------------------------------------------------------------------------

  typedef struct {
    bit valid;
    sess_t sess;
    int unsigned restart;
    int unsigned expected[2];
    bit nak_sent[2];
    bit busy_hold[2];
    ack_kind_e kind[2];
    bit pending[2];
  } peer_model_t;

  peer_model_t model[MaxPeers];

  function automatic sess_t own_sess(input int unsigned peer);
    return {OwnInc, RestartW'(model[peer].restart)};
  endfunction

  function automatic bit model_newer(input sess_t a, input sess_t b);
    sess_t d;
    d = a - b;
    return d != 0 && !d[SessW-1];
  endfunction

  // resources that the frame needs, as the target model counts them
  function automatic bit fits(input frame_t f);
    int e = 0, h = 0, rq = 0, wq = 0;
    int u[LinesPerBlock] = '{0, 0};
    foreach (f.elems[i]) begin
      case (f.elems[i].hdr.kind)
        ElemRdReq: begin
          e++;
          for (int l = 0; l < LinesPerBlock; l++) begin
            if (unit_lines(f.elems[i].hdr.first_byte, f.elems[i].hdr.last_byte) >> l & 1) u[l]++;
          end
          rq++;
        end
        ElemWrReq: begin
          e++;
          h++;
          wq++;
        end
        ElemAtReq: begin
          e++;
          for (int l = 0; l < LinesPerBlock; l++) u[l]++;
          h++;
          wq++;
        end
        default: ;
      endcase
    end
    return e <= rsv_entries && u[0] <= rsv_units[0] && u[1] <= rsv_units[1] && h <= rsv_hazards && rq <= rsv_rd_queue &&
        wq <= rsv_wr_queue;
  endfunction

  typedef enum {
    OutStale,
    OutEcho,
    OutAccept,
    OutBusy,
    OutLost,
    OutDropped,
    OutLinkDrop,
    OutRefused,
    OutDup,
    OutGap,
    OutCtrl
  } outcome_e;

  function automatic outcome_e predict(input frame_t f);
    int unsigned c;
    int unsigned off;
    bit intact;
    if (f.link_fault != 0 || !cfg.link_en) return OutLinkDrop;
    if (model[f.src].valid && model_newer(model[f.src].sess, f.src_sess)) return OutStale;
    if (!model[f.src].valid || model_newer(f.src_sess, model[f.src].sess)) begin
      model[f.src].valid = 1;
      model[f.src].sess = f.src_sess;
      for (int k = 0; k < 2; k++) begin
        model[f.src].expected[k] = 0;
        model[f.src].nak_sent[k] = 0;
        model[f.src].busy_hold[k] = 0;
        model[f.src].kind[k] = AckAck;
        model[f.src].pending[k] = 0;
      end
    end
    if (!f.echo_valid || f.echo_sess != own_sess(f.src)) return OutEcho;
    if (f.fclass == ClassCtrl) return OutCtrl;
    c = (f.fclass == ClassRsp);
    intact = !f.fcs_bad && f.cut_slots == 0 && f.elem_crc_bad == 0 && f.bad_kind == 0 &&
        (f.cut_bytes == 0 || f.cut_bytes >= SlotBytes * frame_slot_count(f));
    foreach (f.elems[i]) begin
      if (f.elems[i].hdr.first_byte > f.elems[i].hdr.last_byte) intact = 0;
    end
    off = (f.seq - model[f.src].expected[c]) % 65536;
    if (!intact) return (off == 0) ? OutLost : OutDropped;
    if (off == 0) begin
      model[f.src].busy_hold[c] = 0;
      model[f.src].pending[c] = 1;
      if (c == 0 && fnum_all_busy) begin
        model[f.src].kind[c] = AckBusy;
        model[f.src].busy_hold[c] = 1;
        return OutRefused;
      end
      if (c == 0 && !fits(f)) begin
        model[f.src].kind[c] = AckBusy;
        model[f.src].busy_hold[c] = 1;
        return OutBusy;
      end
      model[f.src].expected[c]++;
      model[f.src].nak_sent[c] = 0;
      model[f.src].kind[c] = AckAck;
      return OutAccept;
    end
    if (off < 32768) begin
      if (!model[f.src].nak_sent[c] && !model[f.src].busy_hold[c]) begin
        model[f.src].nak_sent[c] = 1;
        model[f.src].kind[c] = AckNak;
        model[f.src].pending[c] = 1;
      end
      return OutGap;
    end
    model[f.src].pending[c] = 1;
    return OutDup;
  endfunction

  // -------------------------------------------------------------------------
  // Checks of one frame
  // -------------------------------------------------------------------------

  int unsigned frames_sent = 0;
  int unsigned frames_accepted = 0;
  int unsigned fend_count = 0;
  tgt_fend_t fend_seen[$];

  // each frame decision comes first and its fend repeats it
  tgt_fend_t fdec_open[$];
  int unsigned refused_count = 0;
  int unsigned overrun_refused_count = 0;
  logic end_rsp_q = 1'b0;
  int unsigned busy_count = 0;
  int unsigned refusal_count = 0;
  tgt_refusal_t last_refusal;
  int unsigned overrun_count = 0;
  int unsigned overrun_src = 0;
  int unsigned trunc_count = 0;

  always @(posedge clk iff rst_n) begin
    if (fdec_valid) fdec_open.push_back(fdec);
    if (fend_valid) begin
      fend_seen.push_back(fend);
      fend_count++;
      if (fdec_open.size() == 0) begin
        fail("fend before its frame decision");
      end else if (fdec_open[0].fnum != fend.fnum || fdec_open[0].accept != fend.accept) begin
        fail($sformatf("fend %0d/%0d differs from its decision %0d/%0d", fend.fnum, fend.accept,
                       fdec_open[0].fnum, fdec_open[0].accept));
      end else begin
        void'(fdec_open.pop_front());
      end
    end
    // the count comes a cycle after the frame end, and a response frame counts only when it overran
    if (rx_count.refused) begin
      if (end_rsp_q) overrun_refused_count++;
      else refused_count++;
    end
    end_rsp_q <= dut.u_frame.end_live && dut.u_frame.rsp_frame;
    if (rx_count.busy_tx.valid) busy_count++;
    if (refusal.valid) begin
      refusal_count++;
      last_refusal = refusal;
    end
    if (dut.u_frame.end_live && dut.u_frame.rsp_frame && dut.u_frame.fin.overrun) begin
      overrun_count++;
      overrun_src = dut.u_frame.frame_src;
    end
    if (rx_count.truncated) trunc_count++;
  end

  function automatic logic [DataW-1:0] line_data(input elem_t e, input int unsigned line);
    logic [DataW-1:0] d;
    int unsigned first;
    d = '0;
    first = e.hdr.first_byte[7:5];
    for (int p = 0; p < 4; p++) begin
      int unsigned s;
      s = line * 4 + p;
      if (s >= first && s <= e.hdr.last_byte[7:5]) d[SlotW*p+:SlotW] = e.data[s-first];
    end
    return d;
  endfunction

  function automatic logic [StrbW-1:0] line_strb(input elem_t e, input int unsigned line);
    logic [StrbW-1:0] m;
    int unsigned first;
    m = '0;
    first = e.hdr.first_byte[7:5];
    for (int p = 0; p < 4; p++) begin
      int unsigned s;
      s = line * 4 + p;
      if (s >= first && s <= e.hdr.last_byte[7:5]) m[SlotBytes*p+:SlotBytes] = e.mask[SlotBytes*s+:SlotBytes];
    end
    return m;
  endfunction

  // observations are consumed in frame order
  int unsigned obs_fend = 0;
  int unsigned obs_rd = 0;
  int unsigned obs_wr = 0;
  int unsigned obs_rsp = 0;
  int unsigned obs_rsp_fend = 0;
  int unsigned obs_ack = 0;

  // the target model frees a frame's reservations a few cycles after its end
  always @(posedge clk iff rst_n) begin
    if (fend_valid) begin
      automatic int unsigned fnum = fend.fnum;
      fork
        release_fnum(fnum);
      join_none
    end
  end

  task automatic check_frame(input frame_t f, input outcome_e out);
    int unsigned fend_count_frame;
    fend_count_frame = 0;
    if (f.fclass == ClassReq && (out == OutAccept || out == OutBusy || out == OutLost)) begin
      if (obs_fend >= fend_seen.size()) begin
        fail($sformatf("no fend for a taken request frame (%s)", out.name()));
        return;
      end
      if (fend_seen[obs_fend].accept != (out == OutAccept)) begin
        fail($sformatf("fend accept %0d for outcome %s", fend_seen[obs_fend].accept, out.name()));
      end
      obs_fend++;
    end

    if (f.fclass == ClassReq && out == OutAccept) begin
      frames_accepted++;
      foreach (f.elems[i]) begin
        elem_hdr_t h;
        h = f.elems[i].hdr;
        if (h.kind == ElemRdReq) begin
          if (obs_rd >= got_rd.size()) begin
            fail("read element missing");
          end else begin
            tgt_rd_elem_t g;
            g = got_rd[obs_rd++];
            if (g.rtag != h.rtag || g.rgen != h.rgen || g.part != h.part ||
                g.first_byte != h.first_byte || g.last_byte != h.last_byte ||
                g.src != PeerW'(f.src) || g.guard_ok != (h.part != 63) ||
                (g.guard_ok && g.block != h.block + Reloc)) begin
              fail($sformatf("read element fields differ: rtag %0d", h.rtag));
            end
          end
        end else if (h.kind == ElemWrReq || h.kind == ElemAtReq) begin
          if (obs_wr >= got_wr.size()) begin
            fail("write element missing");
          end else begin
            tgt_wr_elem_t g;
            g = got_wr[obs_wr++];
            if (g.wtag != h.wtag || g.is_atomic != (h.kind == ElemAtReq) ||
                g.first_byte != h.first_byte || g.last_byte != h.last_byte ||
                g.guard_ok != (h.part != 63) || g.atop != h.atop) begin
              fail($sformatf("write element fields differ: wtag %0d", h.wtag));
            end
            for (int l = 0; l < 2; l++) begin
              bit used;
              used = (l == 0) ? !h.first_byte[7] : h.last_byte[7];
              if (g.line_used[l] != used) fail("line_used differs");
              if (used) begin
                land_queue.push_back('{
                    line: g.line[l],
                    check: 1,
                    data: line_data(f.elems[i], l),
                    strb: line_strb(f.elems[i], l)
                });
              end
            end
          end
        end
      end
    end else if (f.fclass == ClassReq && (out == OutBusy || out == OutLost)) begin
      // a prefix of the elements may have gone early; the target drops them and frees the lines
      foreach (f.elems[i]) begin
        elem_hdr_t h;
        h = f.elems[i].hdr;
        if (h.kind == ElemRdReq) begin
          if (obs_rd < got_rd.size() && got_rd[obs_rd].rtag == h.rtag &&
              got_rd[obs_rd].src == PeerW'(f.src)) begin
            obs_rd++;
          end else begin
            break;
          end
        end else begin
          if (obs_wr < got_wr.size() && got_wr[obs_wr].wtag == h.wtag &&
              got_wr[obs_wr].src == PeerW'(f.src)) begin
            for (int l = 0; l < 2; l++) begin
              if (got_wr[obs_wr].line_used[l]) begin
                land_queue.push_back('{line: got_wr[obs_wr].line[l], check: 0, default: '0});
              end
            end
            obs_wr++;
          end else begin
            break;
          end
        end
      end
    end

    if (f.fclass == ClassRsp) begin
      if (obs_rsp_fend >= rsp_fend_seen.size()) begin
        fail("no rsp_fend for a response frame");
      end else begin
        if (rsp_fend_seen[obs_rsp_fend] != (out == OutAccept)) begin
          fail($sformatf("rsp_fend accept %0d for outcome %s", rsp_fend_seen[obs_rsp_fend],
                         out.name()));
        end
        obs_rsp_fend++;
      end
      if (out == OutAccept) begin
        frames_accepted++;
        foreach (f.elems[i]) begin
          elem_hdr_t h;
          h = f.elems[i].hdr;
          if (obs_rsp >= got_rsp.size()) begin
            fail("response header missing");
          end else begin
            cpl_rsp_t g;
            g = got_rsp[obs_rsp++];
            if (g.kind != h.kind || g.rtag != h.rtag || g.wtag != h.wtag ||
                g.peer != PeerW'(f.src) || g.status != h.status) begin
              fail("response header differs");
            end
            if (rsp_has_data(h) && h.rtag < 200 && !rdb_check_off) begin
              for (int s = h.first_byte[7:5]; s <= h.last_byte[7:5]; s++) begin
                int unsigned bank;
                bank = (s + g.rot) % 8;
                if (rdb_data[h.rtag][bank] !== f.elems[i].data[s-h.first_byte[7:5]]) begin
                  fail($sformatf("read data rtag %0d slot %0d wrong (bytes %0d to %0d, rot %0d)", h.rtag, s,
                                 h.first_byte, h.last_byte, g.rot));
                end
              end
            end
          end
        end
      end else if (out == OutLost) begin
        // headers before the damage may have gone to complete
        while (obs_rsp < got_rsp.size() && got_rsp[obs_rsp].peer == PeerW'(f.src) &&
               rsp_in_frame(f, got_rsp[obs_rsp])) begin
          obs_rsp++;
        end
      end
    end

    if (out == OutAccept || out == OutBusy || out == OutDup || out == OutGap || out == OutCtrl ||
        out == OutRefused || ((out == OutLost || out == OutDropped) && !f.fcs_bad)) begin
      if (obs_ack >= got_ack_in.size()) begin
        fail($sformatf("ack_in missing for outcome %s", out.name()));
      end else begin
        ack_in_t a;
        a = got_ack_in[obs_ack++];
        if (a.peer != PeerW'(f.src) || a.req_seq != 16'(f.seq * 3) || a.rsp_seq != 16'(f.seq + 7)) begin
          fail("ack_in fields differ");
        end
      end
    end
  endtask

  function automatic bit rsp_in_frame(input frame_t f, input cpl_rsp_t g);
    foreach (f.elems[i]) begin
      if (f.elems[i].hdr.rtag == g.rtag && f.elems[i].hdr.kind == g.kind) return 1;
    end
    return 0;
  endfunction

  // frames sent back to back, then checked in order
  task automatic run_frames(input frame_t fs[$], output outcome_e outs[$]);
    outs.delete();
    foreach (fs[i]) outs.push_back(predict(fs[i]));
    if (trace) foreach (fs[i]) $display("frame %s src %0d seq %0d elems %0d fcs_bad %0d cut %0d crc_bad %0d -> %s",
        fs[i].fclass.name(), fs[i].src, fs[i].seq, fs[i].elems.size(), fs[i].fcs_bad, fs[i].cut_slots,
        fs[i].elem_crc_bad, outs[i].name());
    foreach (fs[i]) begin
      send(fs[i]);
      frames_sent++;
    end
    repeat (60) @(posedge clk);
    foreach (fs[i]) check_frame(fs[i], outs[i]);
    if (obs_rd != got_rd.size() || obs_wr != got_wr.size()) fail("extra elements pushed");
    if (obs_fend != fend_seen.size()) fail("extra fend");
    if (obs_rsp != got_rsp.size()) fail("extra response headers");
  endtask

  task automatic run_frame(input frame_t f, output outcome_e out);
    frame_t fs[$];
    outcome_e outs[$];
    fs.push_back(f);
    run_frames(fs, outs);
    out = outs[0];
  endtask

  // compare the presented acknowledgements with the model, as tx samples them
  task automatic check_link(input int unsigned peer);
    link_state_t s;
    sample_link(peer, s);
    if (s.req_kind != model[peer].kind[0] || s.req_seq != 16'(model[peer].expected[0]) ||
        s.rsp_kind != model[peer].kind[1] || s.rsp_seq != 16'(model[peer].expected[1])) begin
      fail($sformatf("link state of peer %0d: req %s(%0d) rsp %s(%0d), model req %s(%0d) rsp %s(%0d)",
                     peer, s.req_kind.name(), s.req_seq, s.rsp_kind.name(), s.rsp_seq,
                     model[peer].kind[0].name(), model[peer].expected[0],
                     model[peer].kind[1].name(), model[peer].expected[1]));
    end
    for (int c = 0; c < 2; c++) begin
      model[peer].pending[c] = 0;
      if (model[peer].kind[c] != AckAck) model[peer].kind[c] = AckAck;
    end
  endtask

  // -------------------------------------------------------------------------
  // Element makers
  // -------------------------------------------------------------------------

  int unsigned tag_seed = 0;
  sess_t peer_sess_tb[MaxPeers];

  function automatic elem_t make_read(input int unsigned part, input int unsigned first,
                                      input int unsigned last);
    elem_t e;
    e.hdr = '0;
    e.hdr.kind = ElemRdReq;
    e.hdr.part = PartW'(part);
    e.hdr.rtag = RdTagW'(tag_seed++);
    e.hdr.rgen = GenW'(tag_seed);
    e.hdr.block = (HbmAddrW - ByteIdxW)'($urandom);
    e.hdr.first_byte = ByteIdxW'(first);
    e.hdr.last_byte = ByteIdxW'(last);
    return e;
  endfunction

  function automatic elem_t make_write(input int unsigned part, input int unsigned first,
                                       input int unsigned last, input bit atomic);
    elem_t e;
    e.hdr = '0;
    e.hdr.kind = atomic ? ElemAtReq : ElemWrReq;
    e.hdr.part = PartW'(part);
    e.hdr.wtag = WrTagW'(tag_seed++);
    e.hdr.rtag = RdTagW'(tag_seed);
    e.hdr.block = (HbmAddrW - ByteIdxW)'($urandom);
    e.hdr.first_byte = ByteIdxW'(first);
    e.hdr.last_byte = ByteIdxW'(last);
    e.hdr.atop = atomic ? 6'b100000 : 6'b0;
    e.mask = '0;
    for (int b = first; b <= last; b++) e.mask[b] = 1'b1;
    for (int k = 0; k < 8; k++) e.data[k] = {8{$urandom}};
    return e;
  endfunction

  function automatic elem_t make_rsp(input elem_kind_e kind, input int unsigned rtag,
                                     input int unsigned first, input int unsigned last,
                                     input logic [1:0] status);
    elem_t e;
    e.hdr = '0;
    e.hdr.kind = kind;
    e.hdr.rtag = RdTagW'(rtag);
    e.hdr.wtag = WrTagW'(rtag);
    e.hdr.first_byte = ByteIdxW'(first);
    e.hdr.last_byte = ByteIdxW'(last);
    e.hdr.status = status;
    for (int k = 0; k < 8; k++) e.data[k] = {8{$urandom}};
    return e;
  endfunction

  function automatic frame_t new_frame(input fclass_e fclass, input int unsigned src,
                                       input int unsigned seq);
    frame_t f;
    f.fclass = fclass;
    f.src = src;
    f.src_sess = {16'h0200 + 16'(src), 4'd0};
    f.echo_valid = 1;
    f.echo_sess = own_sess(src);
    f.seq = seq;
    f.fcs_bad = 0;
    f.cut_slots = 0;
    f.cut_bytes = 0;
    f.elem_crc_bad = 0;
    f.link_fault = 0;
    f.bad_kind = 0;
    f.src_sess = peer_sess_tb[src];
    return f;
  endfunction

  // random range within a block
  function automatic void random_range(output int unsigned first, output int unsigned last);
    first = $urandom_range(0, 255);
    last = $urandom_range(first, 255);
  endfunction

  function automatic int unsigned frame_slot_count(input frame_t f);
    slot_t slots[$];
    frame_slots(f, slots);
    return slots.size();
  endfunction

  // -------------------------------------------------------------------------
  // Flood: a go-back-N sender that resends from the first frame not accepted
  // -------------------------------------------------------------------------

  function automatic frame_t random_frame(input int unsigned src, input bit rsp, input int unsigned seq,
                                          input int unsigned shape);
    frame_t f;
    f = new_frame(rsp ? ClassRsp : ClassReq, src, seq);
    while (1) begin
      elem_t e;
      int unsigned first;
      int unsigned last;
      if (shape == 0) begin
        first = $urandom_range(0, 255);
        last = first;
      end else begin
        first = $urandom_range(0, 255);
        last = $urandom_range(first, 255);
      end
      if (rsp) begin
        tag_seed = (tag_seed + 1) % 200;
        if (shape == 0 || $urandom_range(0, 1)) e = make_rsp(ElemRdRsp, tag_seed, first, last, RespOkay);
        else e = make_rsp(ElemWrRsp, tag_seed % 128, first, last, RespOkay);
      end else begin
        if (shape == 0 || $urandom_range(0, 1)) e = make_read($urandom_range(0, 62), first, last);
        else e = make_write($urandom_range(0, 62), first, last, 0);
      end
      f.elems.push_back(e);
      if (frame_slot_count(f) > MaxFrameSlots) begin
        void'(f.elems.pop_back());
        break;
      end
    end
    return f;
  endfunction

  task automatic flood(input int unsigned src, input bit rsp, input int unsigned count,
                       input int unsigned window, input int unsigned shape);
    frame_t frames[$];
    int unsigned base;
    int unsigned rounds;
    int unsigned first_seq;
    first_seq = model[src].expected[rsp];
    for (int i = 0; i < count; i++) frames.push_back(random_frame(src, rsp, first_seq + i, shape));
    base = 0;
    rounds = 0;
    while (base < count && rounds < 200) begin
      int unsigned fend0;
      int unsigned rfend0;
      int unsigned last;
      int unsigned taken;
      fend0 = fend_seen.size();
      rfend0 = rsp_fend_seen.size();
      last = (base + window < count) ? base + window : count;
      for (int i = base; i < last; i++) begin
        frames[i].src_sess = peer_sess_tb[src];
        frames[i].echo_sess = own_sess(src);
        send(frames[i], 0);
      end
      @(negedge clk);
      mac.tvalid = 1'b0;
      repeat (150) @(posedge clk);
      rounds++;

      // accepted frames are the first ones, in order
      taken = 0;
      if (!rsp) begin
        for (int k = fend0; k < fend_seen.size(); k++) begin
          if (!fend_seen[k].accept) break;
          taken++;
        end
        for (int i = base; i < base + taken; i++) begin
          obs_fend++;
          foreach (frames[i].elems[j]) begin
            elem_hdr_t h;
            h = frames[i].elems[j].hdr;
            if (h.kind == ElemRdReq) begin
              if (obs_rd >= got_rd.size() || got_rd[obs_rd].rtag != h.rtag) fail("flood read lost");
              obs_rd++;
            end else begin
              if (obs_wr >= got_wr.size() || got_wr[obs_wr].wtag != h.wtag) begin
                fail("flood write lost");
              end else begin
                for (int l = 0; l < 2; l++) begin
                  if (got_wr[obs_wr].line_used[l]) begin
                    land_queue.push_back('{
                        line: got_wr[obs_wr].line[l],
                        check: 1,
                        data: line_data(frames[i].elems[j], l),
                        strb: line_strb(frames[i].elems[j], l)
                    });
                  end
                end
              end
              obs_wr++;
            end
          end
        end
        // whatever the refused frame pushed is dropped by the target
        for (int k = obs_wr; k < got_wr.size(); k++) begin
          for (int l = 0; l < 2; l++) begin
            if (got_wr[k].line_used[l]) begin
              land_queue.push_back('{line: got_wr[k].line[l], check: 0, default: '0});
            end
          end
        end
        obs_fend = fend_seen.size();
        obs_rd = got_rd.size();
        obs_wr = got_wr.size();
      end else begin
        for (int k = rfend0; k < rsp_fend_seen.size(); k++) begin
          if (!rsp_fend_seen[k]) break;
          taken++;
        end
        for (int i = base; i < base + taken; i++) begin
          foreach (frames[i].elems[j]) begin
            elem_hdr_t h;
            h = frames[i].elems[j].hdr;
            if (obs_rsp >= got_rsp.size() || got_rsp[obs_rsp].rtag != h.rtag) begin
              fail("flood response header lost");
            end else if (rsp_has_data(h)) begin
              for (int sl = h.first_byte[7:5]; sl <= h.last_byte[7:5]; sl++) begin
                if (rdb_data[h.rtag][(sl+got_rsp[obs_rsp].rot)%8] !==
                    frames[i].elems[j].data[sl-h.first_byte[7:5]]) begin
                  fail("flood read data wrong");
                end
              end
            end
            obs_rsp++;
          end
        end
        obs_rsp = got_rsp.size();
        obs_rsp_fend = rsp_fend_seen.size();
      end
      obs_ack = got_ack_in.size();
      base += taken;
      model[src].expected[rsp] = first_seq + base;
      while (!land_pause && land_queue.size() != 0) @(posedge clk);
    end
    if (base < count) fail($sformatf("flood from peer %0d stalled at frame %0d", src, base));
    $display("flood peer %0d %s: %0d frames in %0d rounds", src, rsp ? "rsp" : "req", count, rounds);
    model[src].kind[rsp] = AckAck;
    model[src].nak_sent[rsp] = 0;
    model[src].busy_hold[rsp] = 0;
  endtask

  // -------------------------------------------------------------------------
  // Line rate: full frames of one element mix, paced as the MAC delivers them
  // -------------------------------------------------------------------------

  localparam int unsigned LineBytesPerCycle = 75;
  localparam int unsigned WireOverhead = 24;

  typedef enum {
    MixReads,
    MixWrites,
    MixAtomics,
    MixRequests,
    MixReadRsps,
    MixWriteRsps,
    MixResponses,
    MixSmallReads,
    MixSmallRsps
  } mix_e;

  function automatic elem_t mix_elem(input mix_e mix);
    int unsigned first;
    int unsigned last;
    int unsigned pick;
    random_range(first, last);
    pick = $urandom_range(0, 2);
    if (mix == MixRequests) mix = mix_e'(pick);
    if (mix == MixResponses) mix = (pick == 0) ? MixWriteRsps : MixReadRsps;
    if (mix == MixSmallReads || mix == MixSmallRsps) begin
      first = first & 8'he0;
      last = first + 31;
      mix = (mix == MixSmallReads) ? MixReads : MixReadRsps;
    end
    tag_seed = (tag_seed + 1) % 200;
    unique case (mix)
      MixReads: return make_read($urandom_range(0, 62), first, last);
      MixWrites: return make_write($urandom_range(0, 62), first, last, 0);
      MixAtomics: begin
        first = first & 8'hf8;
        return make_write($urandom_range(0, 62), first, first + 7, 1);
      end
      MixReadRsps: return make_rsp(ElemRdRsp, tag_seed, first, last, RespOkay);
      default: return make_rsp(ElemWrRsp, tag_seed % 128, first, last, RespOkay);
    endcase
  endfunction

  // Each frame is followed by the idle time that the line rate leaves, and by more where the frame
  // would bring one lane more than an element a cycle.
  task automatic line_rate(input int unsigned src, input mix_e mix, input int unsigned count);
    frame_t fs[$];
    outcome_e outs[$];
    int unsigned refused0;
    int unsigned overrun0;
    bit rsp;
    rsp = (mix == MixReadRsps) || (mix == MixWriteRsps) || (mix == MixResponses) ||
        (mix == MixSmallRsps);
    refused0 = refused_count;
    overrun0 = overrun_count;
    for (int i = 0; i < count; i++) begin
      frame_t f;
      f = new_frame(rsp ? ClassRsp : ClassReq, src, model[src].expected[rsp] + i);
      while (1) begin
        f.elems.push_back(mix_elem(mix));
        if (frame_slot_count(f) > MaxFrameSlots) begin
          void'(f.elems.pop_back());
          break;
        end
        // frames of one or two small elements, as when the sender never waits to fill a frame
        if ((mix == MixSmallReads || mix == MixSmallRsps) && f.elems.size() >= $urandom_range(1, 2)) break;
      end
      fs.push_back(f);
    end
    foreach (fs[i]) outs.push_back(predict(fs[i]));
    // frames are checked as they end, so that the target model drains their landing lines
    fork
      foreach (fs[i]) begin
        int unsigned slots;
        int unsigned beats;
        int unsigned reads;
        int unsigned writes;
        int unsigned pace;
        slots = frame_slot_count(fs[i]);
        beats = (slots + 3) / 4;
        reads = 0;
        writes = 0;
        foreach (fs[i].elems[k]) begin
          if (fs[i].elems[k].hdr.kind == ElemRdReq) reads++;
          else if (!rsp) writes++;
        end
        pace = (slots * SlotBytes + WireOverhead + LineBytesPerCycle - 1) / LineBytesPerCycle;
        if (!rsp && reads > pace) pace = reads;
        if (!rsp && writes > pace) pace = writes;
        if (rsp && fs[i].elems.size() + 1 > pace) pace = fs[i].elems.size() + 1;
        send(fs[i], 0);
        frames_sent++;
        @(negedge clk);
        mac.tvalid = 1'b0;
        if (pace > beats + 1) repeat (pace - beats - 1) @(negedge clk);
      end
      foreach (fs[i]) begin
        int unsigned waited;
        waited = 0;
        while ((rsp ? rsp_fend_seen.size() <= obs_rsp_fend : fend_seen.size() <= obs_fend) &&
               waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        @(posedge clk);
        if (outs[i] != OutAccept) fail($sformatf("line rate frame %0d predicted %s", i, outs[i].name()));
        check_frame(fs[i], outs[i]);
      end
    join
    repeat (50) @(posedge clk);
    if (obs_rd != got_rd.size() || obs_wr != got_wr.size()) fail("extra elements pushed");
    if (obs_fend != fend_seen.size()) fail("extra fend");
    if (obs_rsp != got_rsp.size()) fail("extra response headers");
    if (refused_count != refused0) fail($sformatf("%s: frames refused at line rate", mix.name()));
    if (overrun_count != overrun0) fail($sformatf("%s: response frames overrun at line rate", mix.name()));
    while (!land_pause && land_queue.size() != 0) @(posedge clk);
    $display("line rate %s: %0d frames from peer %0d", mix.name(), count, src);
  endtask

  // -------------------------------------------------------------------------
  // Response bursts: answers of a whole tag pool at the MAC model's pace
  // -------------------------------------------------------------------------

  localparam int MacCreditCap = 256;
  localparam int unsigned DenseFrameSizes[8] = '{1, 2, 3, 5, 8, 16, 23, 46};
  localparam int unsigned BacklogRoundTrip = 64;
  bit rdb_check_off = 0;
  localparam int MacBytesPerCycle = 75;
  int unsigned peak_items = 0;
  int unsigned peak_ring = 0;
  int unsigned lane_lost = 0;

  // sampled between edges, where the flops and the lane's outputs are settled
  always @(negedge clk iff rst_n) begin
    if (dut.u_rsp_queue.count_q > peak_items) peak_items = dut.u_rsp_queue.count_q;
    if (dut.u_rspdata.count_q > peak_ring) peak_ring = dut.u_rspdata.count_q;
    if (dut.u_elem.p1_valid_q && !rsp_hdr_valid) begin
      lane_lost++;
      if (trace) $display("[%0d]   lane lost: p1 start %0d elem %0d end %0d send %0d block %0d p2_end %0d wait %0d busy %0d",
          cycle, dut.u_elem.p1_q.is_start, dut.u_elem.p1_q.is_elem, dut.u_elem.p1_q.is_end, dut.u_elem.p1_q.send,
          dut.u_elem.p1_block, dut.u_elem.p2_end, dut.u_elem.rsp_wait_q, dut.u_elem.rsp_busy_i);
    end
  end

  // Beats of a frame go back to back, and a frame starts once the credit, which grows by the
  // wire's bytes a cycle, is positive again, as in the top-level MAC model.
  task automatic send_paced(input frame_t fs[$], input int unsigned overhead = WireOverhead);
    int credit;
    credit = MacCreditCap;
    foreach (fs[i]) begin
      slot_t slots[$];
      int unsigned n;
      frame_slots(fs[i], slots);
      n = slots.size();
      while (credit <= 0) begin
        @(negedge clk);
        mac.tvalid = 1'b0;
        credit = (credit + MacBytesPerCycle > MacCreditCap) ? MacCreditCap : credit + MacBytesPerCycle;
      end
      credit -= int'(n * SlotBytes + overhead);
      for (int b = 0; b < (n + 3) / 4; b++) begin
        @(negedge clk);
        mac.tvalid = 1'b1;
        mac.t = '0;
        for (int j = 0; j < 4; j++) begin
          if (b * 4 + j < n) begin
            mac.t.data[SlotW*j+:SlotW] = slots[b*4+j];
            mac.t.keep[SlotBytes*j+:SlotBytes] = '1;
          end
        end
        mac.t.last = (b == (n + 3) / 4 - 1);
        credit = (credit + MacBytesPerCycle > MacCreditCap) ? MacCreditCap : credit + MacBytesPerCycle;
      end
      frames_sent++;
    end
    @(negedge clk);
    mac.tvalid = 1'b0;
  endtask

  // kinds: 0 read answers of the given bytes, 1 write answers, 2 write answers then read answers,
  // 3 read answers then write answers, 4 both in random order
  task automatic rsp_burst(input int unsigned src, input int unsigned kind, input int unsigned bytes,
                           input int unsigned per_frame);
    frame_t fs[$];
    outcome_e outs[$];
    elem_t answers[$];
    int unsigned overrun0;
    int unsigned waited;
    overrun0 = overrun_count;
    peak_items = 0;
    peak_ring = 0;
    lane_lost = 0;
    if (kind == 1 || kind == 2) begin
      for (int t = 0; t < MaxWrTags; t++) answers.push_back(make_rsp(ElemWrRsp, t, 0, 3, RespOkay));
    end
    if (kind == 0 || kind == 2 || kind == 3) begin
      for (int t = 0; t < MaxRdTags; t++) answers.push_back(make_rsp(ElemRdRsp, t, 0, bytes - 1, RespOkay));
    end
    if (kind == 3) begin
      for (int t = 0; t < MaxWrTags; t++) answers.push_back(make_rsp(ElemWrRsp, t, 0, 3, RespOkay));
    end
    if (kind == 4) begin
      // every tag once, in random order, reads of one or two slots or of random length
      for (int t = 0; t < MaxWrTags; t++) answers.push_back(make_rsp(ElemWrRsp, t, 0, 3, RespOkay));
      for (int t = 0; t < MaxRdTags; t++) begin
        int unsigned first;
        int unsigned last;
        first = 32 * $urandom_range(0, 6);
        last = first + 32 * $urandom_range(0, 1) + 31;
        if ($urandom_range(0, 7) == 0) random_range(first, last);
        answers.push_back(make_rsp(ElemRdRsp, t, first, last, RespOkay));
      end
      answers.shuffle();
    end
    while (answers.size() != 0) begin
      frame_t f;
      f = new_frame(ClassRsp, src, model[src].expected[1] + fs.size());
      while (answers.size() != 0 && f.elems.size() < per_frame) begin
        f.elems.push_back(answers[0]);
        if (frame_slot_count(f) > MaxFrameSlots) begin
          void'(f.elems.pop_back());
          break;
        end
        void'(answers.pop_front());
      end
      fs.push_back(f);
    end
    foreach (fs[i]) outs.push_back(predict(fs[i]));
    send_paced(fs);
    waited = 0;
    while (rsp_fend_seen.size() < obs_rsp_fend + fs.size() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    foreach (fs[i]) check_frame(fs[i], outs[i]);
    if (obs_rsp != got_rsp.size()) fail("extra response headers");
    if (overrun_count != overrun0) begin
      fail($sformatf("burst %0d/%0d bytes/%0d a frame: %0d response frames overrun", kind, bytes,
                     per_frame, overrun_count - overrun0));
    end
    $display("MEASURE rx_rsp_burst_%0d_%0d_%0d frames=%0d peak_items=%0d peak_ring=%0d lane_lost=%0d",
             kind, bytes, per_frame, fs.size(), peak_items, peak_ring, lane_lost);
    check_link(src);
  endtask

  // -------------------------------------------------------------------------
  // Answers without data: bursts and a backlog, at the wire's rate
  // -------------------------------------------------------------------------

  // preamble and gap between frames on the wire, the FCS left out so that frames come early
  localparam int unsigned FrameGapBytes = 20;

  function automatic elem_t refused_read(input int unsigned rtag);
    return make_rsp(ElemRdRsp, rtag, 0, 31, (rtag % 2 == 0) ? RespSlvErr : RespDecErr);
  endfunction

  function automatic elem_t data_read(input int unsigned rtag, input int unsigned slots);
    int unsigned first;
    first = 32 * $urandom_range(0, 8 - slots);
    return make_rsp(ElemRdRsp, rtag, first, first + 32 * slots - 1, RespOkay);
  endfunction

  // Answers in frames of up to per_frame, back to back at the wire's rate. Every frame is whole,
  // good and in order, so every one must be taken at its first arrival.
  task automatic dense_burst(input int unsigned src, input elem_t answers[$],
                             input int unsigned per_frame, input string label);
    frame_t fs[$];
    outcome_e outs[$];
    int unsigned overrun0;
    int unsigned waited;
    overrun0 = overrun_count;
    peak_items = 0;
    peak_ring = 0;
    lane_lost = 0;
    while (answers.size() != 0) begin
      frame_t f;
      f = new_frame(ClassRsp, src, model[src].expected[1] + fs.size());
      while (answers.size() != 0 && f.elems.size() < per_frame) begin
        f.elems.push_back(answers[0]);
        if (frame_slot_count(f) > MaxFrameSlots) begin
          void'(f.elems.pop_back());
          break;
        end
        void'(answers.pop_front());
      end
      fs.push_back(f);
    end
    foreach (fs[i]) begin
      outs.push_back(predict(fs[i]));
      if (outs[i] != OutAccept) fail($sformatf("%s: frame %0d predicted %s", label, i, outs[i].name()));
    end
    send_paced(fs, FrameGapBytes);
    waited = 0;
    while (rsp_fend_seen.size() < obs_rsp_fend + fs.size() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    foreach (fs[i]) check_frame(fs[i], outs[i]);
    if (obs_rsp != got_rsp.size()) fail("extra response headers");
    if (overrun_count != overrun0) begin
      fail($sformatf("%s: %0d of %0d whole response frames in order were not taken (overrun)",
                     label, overrun_count - overrun0, fs.size()));
    end
    $display("MEASURE rx_%s frames=%0d peak_items=%0d peak_ring=%0d", label, fs.size(), peak_items,
             peak_ring);
    check_link(src);
  endtask

  task automatic rsp_dense(input int unsigned src);
    elem_t answers[$];

    // the read pool refused, in full frames: 46 a frame five times, then 26
    for (int t = 0; t < MaxRdTags; t++) answers.push_back(refused_read(t));
    dense_burst(src, answers, 46, "dense_refused_46");

    // both pools in one-answer frames, and in frames of other sizes
    foreach (DenseFrameSizes[k]) begin
      answers.delete();
      for (int t = 0; t < MaxWrTags; t++) answers.push_back(make_rsp(ElemWrRsp, t, 0, 3, RespOkay));
      for (int t = 0; t < MaxRdTags; t++) answers.push_back(refused_read(t));
      answers.shuffle();
      dense_burst(src, answers, DenseFrameSizes[k], $sformatf("dense_pools_%0d", DenseFrameSizes[k]));
    end

    // Ring: the lane works through answers without data while answers with data queue behind them
    for (int slots = 1; slots <= 8; slots++) begin
      int unsigned refused;
      refused = (slots < 4) ? 128 : 192;
      answers.delete();
      for (int t = 0; t < MaxWrTags; t++) answers.push_back(make_rsp(ElemWrRsp, t, 0, 3, RespOkay));
      for (int t = 0; t < refused; t++) answers.push_back(refused_read(MaxRdTags - 1 - t));
      for (int t = 0; t < MaxRdTags - refused; t++) answers.push_back(data_read(t, slots));
      dense_burst(src, answers, 46, $sformatf("dense_ring_%0d", slots));
    end
  endtask

  // Closed loop: the peer holds an answer for every tag and sends them at the wire's rate, and each
  // tag that rx hands to complete is issued again and answered again after a short round trip, so
  // that nearly every live answer can wait in rx at once. Read tags are answered with the given
  // data slots (0 for refused reads, 9 for a random size).
  typedef struct {
    int unsigned due;
    bit write;
    int unsigned tag;
  } reissue_t;

  task automatic rsp_backlog(input int unsigned src, input int unsigned slots,
                             input int unsigned per_frame, input int unsigned data_per_frame,
                             input int unsigned total, input int unsigned round_trip,
                             input string label);
    elem_t ready[$];
    reissue_t reissue[$];
    frame_t fs[$];
    outcome_e outs[$];
    int unsigned sent;
    int unsigned overrun0;
    int unsigned seen;
    int unsigned limit;
    bit sending;
    overrun0 = overrun_count;
    peak_items = 0;
    peak_ring = 0;
    for (int t = 0; t < MaxWrTags; t++) ready.push_back(make_rsp(ElemWrRsp, t, 0, 3, RespOkay));
    for (int t = 0; t < MaxRdTags; t++) ready.push_back(refused_read(t));
    ready.shuffle();
    sent = 0;
    seen = got_rsp.size();
    sending = 1;
    fork
      // peer: a frame whenever the wire has room, of whatever answers it holds
      begin
        int credit;
        credit = MacCreditCap;
        while (sent < total) begin
          frame_t f;
          slot_t slots_of[$];
          int unsigned n;
          int unsigned idle;
          idle = 0;
          while ((credit <= 0 || ready.size() == 0) && idle < 2000) begin
            @(negedge clk);
            mac.tvalid = 1'b0;
            credit = (credit + MacBytesPerCycle > MacCreditCap) ? MacCreditCap : credit + MacBytesPerCycle;
            idle++;
          end
          if (ready.size() == 0) begin
            fail($sformatf("%s: no answer came back for 2000 cycles", label));
            break;
          end
          // a frame that holds answers with data takes at most data_per_frame
          f = new_frame(ClassRsp, src, model[src].expected[1]);
          limit = rsp_has_data(ready[0].hdr) ? data_per_frame : per_frame;
          while (ready.size() != 0 && f.elems.size() < limit) begin
            f.elems.push_back(ready[0]);
            if (frame_slot_count(f) > MaxFrameSlots) begin
              void'(f.elems.pop_back());
              break;
            end
            void'(ready.pop_front());
          end
          sent += f.elems.size();
          fs.push_back(f);
          outs.push_back(predict(f));
          frame_slots(f, slots_of);
          n = slots_of.size();
          credit -= int'(n * SlotBytes + FrameGapBytes);
          for (int b = 0; b < (n + 3) / 4; b++) begin
            @(negedge clk);
            mac.tvalid = 1'b1;
            mac.t = '0;
            for (int j = 0; j < 4; j++) begin
              if (b * 4 + j < n) begin
                mac.t.data[SlotW*j+:SlotW] = slots_of[b*4+j];
                mac.t.keep[SlotBytes*j+:SlotBytes] = '1;
              end
            end
            mac.t.last = (b == (n + 3) / 4 - 1);
            credit = (credit + MacBytesPerCycle > MacCreditCap) ? MacCreditCap : credit + MacBytesPerCycle;
          end
          frames_sent++;
        end
        @(negedge clk);
        mac.tvalid = 1'b0;
        sending = 0;
      end
      // fabric: a tag whose answer reached complete is issued again and answered after the round
      // trip. Below 64 cycles the tag's next answer can overwrite its read data before the frame is
      // checked, so the data is not compared then.
      begin
        while (sending) begin
          @(posedge clk);
          while (seen < got_rsp.size()) begin
            cpl_rsp_t g;
            g = got_rsp[seen++];
            reissue.push_back('{
                due: cycle + round_trip + $urandom_range(0, 8),
                write: (g.kind == ElemWrRsp),
                tag: (g.kind == ElemWrRsp) ? int'(g.wtag) : int'(g.rtag)
            });
          end
          while (reissue.size() != 0 && reissue[0].due <= cycle) begin
            reissue_t r;
            r = reissue.pop_front();
            if (r.write) ready.push_back(make_rsp(ElemWrRsp, r.tag, 0, 3, RespOkay));
            else if (slots == 0) ready.push_back(refused_read(r.tag));
            else ready.push_back(data_read(r.tag, (slots > 8) ? $urandom_range(1, 8) : slots));
          end
        end
      end
      // frames are checked as they end, before their tags are answered again
      begin
        int unsigned checked;
        int unsigned waited;
        checked = 0;
        waited = 0;
        while ((sending || checked < fs.size()) && waited < 4000) begin
          if (checked < fs.size() && rsp_fend_seen.size() > obs_rsp_fend) begin
            repeat (2) @(posedge clk);
            check_frame(fs[checked], outs[checked]);
            if (outs[checked] != OutAccept) fail($sformatf("%s: frame %0d predicted %s", label,
                                                           checked, outs[checked].name()));
            checked++;
            waited = 0;
          end else begin
            @(posedge clk);
            waited++;
          end
        end
        if (checked != fs.size()) fail($sformatf("%s: %0d of %0d frames ended", label, checked, fs.size()));
      end
    join
    repeat (10) @(posedge clk);
    if (obs_rsp != got_rsp.size()) fail("extra response headers");
    if (overrun_count != overrun0) begin
      fail($sformatf("%s: %0d of %0d whole response frames in order were not taken (overrun)",
                     label, overrun_count - overrun0, fs.size()));
    end
    $display("MEASURE rx_%s frames=%0d answers=%0d peak_items=%0d peak_ring=%0d", label, fs.size(),
             sent, peak_items, peak_ring);
    check_link(src);
  endtask

  // Another peer fills the lane from empty to just short of the room that a frame needs, and the
  // given frame comes right behind, so that it finds the lane full. Returns the frames of the
  // other peer that were taken.
  task automatic fill_then(input int unsigned other, input frame_t last, output int unsigned taken);
    frame_t fs[$];
    link_state_t ls;
    while (dut.u_rsp_queue.count_q != 0) @(posedge clk);
    for (int i = 0; i < 18; i++) begin
      frame_t f;
      f = new_frame(ClassRsp, other, model[other].expected[1] + i);
      for (int k = 0; k < 46; k++) f.elems.push_back(refused_read(200 + k));
      fs.push_back(f);
    end
    fs.push_back(last);
    send_paced(fs, FrameGapBytes);
    repeat (8) @(posedge clk);
    sample_link(other, ls);
    taken = int'(ls.rsp_seq - 16'(model[other].expected[1]));
    model[other].expected[1] = ls.rsp_seq;
    model[other].nak_sent[1] = (ls.rsp_kind == AckNak);
  endtask

  // More answers than the tags allow, from a go-back-N sender: whole response frames in order
  // that find the lane full cannot be taken, and each such arrival must leave NAK(expected)
  // pending, so that the sender replays at once and never waits for its retransmit timer.
  task automatic rsp_overrun(input int unsigned src, input int unsigned other,
                             input int unsigned count);
    frame_t fs[$];
    int unsigned first_seq;
    int unsigned base;
    int unsigned rounds;
    int unsigned accepts;
    int unsigned overrun0;
    int unsigned fend0;
    int unsigned other_taken;
    link_state_t ls;
    first_seq = model[src].expected[1];
    other_taken = 0;
    overrun0 = overrun_count;
    fend0 = rsp_fend_seen.size();
    for (int i = 0; i < count; i++) begin
      frame_t f;
      f = new_frame(ClassRsp, src, first_seq + i);
      for (int k = 0; k < 46; k++) f.elems.push_back(refused_read(200 + (i * 46 + k) % 56));
      fs.push_back(f);
    end
    base = 0;
    rounds = 0;
    while (base < count && rounds < 100) begin
      frame_t round[$];
      for (int i = base; i < count; i++) round.push_back(fs[i]);
      send_paced(round, FrameGapBytes);
      repeat (8) @(posedge clk);
      sample_link(src, ls);
      rounds++;
      if (trace) $display("[%0d] round %0d: %s(%0d) queue %0d free %0d p1 %0d/%0d wait %0d", cycle, rounds,
          ls.rsp_kind.name(), ls.rsp_seq, dut.u_rsp_queue.count_q, dut.u_rsp_queue.free_o,
          dut.u_elem.p1_valid_q, dut.u_elem.p1_hold, dut.u_elem.rsp_wait_q);
      if (int'(ls.rsp_seq - 16'(first_seq)) < int'(base) ||
          int'(ls.rsp_seq - 16'(first_seq)) > int'(count)) begin
        fail($sformatf("overrun round %0d: expected value %0d outside %0d to %0d", rounds,
                       ls.rsp_seq, first_seq + base, first_seq + count));
        break;
      end
      base = int'(ls.rsp_seq - 16'(first_seq));
      if (base < count && (ls.rsp_kind != AckNak)) begin
        fail($sformatf("overrun round %0d: frame %0d not taken and %s(%0d) presented, not a NAK",
                       rounds, first_seq + base, ls.rsp_kind.name(), ls.rsp_seq));
      end
      if (base == count && (ls.rsp_kind != AckAck)) fail("every frame taken but no ACK presented");

      // After the first round the replay of the NAKed frame finds the lane full again, and it
      // must be NAKed again.
      if (rounds == 1 && base < count) begin
        int unsigned overruns;
        int unsigned taken;
        overruns = overrun_count;
        fill_then(other, fs[base], taken);
        other_taken += taken;
        if (overrun_count == overruns || overrun_src != src) begin
          fail("overrun: the replay found room in the lane");
        end
        sample_link(src, ls);
        if (ls.rsp_kind != AckNak || ls.rsp_seq != 16'(first_seq + base)) begin
          fail($sformatf("overrun: replay of frame %0d overran and %s(%0d) presented", first_seq +
                         base, ls.rsp_kind.name(), ls.rsp_seq));
        end
      end
    end
    if (base < count) fail($sformatf("overrun: stalled at frame %0d", first_seq + base));
    if (overrun_count == overrun0) fail("overrun: the lane never filled, so nothing was checked");
    if (overrun_refused_count == 0) fail("overrun: no in-order frame that overran counted as refused");

    // a duplicate that finds the lane full is acknowledged again
    begin
      frame_t dup;
      int unsigned taken;
      dup = new_frame(ClassRsp, src, first_seq + base - 1);
      dup.elems.push_back(refused_read(200));
      overrun0 = overrun_count;
      fill_then(other, dup, taken);
      other_taken += taken;
    end
    if (overrun_count == overrun0 || overrun_src != src) begin
      fail("overrun: the duplicate found room in the lane");
    end
    if (!ack_pending[src]) fail("overrun: a duplicate that overran was not acknowledged again");
    sample_link(src, ls);
    if (ls.rsp_kind != AckAck || ls.rsp_seq != 16'(first_seq + base)) begin
      fail($sformatf("overrun: duplicate answered %s(%0d), not ACK(%0d)", ls.rsp_kind.name(),
                     ls.rsp_seq, first_seq + base));
    end

    // the lane drains, and every frame was taken exactly once
    repeat (1200) @(posedge clk);
    accepts = 0;
    for (int k = fend0; k < rsp_fend_seen.size(); k++) accepts += rsp_fend_seen[k];
    if (accepts != base + other_taken) begin
      fail($sformatf("overrun: %0d frames accepted at the lane, %0d taken", accepts,
                     base + other_taken));
    end
    if (dut.u_rsp_queue.count_q != 0 || dut.u_rspdata.count_q != 0) fail("overrun: lane not drained");
    $display("MEASURE rx_rsp_overrun frames=%0d rounds=%0d", base, rounds);
    model[src].expected[1] = first_seq + base;
    model[src].nak_sent[1] = 0;
    model[src].kind[1] = AckAck;
    obs_rsp = got_rsp.size();
    obs_rsp_fend = rsp_fend_seen.size();
    obs_ack = got_ack_in.size();
  endtask

  // -------------------------------------------------------------------------
  // Latency probes
  // -------------------------------------------------------------------------

  int unsigned read_latency_max = 0;
  int unsigned fend_latency_max = 0;

  task automatic measure_idle_latency();
    frame_t f;
    outcome_e out;
    int unsigned start_cycle;
    int unsigned read_cycle;
    int unsigned end_cycle;
    int unsigned fend_cycle;
    int unsigned write_cycle;
    guard_hold_off = 1;

    // read header in the first beat
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    f.elems.push_back(make_read(3, 0, 63));
    fork
      begin
        @(negedge clk);
        start_cycle = cycle;
      end
      run_frame(f, out);
      begin
        @(posedge clk iff rd_elem_valid);
        read_cycle = cycle;
      end
    join
    $display("MEASURE rx_read_hdr_to_push_cycles=%0d", read_cycle - start_cycle);
    read_latency_max = read_cycle - start_cycle;

    // single-slot write with its header alone in the last beat
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    f.elems.push_back(make_write(3, 0, 159, 0));
    f.elems.push_back(make_write(3, 0, 31, 0));
    fork
      run_frame(f, out);
      begin
        @(posedge clk iff (mac.tvalid && mac.t.last));
        end_cycle = cycle;
        @(posedge clk iff fdec_valid);
        fend_cycle = cycle;
      end
      begin
        @(posedge clk iff (mac.tvalid && mac.t.last));
        @(posedge clk iff (wr_elem_valid && wr_elem.last_byte == 31));
        write_cycle = cycle;
      end
    join
    $display("MEASURE rx_last_beat_to_fdec_cycles=%0d", fend_cycle - end_cycle);
    $display("MEASURE rx_last_beat_to_last_write_cycles=%0d", write_cycle - end_cycle);
    fend_latency_max = fend_cycle - end_cycle;
    if (write_cycle > fend_cycle) fail("write in the last beat pushed after its frame decision");

    // one write alone in one beat, as the smallest write frame
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    f.elems.push_back(make_write(3, 0, 31, 0));
    fork
      run_frame(f, out);
      begin
        @(posedge clk iff (mac.tvalid && mac.t.last));
        end_cycle = cycle;
        @(posedge clk iff fdec_valid);
        fend_cycle = cycle;
      end
    join
    $display("MEASURE rx_single_beat_to_fdec_cycles=%0d", fend_cycle - end_cycle);
    if (fend_cycle - end_cycle > fend_latency_max) fend_latency_max = fend_cycle - end_cycle;

    // the same write behind 28 reads
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    for (int k = 0; k < 28; k++) f.elems.push_back(make_read(3, 0, 63));
    f.elems.push_back(make_write(3, 0, 31, 0));
    fork
      run_frame(f, out);
      begin
        @(posedge clk iff (mac.tvalid && mac.t.last));
        end_cycle = cycle;
        @(posedge clk iff fdec_valid);
        fend_cycle = cycle;
      end
    join
    $display("MEASURE rx_last_beat_to_fdec_after_28_reads_cycles=%0d", fend_cycle - end_cycle);
    if (fend_cycle - end_cycle > fend_latency_max) fend_latency_max = fend_cycle - end_cycle;
    guard_hold_off = 0;
    if (read_latency_max > 4) fail($sformatf("read header to push took %0d cycles", read_latency_max));
    if (fend_latency_max > 3) fail($sformatf("last beat to frame decision took %0d cycles", fend_latency_max));
  endtask

  // -------------------------------------------------------------------------
  // Read headers past the first beat
  // -------------------------------------------------------------------------

  // The requirements give 8 cycles from the beat with a read header to ARVALID at idle, and the
  // target issues a read two cycles after its push, which leaves rx 6.
  localparam int unsigned ReadPushBudget = 6;
  int unsigned beat_read_latency_max = 0;

  typedef enum int unsigned {
    AheadSmallWrites,
    AheadMixedWrites,
    AheadReadAndWrites
  } ahead_e;

  function automatic elem_t ahead_elem(input ahead_e ahead);
    int unsigned first;
    int unsigned last;
    if (ahead == AheadSmallWrites) begin
      first = $urandom_range(0, 7) * 32;
      return make_write(3, first, first + $urandom_range(0, 31), 0);
    end
    random_range(first, last);
    if ($urandom_range(0, 3) == 0) begin
      first = first & 8'hf8;
      return make_write(3, first, first + 7, 1);
    end
    return make_write(3, first, last, 0);
  endfunction

  // One read whose header lands in the given beat, behind writes and atomics, with the frame's
  // beats back to back and the node idle before it
  task automatic probe_read_in_beat(input int unsigned beat, input ahead_e ahead);
    frame_t f;
    outcome_e out;
    elem_t read;
    int unsigned start_cycle;
    int unsigned push_cycle;
    int unsigned latency;

    for (int tries = 0; tries < 200; tries++) begin
      f = new_frame(ClassReq, 1, model[1].expected[0]);
      if (ahead == AheadReadAndWrites) f.elems.push_back(make_read(3, 0, 31));
      while (frame_slot_count(f) < beat * SlotsPerBeat) f.elems.push_back(ahead_elem(ahead));
      if (frame_slot_count(f) < (beat + 1) * SlotsPerBeat && frame_slot_count(f) < MaxFrameSlots) break;
    end
    if (frame_slot_count(f) / SlotsPerBeat != beat) begin
      fail($sformatf("no frame puts a read header in beat %0d", beat));
      return;
    end
    read = make_read(3, 64, 127);
    f.elems.push_back(read);
    if (frame_slot_count(f) + 3 <= MaxFrameSlots && $urandom_range(0, 1)) begin
      f.elems.push_back(make_write(3, 0, 31, 0));
    end

    fork
      begin
        @(negedge clk);
        start_cycle = cycle;
      end
      run_frame(f, out);
      begin
        @(posedge clk iff (rd_elem_valid && rd_elem.rtag == read.hdr.rtag));
        push_cycle = cycle;
      end
    join
    if (out != OutAccept) fail($sformatf("read latency frame for beat %0d not accepted", beat));
    latency = push_cycle - (start_cycle + beat);
    if (trace) $display("read in beat %0d behind %s: pushed after %0d cycles", beat, ahead.name(), latency);
    if (latency > beat_read_latency_max) beat_read_latency_max = latency;
    if (latency > ReadPushBudget) begin
      fail($sformatf("read header in beat %0d behind %s pushed %0d cycles after its beat", beat,
                     ahead.name(), latency));
    end
  endtask

  task automatic measure_read_by_beat(input int unsigned rounds);
    guard_hold_off = 1;
    for (int r = 0; r < rounds; r++) begin
      for (int a = 0; a <= AheadReadAndWrites; a++) begin
        for (int b = 1; b < MaxFrameBeats; b++) probe_read_in_beat(b, ahead_e'(a));
      end
    end
    guard_hold_off = 0;
    $display("MEASURE rx_read_hdr_past_beat0_to_push_max_cycles=%0d", beat_read_latency_max);
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    frame_t f;
    outcome_e out;
    link_state_t ls;
    string test;
    int unsigned seed;
    int unsigned frames;

    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("frames=%d", frames)) frames = 400;

    cfg = '0;
    cfg.link_en = 1'b1;
    cfg.own_peer = PeerW'(OwnPeer);
    cfg.mac_prefix = MacPrefix;
    cfg.etype = EType;
    cfg.incarnation = OwnInc;
    mac = '0;
    link_peer = '0;
    ack_sent_valid = 1'b0;
    ack_sent_peer = '0;
    peer_down_valid = 1'b0;
    peer_down_peer = '0;
    rsp_hdr_ok = 1'b0;
    foreach (model[p]) model[p] = '{default: 0, kind: '{AckAck, AckAck}};
    foreach (peer_sess_tb[p]) peer_sess_tb[p] = {16'h0200 + 16'(p), 4'd0};
    foreach (pend_entries[i]) begin
      pend_entries[i] = 0;
      pend_units[i] = '{0, 0};
      pend_hazards[i] = 0;
      pend_rdq[i] = 0;
      pend_wrq[i] = 0;
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // sessions: first contact from peers 1 and 2, echo not yet valid
    for (int p = 1; p <= 2; p++) begin
      f = new_frame(ClassCtrl, p, 0);
      f.echo_valid = 0;
      run_frame(f, out);
      if (out != OutEcho) fail("first control frame should need an answer");
    end
    if (answers.size() != 2) fail("sess_answer not pulsed for new sessions");
    if (restarts.size() != 0) fail("sess_restart pulsed for a first session");
    if (sess_up[1] || sess_up[2]) fail("session up before a correct echo");
    for (int p = 1; p <= 2; p++) begin
      f = new_frame(ClassCtrl, p, 0);
      run_frame(f, out);
    end
    if (!sess_up[1] || !sess_up[2]) fail("session not up after a correct echo");

    measure_idle_latency();
    check_link(1);

    if (test == "all" || test == "read_beats") begin
      measure_read_by_beat((test == "read_beats") ? 8 : 1);
      check_link(1);
    end

    // directed: reads and writes of every line shape, then replays and faults
    f = new_frame(ClassReq, 2, 0);
    f.elems.push_back(make_write(4, 0, 255, 0));
    f.elems.push_back(make_read(4, 32, 95));
    f.elems.push_back(make_write(4, 96, 160, 0));
    f.elems.push_back(make_write(4, 200, 210, 1));
    f.elems.push_back(make_read(63, 0, 0));
    run_frame(f, out);
    check_link(2);

    run_frame(f, out);
    if (out != OutDup) fail("replayed frame should be a duplicate");
    check_link(2);

    f = new_frame(ClassReq, 2, 3);
    f.elems.push_back(make_read(4, 0, 255));
    run_frame(f, out);
    f.seq = 4;
    run_frame(f, out);
    check_link(2);

    f = new_frame(ClassReq, 2, 1);
    f.elems.push_back(make_read(4, 0, 255));
    f.elems.push_back(make_write(4, 64, 127, 0));
    f.fcs_bad = 1;
    run_frame(f, out);
    f.fcs_bad = 0;
    f.elem_crc_bad = 2;
    run_frame(f, out);
    f.elem_crc_bad = 0;
    f.cut_slots = 4;
    run_frame(f, out);
    f.cut_slots = 0;
    rsv_hazards = 0;
    run_frame(f, out);
    if (out != OutBusy) fail("frame without hazard entries should be refused busy");
    if (last_refusal.src != PeerW'(2) || last_refusal.reads != 1 || last_refusal.writes != 1 ||
        last_refusal.atomics != 0) begin
      fail("refusal does not name the frame's source and elements");
    end
    check_link(2);
    rsv_hazards = 64;
    f.seq = 2;
    run_frame(f, out);
    check_link(2);
    run_frame(f, out);
    check_link(2);

    // response frame: read data, a write response, an error, an unknown tag
    f = new_frame(ClassRsp, 1, 0);
    f.elems.push_back(make_rsp(ElemRdRsp, 10, 0, 255, RespOkay));
    f.elems.push_back(make_rsp(ElemWrRsp, 11, 0, 3, RespOkay));
    f.elems.push_back(make_rsp(ElemRdRsp, 12, 64, 100, RespOkay));
    f.elems.push_back(make_rsp(ElemRdRsp, 13, 0, 10, RespSlvErr));
    f.elems.push_back(make_rsp(ElemRdRsp, 210, 32, 63, RespOkay));
    f.elems.push_back(make_rsp(ElemAtRsp, 14, 8, 15, RespOkay));
    run_frame(f, out);
    check_link(1);

    // response frames without data between two with data, back to back, so that a later frame's
    // beats sit in the ring while an earlier frame still waits for its end
    begin
      frame_t burst[$];
      outcome_e outs[$];
      int unsigned seq;
      seq = model[1].expected[1];
      for (int k = 0; k < 6; k++) begin
        f = new_frame(ClassRsp, 1, seq + k);
        if (k == 0 || k == 5) begin
          for (int e = 0; e < 4; e++) f.elems.push_back(make_rsp(ElemRdRsp, 20 + 4 * k + e, 0, 255, RespOkay));
        end else begin
          for (int e = 0; e < 3; e++) f.elems.push_back(make_rsp(ElemWrRsp, 30 + 4 * k + e, 0, 3, RespOkay));
        end
        burst.push_back(f);
      end
      run_frames(burst, outs);
      foreach (outs[k]) if (outs[k] != OutAccept) fail("response burst frame not accepted");
      check_link(1);
    end

    // frames dropped at the link checks leave no trace
    for (int k = 1; k <= 4; k++) begin
      f = new_frame(ClassReq, 1, model[1].expected[0]);
      f.elems.push_back(make_read(4, 0, 255));
      f.link_fault = k;
      run_frame(f, out);
      if (out != OutLinkDrop) fail("link fault not predicted");
    end
    cfg.link_en = 1'b0;
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    f.elems.push_back(make_read(4, 0, 255));
    run_frame(f, out);
    cfg.link_en = 1'b1;
    check_link(1);

    // an unknown kind or a reversed byte range with a good CRC is malformed
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    f.elems.push_back(make_read(4, 0, 255));
    f.elems.push_back(make_read(4, 0, 255));
    f.bad_kind = 2;
    run_frame(f, out);
    if (out != OutLost) fail("malformed frame not predicted lost");
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    f.elems.push_back(make_read(4, 100, 50));
    run_frame(f, out);
    f.elems[0] = make_read(4, 50, 100);
    run_frame(f, out);
    check_link(1);

    // every frame number busy: the frame is refused before it starts
    fnum_all_busy = 1;
    fnum_busy = '1;
    f = new_frame(ClassReq, 1, model[1].expected[0]);
    f.elems.push_back(make_read(4, 0, 255));
    run_frame(f, out);
    if (out != OutRefused) fail("frame with no frame number should be refused");
    check_link(1);
    fnum_all_busy = 0;
    fnum_busy = '0;
    run_frame(f, out);
    if (out != OutAccept) fail("resent frame should be accepted");

    // sessions: a newer session restarts the streams, an older one is stale, a wrong echo is answered
    restarts.delete();
    answers.delete();
    peer_sess_tb[2] = peer_sess_tb[2] + 1;
    f = new_frame(ClassReq, 2, 0);
    f.elems.push_back(make_read(4, 0, 31));
    run_frame(f, out);
    if (out != OutAccept) fail("first frame of a newer session should be accepted");
    if (restarts.size() != 1 || restarts[0] != 2) fail("sess_restart not pulsed once for peer 2");
    if (answers.size() != 1) fail("newer session not answered");
    check_link(2);
    f = new_frame(ClassReq, 2, 1);
    f.src_sess = peer_sess_tb[2] - 1;
    f.elems.push_back(make_read(4, 0, 31));
    run_frame(f, out);
    if (out != OutStale) fail("older session should be stale");
    f = new_frame(ClassReq, 2, 1);
    f.echo_sess = f.echo_sess + 1;
    f.elems.push_back(make_read(4, 0, 31));
    run_frame(f, out);
    if (out != OutEcho) fail("wrong echo should be answered");
    if (answers.size() != 2) fail("wrong echo not answered");
    @(negedge clk);
    peer_down_valid = 1'b1;
    peer_down_peer = PeerW'(2);
    @(negedge clk);
    peer_down_valid = 1'b0;
    model[2].restart++;
    for (int k = 0; k < 2; k++) begin
      model[2].expected[k] = 0;
      model[2].nak_sent[k] = 0;
      model[2].busy_hold[k] = 0;
      model[2].kind[k] = AckAck;
    end
    if (sess_up[2]) fail("session still up after peer down");
    f = new_frame(ClassReq, 2, 0);
    f.echo_sess = f.echo_sess - 1;
    f.elems.push_back(make_read(4, 0, 31));
    run_frame(f, out);
    if (out != OutEcho) fail("old echo after peer down should be answered");
    f = new_frame(ClassReq, 2, 0);
    f.elems.push_back(make_read(4, 0, 31));
    run_frame(f, out);
    if (out != OutAccept || !sess_up[2]) fail("session with the new restart count not taken up");
    check_link(2);

    // frames whose last slot is cut short: discarded and counted, then taken when replayed whole
    if (test == "trunc") begin
      frame_t cuts[$];
      int unsigned trunc0;
      f = new_frame(ClassReq, 1, 0);
      f.elems.push_back(make_write(4, 0, 31, 0));
      f.cut_bytes = 104;
      cuts.push_back(f);
      f.cut_bytes = 97;
      cuts.push_back(f);
      f.cut_bytes = 127;
      cuts.push_back(f);
      f = new_frame(ClassReq, 1, 0);
      f.elems.push_back(make_write(4, 0, 7, 1));
      f.cut_bytes = 104;
      cuts.push_back(f);
      f = new_frame(ClassReq, 1, 0);
      f.elems.push_back(make_read(4, 0, 255));
      f.elems.push_back(make_write(4, 64, 191, 0));
      f.cut_bytes = 6 * SlotBytes + 20;
      cuts.push_back(f);
      f = new_frame(ClassReq, 1, 0);
      f.elems.push_back(make_read(4, 0, 31));
      f.elems.push_back(make_read(4, 32, 63));
      f.cut_bytes = 2 * SlotBytes + 10;
      cuts.push_back(f);
      f = new_frame(ClassRsp, 1, 0);
      f.elems.push_back(make_rsp(ElemRdRsp, 40, 0, 31, RespOkay));
      f.cut_bytes = 72;
      cuts.push_back(f);
      f = new_frame(ClassRsp, 1, 0);
      f.elems.push_back(make_rsp(ElemAtRsp, 41, 8, 15, RespOkay));
      f.cut_bytes = 95;
      cuts.push_back(f);
      f = new_frame(ClassRsp, 1, 0);
      for (int e = 0; e < 23; e++) f.elems.push_back(make_rsp(ElemRdRsp, 50 + e, 0, 31, RespOkay));
      f.cut_bytes = 46 * SlotBytes + 5;
      cuts.push_back(f);
      foreach (cuts[i]) begin
        f = cuts[i];
        f.seq = model[1].expected[f.fclass == ClassRsp];
        trunc0 = trunc_count;
        run_frame(f, out);
        if (out != OutLost) fail("cut frame not predicted lost");
        if (trunc_count != trunc0 + 1) begin
          fail($sformatf("cut frame %0d (%0d bytes) not counted as truncated", i, f.cut_bytes));
        end
        check_link(1);
        f.cut_bytes = 0;
        run_frame(f, out);
        if (out != OutAccept) fail("replay of a cut frame not predicted accepted");
        check_link(1);
      end

      // padding cut short after the last element is harmless
      f = new_frame(ClassReq, 1, model[1].expected[0]);
      f.elems.push_back(make_read(4, 0, 31));
      f.cut_bytes = 2 * SlotBytes + 20;
      trunc0 = trunc_count;
      run_frame(f, out);
      if (out != OutAccept || trunc_count != trunc0) fail("frame with short padding not taken");
      f = new_frame(ClassRsp, 1, model[1].expected[1]);
      f.elems.push_back(make_rsp(ElemWrRsp, 42, 0, 3, RespOkay));
      f.cut_bytes = 2 * SlotBytes + 1;
      run_frame(f, out);
      if (out != OutAccept || trunc_count != trunc0) fail("response frame with short padding not taken");
      check_link(1);
    end

    // every answer of a tag pool back to back in full or small response frames
    if (test == "rsp_burst") begin
      rsp_burst(1, 0, 32, 23);
      for (int n = 1; n <= 6; n++) rsp_burst(1, 0, 32, n);
      rsp_burst(2, 1, 4, 46);
      rsp_burst(2, 2, 32, 46);
      rsp_burst(1, 3, 32, 46);
      repeat (6) rsp_burst(2, 4, 0, 46);
      rsp_burst(1, 0, 64, 46);
      rsp_burst(2, 0, 256, 46);
    end

    // answers without data faster than the lane takes them, and a backlog of every live answer
    if (test == "rsp_dense") rsp_dense(1);
    if (test == "rsp_overrun") rsp_overrun(2, 1, 40);
    if (test == "rsp_backlog") begin
      rsp_backlog(1, 0, 46, 46, 3000, BacklogRoundTrip, "backlog_refused_46");
      rsp_backlog(2, 1, 4, 4, 3000, BacklogRoundTrip, "backlog_32_4");
      rsp_backlog(1, 1, 23, 23, 3000, BacklogRoundTrip, "backlog_32_23");
      rsp_backlog(2, 9, 46, 46, 3000, BacklogRoundTrip, "backlog_mixed_46");
      rdb_check_off = 1;
      rsp_backlog(1, 1, 4, 4, 3000, 0, "backlog_32_4_at_once");
      rsp_backlog(2, 1, 46, 46, 3000, 0, "backlog_32_46_at_once");
      rsp_backlog(1, 9, 8, 8, 3000, 0, "backlog_mixed_8_at_once");
      rsp_backlog(2, 1, 46, 2, 3000, 0, "backlog_32_2_at_once");
      rsp_backlog(1, 3, 46, 1, 3000, 0, "backlog_96_1_at_once");
      rdb_check_off = 0;
    end

    // floods: full frames back to back from peers 3 and 4, with a go-back-N sender
    if (test == "all" || test == "flood") begin
      for (int p = 3; p <= 4; p++) begin
        f = new_frame(ClassCtrl, p, 0);
        f.echo_valid = 0;
        run_frame(f, out);
        f = new_frame(ClassCtrl, p, 0);
        run_frame(f, out);
      end
      flood(3, 0, 24, 8, 0);
      flood(3, 0, 24, 8, 1);
      flood(4, 1, 24, 8, 0);
      flood(4, 1, 24, 8, 1);
      land_pause = 1;
      fork
        flood(3, 0, 24, 6, 1);
        begin
          repeat (600) @(posedge clk);
          land_pause = 0;
        end
      join
      check_link(3);
      check_link(4);
    end

    // every element mix at line rate, nothing refused for rx's own space
    if (test == "all" || test == "line_rate") begin
      for (int p = 3; p <= 4; p++) begin
        if (!sess_up[p]) begin
          f = new_frame(ClassCtrl, p, 0);
          f.echo_valid = 0;
          run_frame(f, out);
          f = new_frame(ClassCtrl, p, 0);
          run_frame(f, out);
        end
      end
      for (int m = 0; m <= MixSmallRsps; m++) line_rate(3 + m % 2, mix_e'(m), (m >= MixSmallReads) ? 60 : 12);
      check_link(3);
      check_link(4);
    end

    // random traffic with faults, two sources, frames back to back
    if (test == "all" || test == "random") begin
      rsv_wr_queue = 64;
      for (int n = 0; n < frames;) begin
        frame_t burst[$];
        outcome_e outs[$];
        int unsigned len;
        bit refuse;
        burst.delete();
        len = $urandom_range(1, 4);
        refuse = ($urandom_range(0, 19) == 0);
        gap_max = $urandom_range(0, 1) ? 0 : 2;
        for (int b = 0; b < len; b++, n++) begin
          int unsigned src;
          int unsigned c;
          int unsigned kind;
          int unsigned next_seq;
          src = $urandom_range(1, 2);
          c = $urandom_range(0, 3) == 0;
          kind = $urandom_range(0, 99);
          // the sequence number the sender would use next, assuming earlier frames of the burst
          next_seq = model[src].expected[c];
          foreach (burst[k]) begin
            if (burst[k].src == src && (burst[k].fclass == ClassRsp) == c) next_seq = burst[k].seq + 1;
          end
          f = new_frame(c ? ClassRsp : ClassReq, src, next_seq);
          if (kind < 8) f.seq = next_seq - 1;
          else if (kind < 14) f.seq = next_seq + $urandom_range(1, 3);
          while (1) begin
            elem_t e;
            int unsigned first;
            int unsigned last;
            int unsigned pick;
            random_range(first, last);
            pick = $urandom_range(0, 9);
            if (c) begin
              tag_seed = (tag_seed + 1) % 256;
              if (pick < 5) e = make_rsp(ElemRdRsp, tag_seed, first, last, RespOkay);
              else if (pick < 8) e = make_rsp(ElemWrRsp, tag_seed % 128, first, last, RespOkay);
              else if (pick < 9) e = make_rsp(ElemRdRsp, tag_seed, first, last, RespDecErr);
              else begin
                e = make_rsp(ElemAtRsp, tag_seed, first, last, RespOkay);
                if ($urandom_range(0, 1)) e.hdr.atop = 6'b010000;
              end
            end else begin
              if (pick < 5) e = make_read($urandom_range(0, 63), first, last);
              else e = make_write($urandom_range(0, 63), first, last, pick == 9);
            end
            f.elems.push_back(e);
            if (frame_slot_count(f) > MaxFrameSlots) begin
              void'(f.elems.pop_back());
              break;
            end
            if ($urandom_range(0, 5) == 0) break;
          end
          if (kind >= 14 && kind < 18) f.fcs_bad = 1;
          if (kind >= 18 && kind < 21) begin
            f.cut_slots = $urandom_range(2, frame_slot_count(f) - 1);
            f.fcs_bad = 1;
          end
          if (kind >= 21 && kind < 23 && f.elems.size() > 0) begin
            f.elem_crc_bad = $urandom_range(1, f.elems.size());
          end
          burst.push_back(f);
        end
        if (refuse) rsv_hazards = 0;
        run_frames(burst, outs);
        rsv_hazards = 64;
        if ($urandom_range(0, 2) == 0) check_link(burst[0].src);
      end
    end

    // reset in the middle of a flood, then a frame in the first cycle after reset
    if (test == "all" || test == "reset") begin
      f = new_frame(ClassCtrl, 3, 0);
      f.echo_valid = 0;
      run_frame(f, out);
      f = new_frame(ClassCtrl, 3, 0);
      run_frame(f, out);
      fork
        begin : traffic
          flood(3, 0, 24, 8, 1);
        end
        begin
          repeat ($urandom_range(20, 200)) @(posedge clk);
          disable traffic;
        end
      join
      @(negedge clk);
      rst_n = 1'b0;
      mac.tvalid = 1'b1;
      repeat (3) @(negedge clk);
      if (mac_rsp.tready) fail("tready high in reset");
      foreach (model[p]) model[p] = '{default: 0, kind: '{AckAck, AckAck}};
      got_rd.delete();
      got_wr.delete();
      got_order.delete();
      got_rsp.delete();
      got_ack_in.delete();
      fend_seen.delete();
      fdec_open.delete();
      rsp_fend_seen.delete();
      land_queue.delete();
      answers.delete();
      restarts.delete();
      {obs_fend, obs_rd, obs_wr, obs_rsp, obs_rsp_fend, obs_ack} = '0;
      rsv_entries = 256;
      rsv_units = '{128, 128};
      rsv_hazards = 64;
      rsv_rd_queue = 64;
      rsv_wr_queue = 64;
      foreach (pend_entries[i]) begin
        pend_entries[i] = 0;
        pend_units[i] = '{0, 0};
        pend_hazards[i] = 0;
        pend_rdq[i] = 0;
        pend_wrq[i] = 0;
      end
      fnum_busy = '0;
      decided = '{default: 0};
      mac.tvalid = 1'b0;
      // the first beat sits at the port in the cycle that reset ends
      f = new_frame(ClassCtrl, 1, 0);
      f.echo_valid = 0;
      first_after_reset = 1;
      rst_n = 1'b1;
      send(f);
      repeat (30) @(posedge clk);
      if (answers.size() != 1) fail("frame in the first cycle after reset not taken");
      f = new_frame(ClassCtrl, 1, 0);
      run_frame(f, out);
      if (!sess_up[1]) fail("session not up after reset");
      f = new_frame(ClassReq, 1, 0);
      f.elems.push_back(make_write(4, 0, 255, 0));
      f.elems.push_back(make_read(4, 0, 255));
      run_frame(f, out);
      if (out != OutAccept) fail("first request frame after reset not accepted");
      check_link(1);
    end

    // drain landing reads and compare free lines with the reset count
    repeat (200) @(posedge clk);
    if (land_queue.size() != 0) fail("landing reads left over");
    if (dut.u_land.free_o[0] + dut.u_land.free_o[1] != LandLines) begin
      fail($sformatf("landing lines leaked: %0d free", dut.u_land.free_o[0] + dut.u_land.free_o[1]));
    end

    $display("frames sent %0d, accepted %0d, landing lines read %0d, pending bits raised %0d",
             frames_sent, frames_accepted, land_lines_read, pending_rises);
    if (refusal_count != refused_count) begin
      fail($sformatf("%0d refusals to the target for %0d frames refused", refusal_count,
                     refused_count));
    end
    if (errors == 0) $display("PASS tb_rx");
    else $fatal(1, "FAIL tb_rx: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "FAIL tb_rx: watchdog");
  end

endmodule
