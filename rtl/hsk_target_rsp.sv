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
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // write class allocation (writes and AtomicStore)
    input  logic                      walloc_valid_i,
    output logic                      walloc_ready_o,
    output logic      [ClassIdxW-1:0] walloc_idx_o,
    input  alloc_t                    walloc_i,
    // read class allocation: data-returning atomics first, then reads
    input  logic                      atomic_alloc_valid_i,
    output logic                      atomic_alloc_ready_o,
    input  alloc_t                    atomic_alloc_i,
    input  logic                      atomic_alloc_wait_i,
    input  logic                      read_alloc_valid_i,
    output logic                      read_alloc_ready_o,
    input  alloc_t                    read_alloc_i,
    output logic      [ RspUnitW-1:0] unit_o,
    // completions
    input  logic                      rd_done_valid_i,
    output logic                      rd_done_ready_o,
    input  done_t                     rd_done_i,
    input  logic                      wr_done_valid_i,
    output logic                      wr_done_ready_o,
    input  done_t                     wr_done_i,
    input  logic                      rd_fail_valid_i,
    output logic                      rd_fail_ready_o,
    input  done_t                     rd_fail_i,
    input  logic                      wr_fail_valid_i,
    output logic                      wr_fail_ready_o,
    input  done_t                     wr_fail_i,
    // frames
    input  logic      [ NumFnums-1:0] fnum_open_i,
    input  logic                      fend_valid_i,
    input  tgt_fend_t                 fend_i,
    output logic                      resolved_o,
    output logic      [    FnumW-1:0] resolved_fnum_o,
    output logic      [ NumFnums-1:0] splice_busy_o,
    // tx
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output rsp_desc_t                 rsp_o,
    input  logic                      rsp_release_valid_i,
    input  logic      [ RspUnitW-1:0] rsp_release_unit_i,
    // session restart
    input  logic                      sess_restart_valid_i,
    input  logic      [    PeerW-1:0] sess_restart_peer_i,
    // returned to the pools
    output logic      [          1:0] entries_freed_o,
    output logic      [          1:0] units_freed_o,
    // guard refusals, reported once their frame is accepted
    output logic                      fault_valid_o,
    output fault_t                    fault_o
);

  localparam int unsigned NumEntries = 2 ** RspEntryW;
  localparam int unsigned ClassSize = 2 ** ClassIdxW;
  localparam int unsigned BankDepth = ClassSize / 2;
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
  logic [NumEntries-1:0] fail_q;
  logic [NumEntries-1:0][1:0] status_q;
  logic [NumEntries-1:0][FnumW-1:0] fnum_q;
  logic [NumEntries-1:0][PeerW-1:0] peer_q;
  logic [NumEntries-1:0][RspEntryW-1:0] next_q;

  // pools: per class, the next free entry of each descriptor bank
  logic [1:0][ClassSize-1:0] free_q;
  logic [1:0][ClassSize-1:0] free_d;
  logic [1:0][1:0] nf_valid_q;
  logic [1:0][1:0][ClassIdxW-1:0] nf_q;
  logic [1:0][1:0] other_valid;
  logic [1:0][1:0][ClassIdxW-1:0] other;
  logic [1:0] sel_bank;
  logic [1:0] cls_ready;
  logic [1:0][ClassIdxW-1:0] cls_idx;
  logic [1:0] cls_fire;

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
  alloc_t ralloc;
  entry_t walloc_entry;
  entry_t ralloc_entry;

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
    end else if (comp_in_ready) begin
      comp_valid_q <= comp_in_valid;
      if (comp_in_valid) begin
        comp_q <= comp_in;
        comp_fnum_q <= fnum_q[comp_in.entry];
        comp_peer_q <= peer_q[comp_in.entry];
      end
    end
  end

  assign comp_valid = comp_valid_q && !splice;
  assign comp = comp_q;

  // A completion of a frame that has not ended waits in the frame's list.
  assign comp_fnum = comp_fnum_q;
  assign comp_to_flist = fnum_open_i[comp_fnum];
  assign resolved_o = comp_valid;
  assign resolved_fnum_o = comp_fnum;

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
  // use the RAMs in the same cycle.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (rrd_valid_q && (rrd_entry_q[RspEntryW-1] == 1'(c))) sel_bank[c] = !rrd_entry_q[0];
      else sel_bank[c] = !nf_valid_q[c][0];
      cls_ready[c] = nf_valid_q[c][sel_bank[c]];
      cls_idx[c]   = nf_q[c][sel_bank[c]];
    end
  end

  assign walloc_ready_o = cls_ready[0];
  assign walloc_idx_o = cls_idx[0];
  // Reads go first unless an atomic lost the last round, so that neither side waits on the other's
  // release decision in the same cycle.
  assign atomic_alloc_ready_o = cls_ready[1] && (atomic_alloc_wait_i || !read_alloc_valid_i);
  assign read_alloc_ready_o = cls_ready[1] && !atomic_alloc_wait_i;
  assign unit_o = RspUnitW'(cls_idx[1]);
  assign walloc_fire = walloc_valid_i && cls_ready[0];
  assign ralloc_fire = cls_ready[1] &&
      (atomic_alloc_valid_i || (read_alloc_valid_i && !atomic_alloc_wait_i));
  assign cls_fire = {ralloc_fire, walloc_fire};
  assign ralloc = atomic_alloc_valid_i ? atomic_alloc_i : read_alloc_i;
  assign walloc_entry = {1'b0, cls_idx[0]};
  assign ralloc_entry = {1'b1, cls_idx[1]};

  // Descriptor RAMs
  for (genvar c = 0; c < 2; c++) begin : g_desc
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign ram_we[c][b] = cls_fire[c] && (sel_bank[c] == 1'(b));
      assign ram_rd[c][b] = rrd_valid_q && (rrd_entry_q[RspEntryW-1] == 1'(c)) &&
          (rrd_entry_q[0] == 1'(b));

      hsk_ram_1p #(
          .Depth(BankDepth),
          .Width($bits(rsp_info_t))
      ) u_ram (
          .clk_i,
          .req_i  (ram_we[c][b] || ram_rd[c][b]),
          .we_i   (ram_we[c][b]),
          .addr_i (ram_we[c][b] ? cls_idx[c][ClassIdxW-1:1] : rrd_entry_q[ClassIdxW-1:1]),
          .wdata_i((c == 0) ? walloc_i.info : ralloc.info),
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
    units_freed_o = 2'(pop_free && pop_entry[RspEntryW-1]) +
        2'(out_free && out_head.entry[RspEntryW-1]) + 2'(rsp_release_valid_i);
  end

  // Pools
  // The next free entry of each bank is held in a flop and its successor is found from the pool
  // flops alone, so an allocation never waits on this cycle's frees, which are seen a cycle later.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      free_d[c] = free_q[c] | free_vec[c*ClassSize+:ClassSize];
      if (cls_fire[c]) free_d[c][cls_idx[c]] = 1'b0;
      for (int b = 0; b < 2; b++) begin
        other_valid[c][b] = 1'b0;
        other[c][b] = '0;
        for (int i = BankDepth - 1; i >= 0; i--) begin
          logic [ClassIdxW-1:0] idx;
          idx = ClassIdxW'(2 * i + b);
          if (free_q[c][idx] && !(nf_valid_q[c][b] && (nf_q[c][b] == idx))) begin
            other_valid[c][b] = 1'b1;
            other[c][b] = idx;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q[0] <= ClassSize'((ClassSize + 1)'(1) << WrEntries) - 1'b1;
      free_q[1] <= ClassSize'((ClassSize + 1)'(1) << Units) - 1'b1;
      nf_valid_q <= '0;
      nf_q <= '0;
    end else begin
      free_q <= free_d;
      for (int c = 0; c < 2; c++) begin
        for (int b = 0; b < 2; b++) begin
          if ((cls_fire[c] && (sel_bank[c] == 1'(b))) || !nf_valid_q[c][b]) begin
            nf_valid_q[c][b] <= other_valid[c][b];
            nf_q[c][b] <= other[c][b];
          end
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

      // frame end: a discard drops every entry of the frame
      if (fend_valid_q) begin
        for (int e = 0; e < NumEntries; e++) begin
          if (used_q[e] && live_q[e] && (fnum_q[e] == fend_q.fnum) && !fend_q.accept) begin
            drop_q[e] <= 1'b1;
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
        fail_q[walloc_entry] <= walloc_i.guard_fail;
        status_q[walloc_entry] <= RespOkay;
        fnum_q[walloc_entry] <= walloc_i.fnum;
        peer_q[walloc_entry] <= walloc_i.info.peer;
      end
      if (ralloc_fire) begin
        used_q[ralloc_entry] <= 1'b1;
        live_q[ralloc_entry] <= 1'b1;
        in_flist_q[ralloc_entry] <= 1'b0;
        drop_q[ralloc_entry] <= ralloc.stale;
        fail_q[ralloc_entry] <= ralloc.guard_fail;
        status_q[ralloc_entry] <= RespOkay;
        fnum_q[ralloc_entry] <= ralloc.fnum;
        peer_q[ralloc_entry] <= ralloc.info.peer;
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

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (walloc_fire |-> !used_q[walloc_entry]) and (ralloc_fire |-> !used_q[ralloc_entry]));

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
