// Write and atomic release, W drain and B handling of the target.
// Write elements wait in an age-ordered queue until their frame is decided, and then leave one a
// cycle, in order per source, straight into the AW register, or to be dropped or answered with an
// error. An element pushed into a frame that is already decided can leave in its push cycle. A
// released write drains its landing lines into W and joins its source's B order list, which the B
// responses of that source's single HBM ID consume in order. An atomic waits until its source has
// no write outstanding and holds later writes from that source until its B.
module hsk_target_wr
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type hbm_aw_t = hsk_pkg::hbm_aw_t,
    parameter type hbm_w_t = hsk_pkg::hbm_w_t,
    parameter type hbm_b_t = hsk_pkg::hbm_b_t,
    localparam int unsigned Depth = Cfg.WrElemDepth,
    localparam int unsigned HazEntries = Cfg.NumHazardEntries,
    localparam int unsigned HazIdxW = $clog2(HazEntries)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // element push, into the hazard entry reserved for it
    input  logic                                              push_i,
    input  tgt_wr_elem_t                                      push_elem_i,
    input  logic         [      HazIdxW-1:0]                  push_hazard_i,
    input  logic         [  RestartGenW-1:0]                  push_restart_gen_i,
    input  logic         [     MaxPeers-1:0][RestartGenW-1:0] restart_gen_i,
    // frame state, this cycle's frame end included
    input  logic         [     NumFnums-1:0]                  fnum_accept_i,
    input  logic         [     NumFnums-1:0]                  fnum_discard_i,
    // response entry allocation: write class, and read class for data-returning atomics
    output logic                                              walloc_valid_o,
    input  logic                                              walloc_ready_i,
    input  logic         [    ClassIdxW-1:0]                  walloc_idx_i,
    output logic                                              ralloc_valid_o,
    input  logic                                              ralloc_ready_i,
    output logic                                              ralloc_wait_o,
    input  logic         [     RspUnitW-1:0]                  ralloc_unit_i,
    output alloc_t                                            alloc_o,
    // completions
    output logic                                              done_valid_o,
    input  logic                                              done_ready_i,
    output done_t                                             done_o,
    output logic                                              fail_valid_o,
    input  logic                                              fail_ready_i,
    output done_t                                             fail_o,
    // queue slot returned, elements dropped with their reservations
    output logic                                              remove_o,
    output logic                                              drop_valid_o,
    output logic         [        FnumW-1:0]                  drop_fnum_o,
    output logic                                              drop_entry_o,
    output logic                                              drop_unit_o,
    output logic         [LinesPerBlock-1:0]                  drop_unit_lines_o,
    // hazard entries answered or dropped
    output logic         [   HazEntries-1:0]                  hazard_free_o,
    output logic         [              1:0]                  hazard_free_num_o,
    // accesses answered
    output logic         [              2:0]                  epoch_done_valid_o,
    output logic         [              2:0][     EpochW-1:0] epoch_done_o,
    // atomics and the read side
    output logic         [     MaxPeers-1:0][   RspUnitW-1:0] atomic_unit_o,
    output logic                                              atomic_alloc_o,
    output logic         [     RspUnitW-1:0]                  atomic_alloc_unit_o,
    output logic         [     SlotIdxW-1:0]                  atomic_alloc_first_o,
    output logic         [     SlotIdxW-1:0]                  atomic_alloc_last_o,
    output logic         [     MaxPeers-1:0]                  atomic_r_wait_o,
    input  logic                                              atomic_r_done_i,
    input  logic         [        PeerW-1:0]                  atomic_r_src_i,
    input  logic         [              1:0]                  atomic_r_status_i,
    // landing buffer
    output logic                                              land_rd_valid_o,
    output logic         [    LandLineW-1:0]                  land_rd_line_o,
    input  logic                                              land_rd_ready_i,
    input  land_line_t                                        land_rd_data_i,
    // HBM write channels
    output logic                                              aw_valid_o,
    output hbm_aw_t                                           aw_o,
    input  logic                                              aw_ready_i,
    output logic                                              w_valid_o,
    output hbm_w_t                                            w_o,
    input  logic                                              w_ready_i,
    input  logic                                              b_valid_i,
    input  hbm_b_t                                            b_i,
    output logic                                              b_ready_o,
    output logic                                              b_stray_o
);

  localparam int unsigned BDepth = 2;
  localparam int unsigned BPtrW = $clog2(BDepth);
  localparam int unsigned BCountW = $clog2(BDepth + 1);
  localparam int unsigned OutstandingW = HazIdxW + 1;

  // queue
  tgt_wr_elem_t [Depth-1:0] q_elem;
  logic [Depth-1:0][HazIdxW-1:0] q_hazard;
  logic [Depth-1:0][RestartGenW-1:0] q_gen;
  logic [Depth-1:0] q_valid;
  logic [Depth-1:0][Depth-1:0] older;
  logic [Depth-1:0][Depth-1:0] older_src;
  logic [Depth-1:0] older_same_src;
  logic [Depth-1:0] q_pick;
  logic [Depth-1:0] push_src_match;
  logic [Depth-1:0] eligible;
  logic sel_valid;

  // pick among the queue and the push
  logic [Depth-1:0] q_decided;
  logic [Depth-1:0] q_source_free;
  logic [Depth-1:0] q_source_ok;
  logic [Depth-1:0] q_source_state;
  logic [MaxPeers-1:0] source_write_ok;
  logic [MaxPeers-1:0] source_atomic_ok;
  logic [Depth-1:0] q_data_atomic;
  logic [Depth-1:0] q_release_go;
  logic [Depth-1:0] q_fail_go;
  logic push_data_atomic;
  logic pick_wrelease;
  logic pick_rrelease;
  logic pick_wfail;
  logic pick_rfail;
  logic pick_walloc_go;
  logic pick_ralloc_go;
  logic pick_release_go;
  logic pick_fail_go;
  logic push_source_ok;
  logic push_older_queued;
  logic push_decided;
  logic push_eligible;
  logic pick_valid;
  logic pick_queued;
  logic act;
  logic bypass;
  tgt_wr_elem_t pick;
  logic [HazIdxW-1:0] pick_hazard;
  logic ralloc_wait_q;
  logic drop_free_q;
  logic [HazIdxW-1:0] drop_free_hazard_q;

  // per source
  logic [MaxPeers-1:0][OutstandingW-1:0] outstanding_q;
  logic [MaxPeers-1:0][HazIdxW-1:0] src_head_q;
  logic [MaxPeers-1:0][HazIdxW-1:0] src_tail_q;
  logic [MaxPeers-1:0] atomic_out_q;
  logic [MaxPeers-1:0] atomic_data_q;
  logic [MaxPeers-1:0] atomic_b_q;
  logic [MaxPeers-1:0] atomic_r_q;
  logic [MaxPeers-1:0][1:0] atomic_status_q;
  logic [MaxPeers-1:0][HazIdxW-1:0] atomic_hazard_q;
  logic [MaxPeers-1:0][RspUnitW-1:0] atomic_unit_q;
  logic [MaxPeers-1:0] atomic_complete;
  logic [MaxPeers-1:0] write_ok_q;
  logic [MaxPeers-1:0] atomic_ok_q;
  logic released_q;
  logic [PeerW-1:0] released_src_q;
  logic released_atomic_q;
  logic released_data_atomic_q;
  logic [HazIdxW-1:0] released_hazard_q;
  logic [RspUnitW-1:0] released_unit_q;
  logic [SlotIdxW-1:0] released_first_q;
  logic [SlotIdxW-1:0] released_last_q;
  logic released2_q;
  logic [PeerW-1:0] released2_src_q;
  logic released2_atomic_q;
  logic [Depth-1:0] q_discard;
  logic [Depth-1:0] q_stale;
  logic pick_stale;

  // per hazard entry
  logic [HazEntries-1:0][HazIdxW-1:0] hz_next_q;
  logic [HazEntries-1:0][RspEntryW-1:0] hz_entry_q;
  logic [HazEntries-1:0][EpochW-1:0] hz_epoch_q;

  // release decision
  logic discard_now;
  logic accept_now;
  logic pick_atomic;
  logic pick_data_atomic;
  logic do_drop;
  logic do_fail;
  logic do_release;
  logic remove;
  logic aw_free;
  logic job_room;
  entry_t new_entry;


  // AW register and skid
  logic aw_valid_q;
  hbm_aw_t aw_q;
  logic aw_skid_valid_q;
  hbm_aw_t aw_skid_q;
  hbm_aw_t aw_next;

  // B
  logic b_in_valid_q;
  hbm_b_t b_in_q;
  hbm_b_t [BDepth-1:0] b_buf_q;
  logic [BPtrW-1:0] b_rd_ptr_q;
  logic [BPtrW-1:0] b_wr_ptr_q;
  logic [BCountW-1:0] b_count_q;
  logic b_head_valid;
  hbm_b_t b_head;
  logic b_head_pop;
  logic b_is_write;
  logic b_is_atomic;
  logic b_known;
  logic b_write_wait;
  logic b_atomic_take;
  logic [PeerW-1:0] b_src;
  logic [HazIdxW-1:0] b_hazard;
  logic done_free;
  logic done_valid_q;
  done_t done_q;
  logic b_write_done;
  logic atomic_any_complete;
  logic [PeerW-1:0] atomic_done_src;
  logic atomic_done_fire;

  // Source state
  // Whether a source may release a write or an atomic is registered, so the pick does not wait on
  // the per-source counters. A release updates the source state from a register a cycle later, and
  // the flops show it one cycle after that, so the pick also checks the releases of the last two
  // cycles: after an atomic its source waits, and so does an atomic behind a write just released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ok_q <= '1;
      atomic_ok_q <= '1;
      released_q <= 1'b0;
      released_src_q <= '0;
      released_atomic_q <= 1'b0;
      released_data_atomic_q <= 1'b0;
      released_hazard_q <= '0;
      released_unit_q <= '0;
      released_first_q <= '0;
      released_last_q <= '0;
      released2_q <= 1'b0;
      released2_src_q <= '0;
      released2_atomic_q <= 1'b0;
    end else begin
      write_ok_q <= source_write_ok;
      atomic_ok_q <= source_atomic_ok;
      released_q <= do_release;
      released_src_q <= pick.src;
      released_atomic_q <= pick_atomic;
      released_data_atomic_q <= pick_data_atomic;
      released_hazard_q <= pick_hazard;
      released_unit_q <= ralloc_unit_i;
      released_first_q <= pick.first_byte[ByteIdxW-1-:SlotIdxW];
      released_last_q <= pick.last_byte[ByteIdxW-1-:SlotIdxW];
      released2_q <= released_q;
      released2_src_q <= released_src_q;
      released2_atomic_q <= released_atomic_q;
    end
  end

