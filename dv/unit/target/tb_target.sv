// Unit testbench of hsk_target with its own model of rx, tx, the landing buffer and HBM
`timescale 1ns / 1ps

module tb_target;
  import hsk_pkg::*;

  localparam hsk_cfg_t Cfg = DefaultCfg;
  localparam int unsigned Units = Cfg.NumRspUnits;
  localparam int unsigned UnitsPerLine = Units / LinesPerBlock;
  localparam int unsigned WrEntries = Cfg.NumRspEntries - Cfg.NumRspUnits;
  localparam int unsigned BlocksPerSource = 12;
  localparam int unsigned ErrorBlock = 7;
  localparam realtime Period = 3ns;
  localparam realtime Skew = 1ns;

  // Knobs
  int unsigned num_frames = 300;
  int unsigned max_elems = 12;
  int unsigned discard_pct = 12;
  int unsigned guard_fail_pct = 5;
  int unsigned hbm_ready_pct = 70;
  int unsigned hbm_min_lat = 3;
  int unsigned hbm_max_lat = 40;
  int unsigned tx_ready_pct = 70;
  int unsigned tx_dummy_pct = 25;
  int unsigned land_ready_pct = 80;
  int unsigned restart_pct = 0;
  int unsigned late_restart_pct = 0;
  int unsigned read_pct = 55;
  int unsigned atomic_pct = 12;
  int unsigned gap_pct = 25;
  int unsigned tx_lane_pct = 60;
  bit small_only = 0;
  int read_line = -1;
  bit hbm_id_hold = 0;
  int unsigned num_sources = 4;
  int reset_at = -1;
  bit hbm_stray = 0;
  int unsigned busy_backoff = 256;
  int unsigned rtx_timeout = 2048;
  int unsigned claim_frames = 0;
  int unsigned early_pct = 30;
  bit abandon_head = 0;
  bit debug = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #(Period / 2) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  hbm_req_t hbm_req;
  hbm_rsp_t hbm_rsp;
  logic rd_elem_valid;
  tgt_rd_elem_t rd_elem;
  logic wr_elem_valid;
  tgt_wr_elem_t wr_elem;
  logic fend_valid;
  tgt_fend_t fend;
  logic early_valid;
  tgt_fend_t early;
  logic decide_valid;
  tgt_fend_t decide;
  logic [PeerW-1:0] decide_src;
  tgt_rsv_t rsv;
  logic land_rd_valid;
  logic [LandLineW-1:0] land_rd_line;
  logic land_rd_ready;
  land_line_t land_rd_data;
  logic rsp_valid;
  logic rsp_ready;
  rsp_desc_t rsp;
  logic [SlotsPerBlock-1:0] rsb_rd_valid;
  logic [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit;
  logic [SlotsPerBlock-1:0][SlotW-1:0] rsb_rd_data;
  logic rsp_release_valid;
  logic [RspUnitW-1:0] rsp_release_unit;
  peer_event_t abandon;
  tgt_claim_t claim;
  tgt_refusal_t refusal;
  csr_cfg_t cfg;
  tgt_count_t count;
  logic [2**EpochW-1:0] epoch_busy;
  logic guard_fault_valid;
  fault_t guard_fault;

  hsk_target #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .hbm_req_o(hbm_req),
      .hbm_rsp_i(hbm_rsp),
      .rd_elem_valid_i(rd_elem_valid),
      .rd_elem_i(rd_elem),
      .wr_elem_valid_i(wr_elem_valid),
      .wr_elem_i(wr_elem),
      .fdec_valid_i(decide_valid),
      .fdec_i(decide),
      .fdec_src_i(decide_src),
      .fend_valid_i(fend_valid),
      .fend_i(fend),
      .rsv_o(rsv),
      .claim_o(claim),
      .refusal_i(refusal),
      .land_rd_valid_o(land_rd_valid),
      .land_rd_line_o(land_rd_line),
      .land_rd_ready_i(land_rd_ready),
      .land_rd_data_i(land_rd_data),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o(rsp),
      .rsb_rd_valid_i(rsb_rd_valid),
      .rsb_rd_unit_i(rsb_rd_unit),
      .rsb_rd_data_o(rsb_rd_data),
      .rsp_release_valid_i(rsp_release_valid),
      .rsp_release_unit_i(rsp_release_unit),
      .abandon_i(abandon),
      .cfg_i(cfg),
      .epoch_busy_o(epoch_busy),
      .guard_fault_valid_o(guard_fault_valid),
      .guard_fault_o(guard_fault),
      .count_o(count)
  );

  // The decision for a frame goes with its frame end, unless the rx model sends it early, before
  // the last elements are pushed.
  assign decide_valid = early_valid || fend_valid;
  assign decide = early_valid ? early : fend;

  // source of the frame that last took each frame number, which rx sends with the decision
  int fnum_src[NumFnums];
  assign decide_src = PeerW'(fnum_src[decide.fnum]);

  // -------------------------------------------------------------------------
  // Reference model
  // -------------------------------------------------------------------------

  typedef logic [7:0] block_bytes_t[BlockBytes];

  // one request element as the model sees it
  typedef struct {
    req_kind_e kind;
    int src;
    int part;
    int block;
    int first_byte;
    int last_byte;
    logic [5:0] atop;
    bit guard_ok;
    int epoch;
    int wtag;
    int wgen;
    int rtag;
    int rgen;
    logic [BlockBytes-1:0] mask;
    block_bytes_t data;
    block_bytes_t expect_data;
    logic [1:0] expect_status;
    int fnum;
    longint push_cycle;
  } elem_t;

  logic [7:0] model_mem[longint];
  logic [7:0] hbm_mem[longint];

  elem_t frame_ops[$];
  elem_t expected[string];
  int outstanding_reads[int];
  int expect_ar[string];
  int expect_aw[string];
  int access_epochs[string][$];
  int epoch_checks = 0;
  int expect_fault[string];
  int responses_seen = 0;
  int responses_expected = 0;
  int frames_accepted = 0;
  int frames_discarded = 0;
  int restart_dropped = 0;
  int late_restarts = 0;
  int abandon_offers = 0;
  bit tx_take_all = 0;
  int reserve_fails = 0;
  int early_decisions = 0;

  // Cover counts, read off the design's own events; they steer the knobs and check nothing.
  int cover_parked = 0;
  int cover_r_stall = 0;
  int cover_atomic_wait = 0;
  int cover_drained_reads = 0;
  int cover_pairs = 0;
  int cover_whole_wait = 0;
  int cover_fnum_reuse = 0;
  int hbm_r_held = 0;
  int hbm_b_held = 0;
  int min_hbm_held = 0;
  longint traffic_cycles = 0;
  int ar_count = 0;
  int aw_count = 0;
  int rsp_count = 0;
  bit traffic_on = 0;
  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      traffic_cycles++;
      if (hbm_req.ar_valid && hbm_rsp.ar_ready) ar_count++;
      if (hbm_req.aw_valid && hbm_rsp.aw_ready) aw_count++;
      if (rsp_valid && rsp_ready) rsp_count++;
    end
  end

  // R and B offered while the target holds its ready low
  always @(posedge clk) begin
    if (rst_n) begin
      if (hbm_rsp.r_valid && !hbm_req.r_ready) hbm_r_held++;
      if (hbm_rsp.b_valid && !hbm_req.b_ready) hbm_b_held++;
    end
  end
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_rd.do_park) cover_parked++;
      if (dut.u_rd.r_head_valid && !dut.u_rd.r_head_pop) cover_r_stall++;
      if (dut.u_rd.do_drop) cover_drained_reads++;
      // a frame number opened again while entries of its last frame are still at HBM
      if (rd_elem_valid && dut.u_frames.state_q[rd_elem.fnum] == 0) begin
        for (int e = 0; e < $size(dut.u_rsp.used_q); e++) begin
          if (dut.u_rsp.used_q[e] && dut.u_rsp.live_q[e] && dut.u_rsp.ended_q[e] &&
              dut.u_rsp.fnum_q[e] == rd_elem.fnum) begin
            cover_fnum_reuse++;
            break;
          end
        end
      end
      // a read of both lines waits for a whole word while each line has a unit free
      if (dut.u_rd.alloc_valid_o && !dut.u_rd.alloc_ready_i && !dut.u_rsp.atomic_alloc_wait_i &&
          dut.u_rsp.u_pool.read_kind == 2'd2 && dut.u_rsp.u_pool.kind_ready[0] && dut.u_rsp.u_pool.kind_ready[1]) begin
        cover_whole_wait++;
      end
      if (dut.u_wr.q_valid[0] && dut.u_wr.q_elem[0].is_atomic && !dut.u_wr.eligible[0] &&
          dut.u_wr.fnum_accept_i[dut.u_wr.q_elem[0].fnum]) begin
        cover_atomic_wait++;
      end
    end
  end

  // stray HBM answers counted by the design
  int stray_counted = 0;
  always @(posedge clk) begin
    if (rst_n) stray_counted += int'(count.stray_r) + int'(count.stray_b);
  end

  function automatic logic [7:0] init_byte(longint addr);
    return 8'(addr * 29 + (addr >> 8) * 7 + 8'h5a);
  endfunction

  function automatic logic [7:0] model_byte(longint addr);
    if (model_mem.exists(addr)) return model_mem[addr];
    return init_byte(addr);
  endfunction

  function automatic logic [7:0] hbm_byte(longint addr);
    if (hbm_mem.exists(addr)) return hbm_mem[addr];
    return init_byte(addr);
  endfunction

  function automatic logic [7:0] apply_byte(logic [5:0] atop, logic [7:0] old, logic [7:0] operand);
    if (atop == 6'b0) return operand;
    if (atop == AtopSwap) return operand;
    return old ^ operand;
  endfunction

  function automatic string rsp_key(elem_kind_e kind, int src, int wtag, int wgen, int rtag,
                                    int rgen);
    if (kind == ElemRdRsp) return $sformatf("r%0d.%0d.%0d", src, rtag, rgen);
    return $sformatf("w%0d.%0d.%0d", src, wtag, wgen);
  endfunction

  function automatic string access_key(int src, int part, longint addr, int len, int atop);
    return $sformatf("%0d.%0d.%0h.%0d.%0d", src, part, addr, len, atop);
  endfunction

  function automatic bit returns_data(elem_t e);
    return (e.kind == ReqRead) || ((e.kind == ReqAtomic) && (e.atop[5:4] != AtopStore));
  endfunction

  // an AtomicStore is answered with a write response
  function automatic elem_kind_e response_kind(elem_t e);
    if (e.kind == ReqRead) return ElemRdRsp;
    return returns_data(e) ? ElemAtRsp : ElemWrRsp;
  endfunction

  // the block as the element will see it: memory plus the earlier elements of its frame
  function automatic void frame_view(int block, output block_bytes_t view);
    for (int i = 0; i < BlockBytes; i++) view[i] = model_byte(longint'(block) * BlockBytes + i);
    foreach (frame_ops[k]) begin
      if (frame_ops[k].guard_ok && frame_ops[k].kind != ReqRead && frame_ops[k].block == block) begin
        for (int i = 0; i < BlockBytes; i++) begin
          if (frame_ops[k].mask[i])
            view[i] = apply_byte(frame_ops[k].atop, view[i], frame_ops[k].data[i]);
        end
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // rx model: frames of elements, landing buffer
  // -------------------------------------------------------------------------

  land_line_t land_mem[LandLines];
  bit land_busy[LandLines];
  int land_free_count = LandLines;
  int wseq_tag = 0;
  int rseq_tag = 0;
  int epoch_now = 0;

  function automatic int alloc_land_line();
    for (int l = 0; l < LandLines; l++) begin
      int idx;
      idx = (l + wseq_tag * 37) % LandLines;
      if (!land_busy[idx]) begin
        land_busy[idx] = 1'b1;
        land_free_count--;
        return idx;
      end
    end
    $error("tb: no landing line");
    return 0;
  endfunction

  function automatic int pick_block(int src, bit for_write);
    int idx;
    for (int tries = 0; tries < 20; tries++) begin
      idx = $urandom_range(BlocksPerSource - 1);
      if (!for_write || !outstanding_reads.exists((src << 8) | idx)) return (src << 8) | idx;
    end
    return -1;
  endfunction

  function automatic logic [1:0] hbm_status(int block);
    return ((block & 8'hff) == ErrorBlock) ? RespSlvErr : RespOkay;
  endfunction

  // Build one element; returns 0 if no block is free for a write
  function automatic bit make_elem(int src, int fnum, int force_kind, output elem_t e);
    int pick;
    int slot;
    pick = $urandom_range(99);
    e = '{kind: ReqRead, default: 0};
    e.src = src;
    e.part = $urandom_range(MaxParts - 1);
    e.fnum = fnum;
    fnum_src[fnum] = src;
    e.epoch = epoch_now;
    e.guard_ok = ($urandom_range(99) >= guard_fail_pct);
    e.kind = (pick < read_pct) ? ReqRead : ((pick < 100 - atomic_pct) ? ReqWrite : ReqAtomic);
    if (force_kind >= 0) begin
      e.kind = req_kind_e'(force_kind);
      e.guard_ok = 1'b1;
    end
    e.block = pick_block(src, e.kind != ReqRead);
    if (e.block < 0) return 1'b0;
    if (e.kind == ReqAtomic) begin
      int size;
      slot = $urandom_range(SlotsPerBlock - 1);
      size = 1 << $urandom_range(5);
      e.first_byte = slot * SlotBytes + $urandom_range(SlotBytes / size - 1) * size;
      e.last_byte = e.first_byte + size - 1;
      pick = $urandom_range(2);
      e.atop = (pick == 0) ? AtopSwap : ((pick == 1) ? 6'b100010 : 6'b010010);
    end else begin
      e.first_byte = $urandom_range(BlockBytes - 1);
      e.last_byte  = $urandom_range(BlockBytes - 1, e.first_byte);
      if ($urandom_range(3) == 0) e.last_byte = e.first_byte;
      // small accesses stay within one slot
      if (small_only) e.last_byte = e.first_byte | (SlotBytes - 1);
      // reads confined to one line of their blocks
      if (read_line >= 0 && e.kind == ReqRead) begin
        e.first_byte = read_line * StrbW + (e.first_byte % StrbW);
        e.last_byte  = read_line * StrbW + (e.last_byte % StrbW);
        if (e.last_byte < e.first_byte) e.last_byte = e.first_byte;
      end
    end
    for (int i = 0; i < BlockBytes; i++) begin
      e.data[i] = 8'($urandom);
      e.mask[i] = (i >= e.first_byte) && (i <= e.last_byte) &&
          ((e.kind == ReqAtomic) || (i == e.first_byte) || (i == e.last_byte) || ($urandom_range(
          7) != 0));
    end
    if (e.kind == ReqRead) begin
      e.rtag = rseq_tag % MaxRdTags;
      e.rgen = (rseq_tag / MaxRdTags) % 4;
      rseq_tag++;
    end else begin
      e.wtag = wseq_tag % MaxWrTags;
      e.wgen = (wseq_tag / MaxWrTags) % 4;
      e.rtag = rseq_tag % MaxRdTags;
      e.rgen = (rseq_tag / MaxRdTags) % 4;
      wseq_tag++;
      if (returns_data(e)) rseq_tag++;
    end
    e.expect_status = !e.guard_ok ? RespSlvErr : hbm_status(e.block);
    return 1'b1;
  endfunction

  // response units an element is charged: one in each 128-byte line a read touches, and a whole
  // word for an atomic
  function automatic logic [LinesPerBlock-1:0] units_of(elem_t e);
    if (e.kind == ReqWrite) return '0;
    if (e.kind == ReqAtomic) return '1;
    return unit_lines(ByteIdxW'(e.first_byte), ByteIdxW'(e.last_byte));
  endfunction

  function automatic bit units_free(tgt_rsv_t view, logic [LinesPerBlock-1:0] lines, int count);
    for (int h = 0; h < LinesPerBlock; h++) begin
      if (lines[h] && int'(view.rsp_units[h]) < count) return 1'b0;
    end
    return 1'b1;
  endfunction

  // room for a write or atomic and a read pushed in the same cycle
  // A source other than the claimant sees the counts less the claimant's share.
  function automatic bit can_reserve_pair(elem_t e);
    bit data_atomic;
    tgt_rsv_t view;
    view = rsv_for_src(rsv, claim, PeerW'(e.src));
    data_atomic = returns_data(e);
    return view.rsp_entries >= 2 && units_free(view, '1, data_atomic ? 2 : 1) && view.rd_queue != 0;
  endfunction

  function automatic bit can_reserve(elem_t e);
    int lines;
    tgt_rsv_t view;
    view  = rsv_for_src(rsv, claim, PeerW'(e.src));
    lines = (e.last_byte / StrbW) - (e.first_byte / StrbW) + 1;
    case (e.kind)
      ReqRead:
      return view.rsp_entries != 0 && units_free(view, units_of(e), 1) && view.rd_queue != 0;
      ReqWrite:
      return view.rsp_entries != 0 && view.hazards != 0 && view.wr_queue != 0 &&
          land_free_count >= lines;
      default:
      return view.rsp_entries != 0 && units_free(
          view, units_of(e), 1
      ) && view.hazards != 0 && view.wr_queue != 0 && land_free_count >= lines;
    endcase
  endfunction

  // refused frame report, elements counted by kind up to and including the one that failed
  function automatic tgt_refusal_t refusal_of(int src, elem_t ops[$]);
    tgt_refusal_t r;
    r = '0;
    r.valid = 1'b1;
    r.src = PeerW'(src);
    foreach (ops[k]) begin
      logic [LinesPerBlock-1:0] lines;
      if (ops[k].kind == ReqRead) r.reads++;
      else if (ops[k].kind == ReqWrite) r.writes++;
      else r.atomics++;
      lines = units_of(ops[k]);
      for (int h = 0; h < LinesPerBlock; h++) r.line_units[h] += FrameElemW'(lines[h]);
    end
    return r;
  endfunction

  task automatic push_elem(ref elem_t e);
    block_bytes_t view;
    frame_view(e.block, view);
    e.expect_data = view;
    e.push_cycle  = cycle;
    if (e.kind == ReqRead) begin
      rd_elem = '0;
      rd_elem.fnum = FnumW'(e.fnum);
      rd_elem.src = PeerW'(e.src);
      rd_elem.part = PartW'(e.part);
      rd_elem.rtag = RdTagW'(e.rtag);
      rd_elem.rgen = GenW'(e.rgen);
      rd_elem.block = 32'(e.block);
      rd_elem.first_byte = 8'(e.first_byte);
      rd_elem.last_byte = 8'(e.last_byte);
      rd_elem.guard_ok = e.guard_ok;
      rd_elem.epoch = EpochW'(e.epoch);
      rd_elem_valid = 1'b1;
      if (e.guard_ok) begin
        string k;
        k = access_key(
            e.src,
            e.part,
            longint'(e.block) * BlockBytes + (e.first_byte / StrbW) * StrbW,
            (e.last_byte / StrbW) - (e.first_byte / StrbW),
            0
        );
        if (expect_ar.exists(k)) expect_ar[k]++;
        else expect_ar[k] = 1;
        access_epochs[{"R", k}].push_back(e.epoch);
      end
      outstanding_reads[e.block] = outstanding_reads.exists(e.block) ?
          outstanding_reads[e.block] + 1 : 1;
    end else begin
      wr_elem = '0;
      wr_elem.fnum = FnumW'(e.fnum);
      wr_elem.src = PeerW'(e.src);
      wr_elem.part = PartW'(e.part);
      wr_elem.is_atomic = (e.kind == ReqAtomic);
      wr_elem.wtag = WrTagW'(e.wtag);
      wr_elem.wgen = GenW'(e.wgen);
      wr_elem.rtag = RdTagW'(e.rtag);
      wr_elem.rgen = GenW'(e.rgen);
      wr_elem.block = 32'(e.block);
      wr_elem.first_byte = 8'(e.first_byte);
      wr_elem.last_byte = 8'(e.last_byte);
      wr_elem.atop = e.atop;
      wr_elem.asize = 3'($clog2(e.last_byte - e.first_byte + 1));
      wr_elem.guard_ok = e.guard_ok;
      wr_elem.epoch = EpochW'(e.epoch);
      for (int k = 0; k < LinesPerBlock; k++) begin
        if ((e.first_byte / StrbW <= k) && (k <= e.last_byte / StrbW)) begin
          int line;
          line = alloc_land_line();
          wr_elem.line_used[k] = 1'b1;
          wr_elem.line[k] = LandLineW'(line);
          for (int b = 0; b < StrbW; b++) begin
            land_mem[line].data[8*b+:8] = e.data[k*StrbW+b];
            land_mem[line].strb[b] = e.mask[k*StrbW+b];
          end
        end
      end
      wr_elem_valid = 1'b1;
      if (returns_data(e)) begin
        outstanding_reads[e.block] = outstanding_reads.exists(e.block) ?
            outstanding_reads[e.block] + 1 : 1;
      end
    end
    frame_ops.push_back(e);
    if (debug) begin
      $display("%0d push %s src %0d fnum %0d block %0h bytes %0d..%0d ok %0d w%0d r%0d", cycle,
               e.kind.name(), e.src, e.fnum, e.block, e.first_byte, e.last_byte, e.guard_ok,
               e.wtag, e.rtag);
    end
  endtask

  function automatic void release_outstanding(elem_t e);
    if (returns_data(e) && outstanding_reads.exists(e.block)) begin
      outstanding_reads[e.block]--;
      if (outstanding_reads[e.block] == 0) outstanding_reads.delete(e.block);
    end
  endfunction

  // frame end: commit or forget the frame's elements, whose answers are dropped when the frame's
  // source has been abandoned since its acceptance
  function automatic void end_frame(bit accept, bit answered = 1);
    foreach (frame_ops[k]) begin
      elem_t e;
      e = frame_ops[k];
      if (accept) begin
        elem_kind_e rkind;
        if (e.guard_ok && e.kind != ReqRead) begin
          string ak;
          for (int i = 0; i < BlockBytes; i++) begin
            longint addr;
            addr = longint'(e.block) * BlockBytes + i;
            if (e.mask[i]) model_mem[addr] = apply_byte(e.atop, model_byte(addr), e.data[i]);
          end
          if (e.kind == ReqAtomic) begin
            ak = access_key(e.src, e.part, longint'(e.block) * BlockBytes + e.first_byte, 0,
                            int'(e.atop));
          end else begin
            ak = access_key(
                e.src,
                e.part,
                longint'(e.block) * BlockBytes + (e.first_byte / StrbW) * StrbW,
                (e.last_byte / StrbW) - (e.first_byte / StrbW),
                0
            );
          end
          if (expect_aw.exists(ak)) expect_aw[ak]++;
          else expect_aw[ak] = 1;
          access_epochs[{"W", ak}].push_back(e.epoch);
        end
        if (!answered) begin
          release_outstanding(e);
          restart_dropped++;
          continue;
        end
        if (!e.guard_ok) begin
          string fk;
          fk = $sformatf("%0d.%0d.%0h", e.part, e.src,
                         longint'(e.block) * BlockBytes + e.first_byte);
          if (expect_fault.exists(fk)) expect_fault[fk]++;
          else expect_fault[fk] = 1;
        end
        rkind = response_kind(e);
        expected[rsp_key(rkind, e.src, e.wtag, e.wgen, e.rtag, e.rgen)] = e;
        responses_expected++;
      end else begin
        release_outstanding(e);
      end
    end
    frame_ops.delete();
  endfunction

  // Frame driver
  int fnum_next = 0;
  bit gen_done = 0;

  task automatic run_frame();
    int src;
    int count;
    bit accept;
    bit reserve_failed;
    int fnum;
    bit decided;
    bit cut;
    bit cut_now;
    tgt_refusal_t frame_refusal;

    frame_refusal = '0;
    fnum = fnum_next;
    while (rsv.fnum_busy[fnum]) @(posedge clk);
    fnum_next = (fnum_next + 1) % NumFnums;
    src = $urandom_range(num_sources - 1);
    fnum_src[fnum] = src;
    count = $urandom_range(max_elems, 1);
    accept = ($urandom_range(99) >= discard_pct);
    reserve_failed = 0;
    decided = 0;
    cut = 0;

    @(posedge clk);
    #(Skew);
    for (int k = 0; k < count; k++) begin
      elem_t e;
      elem_t pair;
      bit paired;
      tgt_rsv_t view;
      // Decide early only where the last pushes are sure to find room.
      view = rsv_for_src(rsv, claim, PeerW'(src));
      if (!decided && k + 2 >= count && $urandom_range(
              99
          ) < early_pct && view.rsp_entries >= 6 && units_free(
              view, '1, 6
          ) && view.hazards >= 6 && view.rd_queue >= 6 && view.wr_queue >= 6 &&
              land_free_count >= 12) begin
        decided = 1;
        early_valid = 1'b1;
        early = '{fnum: FnumW'(fnum), accept: accept};
        end_frame(accept);
        early_decisions++;
        if ($urandom_range(1) == 0) begin
          @(posedge clk);
          #(Skew);
          early_valid = 1'b0;
        end
      end
      // With LATE_RESTART_PCT the frame's source can be abandoned after its acceptance, in the
      // cycle of one of its last pushes, as when rx still holds the frame's elements in its lanes.
      cut_now = decided && accept && !cut && !early_valid && $urandom_range(99) < late_restart_pct;
      if (cut_now) begin
        abandon = '{valid: 1'b1, peer: PeerW'(src)};
        cut = 1;
        late_restarts++;
      end
      if (!make_elem(src, fnum, -1, e)) begin
        if (cut_now) begin
          @(posedge clk);
          end_abandon(src);
        end
        continue;
      end
      // A read may ride with a write in one cycle; the write counts as the older one.
      paired = (e.kind != ReqRead) && (k + 1 < count) && ($urandom_range(3) == 0) &&
          make_elem(src, fnum, ReqRead, pair);
      // The free counts seen now include every push up to the last cycle.
      if (!can_reserve(e) || (paired && !can_reserve_pair(e))) begin
        elem_t refused_ops[$];
        refused_ops = frame_ops;
        refused_ops.push_back(e);
        if (paired) refused_ops.push_back(pair);
        frame_refusal  = refusal_of(src, refused_ops);
        reserve_failed = 1;
        reserve_fails++;
        break;
      end
      push_elem(e);
      if (paired) begin
        pair.guard_ok = ($urandom_range(99) >= guard_fail_pct);
        pair.expect_status = !pair.guard_ok ? RespSlvErr : hbm_status(pair.block);
        push_elem(pair);
        k++;
        cover_pairs++;
      end
      if (decided) end_frame(accept, !cut);
      @(posedge clk);
      if (cut_now) begin
        end_abandon(src);
      end else begin
        #(Skew);
      end
      rd_elem_valid = 1'b0;
      wr_elem_valid = 1'b0;
      early_valid   = 1'b0;
      if ($urandom_range(99) < gap_pct) begin
        repeat ($urandom_range(
            3, 1
        )) begin
          @(posedge clk);
          #(Skew);
        end
      end
    end

    // an abandonment raised with a push that did not fit
    if (abandon.valid) begin
      @(posedge clk);
      end_abandon(src);
    end

    if (reserve_failed) accept = 0;
    repeat ($urandom_range(2)) @(posedge clk);
    #(Skew);
    early_valid = 1'b0;
    fend_valid = 1'b1;
    fend = '{fnum: FnumW'(fnum), accept: accept};
    refusal = frame_refusal;
    if (debug) $display("%0d fend fnum %0d accept %0d", cycle, fnum, accept);
    end_frame(accept, !cut);
    if (accept) frames_accepted++;
    else frames_discarded++;
    @(posedge clk);
    #(Skew);
    fend_valid = 1'b0;
    refusal = '0;
    @(posedge clk);
  endtask

  // Landing buffer reads: grant now, data next cycle, the grant frees the line
  always @(posedge clk) begin
    if (rst_n && land_rd_valid && land_rd_ready) begin
      if (!land_busy[land_rd_line]) begin
        $error("tb: landing line %0d read while free", land_rd_line);
        errors++;
      end
      land_busy[land_rd_line] <= 1'b0;
      land_free_count <= land_free_count + 1;
      land_rd_data <= land_mem[land_rd_line];
    end else begin
      land_rd_data <= '{default: 'x};
    end
    #(Skew);
    land_rd_ready = ($urandom_range(99) < land_ready_pct);
  end

  // -------------------------------------------------------------------------
  // HBM model
  // -------------------------------------------------------------------------

  typedef struct {
    int id;
    longint addr;
    int beats;
    int sent;
    longint due;
    logic [1:0] resp;
    logic [7:0] data[256];
  } rburst_t;

  typedef struct {
    int id;
    logic [1:0] resp;
    longint due;
  } bresp_t;

  rburst_t r_inflight[$];
  bresp_t b_queue[$];
  hbm_aw_t aw_queue[$];
  hbm_w_t w_queue[$];
  bit r_presenting = 0;
  int r_cur = 0;
  int b_cur = -1;

  function automatic bit id_busy_before(int idx);
    for (int k = 0; k < idx; k++) if (r_inflight[k].id == r_inflight[idx].id) return 1;
    return 0;
  endfunction

  function automatic bit b_id_busy_before(int idx);
    for (int k = 0; k < idx; k++) if (b_queue[k].id == b_queue[idx].id) return 1;
    return 0;
  endfunction

  function automatic void check_user(logic [HbmUserW-1:0] user, logic [HbmIdW-1:0] id, bit is_read);
    if (!is_read && int'(user[HbmUserW-1-:PeerW]) != int'(id[PeerW-1:0])) begin
      $error("tb: HBM AxUSER source %0d does not match ID %0h", user[HbmUserW-1-:PeerW], id);
      errors++;
    end
  endfunction

  // An access reaching HBM must be counted in flight under the guard epoch it was checked in. Reads
  // of discarded frames leave their epochs behind unmatched, so any queued epoch of the same access
  // that is busy will do.
  function automatic void check_epoch(string k);
    if (!access_epochs.exists(k) || access_epochs[k].size() == 0) return;
    epoch_checks++;
    foreach (access_epochs[k][i]) begin
      if (epoch_busy[access_epochs[k][i]]) begin
        access_epochs[k].delete(i);
        return;
      end
    end
    $error("tb: access %s reached HBM with its epoch idle (busy %b)", k, epoch_busy);
    errors++;
  endfunction

  // execute a complete write or atomic
  task automatic execute_write(hbm_aw_t aw);
    logic [7:0] old_line[256];
    logic [1:0] resp;
    int src;
    bit data_atomic;
    src = int'(aw.id[PeerW-1:0]);
    resp = hbm_status(int'(aw.addr >> ByteIdxW));
    data_atomic = (aw.atop != 0) && (aw.atop[5:4] != AtopStore);
    for (int beat = 0; beat <= int'(aw.len); beat++) begin
      hbm_w_t w;
      logic [StrbW-1:0] lanes;
      w = w_queue.pop_front();
      if (w.last != (beat == int'(aw.len))) begin
        $error("tb: HBM W last flag wrong on beat %0d of id %0h", beat, aw.id);
        errors++;
      end
      for (int b = 0; b < StrbW; b++) begin
        lanes[b] = (aw.atop == 0) ||
            ((longint'(b) >= (aw.addr % StrbW)) && (longint'(b) < (aw.addr % StrbW) + (1 << aw.size)));
      end
      if ((w.strb & ~lanes) != '0) begin
        $error("tb: HBM W strobes %0h outside the atomic at %0h size %0d", w.strb, aw.addr,
               aw.size);
        errors++;
      end
      for (int b = 0; b < StrbW; b++) begin
        longint addr;
        addr = (aw.addr / StrbW) * StrbW + beat * StrbW + b;
        old_line[beat*StrbW+b] = hbm_byte(addr);
        if (w.strb[b]) hbm_mem[addr] = apply_byte(aw.atop, hbm_byte(addr), w.data[8*b+:8]);
      end
    end
    b_queue.push_back('{id: int'(aw.id), resp: resp,
                      due: cycle + $urandom_range(hbm_max_lat, hbm_min_lat)});
    if (data_atomic) begin
      rburst_t rb;
      rb.id = int'(aw.id);
      rb.addr = (aw.addr / StrbW) * StrbW;
      rb.beats = int'(aw.len) + 1;
      rb.sent = 0;
      rb.due = cycle + $urandom_range(hbm_max_lat, hbm_min_lat);
      rb.resp = resp;
      rb.data = old_line;
      r_inflight.push_back(rb);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // AR
      if (hbm_req.ar_valid && hbm_rsp.ar_ready) begin
        string   k;
        rburst_t rb;
        hbm_ar_t ar;
        ar = hbm_req.ar;
        if (!ar.id[HbmIdW-1] || ar.size != 3'd7 || ar.burst != BurstIncr || ar.len > 1 ||
            ar.addr[6:0] != 0) begin
          $error("tb: bad HBM AR id %0h addr %0h len %0d", ar.id, ar.addr, ar.len);
          errors++;
        end
        k = access_key(int'(ar.user[HbmUserW-1-:PeerW]), int'(ar.user[PartW-1:0]), ar.addr,
                       int'(ar.len), 0);
        if (!expect_ar.exists(k) || expect_ar[k] == 0) begin
          $error("tb: unexpected HBM read %s", k);
          errors++;
        end else begin
          expect_ar[k]--;
          check_epoch({"R", k});
        end
        // every response unit has a read ID of its own
        begin
          int same_id;
          same_id = 0;
          foreach (r_inflight[i]) if (r_inflight[i].id == int'(ar.id)) same_id++;
          if (same_id != 0) begin
            $error("tb: HBM read ID %0h issued with %0d reads outstanding", ar.id, same_id);
            errors++;
          end
        end
        rb.id = int'(ar.id);
        rb.addr = ar.addr;
        rb.beats = int'(ar.len) + 1;
        rb.sent = 0;
        rb.due = cycle + $urandom_range(hbm_max_lat, hbm_min_lat);
        rb.resp = hbm_status(int'(ar.addr >> ByteIdxW));
        for (int i = 0; i < rb.beats * StrbW; i++) rb.data[i] = hbm_byte(ar.addr + i);
        r_inflight.push_back(rb);
        if (debug) $display("%0d AR id %0h addr %0h len %0d", cycle, ar.id, ar.addr, ar.len);
      end

      // AW and W
      if (hbm_req.aw_valid && hbm_rsp.aw_ready) begin
        string   k;
        hbm_aw_t aw;
        aw = hbm_req.aw;
        // atomics are one beat at their own address and size, writes whole lines
        if (aw.id[HbmIdW-1] || aw.burst != BurstIncr || ((aw.atop == 0) ?
            (aw.size != 3'd7 || aw.len > 1 || aw.addr[6:0] != 0) :
            (aw.size > 3'd5 || aw.len != 0 || (aw.addr & ((1 << aw.size) - 1)) != 0))) begin
          $error("tb: bad HBM AW id %0h addr %0h len %0d", aw.id, aw.addr, aw.len);
          errors++;
        end
        if ((aw.atop != 0) != (aw.id[HbmIdW-2] == 1'b1)) begin
          $error("tb: HBM AW atop %0h with id %0h", aw.atop, aw.id);
          errors++;
        end
        check_user(aw.user, aw.id, 0);
        k = access_key(
          int'(aw.user[HbmUserW-1-:PeerW]),
          int'(aw.user[PartW-1:0]),
          aw.addr,
          int'(aw.len),
          int'(aw.atop)
        );
        if (!expect_aw.exists(k) || expect_aw[k] == 0) begin
          $error("tb: unexpected HBM write %s", k);
          errors++;
        end else begin
          expect_aw[k]--;
          check_epoch({"W", k});
        end
        aw_queue.push_back(aw);
        if (debug)
          $display(
              "%0d AW id %0h addr %0h len %0d atop %0h", cycle, aw.id, aw.addr, aw.len, aw.atop
          );
      end
      if (hbm_req.w_valid && hbm_rsp.w_ready) w_queue.push_back(hbm_req.w);
      while (aw_queue.size() > 0 && w_queue.size() > int'(aw_queue[0].len)) begin
        execute_write(aw_queue.pop_front());
      end

      // R
      if (hbm_rsp.r_valid && hbm_req.r_ready) begin
        r_inflight[r_cur].sent++;
        if (r_inflight[r_cur].sent == r_inflight[r_cur].beats) r_inflight.delete(r_cur);
        r_presenting = 0;
      end

      // B
      if (hbm_rsp.b_valid && hbm_req.b_ready) begin
        b_queue.delete(b_cur);
        b_cur = -1;
      end
    end

    #(Skew);
    hbm_rsp.ar_ready = ($urandom_range(99) < hbm_ready_pct);
    // an HBM network that holds a read until the last read of its ID has returned
    if (hbm_id_hold && hbm_req.ar_valid) begin
      foreach (r_inflight[i]) begin
        if (r_inflight[i].id == int'(hbm_req.ar.id)) hbm_rsp.ar_ready = 1'b0;
      end
    end
    hbm_rsp.aw_ready = ($urandom_range(99) < hbm_ready_pct);
    hbm_rsp.w_ready  = ($urandom_range(99) < hbm_ready_pct);

    // R: any due burst, beats of one ID in order, bursts of different IDs interleaved
    if (!r_presenting) begin
      int candidates[$];
      candidates.delete();
      foreach (r_inflight[i]) begin
        if (r_inflight[i].due <= cycle && !id_busy_before(i)) candidates.push_back(i);
      end
      if (candidates.size() > 0 && $urandom_range(99) < hbm_ready_pct) begin
        r_cur = candidates[$urandom_range(candidates.size()-1)];
        r_presenting = 1;
      end
    end
    if (r_presenting) begin
      hbm_rsp.r_valid = 1'b1;
      hbm_rsp.r.id = HbmIdW'(r_inflight[r_cur].id);
      hbm_rsp.r.resp = r_inflight[r_cur].resp;
      hbm_rsp.r.last = (r_inflight[r_cur].sent + 1 == r_inflight[r_cur].beats);
      for (int b = 0; b < StrbW; b++) begin
        hbm_rsp.r.data[8*b+:8] = r_inflight[r_cur].data[r_inflight[r_cur].sent*StrbW+b];
      end
    end else begin
      hbm_rsp.r_valid = 1'b0;
      hbm_rsp.r = '{default: 'x};
    end

    // B: in order per ID
    if (b_cur < 0) begin
      int candidates[$];
      candidates.delete();
      foreach (b_queue[i]) begin
        if (b_queue[i].due <= cycle && !b_id_busy_before(i)) candidates.push_back(i);
      end
      if (candidates.size() > 0 && $urandom_range(99) < hbm_ready_pct) begin
        b_cur = candidates[$urandom_range(candidates.size()-1)];
      end
    end
    if (b_cur >= 0) begin
      hbm_rsp.b_valid = 1'b1;
      hbm_rsp.b.id = HbmIdW'(b_queue[b_cur].id);
      hbm_rsp.b.resp = b_queue[b_cur].resp;
    end else begin
      hbm_rsp.b_valid = 1'b0;
      hbm_rsp.b = '{default: 'x};
    end
  end

  // -------------------------------------------------------------------------
  // tx model: takes responses, reads their data, releases units
  // -------------------------------------------------------------------------

  typedef struct {
    int unit;
    logic [SlotsPerBlock-1:0] todo;
    block_bytes_t data;
    string key;
  } data_job_t;

  data_job_t jobs[$];
  logic [SlotsPerBlock-1:0] lanes_read_q = '0;
  int release_pending = -1;
  int lanes_used;

  always @(posedge clk) begin
    if (rst_n) begin
      // Sessions: once a peer's streams are abandoned, nothing it was owed may be taken, and tx
      // takes under the new stream from the abandonment's own cycle on.
      if (rsp_valid && rsp_ready && abandon.valid && rsp.peer == abandon.peer) begin
        $error("tb: answer to source %0d taken in the cycle of its abandonment", rsp.peer);
        errors++;
      end

      // response handshake
      if (rsp_valid && rsp_ready) begin
        string k;
        elem_t e;
        k = rsp_key(rsp.kind, int'(rsp.peer), int'(rsp.wtag), int'(rsp.wgen), int'(rsp.rtag),
                    int'(rsp.rgen));
        if (!expected.exists(k)) begin
          $error("tb: unexpected response %s", k);
          errors++;
        end else begin
          e = expected[k];
          expected.delete(k);
          responses_seen++;
          if (rsp.kind != response_kind(e)) begin
            $error("tb: response %s kind %0d, expected %0d", k, rsp.kind, response_kind(e));
            errors++;
          end
          release_outstanding(e);
          if (int'(rsp.part) != e.part || int'(rsp.first_byte) != e.first_byte ||
              int'(rsp.last_byte) != e.last_byte || rsp.status != e.expect_status) begin
            $error(
                "tb: response %s fields part %0d bytes %0d..%0d status %0d, expected %0d %0d..%0d %0d",
                k, rsp.part, rsp.first_byte, rsp.last_byte, rsp.status, e.part, e.first_byte,
                e.last_byte, e.expect_status);
            errors++;
          end
          if ((e.kind == ReqAtomic) && (rsp.wtag != WrTagW'(e.wtag) || rsp.wgen != GenW'(e.wgen) ||
                                        (returns_data(
                  e
              ) && (rsp.rtag != RdTagW'(e.rtag) || rsp.rgen != GenW'(e.rgen))))) begin
            $error("tb: atomic response %s tags wrong", k);
            errors++;
          end
          if (rsp.has_data != (returns_data(e) && e.expect_status == RespOkay)) begin
            $error("tb: response %s has_data %0d", k, rsp.has_data);
            errors++;
          end
          if (rsp.has_data) begin
            data_job_t job;
            job.unit = int'(rsp.unit);
            job.key  = k;
            job.data = e.expect_data;
            for (int lane = 0; lane < SlotsPerBlock; lane++) begin
              job.todo[lane] = (lane >= e.first_byte / SlotBytes) && (lane <= e.last_byte / SlotBytes);
            end
            jobs.push_back(job);
          end
        end
      end

      if (guard_fault_valid) begin
        string fk;
        fk = $sformatf("%0d.%0d.%0h", guard_fault.part, guard_fault.peer, guard_fault.addr);
        if (guard_fault.code != FaultGuard || !expect_fault.exists(
                fk
            ) || expect_fault[fk] == 0) begin
          $error("tb: unexpected guard fault %s", fk);
          errors++;
        end else begin
          expect_fault[fk]--;
        end
      end
    end

    #(Skew);
    if (rst_n) begin
      // compare the lanes read last cycle; their data came out at this edge
      for (int lane = 0; lane < SlotsPerBlock; lane++) begin
        if (lanes_read_q[lane]) begin
          for (int b = 0; b < SlotBytes; b++) begin
            if (rsb_rd_data[lane][8*b+:8] !== jobs[0].data[lane*SlotBytes+b]) begin
              $error("tb: %s unit %0d lane %0d byte %0d is %0h, expected %0h", jobs[0].key,
                     jobs[0].unit, lane, b, rsb_rd_data[lane][8*b+:8],
                     jobs[0].data[lane*SlotBytes+b]);
              errors++;
              break;
            end
          end
        end
      end
      if (lanes_read_q != 0) begin
        jobs[0].todo &= ~lanes_read_q;
        if (jobs[0].todo == 0) begin
          release_pending = jobs[0].unit;
          void'(jobs.pop_front());
        end
      end

    end
    rsp_ready = tx_take_all || ($urandom_range(99) < tx_ready_pct);
    rsp_release_valid = (release_pending >= 0);
    rsp_release_unit = RspUnitW'(release_pending);
    release_pending = -1;
    // tx moves at most one beat, four slots, a cycle
    lanes_read_q = '0;
    lanes_used = 0;
    for (int lane = 0; lane < SlotsPerBlock; lane++) begin
      rsb_rd_valid[lane] = 1'b0;
      rsb_rd_unit[lane]  = RspUnitW'($urandom_range(Units - 1));
      if (jobs.size() > 0 && jobs[0].todo[lane] && lanes_used < SlotsPerBeat && $urandom_range(
              99
          ) < tx_lane_pct) begin
        rsb_rd_valid[lane] = 1'b1;
        rsb_rd_unit[lane]  = RspUnitW'(jobs[0].unit);
        lanes_read_q[lane] = 1'b1;
        lanes_used++;
      end else if (lanes_used < SlotsPerBeat && $urandom_range(99) < tx_dummy_pct) begin
        rsb_rd_valid[lane] = 1'b1;
        lanes_used++;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Session restarts
  // -------------------------------------------------------------------------

  // A restart is only sent between frames; responses still owed to that source are forgiven.
  // With ABANDON_HEAD we wait for an answer of src at the head and have tx ready for it in the
  // abandonment's cycle. The wait is checked after the tx model has set its ready for the cycle.
  task automatic restart_source(int src);
    #(Skew);
    if (abandon_head) begin
      #(Skew / 4);
      for (int w = 0; w < 400 && !(rsp_valid && int'(rsp.peer) == src); w++) begin
        @(posedge clk);
        #(Skew + Skew / 4);
      end
      if (rsp_valid && int'(rsp.peer) == src) abandon_offers++;
      tx_take_all = 1'b1;
      rsp_ready   = 1'b1;
    end
    abandon = '{valid: 1'b1, peer: PeerW'(src)};
    @(posedge clk);
    end_abandon(src);
    tx_take_all = 1'b0;
  endtask

  // Called just after the edge that took the abandonment: what is still owed is forgiven only
  // after the handshakes of that edge have been counted, and the abandonment drops before the next.
  task automatic end_abandon(int src);
    #(Skew / 2);
    forgive_source(src);
    #(Skew / 2);
    abandon = '0;
  endtask

  function automatic void forgive_source(int src);
    string keys[$];
    foreach (expected[k]) if (expected[k].src == src) keys.push_back(k);
    foreach (keys[i]) begin
      elem_t e;
      e = expected[keys[i]];
      if (!e.guard_ok) begin
        string fk;
        fk = $sformatf("%0d.%0d.%0h", e.part, e.src, longint'(e.block) * BlockBytes + e.first_byte);
        if (expect_fault.exists(fk) && expect_fault[fk] > 0) expect_fault[fk]--;
      end
      release_outstanding(e);
      expected.delete(keys[i]);
      responses_expected--;
      restart_dropped++;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Reset in mid-traffic
  // -------------------------------------------------------------------------

  // rx, tx and HBM are reset with the target, so everything in flight is forgotten and the model
  // takes the memory as HBM holds it. The next frame starts in the first cycle after reset.
  // With HBM_STRAY, HBM is not reset: it answers its R and B from before the reset as soon as it
  // can, and the next frame waits until they have been taken, because a stray answer to an ID
  // issued again after the reset cannot be told apart from the real one.
  int resets_done = 0;
  int stray_beats = 0;

  task automatic mid_reset();
    #(Skew);
    rst_n = 1'b0;
    rd_elem_valid = 1'b0;
    wr_elem_valid = 1'b0;
    fend_valid = 1'b0;
    early_valid = 1'b0;
    refusal = '0;
    repeat (3) @(posedge clk);
    #(Skew);
    expected.delete();
    outstanding_reads.delete();
    expect_ar.delete();
    expect_aw.delete();
    access_epochs.delete();
    expect_fault.delete();
    frame_ops.delete();
    jobs.delete();
    lanes_read_q = '0;
    release_pending = -1;
    for (int l = 0; l < LandLines; l++) land_busy[l] = 1'b0;
    land_free_count = LandLines;
    if (hbm_stray) begin
      foreach (r_inflight[i]) begin
        r_inflight[i].due = cycle;
        stray_beats += r_inflight[i].beats - r_inflight[i].sent;
      end
      foreach (b_queue[i]) b_queue[i].due = cycle;
      stray_beats += b_queue.size();
    end else begin
      r_inflight.delete();
      b_queue.delete();
    end
    aw_queue.delete();
    w_queue.delete();
    r_presenting = 0;
    b_cur = -1;
    hbm_rsp.r_valid = 1'b0;
    hbm_rsp.b_valid = 1'b0;
    model_mem = hbm_mem;
    fnum_next = 0;
    resets_done++;
    @(posedge clk);
    #(Skew);
    rst_n = 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Latency at idle
  // -------------------------------------------------------------------------

  int read_latency = -1;
  int write_latency = -1;
  int late_write_latency = -1;
  longint mark_cycle;

  task automatic measure_latency();
    elem_t e;
    int fnum;

    // read: push to ARVALID
    fnum = fnum_next;
    fnum_next++;
    void'(make_elem(0, fnum, ReqRead, e));
    #(Skew);
    push_elem(e);
    mark_cycle = cycle;
    @(posedge clk);
    #(Skew);
    rd_elem_valid = 1'b0;
    while (!hbm_req.ar_valid) begin
      @(posedge clk);
      #(Skew);
    end
    read_latency = int'(cycle - mark_cycle);
    @(posedge clk);
    #(Skew);
    fend_valid = 1'b1;
    fend = '{fnum: FnumW'(fnum), accept: 1'b1};
    end_frame(1);
    @(posedge clk);
    #(Skew);
    fend_valid = 1'b0;
    repeat (100) @(posedge clk);

    // write: frame end to AWVALID
    fnum = fnum_next;
    fnum_next++;
    void'(make_elem(0, fnum, ReqWrite, e));
    #(Skew);
    push_elem(e);
    @(posedge clk);
    #(Skew);
    wr_elem_valid = 1'b0;
    @(posedge clk);
    #(Skew);
    fend_valid = 1'b1;
    fend = '{fnum: FnumW'(fnum), accept: 1'b1};
    end_frame(1);
    mark_cycle = cycle;
    @(posedge clk);
    #(Skew);
    fend_valid = 1'b0;
    while (!hbm_req.aw_valid) begin
      @(posedge clk);
      #(Skew);
    end
    write_latency = int'(cycle - mark_cycle);
    repeat (100) @(posedge clk);

    // write pushed after its frame was decided: push to AWVALID
    fnum = fnum_next;
    fnum_next++;
    void'(make_elem(0, fnum, ReqWrite, e));
    #(Skew);
    early_valid = 1'b1;
    early = '{fnum: FnumW'(fnum), accept: 1'b1};
    @(posedge clk);
    #(Skew);
    early_valid = 1'b0;
    push_elem(e);
    end_frame(1);
    mark_cycle = cycle;
    @(posedge clk);
    #(Skew);
    wr_elem_valid = 1'b0;
    while (!hbm_req.aw_valid) begin
      @(posedge clk);
      #(Skew);
    end
    late_write_latency = int'(cycle - mark_cycle);
    fend_valid = 1'b1;
    fend = '{fnum: FnumW'(fnum), accept: 1'b1};
    @(posedge clk);
    #(Skew);
    fend_valid = 1'b0;
    repeat (100) @(posedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Refused-source claim
  // -------------------------------------------------------------------------

  // Source 0 sends frames of ClaimReads reads and replays a refused one after the backoff, while
  // the other sources keep the response units nearly full with small frames that tx drains slowly.
  localparam int ClaimReads = 32;
  localparam int ClaimTries = 16;

  int claim_accepted = 0;
  int claim_refusals = 0;
  int other_refusals_held = 0;
  int claim_max_attempts = 0;
  longint claim_max_wait = 0;
  bit src0_pushing = 0;
  int hold_floor[LinesPerBlock] = '{-1, -1};
  int hold_age = 0;
  logic [LinesPerBlock-1:0][FrameElemW-1:0] claim_need_lines = '0;
  bit frame_units_free = 0;

  // One frame of reads from src; returns whether it was accepted.
  task automatic read_frame(int src, int reads, output bit accepted);
    int fnum;
    bit failed;
    tgt_refusal_t frame_refusal;
    elem_t ops[$];
    fnum = fnum_next;
    while (rsv.fnum_busy[fnum]) @(posedge clk);
    fnum_next = (fnum_next + 1) % NumFnums;
    failed = 0;
    for (int k = 0; k < reads; k++) begin
      elem_t e;
      void'(make_elem(src, fnum, ReqRead, e));
      ops.push_back(e);
    end
    #(Skew);
    begin
      tgt_refusal_t need;
      need = refusal_of(src, ops);
      frame_units_free = 1;
      for (int h = 0; h < LinesPerBlock; h++) begin
        if (rsv.rsp_units[h] < need.line_units[h]) frame_units_free = 0;
      end
    end
    for (int k = 0; k < reads; k++) begin
      elem_t e;
      e = ops[k];
      if (!can_reserve(e)) begin
        failed = 1;
        // read tags of the reads never pushed are handed out again
        rseq_tag -= reads - k;
        break;
      end
      if (src == 0) src0_pushing = 1;
      push_elem(e);
      @(posedge clk);
      #(Skew);
      rd_elem_valid = 1'b0;
    end
    frame_refusal = '0;
    if (failed) begin
      frame_refusal = refusal_of(src, ops);
      if (src == 0) claim_need_lines = frame_refusal.line_units;
      if (claim.valid && claim.src == 0 && src != 0) other_refusals_held++;
    end

    fend_valid = 1'b1;
    fend = '{fnum: FnumW'(fnum), accept: !failed};
    refusal = frame_refusal;
    end_frame(!failed);
    if (!failed) frames_accepted++;
    else frames_discarded++;
    @(posedge clk);
    #(Skew);
    fend_valid = 1'b0;
    refusal = '0;
    src0_pushing = 0;
    accepted = !failed;
  endtask

  // Units held for source 0 must not be taken by others: once the claim is settled, the free
  // count seen by source 0 never falls below the least of its need and what was free before.
  always @(posedge clk) begin
    #(Skew);
    if (rst_n && claim_frames != 0 && claim.valid && claim.src == 0 && !src0_pushing) begin
      hold_age++;
      if (hold_age > 3) begin
        for (int h = 0; h < LinesPerBlock; h++) begin
          int need;
          need = int'(claim_need_lines[h]);
          if (hold_floor[h] >= 0 && int'(rsv.rsp_units[h]) < hold_floor[h]) begin
            $error("tb: units of line %0d held for the claimant fell from %0d to %0d", h,
                   hold_floor[h], rsv.rsp_units[h]);
            errors++;
          end
          if (int'(rsv.rsp_units[h]) > hold_floor[h])
            hold_floor[h] = (int'(rsv.rsp_units[h]) < need) ? int'(rsv.rsp_units[h]) : need;
        end
      end
    end else begin
      hold_age   = 0;
      hold_floor = '{-1, -1};
    end
  end

  task automatic run_claim();
    longint retry_at;
    longint first_refused;
    int attempts;
    bit accepted;
    retry_at = 0;
    first_refused = -1;
    attempts = 0;
    while (claim_accepted < int'(claim_frames)) begin
      if (cycle >= retry_at) begin
        bit enough;
        // held for it and free: the frame must go in at this arrival
        enough = claim.valid && claim.src == 0 && rsv.rsp_entries >= ClaimReads &&
            rsv.rd_queue >= ClaimReads;
        attempts++;
        read_frame(0, ClaimReads, accepted);
        enough = enough && frame_units_free;
        if (enough && !accepted) begin
          $error("tb: claimant refused with its share free");
          errors++;
        end
        if (accepted) begin
          if (first_refused >= 0 && cycle - first_refused > claim_max_wait)
            claim_max_wait = cycle - first_refused;
          if (attempts > claim_max_attempts) claim_max_attempts = attempts;
          claim_accepted++;
          first_refused = -1;
          attempts = 0;
          retry_at = cycle + $urandom_range(40);
        end else begin
          claim_refusals++;
          if (first_refused < 0) first_refused = cycle;
          retry_at = cycle + busy_backoff;
          if (attempts == ClaimTries) begin
            $error("tb: claimant refused %0d times in a row", attempts);
            errors++;
            break;
          end
        end
      end else begin
        read_frame(1 + $urandom_range(num_sources - 2), $urandom_range(4, 1), accepted);
      end
    end
  endtask

  // Order, abandonment and timeout, with no traffic
  task automatic pulse_refusal(int src);
    #(Skew);
    refusal = '{valid: 1'b1, src: PeerW'(src), reads: 1, line_units: '{0, 1}, default: '0};
    @(posedge clk);
    #(Skew);
    refusal = '0;
  endtask

  task automatic expect_claim(bit valid, int src, string what);
    repeat (3) @(posedge clk);
    #(Skew);
    if (claim.valid != valid || (valid && int'(claim.src) != src)) begin
      $error("tb: %s: claim %0d source %0d, expected %0d source %0d", what, claim.valid, claim.src,
             valid, src);
      errors++;
    end
  endtask

  task automatic claim_order_check();
    bit accepted;
    longint start;
    // sources still waiting from the traffic time out first
    start = cycle;
    while ((claim.valid || dut.u_claim.order_valid) && cycle - start < 100000) @(posedge clk);
    pulse_refusal(2);
    pulse_refusal(3);
    pulse_refusal(4);
    expect_claim(1, 2, "first refused source");
    if (claim.rsp_units[0] != rsv.rsp_units[0] - 1 || claim.rsp_units[1] != rsv.rsp_units[1] ||
        claim.rsp_entries != rsv.rsp_entries - 1 ||
        claim.rd_queue != rsv.rd_queue - 1 || claim.wr_queue != rsv.wr_queue) begin
      $error("tb: counts left to others wrong while a one-read frame holds the claim");
      errors++;
    end
    #(Skew);
    abandon = '{valid: 1'b1, peer: PeerW'(3)};
    @(posedge clk);
    #(Skew);
    abandon = '0;
    read_frame(2, 1, accepted);
    expect_claim(1, 4, "abandoned waiting source skipped");
    start = cycle;
    while (claim.valid && cycle - start < busy_backoff + rtx_timeout + 20) @(posedge clk);
    if (claim.valid || cycle - start + 6 < busy_backoff + rtx_timeout) begin
      $error("tb: claim of a silent source ended after %0d cycles, timeout %0d", cycle - start,
             busy_backoff + rtx_timeout);
      errors++;
    end
    pulse_refusal(5);
    expect_claim(1, 5, "refused again");
    #(Skew);
    abandon = '{valid: 1'b1, peer: PeerW'(5)};
    @(posedge clk);
    #(Skew);
    abandon = '0;
    expect_claim(0, 0, "claimant abandoned");
  endtask

  // -------------------------------------------------------------------------
  // Run
  // -------------------------------------------------------------------------

  task automatic idle_check();
    if (rsv.rsp_entries != WrEntries || rsv.rsp_units[0] != UnitsPerLine ||
        rsv.rsp_units[1] != UnitsPerLine || rsv.hazards != HazardEntries ||
        rsv.rd_queue != Cfg.RdElemDepth || rsv.wr_queue != Cfg.WrElemDepth || rsv.fnum_busy != 0) begin
      $error(
          "tb: free counts at idle entries %0d units %0d/%0d hazards %0d rdq %0d wrq %0d fnum_busy %0h",
          rsv.rsp_entries, rsv.rsp_units[0], rsv.rsp_units[1], rsv.hazards, rsv.rd_queue,
          rsv.wr_queue, rsv.fnum_busy);
      errors++;
    end
    if (epoch_busy != 0) begin
      $error("tb: epoch_busy %0b at idle", epoch_busy);
      errors++;
    end
    if (claim.valid || claim.rsp_units != rsv.rsp_units || claim.rsp_entries != rsv.rsp_entries ||
        claim.hazards != rsv.hazards || claim.rd_queue != rsv.rd_queue ||
        claim.wr_queue != rsv.wr_queue) begin
      $error("tb: claim %0d (source %0d) or its counts still held at idle", claim.valid, claim.src);
      errors++;
    end
    if (stray_counted != stray_beats) begin
      $error("tb: %0d stray R beats and B counted, %0d sent", stray_counted, stray_beats);
      errors++;
    end
    if (land_free_count != LandLines) begin
      $error("tb: %0d landing lines never freed", LandLines - land_free_count);
      errors++;
    end
    foreach (expect_aw[k]) begin
      if (expect_aw[k] != 0) begin
        $error("tb: accepted write %s never reached HBM", k);
        errors++;
      end
    end
    foreach (expect_fault[k]) begin
      if (expect_fault[k] != 0) begin
        $error("tb: guard fault %s never reported", k);
        errors++;
      end
    end
    foreach (model_mem[a]) begin
      if (hbm_byte(a) !== model_mem[a]) begin
        $error("tb: HBM byte %0h is %0h, expected %0h", a, hbm_byte(a), model_mem[a]);
        errors++;
        break;
      end
    end
    foreach (hbm_mem[a]) begin
      if (hbm_mem[a] !== model_byte(a)) begin
        $error("tb: HBM byte %0h is %0h, model has %0h", a, hbm_mem[a], model_byte(a));
        errors++;
        break;
      end
    end
  endtask

  initial begin
    int unsigned wait_cycles;
    void'($value$plusargs("FRAMES=%d", num_frames));
    void'($value$plusargs("MAX_ELEMS=%d", max_elems));
    void'($value$plusargs("DISCARD_PCT=%d", discard_pct));
    void'($value$plusargs("GUARD_FAIL_PCT=%d", guard_fail_pct));
    void'($value$plusargs("HBM_READY_PCT=%d", hbm_ready_pct));
    void'($value$plusargs("HBM_MAX_LAT=%d", hbm_max_lat));
    void'($value$plusargs("TX_READY_PCT=%d", tx_ready_pct));
    void'($value$plusargs("LAND_READY_PCT=%d", land_ready_pct));
    void'($value$plusargs("RESTART_PCT=%d", restart_pct));
    void'($value$plusargs("LATE_RESTART_PCT=%d", late_restart_pct));
    void'($value$plusargs("SOURCES=%d", num_sources));
    void'($value$plusargs("BUSY_BACKOFF=%d", busy_backoff));
    void'($value$plusargs("RTX_TIMEOUT=%d", rtx_timeout));
    void'($value$plusargs("CLAIM_FRAMES=%d", claim_frames));
    void'($value$plusargs("EARLY_PCT=%d", early_pct));
    void'($value$plusargs("RESET_AT=%d", reset_at));
    hbm_stray = $test$plusargs("HBM_STRAY");
    abandon_head = $test$plusargs("ABANDON_HEAD");
    void'($value$plusargs("READ_PCT=%d", read_pct));
    void'($value$plusargs("ATOMIC_PCT=%d", atomic_pct));
    void'($value$plusargs("GAP_PCT=%d", gap_pct));
    void'($value$plusargs("TX_LANE_PCT=%d", tx_lane_pct));
    void'($value$plusargs("MIN_HBM_HELD=%d", min_hbm_held));
    void'($value$plusargs("TX_DUMMY_PCT=%d", tx_dummy_pct));
    small_only = $test$plusargs("SMALL");
    void'($value$plusargs("LINE=%d", read_line));
    hbm_id_hold = $test$plusargs("HBM_ID_HOLD");
    debug = $test$plusargs("DEBUG");

    rd_elem_valid = 1'b0;
    wr_elem_valid = 1'b0;
    fend_valid = 1'b0;
    early_valid = 1'b0;
    early = '0;
    rd_elem = '0;
    wr_elem = '0;
    fend = '0;
    abandon = '0;
    refusal = '0;
    cfg = '0;
    cfg.busy_backoff = TimerW'(busy_backoff);
    cfg.rtx_timeout = TimerW'(rtx_timeout);
    rsp_ready = 1'b0;
    rsb_rd_valid = '0;
    rsb_rd_unit = '0;
    rsp_release_valid = 1'b0;
    rsp_release_unit = '0;
    land_rd_ready = 1'b0;
    hbm_rsp = '0;

    repeat (5) @(posedge clk);
    #(Skew);
    rst_n = 1'b1;
    @(posedge clk);

    measure_latency();

    traffic_on = 1;
    if (claim_frames != 0) begin
      run_claim();
      num_frames = 0;
    end
    for (int f = 0; f < num_frames; f++) begin
      run_frame();
      if (restart_pct != 0 && $urandom_range(99) < restart_pct) begin
        restart_source($urandom_range(num_sources - 1));
      end
      if (f % 64 == 63) epoch_now = (epoch_now + 1) % 4;
      if (f == reset_at) begin
        mid_reset();
        if (hbm_stray) begin
          wait_cycles = 0;
          while ((r_inflight.size() != 0 || b_queue.size() != 0) && wait_cycles < 2000) begin
            @(posedge clk);
            wait_cycles++;
          end
          if (r_inflight.size() != 0 || b_queue.size() != 0) begin
            $error("tb: stray HBM answers not taken after reset");
            errors++;
          end
          $display("tb_target: %0d stray R beats and B taken after reset", stray_beats);
        end
      end
    end
    gen_done   = 1;
    traffic_on = 0;
    if (claim_frames != 0) begin
      tx_ready_pct = 100;
      wait_cycles  = 0;
      while (expected.size() != 0 && wait_cycles < 200000) begin
        @(posedge clk);
        wait_cycles++;
      end
      claim_order_check();
      $display(
          "tb_target: claimant frames %0d accepted after %0d refusals, at most %0d tries and %0d cycles from its first refusal, %0d refusals of others while it held the claim",
          claim_accepted, claim_refusals, claim_max_attempts, claim_max_wait, other_refusals_held);
      if (claim_refusals == 0 || other_refusals_held == 0) begin
        $error("tb: the claim was never contended");
        errors++;
      end
    end

    wait_cycles = 0;
    while ((expected.size() != 0 || jobs.size() != 0 || r_inflight.size() != 0 ||
            b_queue.size() != 0 || rsv.rsp_units[0] != UnitsPerLine ||
            rsv.rsp_units[1] != UnitsPerLine || rsv.rsp_entries != WrEntries ||
            claim.valid || dut.u_claim.order_valid) &&
           wait_cycles < 200000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);
    if (expected.size() != 0) begin
      foreach (expected[k]) begin
        $error("tb: response %s never came (pushed in cycle %0d)", k, expected[k].push_cycle);
        errors++;
        break;
      end
    end
    idle_check();

    $display(
        "tb_target: read push to ARVALID %0d cycles (target 2), decision to AWVALID %0d cycles (target 1), write pushed after its decision to AWVALID %0d cycles (target 1)",
        read_latency, write_latency, late_write_latency);
    if (read_latency > 2 || write_latency > 1 || late_write_latency > 1) begin
      $error("tb: latency target missed");
      errors++;
    end
    $display(
        "tb_target: %0d frames accepted, %0d discarded, %0d responses checked, %0d dropped by restarts, %0d resets, %0d epoch checks",
        frames_accepted, frames_discarded, responses_seen, restart_dropped, resets_done,
        epoch_checks);
    $display(
        "tb_target: %0d frames short of resources, %0d reads parked, %0d R stall cycles, %0d reads dropped before issue, %0d atomic wait cycles, %0d read and write pairs",
        reserve_fails, cover_parked, cover_r_stall, cover_drained_reads, cover_atomic_wait,
        cover_pairs);
    $display("tb_target: %0d frames decided before their last push", early_decisions);
    if (late_restart_pct != 0) begin
      $display(
          "tb_target: %0d sources abandoned between their frame's acceptance and its last push",
          late_restarts);
      if (late_restarts == 0) begin
        $error("tb: no source was abandoned after its frame's acceptance");
        errors++;
      end
    end
    if (abandon_head) begin
      $display("tb_target: %0d abandonments with an answer of that source at the head",
               abandon_offers);
      if (abandon_offers == 0) begin
        $error("tb: no abandonment met an answer of its source at the head");
        errors++;
      end
    end
    $display("tb_target: %0d cycles a read of both lines waited for a whole word",
             cover_whole_wait);
    $display("tb_target: %0d cycles of R and %0d of B offered with the target's ready low",
             hbm_r_held, hbm_b_held);
    if (hbm_r_held < min_hbm_held || hbm_b_held < min_hbm_held) begin
      $error("tb: R or B held by the target's ready in fewer than %0d cycles", min_hbm_held);
      errors++;
    end
    $display("tb_target: %0d frame numbers reused while entries of their last frame were at HBM",
             cover_fnum_reuse);
    $display("tb_target: per cycle of traffic %0.3f AR, %0.3f AW, %0.3f answers to tx",
             real'(ar_count) / real'(traffic_cycles), real'(aw_count) / real'(traffic_cycles),
             real'(rsp_count) / real'(traffic_cycles));
    if (errors == 0) $display("tb_target: PASS");
    else $error("tb_target: FAIL with %0d errors", errors);
    $finish;
  end

  initial begin
    #(Period * 5_000_000);
    $error("tb_target: timeout");
    $finish;
  end

endmodule
