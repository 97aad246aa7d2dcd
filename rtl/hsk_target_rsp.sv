// Response entries of the target and their queues towards tx.
// An entry is allocated when its access issues and answered by a completion. A completion whose frame
// has not ended joins that frame's list, which is spliced onto the source peer's list at the frame
// end, so tx never sees an answer to a frame that may still be discarded. tx takes entries from one
// peer list at a time, and entries marked dropped (discarded frame or session restart) are freed
// there instead of being presented.
module hsk_target_rsp
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned Units = Cfg.NumRspUnits,
    localparam int unsigned WrEntries = Cfg.NumRspEntries - Cfg.NumRspUnits
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // write class allocation (writes and AtomicStore)
    input  logic                               walloc_valid_i,
    output logic                               walloc_ready_o,
    output logic      [    ClassIdxW-1:0]      walloc_idx_o,
    input  alloc_t                             walloc_i,
    // read class allocation: data-returning atomics first, then reads
    input  logic                               atomic_alloc_valid_i,
    output logic                               atomic_alloc_ready_o,
    input  alloc_t                             atomic_alloc_i,
    input  logic                               atomic_alloc_wait_i,
    input  logic                               read_alloc_valid_i,
    output logic                               read_alloc_ready_o,
    input  alloc_t                             read_alloc_i,
    output logic      [     RspUnitW-1:0]      read_unit_o,
    output logic      [     RspUnitW-1:0]      atomic_unit_o,
    // completions
    input  logic                               rd_done_valid_i,
    output logic                               rd_done_ready_o,
    input  done_t                              rd_done_i,
    input  logic                               wr_done_valid_i,
    output logic                               wr_done_ready_o,
    input  done_t                              wr_done_i,
    input  logic                               rd_fail_valid_i,
    output logic                               rd_fail_ready_o,
    input  done_t                              rd_fail_i,
    input  logic                               wr_fail_valid_i,
    output logic                               wr_fail_ready_o,
    input  done_t                              wr_fail_i,
    // frames
    input  logic      [     NumFnums-1:0]      fnum_open_i,
    input  logic                               fend_valid_i,
    input  tgt_fend_t                          fend_i,
    output logic      [     NumFnums-1:0]      splice_busy_o,
    // tx
    output logic                               rsp_valid_o,
    input  logic                               rsp_ready_i,
    output rsp_desc_t                          rsp_o,
    input  logic                               rsp_release_valid_i,
    input  logic      [     RspUnitW-1:0]      rsp_release_unit_i,
    // session restart
    input  logic                               sess_restart_valid_i,
    input  logic      [        PeerW-1:0]      sess_restart_peer_i,
    // returned to the pools
    output logic      [              1:0]      entries_freed_o,
    output logic      [LinesPerBlock-1:0][1:0] units_freed_o,
    // guard refusals, reported once their frame is accepted
    output logic                               fault_valid_o,
    output fault_t                             fault_o
);

  localparam int unsigned NumEntries = 2 ** RspEntryW;
  localparam int unsigned WrIdxW = $clog2(WrEntries);
  localparam int unsigned WrBankDepth = WrEntries / 2;
  localparam int unsigned RdBankDepth = Units / 2;
  localparam int unsigned WordBankDepth = RspWords / 2;
  // unit kinds: line 0 only, line 1 only, both lines of a word
  localparam int unsigned NumKinds = 3;
  localparam int unsigned NumTiers = 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned PopBurst = 32;

  typedef struct packed {
    rsp_desc_t desc;
    entry_t entry;
  } out_t;

  // per entry
  logic [NumEntries-1:0] used_q;
  logic [NumEntries-1:0] live_q;
  logic [NumEntries-1:0] in_flist_q;
  logic [NumEntries-1:0] drop_q;
  logic [NumEntries-1:0] ended_q;
  logic [NumEntries-1:0] fail_q;
  logic [NumEntries-1:0][1:0] status_q;
  logic [NumEntries-1:0][FnumW-1:0] fnum_q;
  logic [NumEntries-1:0][PeerW-1:0] peer_q;
  logic [NumEntries-1:0][RspEntryW-1:0] next_q;

  // write class pool: the next free entry of each descriptor bank
  logic [WrEntries-1:0] wfree_q;
  logic [WrEntries-1:0] wfree_d;
  logic [1:0] wnf_valid_q;
  logic [1:0][WrIdxW-1:0] wnf_q;
  logic [1:0] wother_valid;
  logic [1:0][WrIdxW-1:0] wother;

  // read class pool: free lines of the response data words, and words taken whole
  logic [LinesPerBlock-1:0][RspWords-1:0] line_free_q;
  logic [LinesPerBlock-1:0][RspWords-1:0] line_free_d;
  logic [RspWords-1:0] whole_q;
  logic [NumKinds-1:0][1:0] cand_lo_valid_q;
  logic [NumKinds-1:0][1:0][RspWordW-1:0] cand_lo_q;
  logic [NumKinds-1:0][1:0] cand_hi_valid_q;
  logic [NumKinds-1:0][1:0][RspWordW-1:0] cand_hi_q;
  logic [LinesPerBlock-1:0][RspWords-1:0] line_avail;
  logic atomic_taken_q;
  logic [RspWordW-1:0] atomic_taken_word_q;
  logic [LinesPerBlock-1:0] atomic_taken_lines_q;
  logic read_fire;
  logic [LinesPerBlock-1:0] read_lines;
  logic last_alloc_q;
  logic [RspWordW-1:0] last_alloc_word_q;
  logic [LinesPerBlock-1:0] last_alloc_lines_q;
  logic [NumKinds-1:0] kind_ready;
  logic [NumKinds-1:0] kind_bank;
  logic [NumKinds-1:0][ClassIdxW-1:0] kind_unit;
  logic [1:0] read_kind;
  logic [1:0] atomic_kind;
  logic [1:0] ralloc_kind;
  logic [LinesPerBlock-1:0] ralloc_lines;

  logic [1:0] sel_bank;
  logic [1:0][ClassIdxW-1:0] cls_idx;
  logic [1:0] cls_fire;
  logic wr_ready;

  // lists
  logic [NumFnums-1:0][RspEntryW-1:0] fhead_q;
  logic [NumFnums-1:0][RspEntryW-1:0] ftail_q;
  logic [NumFnums-1:0] fnonempty_q;
  logic [NumFnums-1:0][PeerW-1:0] fpeer_q;
  logic [NumFnums-1:0] splice_pending_q;
  logic [MaxPeers-1:0][RspEntryW-1:0] phead_q;
  logic [MaxPeers-1:0][RspEntryW-1:0] ptail_q;
  logic [MaxPeers-1:0] pnonempty_q;

  // completion fail registers
  logic rd_fail_valid_q;
  done_t rd_fail_q;
  logic wr_fail_valid_q;
  done_t wr_fail_q;

  // this cycle
  logic splice;
  logic [FnumW-1:0] splice_fnum;
  logic [PeerW-1:0] splice_peer;
  logic fend_valid_q;
  tgt_fend_t fend_q;
  logic take_rd_done;
  logic take_wr_done;
  logic take_rd_fail;
  logic take_wr_fail;
  logic comp_in_ready;
  logic comp_in_valid;
  done_t comp_in;
  logic comp_valid_q;
  done_t comp_q;
  logic [FnumW-1:0] comp_fnum_q;
  logic [PeerW-1:0] comp_peer_q;
  logic comp_ended_q;
  logic comp_valid;
  done_t comp;
  logic comp_to_flist;
  logic [FnumW-1:0] comp_fnum;
  logic app_valid;
  logic [PeerW-1:0] app_peer;
  entry_t app_first;
  entry_t app_last;
  logic walloc_fire;
  logic ralloc_fire;
  rsp_info_t ralloc_info;
  entry_t walloc_entry;
  entry_t ralloc_entry;
  logic wpend_q;
  entry_t wpend_entry_q;
  logic [FnumW-1:0] wpend_fnum_q;
  logic atomic_pend_q;
  entry_t atomic_pend_entry_q;
  logic atomic_pend_stale_q;
  logic atomic_pend_fail_q;
  logic [FnumW-1:0] atomic_pend_fnum_q;
  logic [PeerW-1:0] atomic_pend_peer_q;
  logic comp_in_pend;
  logic comp_in_wpend;
  entry_t read_entry;
  entry_t atomic_entry;

  // output side
  logic [PeerW-1:0] cur_peer_q;
  logic [$clog2(PopBurst+1)-1:0] burst_q;
  logic pop;
  entry_t pop_entry;
  entry_t pop_next;
  logic pop_drop;
  logic pop_read;
  logic rrd_valid_q;
  entry_t rrd_entry_q;
  logic rdp_valid_q;
  entry_t rdp_entry_q;
  logic out_push;
  logic out_push_ready;
  out_t out_push_data;
  logic out_valid;
  out_t out_head;
  logic out_pop;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_head_drop;
  logic rsp_fire;
  logic next_peer_found;
  logic [PeerW-1:0] next_peer;
  logic next_peer_valid_q;
  logic [PeerW-1:0] next_peer_q;
  logic [MaxPeers-1:0] above_mask_q;
  logic switch_peer;

  // descriptor RAMs, two banks per class by entry parity
  logic [1:0][1:0] ram_we;
  logic [1:0][1:0] ram_rd;
  rsp_info_t [1:0][1:0] ram_rdata;
  rsp_info_t rdp_info;

  // frees
  logic [NumEntries-1:0] free_vec;

  // Completions
  // Fails are registered first because they arrive in the cycle that allocates their entry.
  assign rd_fail_ready_o = !rd_fail_valid_q;
  assign wr_fail_ready_o = !wr_fail_valid_q;

  // Completions are registered with their frame number and peer before they are routed.
  assign comp_in_ready   = !comp_valid_q || !splice;

  always_comb begin
    take_rd_done = 1'b0;
    take_wr_done = 1'b0;
    take_rd_fail = 1'b0;
    take_wr_fail = 1'b0;
    if (comp_in_ready) begin
      if (rd_done_valid_i) take_rd_done = 1'b1;
      else if (wr_done_valid_i) take_wr_done = 1'b1;
      else if (rd_fail_valid_q) take_rd_fail = 1'b1;
      else if (wr_fail_valid_q) take_wr_fail = 1'b1;
    end
  end

  assign rd_done_ready_o = take_rd_done;
  assign wr_done_ready_o = take_wr_done;
  assign comp_in_valid   = take_rd_done || take_wr_done || take_rd_fail || take_wr_fail;
  always_comb begin
    if (take_rd_done) comp_in = rd_done_i;
    else if (take_wr_done) comp_in = wr_done_i;
    else if (take_rd_fail) comp_in = rd_fail_q;
    else comp_in = wr_fail_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_valid_q <= 1'b0;
      comp_q <= '0;
      comp_fnum_q <= '0;
      comp_peer_q <= '0;
      comp_ended_q <= 1'b0;
    end else if (comp_in_ready) begin
      comp_valid_q <= comp_in_valid;
      if (comp_in_valid) begin
        comp_q <= comp_in;
        comp_fnum_q <= comp_in_pend ? atomic_pend_fnum_q : fnum_q[comp_in.entry];
        comp_peer_q <= comp_in_pend ? atomic_pend_peer_q : peer_q[comp_in.entry];
        if (comp_in_pend) comp_ended_q <= !fnum_open_i[atomic_pend_fnum_q];
        else if (comp_in_wpend) comp_ended_q <= !fnum_open_i[wpend_fnum_q];
        else comp_ended_q <= ended_q[comp_in.entry];
      end
    end
  end

  // A guard-refused atomic's answer can be taken while its entry is still being written.
  assign comp_in_pend  = atomic_pend_q && (comp_in.entry == atomic_pend_entry_q);
  assign comp_in_wpend = wpend_q && (comp_in.entry == wpend_entry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wpend_q <= 1'b0;
      wpend_entry_q <= '0;
      wpend_fnum_q <= '0;
    end else begin
      wpend_q <= walloc_fire;
      wpend_entry_q <= walloc_entry;
      wpend_fnum_q <= walloc_i.fnum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_pend_q <= 1'b0;
      atomic_pend_entry_q <= '0;
      atomic_pend_stale_q <= 1'b0;
      atomic_pend_fail_q <= 1'b0;
      atomic_pend_fnum_q <= '0;
      atomic_pend_peer_q <= '0;
    end else begin
      atomic_pend_q <= atomic_alloc_valid_i;
      atomic_pend_entry_q <= atomic_entry;
      atomic_pend_stale_q <= atomic_alloc_i.stale ||
          (sess_restart_valid_i && (sess_restart_peer_i == atomic_alloc_i.info.peer));
      atomic_pend_fail_q <= atomic_alloc_i.guard_fail;
      atomic_pend_fnum_q <= atomic_alloc_i.fnum;
      atomic_pend_peer_q <= atomic_alloc_i.info.peer;
    end
  end

  assign comp_valid = comp_valid_q && !splice;
  assign comp = comp_q;

  // A completion of a frame that has not ended waits in the frame's list. A frame number can be
  // reused while entries of its earlier frame are still at HBM, so those are marked as ended and
  // never look at the number's state again.
  assign comp_fnum = comp_fnum_q;
  assign comp_to_flist = fnum_open_i[comp_fnum] && !comp_ended_q;

  // Splice
  always_comb begin
    splice = 1'b0;
    splice_fnum = '0;
    for (int f = NumFnums - 1; f >= 0; f--) begin
      if (splice_pending_q[f]) begin
        splice = 1'b1;
        splice_fnum = FnumW'(f);
      end
    end
  end
  // Every entry of a frame list has the frame's source, which is kept with the list so that the
  // splice does not have to look it up through the head entry.
  assign splice_peer = fpeer_q[splice_fnum];
  assign splice_busy_o = fnonempty_q | splice_pending_q |
      ((comp_valid && comp_to_flist) ? (NumFnums'(1) << comp_fnum) : '0);

  // Frame ends
  // The frame end is registered here. A completion in the frame-end cycle still joins the frame
  // list, and the list is spliced or dropped a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fend_valid_q <= 1'b0;
      fend_q <= '0;
    end else begin
      fend_valid_q <= fend_valid_i;
      fend_q <= fend_i;
    end
  end

  // One append to a peer list per cycle
  always_comb begin
    app_valid = 1'b0;
    app_peer  = '0;
    app_first = '0;
    app_last  = '0;
    if (splice) begin
      app_valid = 1'b1;
      app_peer  = splice_peer;
      app_first = fhead_q[splice_fnum];
      app_last  = ftail_q[splice_fnum];
    end else if (comp_valid && !comp_to_flist) begin
      app_valid = 1'b1;
      app_peer  = comp_peer_q;
      app_first = comp.entry;
      app_last  = comp.entry;
    end
  end

  // Pop
  // A popped entry reads its descriptor in the next cycle. Deciding the read a cycle ahead keeps
  // the allocation ready signals on flops.
  assign pop_entry = phead_q[cur_peer_q];
  assign pop_next = next_q[pop_entry];
  assign pop = pnonempty_q[cur_peer_q] &&
      (int'(out_count) + int'(rrd_valid_q) + int'(rdp_valid_q) < OutDepth);
  assign pop_drop = drop_q[pop_entry];
  assign pop_read = pop && !pop_drop;

  // Allocation
  // Each class picks its entry from the descriptor bank that the pop is not reading, so both can
  // use the RAMs in the same cycle. A read unit is picked by the lines its access touches.
  function automatic logic [1:0] kind_of(input logic [LinesPerBlock-1:0] lines);
    return lines[0] ? (lines[1] ? 2'd2 : 2'd0) : 2'd1;
  endfunction

  function automatic logic [LinesPerBlock-1:0] kind_lines(input logic [1:0] kind);
    return (kind == 2'd0) ? 2'b01 : ((kind == 2'd1) ? 2'b10 : 2'b11);
  endfunction

  always_comb begin
    if (rrd_valid_q && !rrd_entry_q[RspEntryW-1]) sel_bank[0] = !rrd_entry_q[0];
    else sel_bank[0] = !wnf_valid_q[0];
    wr_ready   = wnf_valid_q[sel_bank[0]];
    cls_idx[0] = ClassIdxW'(wnf_q[sel_bank[0]]);
  end

  // A candidate word is stale when last cycle's allocation took one of its lines. Of the lowest
  // and the highest candidate at most one can be stale.
  always_comb begin
    for (int k = 0; k < NumKinds; k++) begin
      logic [1:0] valid;
      logic [1:0][RspWordW-1:0] word;
      for (int b = 0; b < 2; b++) begin
        logic lo_ok;
        logic hi_ok;
        lo_ok = cand_lo_valid_q[k][b] && !(last_alloc_q && (last_alloc_word_q == cand_lo_q[k][b]) &&
            ((last_alloc_lines_q & kind_lines(2'(k))) != '0));
        hi_ok = cand_hi_valid_q[k][b] && !(last_alloc_q && (last_alloc_word_q == cand_hi_q[k][b]) &&
            ((last_alloc_lines_q & kind_lines(2'(k))) != '0));
        valid[b] = lo_ok || hi_ok;
        word[b] = lo_ok ? cand_lo_q[k][b] : cand_hi_q[k][b];
      end
      if (rrd_valid_q && rrd_entry_q[RspEntryW-1]) kind_bank[k] = !rrd_entry_q[0];
      else kind_bank[k] = !valid[0];
      kind_ready[k] = valid[kind_bank[k]];
      kind_unit[k]  = {k == 1, word[kind_bank[k]]};
    end
  end

  assign read_kind = kind_of(unit_lines(read_alloc_i.info.first_byte, read_alloc_i.info.last_byte));
  // An atomic takes a whole word, so that its unit does not depend on the line that the write
  // side's pick turns out to need.
  assign atomic_kind = 2'd2;

  assign walloc_ready_o = wr_ready;
  assign walloc_idx_o = cls_idx[0];
  // Reads go first unless an atomic lost the last round, so that neither side waits on the other's
  // release decision in the same cycle.
  assign atomic_alloc_ready_o = kind_ready[2] && (atomic_alloc_wait_i || !read_alloc_valid_i);
  assign read_alloc_ready_o = kind_ready[read_kind] && !atomic_alloc_wait_i;
  assign read_unit_o = RspUnitW'(kind_unit[read_kind]);
  assign atomic_unit_o = RspUnitW'(kind_unit[atomic_kind]);
  assign walloc_fire = walloc_valid_i && wr_ready;
  assign ralloc_fire = atomic_alloc_valid_i || (read_alloc_valid_i && read_alloc_ready_o);
  assign ralloc_kind = atomic_alloc_valid_i ? atomic_kind : read_kind;
  assign ralloc_lines = kind_lines(ralloc_kind);
  assign sel_bank[1] = kind_bank[ralloc_kind];
  assign cls_idx[1] = kind_unit[ralloc_kind];
  assign cls_fire = {ralloc_fire, walloc_fire};
  assign ralloc_info = atomic_alloc_valid_i ? atomic_alloc_i.info : read_alloc_i.info;
  assign walloc_entry = {1'b0, cls_idx[0]};
  assign ralloc_entry = {1'b1, cls_idx[1]};
  assign read_entry = {1'b1, kind_unit[read_kind]};
  assign atomic_entry = {1'b1, kind_unit[atomic_kind]};

  // Descriptor RAMs
  for (genvar c = 0; c < 2; c++) begin : g_desc
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign ram_we[c][b] = cls_fire[c] && (sel_bank[c] == 1'(b));
      assign ram_rd[c][b] = rrd_valid_q && (rrd_entry_q[RspEntryW-1] == 1'(c)) &&
          (rrd_entry_q[0] == 1'(b));

      localparam int unsigned BankDepth = (c == 0) ? WrBankDepth : RdBankDepth;
      localparam int unsigned BankAddrW = $clog2(BankDepth);

      hsk_ram_1p #(
          .Depth(BankDepth),
          .Width($bits(rsp_info_t))
      ) u_ram (
          .clk_i,
          .req_i  (ram_we[c][b] || ram_rd[c][b]),
          .we_i   (ram_we[c][b]),
          .addr_i (ram_we[c][b] ? cls_idx[c][BankAddrW:1] : rrd_entry_q[BankAddrW:1]),
          .wdata_i((c == 0) ? walloc_i.info : ralloc_info),
          .rdata_o(ram_rdata[c][b])
      );
    end
  end

  // Output buffer
  assign rdp_info = ram_rdata[rdp_entry_q[RspEntryW-1]][rdp_entry_q[0]];
  assign out_push = rdp_valid_q;

  always_comb begin
    logic has_data;
    has_data = rdp_entry_q[RspEntryW-1] && (status_q[rdp_entry_q] == RespOkay);
    out_push_data.entry = rdp_entry_q;
    out_push_data.desc = '{
        peer: rdp_info.peer,
        kind: rdp_info.kind,
        part: rdp_info.part,
        wtag: rdp_info.wtag,
        wgen: rdp_info.wgen,
        rtag: rdp_info.rtag,
        rgen: rdp_info.rgen,
        status: status_q[rdp_entry_q],
        first_byte: rdp_info.first_byte,
        last_byte: rdp_info.last_byte,
        has_data: has_data,
        unit: RspUnitW'(rdp_entry_q[ClassIdxW-1:0])
    };
  end

  hsk_fifo #(
      .data_t(out_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_push_data),
      .pop_valid_o (out_valid),
      .pop_ready_i (out_pop),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  // A restart withdraws a response that tx has not taken yet.
  assign out_head_drop = out_valid && drop_q[out_head.entry];
  assign rsp_valid_o = out_valid && !drop_q[out_head.entry];
  assign rsp_o = out_head.desc;
  assign rsp_fire = rsp_valid_o && rsp_ready_i;
  assign out_pop = rsp_fire || out_head_drop;

  // Guard refusals are logged as their answer heads for tx.
  assign fault_valid_o = rdp_valid_q && fail_q[rdp_entry_q] && !drop_q[rdp_entry_q];
  always_comb begin
    fault_o = '0;
    fault_o.code = FaultGuard;
    fault_o.part = rdp_info.part;
    fault_o.peer = rdp_info.peer;
    fault_o.addr = FabAddrW'({rdp_info.block, rdp_info.first_byte});
  end

  // Frees
  // A unit taken whole frees both lines of its word.
  function automatic logic freed_line(input entry_t entry, input logic line);
    logic [RspWordW-1:0] word;
    word = entry[RspWordW-1:0];
    return (entry[ClassIdxW-1] == line) || (!entry[ClassIdxW-1] && whole_q[word]);
  endfunction

  always_comb begin
    free_vec = '0;
    if (pop && pop_drop) free_vec[pop_entry] = 1'b1;
    if (out_head_drop) free_vec[out_head.entry] = 1'b1;
    if (rsp_fire && !out_head.desc.has_data) free_vec[out_head.entry] = 1'b1;
    if (rsp_release_valid_i) free_vec[{1'b1, ClassIdxW'(rsp_release_unit_i)}] = 1'b1;
  end

  always_comb begin
    logic pop_free;
    logic out_free;
    pop_free = pop && pop_drop;
    out_free = out_head_drop || (rsp_fire && !out_head.desc.has_data);
    entries_freed_o = 2'(pop_free && !pop_entry[RspEntryW-1]) +
        2'(out_free && !out_head.entry[RspEntryW-1]);
    units_freed_o = '0;
    for (int h = 0; h < LinesPerBlock; h++) begin
      units_freed_o[h] = 2'(pop_free && pop_entry[RspEntryW-1] && freed_line(pop_entry, 1'(h))) +
          2'(out_free && out_head.entry[RspEntryW-1] && freed_line(out_head.entry, 1'(h))) +
          2'(rsp_release_valid_i && freed_line({1'b1, ClassIdxW'(rsp_release_unit_i)}, 1'(h)));
    end
  end

  // Pools
  // The next free entry of each bank is held in a flop and its successor is found from the pool
  // flops alone, so an allocation never waits on this cycle's frees, which are seen a cycle later.
  always_comb begin
    wfree_d = wfree_q | free_vec[WrEntries-1:0];
    if (walloc_fire) wfree_d[WrIdxW'(cls_idx[0])] = 1'b0;
    for (int b = 0; b < 2; b++) begin
      wother_valid[b] = 1'b0;
      wother[b] = '0;
      for (int i = WrBankDepth - 1; i >= 0; i--) begin
        logic [WrIdxW-1:0] idx;
        idx = WrIdxW'(2 * i + b);
        if (wfree_q[idx] && !(wnf_valid_q[b] && (wnf_q[b] == idx))) begin
          wother_valid[b] = 1'b1;
          wother[b] = idx;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wfree_q <= '1;
      wnf_valid_q <= '0;
      wnf_q <= '0;
    end else begin
      wfree_q <= wfree_d;
      for (int b = 0; b < 2; b++) begin
        if ((walloc_fire && (sel_bank[0] == 1'(b))) || !wnf_valid_q[b]) begin
          wnf_valid_q[b] <= wother_valid[b];
          wnf_q[b] <= wother[b];
        end
      end
    end
  end

  // Read units are candidates a cycle ahead: for each kind and bank the best and the worst word with
  // the lines free, found from the flops, so that last cycle's allocation can take at most one of
  // them. A one-line unit goes first into a word whose other unit is taken, and only then into a
  // free word, which keeps whole words for reads of both lines.
  function automatic logic [1:0] word_tier(input logic [LinesPerBlock-1:0] lines,
                                           input logic [RspWordW-1:0] word);
    logic mine;
    logic other;
    if (lines == 2'b11) return (line_avail[0][word] && line_avail[1][word]) ? 2'd0 : 2'd3;
    mine  = lines[0] ? line_avail[0][word] : line_avail[1][word];
    other = lines[0] ? line_avail[1][word] : line_avail[0][word];
    if (!mine) return 2'd3;
    return other ? 2'd1 : 2'd0;
  endfunction

  // An atomic's unit leaves the free flags a cycle late, which keeps the write side's release out
  // of them. The candidates see it at once through the register.
  assign read_fire  = read_alloc_valid_i && read_alloc_ready_o;
  assign read_lines = kind_lines(read_kind);

  always_comb begin
    line_avail = line_free_q;
    for (int h = 0; h < LinesPerBlock; h++) begin
      if (atomic_taken_q && atomic_taken_lines_q[h]) line_avail[h][atomic_taken_word_q] = 1'b0;
    end
  end

  always_comb begin
    line_free_d = line_avail;
    for (int w = 0; w < RspWords; w++) begin
      for (int h = 0; h < LinesPerBlock; h++) begin
        if (free_vec[(1<<ClassIdxW)+h*RspWords+w]) line_free_d[h][w] = 1'b1;
      end
      if (free_vec[(1<<ClassIdxW)+w] && whole_q[w]) line_free_d[1][w] = 1'b1;
    end
    for (int h = 0; h < LinesPerBlock; h++) begin
      if (read_fire && read_lines[h]) begin
        line_free_d[h][kind_unit[read_kind][RspWordW-1:0]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_free_q <= '1;
      whole_q <= '0;
      cand_lo_valid_q <= '0;
      cand_lo_q <= '0;
      cand_hi_valid_q <= '0;
      cand_hi_q <= '0;
      last_alloc_q <= 1'b0;
      last_alloc_word_q <= '0;
      last_alloc_lines_q <= '0;
      atomic_taken_q <= 1'b0;
      atomic_taken_word_q <= '0;
      atomic_taken_lines_q <= '0;
    end else begin
      atomic_taken_q <= atomic_alloc_valid_i;
      atomic_taken_word_q <= kind_unit[atomic_kind][RspWordW-1:0];
      atomic_taken_lines_q <= kind_lines(atomic_kind);
      line_free_q <= line_free_d;
      for (int w = 0; w < RspWords; w++) begin
        if (free_vec[(1<<ClassIdxW)+w]) whole_q[w] <= 1'b0;
      end
      if (read_fire && (read_kind == 2'd2)) whole_q[kind_unit[read_kind][RspWordW-1:0]] <= 1'b1;
      if (atomic_taken_q) whole_q[atomic_taken_word_q] <= 1'b1;
      last_alloc_q <= ralloc_fire;
      last_alloc_word_q <= cls_idx[1][RspWordW-1:0];
      last_alloc_lines_q <= ralloc_lines;
      for (int k = 0; k < NumKinds; k++) begin
        for (int b = 0; b < 2; b++) begin
          logic lo_valid;
          logic hi_valid;
          logic [RspWordW-1:0] lo;
          logic [RspWordW-1:0] hi;
          logic [LinesPerBlock-1:0] lines;
          lines = kind_lines(2'(k));
          lo_valid = 1'b0;
          hi_valid = 1'b0;
          lo = '0;
          hi = '0;
          // the lowest and highest word of each tier, then the best two words
          for (int t = NumTiers - 1; t >= 0; t--) begin
            logic t_valid;
            logic [RspWordW-1:0] t_lo;
            logic [RspWordW-1:0] t_hi;
            t_valid = 1'b0;
            t_lo = '0;
            t_hi = '0;
            for (int i = WordBankDepth - 1; i >= 0; i--) begin
              if (word_tier(lines, RspWordW'(2 * i + b)) == 2'(t)) begin
                t_valid = 1'b1;
                t_lo = RspWordW'(2 * i + b);
              end
            end
            for (int i = 0; i < WordBankDepth; i++) begin
              if (word_tier(lines, RspWordW'(2 * i + b)) == 2'(t)) t_hi = RspWordW'(2 * i + b);
            end
            if (t_valid) begin
              hi_valid = lo_valid || (t_hi != t_lo);
              hi = lo_valid ? lo : t_hi;
              if (lo_valid && (t_hi != t_lo)) hi = t_hi;
              lo_valid = 1'b1;
              lo = t_lo;
            end
          end
          cand_lo_valid_q[k][b] <= lo_valid;
          cand_lo_q[k][b] <= lo;
          cand_hi_valid_q[k][b] <= hi_valid && (hi != lo);
          cand_hi_q[k][b] <= hi;
        end
      end
    end
  end

  // Per-entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      live_q <= '0;
      in_flist_q <= '0;
      drop_q <= '0;
      ended_q <= '0;
      fail_q <= '0;
      status_q <= '0;
      fnum_q <= '0;
      peer_q <= '0;
      rd_fail_valid_q <= 1'b0;
      rd_fail_q <= '0;
      wr_fail_valid_q <= 1'b0;
      wr_fail_q <= '0;
    end else begin
      // fail registers
      if (take_rd_fail) rd_fail_valid_q <= 1'b0;
      if (take_wr_fail) wr_fail_valid_q <= 1'b0;
      if (rd_fail_valid_i && rd_fail_ready_o) begin
        rd_fail_valid_q <= 1'b1;
        rd_fail_q <= rd_fail_i;
      end
      if (wr_fail_valid_i && wr_fail_ready_o) begin
        wr_fail_valid_q <= 1'b1;
        wr_fail_q <= wr_fail_i;
      end

      // frame end: every entry of the frame has ended, and a discard drops them
      if (fend_valid_q) begin
        for (int e = 0; e < NumEntries; e++) begin
          if (used_q[e] && !ended_q[e] && (fnum_q[e] == fend_q.fnum)) begin
            ended_q[e] <= 1'b1;
            if (live_q[e] && !fend_q.accept) drop_q[e] <= 1'b1;
          end
        end
      end

      // splice leaves the frame list
      if (splice) begin
        for (int e = 0; e < NumEntries; e++) begin
          if (in_flist_q[e] && (fnum_q[e] == splice_fnum)) begin
            in_flist_q[e] <= 1'b0;
            live_q[e] <= 1'b0;
          end
        end
      end

      // session restart
      if (sess_restart_valid_i) begin
        for (int e = 0; e < NumEntries; e++) begin
          if (used_q[e] && (peer_q[e] == sess_restart_peer_i)) drop_q[e] <= 1'b1;
        end
      end

      // completion
      if (comp_valid) begin
        status_q[comp.entry] <= comp.status;
        if (comp_to_flist) in_flist_q[comp.entry] <= 1'b1;
        else live_q[comp.entry] <= 1'b0;
      end

      // frees
      for (int e = 0; e < NumEntries; e++) begin
        if (free_vec[e]) begin
          used_q[e] <= 1'b0;
          live_q[e] <= 1'b0;
          in_flist_q[e] <= 1'b0;
          drop_q[e] <= 1'b0;
        end
      end

      // allocation
      if (walloc_fire) begin
        used_q[walloc_entry] <= 1'b1;
        live_q[walloc_entry] <= 1'b1;
        in_flist_q[walloc_entry] <= 1'b0;
        drop_q[walloc_entry] <= walloc_i.stale;
        ended_q[walloc_entry] <= 1'b0;
        fail_q[walloc_entry] <= walloc_i.guard_fail;
        status_q[walloc_entry] <= RespOkay;
        fnum_q[walloc_entry] <= walloc_i.fnum;
        peer_q[walloc_entry] <= walloc_i.info.peer;
      end
      // A write entry takes its ended flag a cycle after allocation, from a register, to keep the
      // write pick and the frame lookup off the flags. The flag is cleared at allocation so that
      // the frame-end loop still sees the entry in between, and a completion then is bypassed.
      if (wpend_q) ended_q[wpend_entry_q] <= !fnum_open_i[wpend_fnum_q];
      // A read and an atomic never take a unit in the same cycle. Each writes its entry from its
      // own unit number, so the atomic's late release does not steer the read's entry.
      if (read_alloc_valid_i && read_alloc_ready_o) begin
        used_q[read_entry] <= 1'b1;
        live_q[read_entry] <= 1'b1;
        in_flist_q[read_entry] <= 1'b0;
        drop_q[read_entry] <= read_alloc_i.stale;
        ended_q[read_entry] <= !fnum_open_i[read_alloc_i.fnum];
        fail_q[read_entry] <= read_alloc_i.guard_fail;
        status_q[read_entry] <= RespOkay;
        fnum_q[read_entry] <= read_alloc_i.fnum;
        peer_q[read_entry] <= read_alloc_i.info.peer;
      end
      // An atomic's entry is written a cycle after its release, from a register, which keeps the
      // write side's pick out of the entry flops. A restart in between is applied here, and the
      // frame state is read here too, because the loops above do not see the entry yet.
      if (atomic_pend_q) begin
        used_q[atomic_pend_entry_q] <= 1'b1;
        live_q[atomic_pend_entry_q] <= 1'b1;
        in_flist_q[atomic_pend_entry_q] <= 1'b0;
        drop_q[atomic_pend_entry_q] <= atomic_pend_stale_q ||
            (sess_restart_valid_i && (sess_restart_peer_i == atomic_pend_peer_q));
        ended_q[atomic_pend_entry_q] <= !fnum_open_i[atomic_pend_fnum_q];
        fail_q[atomic_pend_entry_q] <= atomic_pend_fail_q;
        status_q[atomic_pend_entry_q] <= RespOkay;
        fnum_q[atomic_pend_entry_q] <= atomic_pend_fnum_q;
        peer_q[atomic_pend_entry_q] <= atomic_pend_peer_q;
      end
    end
  end

  // Lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fhead_q <= '0;
      ftail_q <= '0;
      fnonempty_q <= '0;
      fpeer_q <= '0;
      splice_pending_q <= '0;
      phead_q <= '0;
      ptail_q <= '0;
      pnonempty_q <= '0;
    end else begin
      // frame lists
      if (splice) begin
        fnonempty_q[splice_fnum] <= 1'b0;
        splice_pending_q[splice_fnum] <= 1'b0;
      end
      if (fend_valid_q && fnonempty_q[fend_q.fnum]) splice_pending_q[fend_q.fnum] <= 1'b1;
      if (comp_valid && comp_to_flist) begin
        if (!fnonempty_q[comp_fnum]) begin
          fhead_q[comp_fnum] <= comp.entry;
          fpeer_q[comp_fnum] <= comp_peer_q;
        end
        ftail_q[comp_fnum] <= comp.entry;
        fnonempty_q[comp_fnum] <= 1'b1;
      end

      // peer lists: one pop and one append, possibly on the same list
      for (int p = 0; p < MaxPeers; p++) begin
        logic popping;
        logic appending;
        logic nonempty_after_pop;
        popping = pop && (cur_peer_q == PeerW'(p));
        appending = app_valid && (app_peer == PeerW'(p));
        nonempty_after_pop = pnonempty_q[p] && !(popping && (phead_q[p] == ptail_q[p]));
        if (popping) phead_q[p] <= pop_next;
        if (appending) begin
          if (!nonempty_after_pop) phead_q[p] <= app_first;
          ptail_q[p] <= app_last;
          pnonempty_q[p] <= 1'b1;
        end else begin
          pnonempty_q[p] <= nonempty_after_pop;
        end
      end
    end
  end

  // one link write per cycle: peer append or frame append
  always_ff @(posedge clk_i) begin
    if (app_valid && pnonempty_q[app_peer] &&
        !(pop && (cur_peer_q == app_peer) && (phead_q[app_peer] == ptail_q[app_peer]))) begin
      next_q[ptail_q[app_peer]] <= app_first;
    end else if (comp_valid && comp_to_flist && fnonempty_q[comp_fnum]) begin
      next_q[ftail_q[comp_fnum]] <= comp.entry;
    end
  end

  // Peer rotation
  // We stay on one peer for up to a frame's worth of responses, then move round-robin. The next
  // peer is registered, so a switch may land on a peer that emptied meanwhile and move again.
  always_comb begin
    logic [MaxPeers-1:0] above;
    logic found_above;
    logic [PeerW-1:0] first_above;
    logic [PeerW-1:0] first_any;
    above = pnonempty_q & above_mask_q;
    found_above = 1'b0;
    first_above = '0;
    first_any = '0;
    for (int p = MaxPeers - 1; p >= 0; p--) begin
      if (above[p]) begin
        found_above = 1'b1;
        first_above = PeerW'(p);
      end
      if (pnonempty_q[p]) first_any = PeerW'(p);
    end
    next_peer_found = (pnonempty_q != '0);
    next_peer = found_above ? first_above : first_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_peer_valid_q <= 1'b0;
      next_peer_q <= '0;
    end else begin
      next_peer_valid_q <= next_peer_found;
      next_peer_q <= next_peer;
    end
  end

  assign switch_peer = (!pnonempty_q[cur_peer_q] || (burst_q == ($clog2(
      PopBurst + 1
  ))'(PopBurst))) && next_peer_valid_q;

  // peers after the current one, kept with it so that the search starts from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) above_mask_q <= '1 << 1;
    else if (switch_peer) above_mask_q <= '1 << (next_peer_q + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_peer_q <= '0;
      burst_q <= '0;
      rrd_valid_q <= 1'b0;
      rrd_entry_q <= '0;
      rdp_valid_q <= 1'b0;
      rdp_entry_q <= '0;
    end else begin
      rrd_valid_q <= pop_read;
      if (pop_read) rrd_entry_q <= pop_entry;
      rdp_valid_q <= rrd_valid_q;
      if (rrd_valid_q) rdp_entry_q <= rrd_entry_q;
      if ((!pnonempty_q[cur_peer_q] || (burst_q == ($clog2(
              PopBurst + 1
          ))'(PopBurst))) && next_peer_valid_q) begin
        cur_peer_q <= next_peer_q;
        burst_q <= '0;
      end else if (pop) begin
        burst_q <= burst_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i && !sess_restart_valid_i |=> rsp_valid_o && $stable(
      rsp_o
  ));

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_push_ready);

  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_vec & ~used_q) == '0)
  else $error("hsk_target_rsp: response entry or unit freed twice");

  a_release_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_release_valid_i |-> used_q[{
    1'b1, ClassIdxW'(rsp_release_unit_i)
  }])
  else $error("hsk_target_rsp: release of a unit that is not in use");

  a_one_unit_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(atomic_alloc_valid_i && read_alloc_valid_i && read_alloc_ready_o));

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (walloc_fire |-> !used_q[walloc_entry]) and (ralloc_fire |-> !used_q[ralloc_entry]));

  a_alloc_lines_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ralloc_fire |-> (!ralloc_lines[0] || line_avail[0][cls_idx[1][RspWordW-1:0]]) &&
                      (!ralloc_lines[1] || line_avail[1][cls_idx[1][RspWordW-1:0]]))
  else $error("hsk_target_rsp: response unit allocated over a line in use");

  a_comp_ended :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comp_valid && comp_to_flist |-> !ended_q[comp.entry])
  else $error("hsk_target_rsp: completion of an ended frame routed to a frame list");

  a_wpend_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wpend_q |-> used_q[wpend_entry_q]);

  a_comp_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comp_valid |-> used_q[comp.entry])
  else $error("hsk_target_rsp: completion of a free entry");

  a_splice_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      splice |-> splice_peer == peer_q[fhead_q[splice_fnum]])
  else $error("hsk_target_rsp: frame list holds another peer's entry");

  a_bank_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ram_we & ram_rd) == '0);

  a_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(atomic_alloc_valid_i && read_alloc_valid_i && read_alloc_ready_o));
`endif

endmodule