`ifndef SYNTHESIS
  logic [Depth-1:0] q_source_lookup;
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      q_source_lookup[k] = q_elem[k].is_atomic ? atomic_ok_q[q_elem[k].src] :
          write_ok_q[q_elem[k].src];
    end
  end
`endif

  always_comb begin
    for (int s = 0; s < MaxPeers; s++) begin
      source_write_ok[s]  = !atomic_out_q[s];
      source_atomic_ok[s] = !atomic_out_q[s] && (outstanding_q[s] == '0);
    end
  end

  // Source state per candidate
  // Whether a source may release a write or an atomic comes from flops, the queue's per slot,
  // corrected for a release of the same source in the last two cycles.
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      q_source_ok[k] = q_source_state[k] && !(released_q && (released_src_q == q_elem[k].src) &&
          (released_atomic_q || q_elem[k].is_atomic)) && !(released2_q &&
          (released2_src_q == q_elem[k].src) && (released2_atomic_q || q_elem[k].is_atomic));
    end
  end

  assign push_source_ok = (push_elem_i.is_atomic ? atomic_ok_q[push_elem_i.src] :
      write_ok_q[push_elem_i.src]) && !(released_q && (released_src_q == push_elem_i.src) &&
      (released_atomic_q || push_elem_i.is_atomic)) && !(released2_q &&
      (released2_src_q == push_elem_i.src) && (released2_atomic_q || push_elem_i.is_atomic));

  // Eligibility
  // Elements from one source leave in order, and those of other sources pass a blocked one. The
  // decision for a frame counts in its own cycle, so the AW register loads at the next edge.
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      older_same_src[k] = ((older_src[k] & q_valid) != '0);
      q_discard[k] = fnum_discard_i[q_elem[k].fnum];
      q_stale[k] = (q_gen[k] != restart_gen_i[q_elem[k].src]);
      q_decided[k] = q_discard[k] || fnum_accept_i[q_elem[k].fnum];
      q_source_free[k] = fnum_discard_i[q_elem[k].fnum] || !q_elem[k].guard_ok || q_source_ok[k];
      eligible[k] = q_valid[k] && !older_same_src[k] && q_decided[k] && q_source_free[k];
    end
  end

  assign push_older_queued = ((push_src_match & q_valid) != '0);

  assign push_decided = fnum_discard_i[push_elem_i.fnum] || fnum_accept_i[push_elem_i.fnum];
  assign push_eligible = push_i && !push_older_queued && push_decided &&
      (fnum_discard_i[push_elem_i.fnum] || !push_elem_i.guard_ok ||
       push_source_ok);

  // A release needs an empty skid register, so AWREADY stays out of the pick.
  assign aw_free = !aw_skid_valid_q;

  // Pick
  // The oldest eligible queue entry goes first, and the element pushed in this cycle only when no
  // queue entry is eligible. Entries stay in their slots and an age matrix orders them, so a pick
  // never moves the others.
  always_comb begin
    for (int k = 0; k < Depth; k++) q_pick[k] = eligible[k] && ((eligible & older[k]) == '0);
  end

  assign sel_valid = (eligible != '0);

  always_comb begin
    pick = '0;
    pick_hazard = '0;
    for (int k = 0; k < Depth; k++) begin
      if (q_pick[k]) begin
        pick = pick | q_elem[k];
        pick_hazard = pick_hazard | q_hazard[k];
      end
    end
    if (!sel_valid) begin
      pick = push_elem_i;
      pick_hazard = push_hazard_i;
    end
  end

  assign pick_valid  = sel_valid || push_eligible;
  assign pick_queued = sel_valid;

  // Release
  // Each slot works out on its own flops whether it would be released or refused, and the pick
  // only selects among those, so the wide element select stays off the decision. The two
  // allocation readies come last, because the read class waits on the read side's request.
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      q_data_atomic[k] = q_elem[k].is_atomic && (q_elem[k].atop[5:4] != AtopStore);
      q_release_go[k] = !q_discard[k] && q_elem[k].guard_ok && aw_free;
      q_fail_go[k] = !q_discard[k] && !q_elem[k].guard_ok && fail_ready_i;
    end
  end

  assign push_data_atomic = push_elem_i.is_atomic && (push_elem_i.atop[5:4] != AtopStore);

  always_comb begin
    if (sel_valid) begin
      pick_wrelease = ((q_pick & q_release_go & ~q_data_atomic) != '0);
      pick_rrelease = ((q_pick & q_release_go & q_data_atomic) != '0);
      pick_wfail = ((q_pick & q_fail_go & ~q_data_atomic) != '0);
      pick_rfail = ((q_pick & q_fail_go & q_data_atomic) != '0);
    end else begin
      pick_wrelease = !push_data_atomic && !fnum_discard_i[push_elem_i.fnum] &&
          push_elem_i.guard_ok && aw_free;
      pick_rrelease = push_data_atomic && !fnum_discard_i[push_elem_i.fnum] &&
          push_elem_i.guard_ok && aw_free;
      pick_wfail = !push_data_atomic && !fnum_discard_i[push_elem_i.fnum] &&
          !push_elem_i.guard_ok && fail_ready_i;
      pick_rfail = push_data_atomic && !fnum_discard_i[push_elem_i.fnum] &&
          !push_elem_i.guard_ok && fail_ready_i;
    end
  end

  assign pick_walloc_go = walloc_ready_i && (pick_wrelease || pick_wfail);
  assign pick_ralloc_go = ralloc_ready_i && (pick_rrelease || pick_rfail);
  assign pick_release_go = (walloc_ready_i && pick_wrelease) || (ralloc_ready_i && pick_rrelease);
  assign pick_fail_go = (walloc_ready_i && pick_wfail) || (ralloc_ready_i && pick_rfail);

  assign pick_atomic = pick.is_atomic;
  assign pick_data_atomic = pick.is_atomic && (pick.atop[5:4] != AtopStore);
  assign discard_now = sel_valid ? ((q_pick & q_discard) != '0) : fnum_discard_i[push_elem_i.fnum];
  assign pick_stale = sel_valid ? ((q_pick & q_stale) != '0) :
      (push_restart_gen_i != restart_gen_i[push_elem_i.src]);
  assign accept_now = !discard_now;
  assign do_drop = pick_valid && discard_now && job_room;
  assign do_fail = pick_valid && pick_fail_go && job_room;
  assign do_release = pick_valid && pick_release_go && job_room;
  assign act = do_drop || do_fail || do_release;
  assign remove = act && pick_queued;
  assign bypass = act && !pick_queued;

  // A data-returning atomic that lost its unit to a read asks for the next one, so that a stream
  // of reads cannot hold it off. Reads see the request from a flop, which keeps the read and
  // write release paths apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ralloc_wait_q <= 1'b0;
    else ralloc_wait_q <= pick_valid && pick_data_atomic && accept_now && !ralloc_ready_i;
  end

  assign ralloc_wait_o = ralloc_wait_q;

  // Allocation
  assign walloc_valid_o = pick_valid && pick_walloc_go && job_room;
  assign ralloc_valid_o = pick_valid && pick_ralloc_go && job_room;
  assign new_entry = pick_data_atomic ? {1'b1, ClassIdxW'(ralloc_unit_i)} : {1'b0, walloc_idx_i};

  always_comb begin
    alloc_o = '0;
    alloc_o.info.peer = pick.src;
    // An AtomicStore is answered as a write. Response headers do not echo AWATOP, so the receiver
    // could not tell an atomic response without data from one with data.
    alloc_o.info.kind = pick_data_atomic ? ElemAtRsp : ElemWrRsp;
    alloc_o.info.part = pick.part;
    alloc_o.info.wtag = pick.wtag;
    alloc_o.info.wgen = pick.wgen;
    alloc_o.info.rtag = pick.rtag;
    alloc_o.info.rgen = pick.rgen;
    alloc_o.info.first_byte = pick.first_byte;
    alloc_o.info.last_byte = pick.last_byte;
    alloc_o.info.block = pick.block;
    alloc_o.fnum = pick.fnum;
    alloc_o.guard_fail = !pick.guard_ok;
    alloc_o.stale = pick_stale;
  end

  assign fail_valid_o = do_fail;
  assign fail_o = '{entry: new_entry, status: RespSlvErr};

  assign remove_o = act;
  assign drop_valid_o = do_drop;
  assign drop_fnum_o = pick.fnum;
  assign drop_entry_o = do_drop && !pick_data_atomic;
  assign drop_unit_o = do_drop && pick_data_atomic;
  assign drop_unit_lines_o = '1;

  assign atomic_alloc_o = released_q && released_data_atomic_q;
  assign atomic_alloc_unit_o = released_unit_q;
  assign atomic_alloc_first_o = released_first_q;
  assign atomic_alloc_last_o = released_last_q;
  assign atomic_unit_o = atomic_unit_q;
  assign atomic_r_wait_o = atomic_out_q & atomic_data_q & ~atomic_r_q;

  // Queue slots
  hsk_target_wr_slots #(
      .Cfg(Cfg)
  ) u_slots (
      .clk_i,
      .rst_ni,
      .push_i,
      .push_elem_i,
      .push_hazard_i,
      .push_restart_gen_i,
      .bypass_i          (bypass),
      .source_write_ok_i (source_write_ok),
      .source_atomic_ok_i(source_atomic_ok),
      .remove_i          (remove),
      .remove_slot_i     (q_pick),
      .valid_o           (q_valid),
      .elem_o            (q_elem),
      .hazard_o          (q_hazard),
      .restart_gen_o     (q_gen),
      .source_ok_o       (q_source_state),
      .older_o           (older),
      .older_src_o       (older_src),
      .push_src_match_o  (push_src_match)
  );

  // AW register and skid
  always_comb begin
    aw_next = '0;
    aw_next.id = {pick_atomic ? 2'b01 : 2'b00, (HbmIdW - 2)'(pick.src)};
    // An atomic is one beat at its own address and size, so that AtomicCompare keeps the half its
    // address names; writes move whole lines.
    if (pick_atomic) begin
      aw_next.addr = {pick.block, pick.first_byte};
      aw_next.len  = 8'd0;
      aw_next.size = pick.asize;
    end else begin
      aw_next.addr = {pick.block, pick.first_byte[ByteIdxW-1], 7'b0};
      aw_next.len  = 8'(pick.last_byte[ByteIdxW-1]) - 8'(pick.first_byte[ByteIdxW-1]);
      aw_next.size = 3'd7;
    end
    aw_next.burst = BurstIncr;
    aw_next.atop  = pick_atomic ? pick.atop : 6'b0;
    aw_next.user  = {pick.src, pick.part};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_skid_valid_q <= 1'b0;
      aw_skid_q <= '0;
    end else if (!aw_valid_q || aw_ready_i) begin
      aw_valid_q <= aw_skid_valid_q || do_release;
      if (aw_skid_valid_q) aw_q <= aw_skid_q;
      else if (do_release) aw_q <= aw_next;
      aw_skid_valid_q <= 1'b0;
    end else if (do_release) begin
      aw_skid_valid_q <= 1'b1;
      aw_skid_q <= aw_next;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // Landing line jobs and W
  hsk_target_wr_drain #(
      .hbm_w_t(hbm_w_t)
  ) u_drain (
      .clk_i,
      .rst_ni,
      .job_push_i   (act),
      .job_lines_i  (pick.line),
      .job_used_i   (pick.line_used),
      .job_discard_i(!do_release),
      .job_room_o   (job_room),
      .land_rd_valid_o,
      .land_rd_line_o,
      .land_rd_ready_i,
      .land_rd_data_i,
      .w_valid_o,
      .w_o,
      .w_ready_i
  );

  // B port register
  // B is registered at the port and buffered like R in the read side.
  assign b_ready_o = (int'(b_count_q) + int'(b_in_valid_q)) < BDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_in_valid_q <= 1'b0;
    else b_in_valid_q <= b_valid_i && b_ready_o;
  end

  always_ff @(posedge clk_i) begin
    b_in_q <= b_i;
  end

  // B buffer
  assign b_head_valid = (b_count_q != '0) || b_in_valid_q;
  assign b_head = (b_count_q == '0) ? b_in_q : b_buf_q[b_rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_rd_ptr_q <= '0;
      b_wr_ptr_q <= '0;
      b_count_q  <= '0;
    end else begin
      if (b_in_valid_q) b_wr_ptr_q <= (b_wr_ptr_q == BPtrW'(BDepth - 1)) ? '0 : b_wr_ptr_q + 1'b1;
      if (b_head_pop) b_rd_ptr_q <= (b_rd_ptr_q == BPtrW'(BDepth - 1)) ? '0 : b_rd_ptr_q + 1'b1;
      b_count_q <= b_count_q + BCountW'(b_in_valid_q) - BCountW'(b_head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_in_valid_q) b_buf_q[b_wr_ptr_q] <= b_in_q;
  end

  assign b_is_write = (b_head.id[HbmIdW-1-:2] == 2'b00);
  assign b_is_atomic = (b_head.id[HbmIdW-1-:2] == 2'b01);
  assign b_src = b_head.id[PeerW-1:0];
  assign b_hazard = src_head_q[b_src];
  assign done_free = !done_valid_q || done_ready_i;

  // Stray B
  // After a reset HBM may still answer writes issued before it. A B whose ID has nothing
  // outstanding, a read ID included, is taken and thrown away.
  assign b_known = b_is_write ? (outstanding_q[b_src] != '0) :
      (b_is_atomic && atomic_out_q[b_src] && !atomic_b_q[b_src]);
  assign b_write_wait = b_head_valid && b_is_write && b_known;
  assign b_write_done = b_write_wait && done_free;
  assign b_atomic_take = b_head_valid && b_is_atomic && b_known;
  assign b_head_pop = b_write_done || b_atomic_take || (b_head_valid && !b_known);
  assign b_stray_o = b_head_valid && !b_known;

  // Atomic completion
  // Both the B and, for a data-returning atomic, the R must be in before its response is posted.
  always_comb begin
    for (int s = 0; s < MaxPeers; s++) begin
      atomic_complete[s] = atomic_out_q[s] && atomic_b_q[s] && (atomic_r_q[s] || !atomic_data_q[s]);
    end
    atomic_any_complete = 1'b0;
    atomic_done_src = '0;
    for (int s = MaxPeers - 1; s >= 0; s--) begin
      if (atomic_complete[s]) begin
        atomic_any_complete = 1'b1;
        atomic_done_src = PeerW'(s);
      end
    end
  end

  assign atomic_done_fire = atomic_any_complete && !b_write_wait && done_free;

  // The completion is registered before it goes to the response manager.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      if (done_ready_i) done_valid_q <= 1'b0;
      if (b_write_done) begin
        done_valid_q <= 1'b1;
        done_q <= '{entry: hz_entry_q[b_hazard], status: b_head.resp};
      end else if (atomic_done_fire) begin
        done_valid_q <= 1'b1;
        done_q <= '{
            entry: hz_entry_q[atomic_hazard_q[atomic_done_src]],
            status: atomic_status_q[atomic_done_src]
        };
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  // Hazard entries and epochs
  // A dropped or refused element frees its hazard entry a cycle later, so that the read side does
  // not wait on the release pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_free_q <= 1'b0;
      drop_free_hazard_q <= '0;
    end else begin
      drop_free_q <= do_drop || do_fail;
      drop_free_hazard_q <= pick_hazard;
    end
  end

  always_comb begin
    hazard_free_o = '0;
    if (b_write_done) hazard_free_o[b_hazard] = 1'b1;
    if (atomic_done_fire) hazard_free_o[atomic_hazard_q[atomic_done_src]] = 1'b1;
    if (drop_free_q) hazard_free_o[drop_free_hazard_q] = 1'b1;
  end

  assign hazard_free_num_o = 2'(b_write_done) + 2'(atomic_done_fire) + 2'(drop_free_q);

  assign epoch_done_valid_o[0] = do_drop || do_fail;
  assign epoch_done_o[0] = pick.epoch;
  assign epoch_done_valid_o[1] = b_write_done;
  assign epoch_done_o[1] = hz_epoch_q[b_hazard];
  assign epoch_done_valid_o[2] = atomic_done_fire;
  assign epoch_done_o[2] = hz_epoch_q[atomic_hazard_q[atomic_done_src]];

  // Per-source write order and atomic state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      src_head_q <= '0;
      src_tail_q <= '0;
      atomic_out_q <= '0;
      atomic_data_q <= '0;
      atomic_b_q <= '0;
      atomic_r_q <= '0;
      atomic_status_q <= '0;
      atomic_hazard_q <= '0;
      atomic_unit_q <= '0;
    end else begin
      // B of a write leaves the head of its source list
      if (b_write_done) begin
        src_head_q[b_src] <= hz_next_q[b_hazard];
      end

      // released write joins its source list, a cycle after its AW was loaded
      if (released_q && !released_atomic_q) begin
        if ((outstanding_q[released_src_q] == '0) || (b_write_done && (b_src == released_src_q) &&
                                                      (outstanding_q[released_src_q] == OutstandingW'(1)))) begin
          src_head_q[released_src_q] <= released_hazard_q;
        end
        src_tail_q[released_src_q] <= released_hazard_q;
      end

      for (int s = 0; s < MaxPeers; s++) begin
        logic inc;
        logic dec;
        inc = released_q && !released_atomic_q && (released_src_q == PeerW'(s));
        dec = b_write_done && (b_src == PeerW'(s));
        outstanding_q[s] <= outstanding_q[s] + OutstandingW'(inc) - OutstandingW'(dec);
      end

      // atomic
      if (released_q && released_atomic_q) begin
        atomic_out_q[released_src_q] <= 1'b1;
        atomic_data_q[released_src_q] <= released_data_atomic_q;
        atomic_b_q[released_src_q] <= 1'b0;
        atomic_r_q[released_src_q] <= 1'b0;
        atomic_status_q[released_src_q] <= RespOkay;
        atomic_hazard_q[released_src_q] <= released_hazard_q;
        if (released_data_atomic_q) atomic_unit_q[released_src_q] <= released_unit_q;
      end
      if (b_atomic_take) begin
        atomic_b_q[b_src] <= 1'b1;
        if (b_head.resp != RespOkay) atomic_status_q[b_src] <= b_head.resp;
      end
      if (atomic_r_done_i) begin
        atomic_r_q[atomic_r_src_i] <= 1'b1;
        if (atomic_r_status_i != RespOkay) atomic_status_q[atomic_r_src_i] <= atomic_r_status_i;
      end
      if (atomic_done_fire) atomic_out_q[atomic_done_src] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (released_q && !released_atomic_q && (outstanding_q[released_src_q] != '0)) begin
      hz_next_q[src_tail_q[released_src_q]] <= released_hazard_q;
    end
    if (do_release || do_fail) hz_entry_q[pick_hazard] <= new_entry;
    if (push_i) hz_epoch_q[push_hazard_i] <= push_elem_i.epoch;
  end

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      q_pick
  ) && (sel_valid == (q_pick != '0)));

  a_source_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act && !pick_queued |-> !push_older_queued)
  else $error("hsk_target_wr: pushed element passed an older one of its source");

  a_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_in_valid_q |-> int'(b_count_q) < BDepth)
  else $error("hsk_target_wr: B registered at the port without room in the buffer");

  a_b_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_head_valid && !b_head_pop |=> b_head_valid && $stable(
      b_head
  ));

  a_b_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_write_done |-> b_is_write && outstanding_q[b_src] != '0)
  else $error("hsk_target_wr: B taken for a source with no write outstanding");

  a_b_atomic_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_atomic_take |-> atomic_out_q[b_src] && !atomic_b_q[b_src])
  else $error("hsk_target_wr: B taken for a source with no atomic outstanding");

  a_b_stray_no_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_head_valid && !b_known |-> b_head_pop && !b_write_done && !b_atomic_take)
  else $error("hsk_target_wr: stray B took effect");

  a_release_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid && accept_now |->
      (do_release == (pick.guard_ok && aw_free && job_room &&
                      (pick_data_atomic ? ralloc_ready_i : walloc_ready_i))) &&
      (do_fail == (!pick.guard_ok && fail_ready_i && job_room &&
                   (pick_data_atomic ? ralloc_ready_i : walloc_ready_i))) &&
      (walloc_valid_o == ((do_fail || do_release) && !pick_data_atomic)) &&
      (ralloc_valid_o == ((do_fail || do_release) && pick_data_atomic)))
  else $error("hsk_target_wr: slot release terms disagree with the picked element");

  a_source_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (q_valid & (q_source_state ^ q_source_lookup)) == '0)
  else $error("hsk_target_wr: slot source state disagrees with its source");

  a_alloc_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (do_release || do_fail) |-> (walloc_valid_o && walloc_ready_i) ||
                                  (ralloc_valid_o && ralloc_ready_i));
`endif

endmodule
