// Target: executes peers' requests on the HBM port and queues their responses for tx.
// Reads issue as soon as rx pushes them, unless an older overlapping write from the same source is
// still held or outstanding, while writes and atomics wait for their frame to be accepted. Each
// request frame number keeps a state and a count of elements that have not taken a response entry
// yet, which decide when answers may be shown to tx and when rx may reuse the number. The frame
// numbers and the exported counts are modules of their own.
module hsk_target
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type hbm_req_t = hsk_pkg::hbm_req_t,
    parameter type hbm_rsp_t = hsk_pkg::hbm_rsp_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // HBM AXI5 master
    output hbm_req_t                                       hbm_req_o,
    input  hbm_rsp_t                                       hbm_rsp_i,
    // element queues from rx
    input  logic                                           rd_elem_valid_i,
    input  tgt_rd_elem_t                                   rd_elem_i,
    input  logic                                           wr_elem_valid_i,
    input  tgt_wr_elem_t                                   wr_elem_i,
    input  logic                                           fdec_valid_i,
    input  tgt_fend_t                                      fdec_i,
    input  logic         [        PeerW-1:0]               fdec_src_i,
    input  logic                                           fend_valid_i,
    input  tgt_fend_t                                      fend_i,
    output tgt_rsv_t                                       rsv_o,
    output tgt_claim_t                                     claim_o,
    input  tgt_refusal_t                                   refusal_i,
    // landing buffer in rx (data on the next cycle after ready)
    output logic                                           land_rd_valid_o,
    output logic         [    LandLineW-1:0]               land_rd_line_o,
    input  logic                                           land_rd_ready_i,
    input  land_line_t                                     land_rd_data_i,
    // responses to tx and response data buffer reads (data on the next cycle)
    output logic                                           rsp_valid_o,
    input  logic                                           rsp_ready_i,
    output rsp_desc_t                                      rsp_o,
    input  logic         [SlotsPerBlock-1:0]               rsb_rd_valid_i,
    input  logic         [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit_i,
    output logic         [SlotsPerBlock-1:0][   SlotW-1:0] rsb_rd_data_o,
    input  logic                                           rsp_release_valid_i,
    input  logic         [     RspUnitW-1:0]               rsp_release_unit_i,
    // abandoned streams and claim timeout
    input  peer_event_t                                    abandon_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the two timer intervals are read
    input  csr_cfg_t                                       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // guard epochs and faults
    output logic         [    2**EpochW-1:0]               epoch_busy_o,
    output logic                                           guard_fault_valid_o,
    output fault_t                                         guard_fault_o,
    output tgt_count_t                                     count_o
);

  localparam int unsigned HazEntries = Cfg.NumHazardEntries;
  localparam int unsigned HazIdxW = $clog2(HazEntries);
  localparam int unsigned NumEpochs = 2 ** EpochW;
  localparam int unsigned EpochCountW = 10;

  // frame numbers
  logic [NumFnums-1:0] fnum_accept;
  logic [NumFnums-1:0] fnum_discard;
  logic [NumFnums-1:0] fnum_open;
  logic [NumFnums-1:0] splice_busy;
  logic [NumFnums-1:0] fnum_busy;
  logic [NumFnums-1:0] fnum_old;

  // out of reset
  logic active_q;
  logic rd_r_ready;
  logic wr_b_ready;

  // write sequence marks and session restarts
  logic [WseqW-1:0] wseq_q;
  rd_item_t rd_item;
  logic [MaxPeers-1:0][RestartGenW-1:0] restart_gen_q;
  logic [MaxPeers-1:0][RestartGenW-1:0] restart_gen_now;
  logic [RestartGenW-1:0] rd_push_gen;
  logic [RestartGenW-1:0] wr_push_gen;

  // read queue and read side
  logic rdq_valid;
  rd_item_t rdq_head;
  logic rdq_pop;
  logic [PeerW-1:0] query_src;
  logic [BlockW-1:0] query_block;
  logic [3:0] query_lines;
  logic [WseqW-1:0] query_mark;
  logic [HazEntries-1:0] query_match;
  logic [HazEntries-1:0] hazard_free;
  logic [1:0] hazard_free_num;
  logic [HazEntries-1:0] hazard_free_q;
  logic [1:0] hazard_free_num_q;
  logic [HazIdxW-1:0] hazard_next;
  logic hazard_next_valid;
  logic [HazIdxW:0] hazard_count;
  logic rd_alloc_valid;
  logic rd_alloc_ready;
  alloc_t rd_alloc;
  logic [RspUnitW-1:0] alloc_unit;
  logic [RspUnitW-1:0] atomic_unit_next;
  logic rd_done_valid;
  logic rd_done_ready;
  done_t rd_done;
  logic rd_fail_valid;
  logic rd_fail_ready;
  done_t rd_fail;
  logic rd_drop_valid;
  logic [FnumW-1:0] rd_drop_fnum;
  logic [LinesPerBlock-1:0] rd_drop_lines;
  logic [1:0] rd_epoch_done_valid;
  logic [1:0][EpochW-1:0] rd_epoch_done;
  logic [MaxPeers-1:0][RspUnitW-1:0] atomic_unit;
  logic atomic_alloc;
  logic [RspUnitW-1:0] atomic_alloc_unit;
  logic [SlotIdxW-1:0] atomic_alloc_first;
  logic [SlotIdxW-1:0] atomic_alloc_last;
  logic [MaxPeers-1:0] atomic_r_wait;
  logic atomic_r_done;
  logic [PeerW-1:0] atomic_r_src;
  logic [1:0] atomic_r_status;

  // write side
  logic walloc_valid;
  logic walloc_ready;
  logic [ClassIdxW-1:0] walloc_idx;
  logic wr_ralloc_valid;
  logic wr_ralloc_ready;
  logic wr_ralloc_wait;
  alloc_t wr_alloc;
  logic wr_done_valid;
  logic wr_done_ready;
  done_t wr_done;
  logic wr_fail_valid;
  logic wr_fail_ready;
  done_t wr_fail;
  logic wr_remove;
  logic wr_drop_valid;
  logic [FnumW-1:0] wr_drop_fnum;
  logic wr_drop_entry;
  logic wr_drop_unit;
  logic [LinesPerBlock-1:0] wr_drop_unit_lines;
  logic [2:0] wr_epoch_done_valid;
  logic [2:0][EpochW-1:0] wr_epoch_done;
  logic [1:0] rd_epoch_done_valid_q;
  logic [1:0][EpochW-1:0] rd_epoch_done_q;
  logic [2:0] wr_epoch_done_valid_q;
  logic [2:0][EpochW-1:0] wr_epoch_done_q;

  // responses
  logic [1:0] entries_freed;
  logic [LinesPerBlock-1:0][1:0] units_freed;

  // free counts
  logic [RspEntryW:0] free_entries;
  logic [LinesPerBlock-1:0][RspUnitW-1:0] free_units;
  logic [7:0] free_rd_queue;
  logic [7:0] free_wr_queue;
  logic [NumEpochs-1:0][EpochCountW-1:0] epoch_count_q;
  logic push_wr_unit;
  logic [LinesPerBlock-1:0] push_rd_lines;

  // refused-source claim
  logic accept_valid;
  logic [PeerW-1:0] accept_src;
  logic [TimerW:0] claim_timeout_q;
  logic claim_valid;
  logic [PeerW-1:0] claim_src;
  rsv_need_t claim_need;
  logic [RspEntryW:0] other_entries;
  logic [LinesPerBlock-1:0][RspUnitW-1:0] other_units;
  logic [7:0] other_rd_queue;
  logic [7:0] other_wr_queue;
  logic [HazIdxW:0] other_hazards;

  // stray HBM answers
  logic r_stray;
  logic b_stray;

  // Frame numbers
  hsk_target_frames u_frames (
      .clk_i,
      .rst_ni,
      .rd_push_i      (rd_elem_valid_i),
      .rd_push_fnum_i (rd_elem_i.fnum),
      .rd_push_src_i  (rd_elem_i.src),
      .wr_push_i      (wr_elem_valid_i),
      .wr_push_fnum_i (wr_elem_i.fnum),
      .wr_push_src_i  (wr_elem_i.src),
      .fdec_valid_i,
      .fdec_i,
      .fdec_src_i,
      .fend_valid_i,
      .fend_i,
      .rd_drop_i      (rd_drop_valid),
      .rd_drop_fnum_i (rd_drop_fnum),
      .wr_drop_i      (wr_drop_valid),
      .wr_drop_fnum_i (wr_drop_fnum),
      .rd_taken_i     (rd_alloc_valid && rd_alloc_ready),
      .rd_taken_fnum_i(rd_alloc.fnum),
      .wr_taken_i     ((walloc_valid && walloc_ready) || (wr_ralloc_valid && wr_ralloc_ready)),
      .wr_taken_fnum_i(wr_alloc.fnum),
      .splice_busy_i  (splice_busy),
      .abandon_i,
      .accept_o       (fnum_accept),
      .discard_o      (fnum_discard),
      .open_o         (fnum_open),
      .busy_o         (fnum_busy),
      .old_o          (fnum_old),
      .accept_valid_o (accept_valid),
      .accept_src_o   (accept_src)
  );

  // R and B are refused until the first edge after reset, as the buffers behind them would take
  // a beat while still held in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  assign hbm_req_o.r_ready = rd_r_ready && active_q;
  assign hbm_req_o.b_ready = wr_b_ready && active_q;

  // Write sequence
  // A write pushed with a read in the same cycle counts as older than the read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wseq_q <= '0;
    else if (wr_elem_valid_i) wseq_q <= wseq_q + 1'b1;
  end

  assign rd_item = '{
          elem: rd_elem_i,
          mark: wseq_q + WseqW'(wr_elem_valid_i),
          restart_gen: rd_push_gen
      };

  // Session restarts
  // Every element carries its source's restart count from its push. An answer whose count is
  // behind at allocation belongs to an abandoned session and is dropped. An element pushed in the
  // restart cycle still belongs to the old session. So does an element of a frame that was
  // accepted before the restart, which rx can push many cycles later, so it takes the count from
  // before the restart.
  always_comb begin
    restart_gen_now = restart_gen_q;
    if (abandon_i.valid) begin
      restart_gen_now[abandon_i.peer] = restart_gen_q[abandon_i.peer] + 1'b1;
    end
  end

  assign rd_push_gen = restart_gen_q[rd_elem_i.src] - RestartGenW'(fnum_old[rd_elem_i.fnum]);
  assign wr_push_gen = restart_gen_q[wr_elem_i.src] - RestartGenW'(fnum_old[wr_elem_i.fnum]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) restart_gen_q <= '0;
    else restart_gen_q <= restart_gen_now;
  end

  // Read queue
  hsk_target_rdq #(
      .Cfg(Cfg)
  ) u_rdq (
      .clk_i,
      .rst_ni,
      .push_i     (rd_elem_valid_i),
      .push_item_i(rd_item),
      .pop_valid_o(rdq_valid),
      .pop_i      (rdq_pop),
      .pop_item_o (rdq_head)
  );

  // Hazard table
  // Frees reach the table a cycle after B, which keeps the write side's B handling out of the
  // table's next free entry. A read then waits a cycle longer for an answered write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_free_q <= '0;
      hazard_free_num_q <= '0;
    end else begin
      hazard_free_q <= hazard_free;
      hazard_free_num_q <= hazard_free_num;
    end
  end

  hsk_target_hazard #(
      .Cfg(Cfg)
  ) u_hazard (
      .clk_i,
      .rst_ni,
      .insert_i(wr_elem_valid_i),
      .insert_src_i(wr_elem_i.src),
      .insert_block_i(wr_elem_i.block),
      .insert_lines_i(line64_mask(
          wr_elem_i.first_byte[ByteIdxW-1-:2], wr_elem_i.last_byte[ByteIdxW-1-:2]
      )),
      .insert_seq_i(wseq_q),
      .next_idx_o(hazard_next),
      .next_valid_o(hazard_next_valid),
      .free_i(hazard_free_q),
      .free_num_i(hazard_free_num_q),
      .query_src_i(query_src),
      .query_block_i(query_block),
      .query_lines_i(query_lines),
      .query_mark_i(query_mark),
      .query_match_o(query_match),
      .free_count_o(hazard_count)
  );

  // Read side
  hsk_target_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i,
      .rst_ni,
      .head_valid_i        (rdq_valid),
      .head_i              (rdq_head),
      .head_pop_o          (rdq_pop),
      .restart_gen_i       (restart_gen_now),
      .fnum_discard_i      (fnum_discard),
      .query_src_o         (query_src),
      .query_block_o       (query_block),
      .query_lines_o       (query_lines),
      .query_mark_o        (query_mark),
      .query_match_i       (query_match),
      .hazard_free_i       (hazard_free_q),
      .alloc_valid_o       (rd_alloc_valid),
      .alloc_ready_i       (rd_alloc_ready),
      .alloc_unit_i        (alloc_unit),
      .alloc_o             (rd_alloc),
      .done_valid_o        (rd_done_valid),
      .done_ready_i        (rd_done_ready),
      .done_o              (rd_done),
      .fail_valid_o        (rd_fail_valid),
      .fail_ready_i        (rd_fail_ready),
      .fail_o              (rd_fail),
      .drop_valid_o        (rd_drop_valid),
      .drop_fnum_o         (rd_drop_fnum),
      .drop_lines_o        (rd_drop_lines),
      .epoch_done_valid_o  (rd_epoch_done_valid),
      .epoch_done_o        (rd_epoch_done),
      .atomic_unit_i       (atomic_unit),
      .atomic_alloc_i      (atomic_alloc),
      .atomic_alloc_unit_i (atomic_alloc_unit),
      .atomic_alloc_first_i(atomic_alloc_first),
      .atomic_alloc_last_i (atomic_alloc_last),
      .atomic_r_wait_i     (atomic_r_wait),
      .atomic_r_done_o     (atomic_r_done),
      .atomic_r_src_o      (atomic_r_src),
      .atomic_r_status_o   (atomic_r_status),
      .ar_valid_o          (hbm_req_o.ar_valid),
      .ar_o                (hbm_req_o.ar),
      .ar_ready_i          (hbm_rsp_i.ar_ready),
      .r_valid_i           (hbm_rsp_i.r_valid && active_q),
      .r_i                 (hbm_rsp_i.r),
      .r_ready_o           (rd_r_ready),
      .r_stray_o           (r_stray),
      .rsb_rd_valid_i,
      .rsb_rd_unit_i,
      .rsb_rd_data_o
  );

  // Write side
  hsk_target_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i,
      .rst_ni,
      .push_i              (wr_elem_valid_i),
      .push_elem_i         (wr_elem_i),
      .push_hazard_i       (hazard_next),
      .push_restart_gen_i  (wr_push_gen),
      .restart_gen_i       (restart_gen_now),
      .fnum_accept_i       (fnum_accept),
      .fnum_discard_i      (fnum_discard),
      .walloc_valid_o      (walloc_valid),
      .walloc_ready_i      (walloc_ready),
      .walloc_idx_i        (walloc_idx),
      .ralloc_valid_o      (wr_ralloc_valid),
      .ralloc_ready_i      (wr_ralloc_ready),
      .ralloc_wait_o       (wr_ralloc_wait),
      .ralloc_unit_i       (atomic_unit_next),
      .alloc_o             (wr_alloc),
      .done_valid_o        (wr_done_valid),
      .done_ready_i        (wr_done_ready),
      .done_o              (wr_done),
      .fail_valid_o        (wr_fail_valid),
      .fail_ready_i        (wr_fail_ready),
      .fail_o              (wr_fail),
      .remove_o            (wr_remove),
      .drop_valid_o        (wr_drop_valid),
      .drop_fnum_o         (wr_drop_fnum),
      .drop_entry_o        (wr_drop_entry),
      .drop_unit_o         (wr_drop_unit),
      .drop_unit_lines_o   (wr_drop_unit_lines),
      .hazard_free_o       (hazard_free),
      .hazard_free_num_o   (hazard_free_num),
      .epoch_done_valid_o  (wr_epoch_done_valid),
      .epoch_done_o        (wr_epoch_done),
      .atomic_unit_o       (atomic_unit),
      .atomic_alloc_o      (atomic_alloc),
      .atomic_alloc_unit_o (atomic_alloc_unit),
      .atomic_alloc_first_o(atomic_alloc_first),
      .atomic_alloc_last_o (atomic_alloc_last),
      .atomic_r_wait_o     (atomic_r_wait),
      .atomic_r_done_i     (atomic_r_done),
      .atomic_r_src_i      (atomic_r_src),
      .atomic_r_status_i   (atomic_r_status),
      .land_rd_valid_o,
      .land_rd_line_o,
      .land_rd_ready_i,
      .land_rd_data_i,
      .aw_valid_o          (hbm_req_o.aw_valid),
      .aw_o                (hbm_req_o.aw),
      .aw_ready_i          (hbm_rsp_i.aw_ready),
      .w_valid_o           (hbm_req_o.w_valid),
      .w_o                 (hbm_req_o.w),
      .w_ready_i           (hbm_rsp_i.w_ready),
      .b_valid_i           (hbm_rsp_i.b_valid && active_q),
      .b_i                 (hbm_rsp_i.b),
      .b_ready_o           (wr_b_ready),
      .b_stray_o           (b_stray)
  );

  // Responses
  hsk_target_rsp #(
      .Cfg(Cfg)
  ) u_rsp (
      .clk_i,
      .rst_ni,
      .walloc_valid_i      (walloc_valid),
      .walloc_ready_o      (walloc_ready),
      .walloc_idx_o        (walloc_idx),
      .walloc_i            (wr_alloc),
      .atomic_alloc_valid_i(wr_ralloc_valid),
      .atomic_alloc_ready_o(wr_ralloc_ready),
      .atomic_alloc_i      (wr_alloc),
      .atomic_alloc_wait_i (wr_ralloc_wait),
      .read_alloc_valid_i  (rd_alloc_valid),
      .read_alloc_ready_o  (rd_alloc_ready),
      .read_alloc_i        (rd_alloc),
      .read_unit_o         (alloc_unit),
      .atomic_unit_o       (atomic_unit_next),
      .rd_done_valid_i     (rd_done_valid),
      .rd_done_ready_o     (rd_done_ready),
      .rd_done_i           (rd_done),
      .wr_done_valid_i     (wr_done_valid),
      .wr_done_ready_o     (wr_done_ready),
      .wr_done_i           (wr_done),
      .rd_fail_valid_i     (rd_fail_valid),
      .rd_fail_ready_o     (rd_fail_ready),
      .rd_fail_i           (rd_fail),
      .wr_fail_valid_i     (wr_fail_valid),
      .wr_fail_ready_o     (wr_fail_ready),
      .wr_fail_i           (wr_fail),
      .fnum_open_i         (fnum_open),
      .fend_valid_i,
      .fend_i,
      .splice_busy_o       (splice_busy),
      .rsp_valid_o,
      .rsp_ready_i,
      .rsp_o,
      .rsp_release_valid_i,
      .rsp_release_unit_i,
      .sess_restart_valid_i(abandon_i.valid),
      .sess_restart_peer_i (abandon_i.peer),
      .entries_freed_o     (entries_freed),
      .units_freed_o       (units_freed),
      .fault_valid_o       (guard_fault_valid_o),
      .fault_o             (guard_fault_o)
  );

  // Free counts for rx
  assign push_wr_unit = wr_elem_valid_i && wr_elem_i.is_atomic && (wr_elem_i.atop[5:4] != AtopStore);
  assign push_rd_lines = rd_elem_valid_i ? unit_lines(
      rd_elem_i.first_byte, rd_elem_i.last_byte
  ) : '0;

  hsk_target_counts #(
      .Cfg(Cfg)
  ) u_counts (
      .clk_i,
      .rst_ni,
      .rd_push_i           (rd_elem_valid_i),
      .rd_push_lines_i     (push_rd_lines),
      .wr_push_i           (wr_elem_valid_i),
      .wr_push_unit_i      (push_wr_unit),
      .entries_freed_i     (entries_freed),
      .units_freed_i       (units_freed),
      .rd_drop_i           (rd_drop_valid),
      .rd_drop_lines_i     (rd_drop_lines),
      .wr_drop_entry_i     (wr_drop_entry),
      .wr_drop_unit_i      (wr_drop_unit),
      .wr_drop_unit_lines_i(wr_drop_unit_lines),
      .rdq_pop_i           (rdq_pop),
      .wr_remove_i         (wr_remove),
      .hazard_count_i      (hazard_count),
      .hazard_free_num_i   (hazard_free_num_q),
      .claim_need_i        (claim_need),
      .free_entries_o      (free_entries),
      .free_units_o        (free_units),
      .free_rd_queue_o     (free_rd_queue),
      .free_wr_queue_o     (free_wr_queue),
      .other_entries_o     (other_entries),
      .other_units_o       (other_units),
      .other_rd_queue_o    (other_rd_queue),
      .other_wr_queue_o    (other_wr_queue),
      .other_hazards_o     (other_hazards)
  );

  // Refused-source claim
  // A frame counts as accepted for the claim at its frame end, under the source of its first push.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) claim_timeout_q <= '0;
    else claim_timeout_q <= {1'b0, cfg_i.busy_backoff} + {1'b0, cfg_i.rtx_timeout};
  end

  hsk_target_claim u_claim (
      .clk_i,
      .rst_ni,
      .refusal_i,
      .accept_valid_i(accept_valid),
      .accept_src_i  (accept_src),
      .abandon_i,
      .timeout_i     (claim_timeout_q),
      .claim_valid_o (claim_valid),
      .claim_src_o   (claim_src),
      .need_o        (claim_need)
  );

  always_comb begin
    rsv_o = '0;
    rsv_o.rsp_entries = free_entries;
    rsv_o.rsp_units = free_units;
    rsv_o.hazards = ($clog2(HazardEntries) + 1)'(hazard_count);
    rsv_o.rd_queue = free_rd_queue;
    rsv_o.wr_queue = free_wr_queue;
    rsv_o.fnum_busy = fnum_busy;
  end

  assign claim_o = '{
          valid: claim_valid,
          src: claim_src,
          rsp_entries: other_entries,
          rsp_units: other_units,
          hazards: ($clog2(HazardEntries) + 1)'(other_hazards),
          rd_queue: other_rd_queue,
          wr_queue: other_wr_queue
      };

  // Stray HBM answers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_o <= '0;
    else count_o <= '{stray_r: r_stray, stray_b: b_stray};
  end

  // Accesses in flight per guard epoch
  // Answers leave the counts a cycle late, so that the R and B handling stays out of the counters.
  // An epoch then reads busy for one more cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_epoch_done_valid_q <= '0;
      rd_epoch_done_q <= '0;
      wr_epoch_done_valid_q <= '0;
      wr_epoch_done_q <= '0;
    end else begin
      rd_epoch_done_valid_q <= rd_epoch_done_valid;
      rd_epoch_done_q <= rd_epoch_done;
      wr_epoch_done_valid_q <= wr_epoch_done_valid;
      wr_epoch_done_q <= wr_epoch_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_count_q <= '0;
    end else begin
      for (int e = 0; e < NumEpochs; e++) begin
        logic [EpochCountW-1:0] count;
        count = epoch_count_q[e];
        if (rd_elem_valid_i && (rd_elem_i.epoch == EpochW'(e))) count = count + 1'b1;
        if (wr_elem_valid_i && (wr_elem_i.epoch == EpochW'(e))) count = count + 1'b1;
        for (int l = 0; l < 2; l++) begin
          if (rd_epoch_done_valid_q[l] && (rd_epoch_done_q[l] == EpochW'(e))) count = count - 1'b1;
        end
        for (int l = 0; l < 3; l++) begin
          if (wr_epoch_done_valid_q[l] && (wr_epoch_done_q[l] == EpochW'(e))) count = count - 1'b1;
        end
        epoch_count_q[e] <= count;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEpochs; e++) epoch_busy_o[e] = (epoch_count_q[e] != '0);
  end

`ifndef SYNTHESIS
  a_wr_push_hazard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_elem_valid_i |-> hazard_next_valid)
  else $error("hsk_target: write pushed without a hazard entry");

  a_epoch_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      epoch_count_q[0] != '1 && epoch_count_q[1] != '1 &&
      epoch_count_q[2] != '1 && epoch_count_q[3] != '1)
  else $error("hsk_target: epoch count underflow");

  a_hbm_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hbm_req_o.ar_valid && !hbm_rsp_i.ar_ready |=> hbm_req_o.ar_valid && $stable(
      hbm_req_o.ar
  ));

  a_hbm_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hbm_req_o.aw_valid && !hbm_rsp_i.aw_ready |=> hbm_req_o.aw_valid && $stable(
      hbm_req_o.aw
  ));
`endif

endmodule
