// Response entries of the target and their queues towards tx.
// An entry is allocated when its access issues and answered by a completion. A completion whose frame
// has not ended joins that frame's list, which is spliced onto the source peer's list at the frame
// end, so tx never sees an answer to a frame that may still be discarded. tx takes entries from one
// peer list at a time, and entries marked dropped (discarded frame or session restart) are freed
// there instead of being presented. Here we keep the per-entry state and route completions; the
// pools, the lists and the output side are modules of their own.
module hsk_target_rsp
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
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

  // completion fail registers
  logic rd_fail_valid_q;
  done_t rd_fail_q;
  logic wr_fail_valid_q;
  done_t wr_fail_q;

  // completions
  logic take_rd_done;
  logic take_wr_done;
  logic take_rd_fail;
  logic take_wr_fail;
  logic comp_in_ready;
  logic comp_in_valid;
  done_t comp_in;
  logic comp_in_pend;
  logic comp_in_wpend;
  logic comp_valid_q;
  done_t comp_q;
  logic [FnumW-1:0] comp_fnum_q;
  logic [PeerW-1:0] comp_peer_q;
  logic comp_ended_q;
  logic comp_valid;
  logic comp_to_flist;

  // frame ends and lists
  logic fend_valid_q;
  tgt_fend_t fend_q;
  logic splice;
  logic [FnumW-1:0] splice_fnum;
  entry_t splice_head;
  logic [PeerW-1:0] splice_peer;
  logic [NumFnums-1:0] flist_busy;

  // allocation
  logic read_fire;
  logic [1:0] desc_we;
  logic [1:0] desc_bank;
  logic [1:0][ClassIdxW-1:0] desc_idx;
  rsp_info_t [1:0] desc_info;
  entry_t walloc_entry;
  entry_t read_entry;
  entry_t atomic_entry;
  logic wpend_q;
  entry_t wpend_entry_q;
  logic [FnumW-1:0] wpend_fnum_q;
  logic wpend_stale_q;
  logic wpend_fail_q;
  logic [PeerW-1:0] wpend_peer_q;
  logic atomic_pend_q;
  entry_t atomic_pend_entry_q;
  logic atomic_pend_stale_q;
  logic atomic_pend_fail_q;
  logic [FnumW-1:0] atomic_pend_fnum_q;
  logic [PeerW-1:0] atomic_pend_peer_q;

  // pop, output and frees
  logic pop;
  entry_t pop_entry;
  logic pop_drop;
  logic pop_room;
  logic desc_rd_valid;
  entry_t desc_rd_entry;
  entry_t desc_entry;
  entry_t head_entry;
  logic out_free;
  entry_t out_free_entry;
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
        if (comp_in_pend) begin
          comp_fnum_q <= atomic_pend_fnum_q;
          comp_peer_q <= atomic_pend_peer_q;
        end else if (comp_in_wpend) begin
          comp_fnum_q <= wpend_fnum_q;
          comp_peer_q <= wpend_peer_q;
        end else begin
          comp_fnum_q <= fnum_q[comp_in.entry];
          comp_peer_q <= peer_q[comp_in.entry];
        end
        if (comp_in_pend) comp_ended_q <= !fnum_open_i[atomic_pend_fnum_q];
        else if (comp_in_wpend) comp_ended_q <= !fnum_open_i[wpend_fnum_q];
        else comp_ended_q <= ended_q[comp_in.entry];
      end
    end
  end

  // A guard-refused answer can be taken while its entry is still being written.
  assign comp_in_pend = atomic_pend_q && (comp_in.entry == atomic_pend_entry_q);
  assign comp_in_wpend = wpend_q && (comp_in.entry == wpend_entry_q);

  // A completion of a frame that has not ended waits in the frame's list. A frame number can be
  // reused while entries of its earlier frame are still at HBM, so those are marked as ended and
  // never look at the number's state again.
  assign comp_valid = comp_valid_q && !splice;
  assign comp_to_flist = fnum_open_i[comp_fnum_q] && !comp_ended_q;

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

  assign splice_busy_o = flist_busy |
      ((comp_valid && comp_to_flist) ? (NumFnums'(1) << comp_fnum_q) : '0);

  hsk_target_rsp_lists u_lists (
      .clk_i,
      .rst_ni,
      .comp_pending_i (comp_valid_q),
      .comp_to_flist_i(comp_to_flist),
      .comp_entry_i   (comp_q.entry),
      .comp_fnum_i    (comp_fnum_q),
      .comp_peer_i    (comp_peer_q),
      .fend_valid_i   (fend_valid_q),
      .fend_fnum_i    (fend_q.fnum),
      .splice_o       (splice),
      .splice_fnum_o  (splice_fnum),
      .splice_head_o  (splice_head),
      .splice_peer_o  (splice_peer),
      .flist_busy_o   (flist_busy),
      .pop_room_i     (pop_room),
      .pop_o          (pop),
      .pop_entry_o    (pop_entry)
  );

  // Pools
  // The pool sees the write allocation and the read allocation of this cycle. The state of a write
  // entry and of an atomic's unit is set up a cycle later, from the registers below.
  hsk_target_rsp_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i,
      .rst_ni,
      .walloc_valid_i,
      .walloc_ready_o,
      .walloc_idx_o,
      .atomic_alloc_valid_i,
      .atomic_alloc_ready_o,
      .atomic_alloc_wait_i,
      .atomic_unit_o,
      .read_alloc_valid_i,
      .read_alloc_ready_o,
      .read_lines_i    (unit_lines(read_alloc_i.info.first_byte, read_alloc_i.info.last_byte)),
      .read_unit_o,
      .desc_rd_valid_i (desc_rd_valid),
      .desc_rd_entry_i (desc_rd_entry),
      .desc_we_o       (desc_we),
      .desc_bank_o     (desc_bank),
      .desc_idx_o      (desc_idx),
      .pop_free_i      (pop && pop_drop),
      .pop_free_entry_i(pop_entry),
      .out_free_i      (out_free),
      .out_free_entry_i(out_free_entry),
      .release_valid_i (rsp_release_valid_i),
      .release_unit_i  (rsp_release_unit_i),
      .free_vec_o      (free_vec),
      .entries_freed_o,
      .units_freed_o
  );

  assign read_fire = read_alloc_valid_i && read_alloc_ready_o;
  assign walloc_entry = {1'b0, desc_idx[0]};
  assign read_entry = {1'b1, ClassIdxW'(read_unit_o)};
  assign atomic_entry = {1'b1, ClassIdxW'(atomic_unit_o)};
  assign desc_info[0] = walloc_i.info;
  assign desc_info[1] = atomic_alloc_valid_i ? atomic_alloc_i.info : read_alloc_i.info;

  // Output side
  assign pop_drop = drop_q[pop_entry];

  hsk_target_rsp_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i,
      .rst_ni,
      .desc_we_i       (desc_we),
      .desc_bank_i     (desc_bank),
      .desc_idx_i      (desc_idx),
      .desc_info_i     (desc_info),
      .pop_room_o      (pop_room),
      .pop_read_i      (pop && !pop_drop),
      .pop_entry_i     (pop_entry),
      .desc_rd_valid_o (desc_rd_valid),
      .desc_rd_entry_o (desc_rd_entry),
      .desc_entry_o    (desc_entry),
      .desc_status_i   (status_q[desc_entry]),
      .desc_fail_i     (fail_q[desc_entry]),
      .desc_drop_i     (drop_q[desc_entry]),
      .head_entry_o    (head_entry),
      .head_drop_i     (drop_q[head_entry]),
      .abandon_i       (sess_restart_valid_i),
      .rsp_valid_o,
      .rsp_ready_i,
      .rsp_o,
      .out_free_o      (out_free),
      .out_free_entry_o(out_free_entry),
      .fault_valid_o,
      .fault_o
  );

  // Allocation registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wpend_q <= 1'b0;
      wpend_entry_q <= '0;
      wpend_fnum_q <= '0;
      wpend_stale_q <= 1'b0;
      wpend_fail_q <= 1'b0;
      wpend_peer_q <= '0;
    end else begin
      wpend_q <= walloc_valid_i && walloc_ready_o;
      wpend_entry_q <= walloc_entry;
      wpend_fnum_q <= walloc_i.fnum;
      wpend_stale_q <= walloc_i.stale ||
          (sess_restart_valid_i && (sess_restart_peer_i == walloc_i.info.peer));
      wpend_fail_q <= walloc_i.guard_fail;
      wpend_peer_q <= walloc_i.info.peer;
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

  // Per-entry state
  // One set-up serves the write entry, the read unit and the atomic's unit a cycle after release.
  task automatic set_up(input entry_t entry, input logic drop, input logic ended, input logic fail,
                        input logic [FnumW-1:0] fnum, input logic [PeerW-1:0] peer);
    used_q[entry] <= 1'b1;
    live_q[entry] <= 1'b1;
    in_flist_q[entry] <= 1'b0;
    drop_q[entry] <= drop;
    ended_q[entry] <= ended;
    fail_q[entry] <= fail;
    status_q[entry] <= RespOkay;
    fnum_q[entry] <= fnum;
    peer_q[entry] <= peer;
  endtask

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
        status_q[comp_q.entry] <= comp_q.status;
        if (comp_to_flist) in_flist_q[comp_q.entry] <= 1'b1;
        else live_q[comp_q.entry] <= 1'b0;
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
      // A write entry is set up a cycle after its allocation, from registers, which keeps the write
      // side's release out of the entry flops. As for an atomic, a restart in between is applied
      // here and the frame state is read here, since the loops above do not see the entry yet.
      if (wpend_q) begin
        set_up(wpend_entry_q,
               wpend_stale_q || (sess_restart_valid_i && (sess_restart_peer_i == wpend_peer_q)),
               !fnum_open_i[wpend_fnum_q], wpend_fail_q, wpend_fnum_q, wpend_peer_q);
      end
      // A read and an atomic never take a unit in the same cycle. Each writes its entry from its
      // own unit number, so the atomic's late release does not steer the read's entry.
      if (read_fire) begin
        set_up(read_entry, read_alloc_i.stale, !fnum_open_i[read_alloc_i.fnum],
               read_alloc_i.guard_fail, read_alloc_i.fnum, read_alloc_i.info.peer);
      end
      // An atomic's entry is written a cycle after its release, from a register, which keeps the
      // write side's pick out of the entry flops. A restart in between is applied here, and the
      // frame state is read here too, because the loops above do not see the entry yet.
      if (atomic_pend_q) begin
        set_up(atomic_pend_entry_q,
               atomic_pend_stale_q ||
                   (sess_restart_valid_i && (sess_restart_peer_i == atomic_pend_peer_q)),
               !fnum_open_i[atomic_pend_fnum_q], atomic_pend_fail_q, atomic_pend_fnum_q,
               atomic_pend_peer_q);
      end
    end
  end

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i && !sess_restart_valid_i |=> sess_restart_valid_i ||
      (rsp_valid_o && $stable(
      rsp_o
  )));

  a_no_answer_at_abandon :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sess_restart_valid_i |-> !rsp_valid_o)
  else $error("hsk_target_rsp: answer offered in the cycle of an abandonment");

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
      (walloc_valid_i && walloc_ready_o |-> !used_q[walloc_entry]) and
      (read_fire |-> !used_q[read_entry]) and
      (atomic_alloc_valid_i |-> !used_q[atomic_entry]));

  a_comp_ended :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comp_valid && comp_to_flist |-> !ended_q[comp_q.entry])
  else $error("hsk_target_rsp: completion of an ended frame routed to a frame list");

  a_wpend_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wpend_q |-> !used_q[wpend_entry_q]);

  a_comp_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comp_valid |-> used_q[comp_q.entry])
  else $error("hsk_target_rsp: completion of a free entry");

  a_splice_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      splice |-> splice_peer == peer_q[splice_head])
  else $error("hsk_target_rsp: frame list holds another peer's entry");
`endif

endmodule
