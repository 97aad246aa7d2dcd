// Target: executes peers' requests on the HBM port and queues their responses for tx.
// Reads issue as soon as rx pushes them, unless an older overlapping write from the same source is
// still held or outstanding, while writes and atomics wait for their frame to be accepted. Each
// request frame number keeps a state and a count of elements that have not taken a response entry
// yet, which decide when answers may be shown to tx and when rx may reuse the number.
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

  localparam int unsigned WrEntries = Cfg.NumRspEntries - Cfg.NumRspUnits;
  localparam int unsigned HazEntries = Cfg.NumHazardEntries;
  localparam int unsigned HazIdxW = $clog2(HazEntries);
  localparam int unsigned NumEpochs = 2 ** EpochW;
  localparam int unsigned ElemCountW = 7;
  localparam int unsigned EpochCountW = 10;

  function automatic logic [8:0] left_over(input logic [8:0] free,
                                           input logic [FrameElemW-1:0] need);
    return (free > 9'(need)) ? free - 9'(need) : '0;
  endfunction

  typedef enum logic [1:0] {
    FnumIdle,
    FnumOpen,
    FnumAccepted,
    FnumDiscarded
  } fnum_state_e;

  // frame numbers
  fnum_state_e [NumFnums-1:0] fnum_state_q;
  fnum_state_e [NumFnums-1:0] fnum_state_d;
  logic [NumFnums-1:0][ElemCountW-1:0] fnum_count_q;
  logic [NumFnums-1:0][ElemCountW-1:0] fnum_count_d;
  logic [NumFnums-1:0] fnum_accept;
  logic [NumFnums-1:0] fnum_discard;
  logic [NumFnums-1:0] fnum_open;
  logic [NumFnums-1:0] splice_busy;
  logic [NumFnums-1:0][PeerW-1:0] fnum_src_q;
  logic [NumFnums-1:0] early_accept_q;
  logic [NumFnums-1:0] early_discard_q;

  // out of reset
  logic active_q;
  logic rd_r_ready;
  logic wr_b_ready;

  // write sequence marks and session restarts
  logic [WseqW-1:0] wseq_q;
  rd_item_t rd_item;
  logic [MaxPeers-1:0][RestartGenW-1:0] restart_gen_q;
  logic [MaxPeers-1:0][RestartGenW-1:0] restart_gen_now;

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
  logic wr_remove_q;
  logic wr_drop_valid;
  logic [FnumW-1:0] wr_drop_fnum;
  logic wr_drop_valid_q;
  logic [FnumW-1:0] wr_drop_fnum_q;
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
  logic rd_taken_q;
  logic [FnumW-1:0] rd_taken_fnum_q;
  logic wr_taken_q;
  logic [FnumW-1:0] wr_taken_fnum_q;
  logic [1:0] entries_freed;
  logic [LinesPerBlock-1:0][1:0] units_freed;

  // free counts
  logic [RspEntryW:0] free_entries_q;
  logic [LinesPerBlock-1:0][RspUnitW-1:0] free_units_q;
  logic [7:0] free_rd_queue_q;
  logic [7:0] free_wr_queue_q;
  logic [NumFnums-1:0] fnum_busy_q;
  logic [NumEpochs-1:0][EpochCountW-1:0] epoch_count_q;
  logic push_wr_entry;
  logic push_wr_unit;
  logic [LinesPerBlock-1:0] push_rd_lines;
  logic [LinesPerBlock-1:0] push_wr_lines;
  logic [RspEntryW:0] free_entries_d;
  logic [LinesPerBlock-1:0][RspUnitW-1:0] free_units_d;
  logic [7:0] free_rd_queue_d;
  logic [7:0] free_wr_queue_d;
  logic [HazIdxW:0] free_hazards_d;

  // refused-source claim
  logic accept_valid;
  logic [PeerW-1:0] accept_src;
  logic [TimerW:0] claim_timeout_q;
  logic claim_valid;
  logic [PeerW-1:0] claim_src;
  rsv_need_t claim_need;
  logic [RspEntryW:0] other_entries_q;
  logic [LinesPerBlock-1:0][RspUnitW-1:0] other_units_q;
  logic [7:0] other_rd_queue_q;
  logic [7:0] other_wr_queue_q;
  logic [HazIdxW:0] other_hazards_q;

  // stray HBM answers
  logic r_stray;
  logic b_stray;

  // Frame state, this cycle's acceptance included
  // The decision can come before the last elements of its frame are pushed. It releases writes and
  // drops reads, while the frame end after the last push still drives the state below. A discard
  // is seen a cycle later, which keeps the frame decision out of the read and write picks; a read
  // issued in that cycle is marked to be dropped at the frame end like any other.
  always_comb begin
    for (int f = 0; f < NumFnums; f++) begin
      logic ends_now;
      logic decided_now;
      ends_now = fend_valid_i && (fend_i.fnum == FnumW'(f));
      decided_now = fdec_valid_i && (fdec_i.fnum == FnumW'(f));
      fnum_accept[f] = (fnum_state_q[f] == FnumAccepted) || early_accept_q[f] ||
          (decided_now && fdec_i.accept) || (ends_now && fend_i.accept);
      fnum_discard[f] = (fnum_state_q[f] == FnumDiscarded) || early_discard_q[f];
      fnum_open[f] = (fnum_state_q[f] == FnumOpen);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_accept_q  <= '0;
      early_discard_q <= '0;
    end else begin
      for (int f = 0; f < NumFnums; f++) begin
        if (fend_valid_i && (fend_i.fnum == FnumW'(f))) begin
          early_accept_q[f]  <= 1'b0;
          early_discard_q[f] <= 1'b0;
        end else if (fdec_valid_i && (fdec_i.fnum == FnumW'(f))) begin
          early_accept_q[f]  <= fdec_i.accept;
          early_discard_q[f] <= !fdec_i.accept;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NumFnums; f++) begin
      fnum_count_d[f] = fnum_count_q[f] +
          ElemCountW'(rd_elem_valid_i && (rd_elem_i.fnum == FnumW'(f))) +
          ElemCountW'(wr_elem_valid_i && (wr_elem_i.fnum == FnumW'(f))) -
          ElemCountW'(rd_drop_valid && (rd_drop_fnum == FnumW'(f))) -
          ElemCountW'(wr_drop_valid_q && (wr_drop_fnum_q == FnumW'(f))) -
          ElemCountW'(rd_taken_q && (rd_taken_fnum_q == FnumW'(f))) -
          ElemCountW'(wr_taken_q && (wr_taken_fnum_q == FnumW'(f)));
      fnum_state_d[f] = fnum_state_q[f];
      if ((rd_elem_valid_i && (rd_elem_i.fnum == FnumW'(f))) ||
          (wr_elem_valid_i && (wr_elem_i.fnum == FnumW'(f)))) begin
        fnum_state_d[f] = FnumOpen;
      end
      if (fend_valid_i && (fend_i.fnum == FnumW'(f))) begin
        fnum_state_d[f] = fend_i.accept ? FnumAccepted : FnumDiscarded;
      end
      if ((fnum_state_d[f] inside {FnumAccepted, FnumDiscarded}) && (fnum_count_d[f] == '0) &&
          !splice_busy[f]) begin
        fnum_state_d[f] = FnumIdle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fnum_state_q <= {NumFnums{FnumIdle}};
      fnum_count_q <= '0;
      fnum_busy_q  <= '0;
    end else begin
      fnum_state_q <= fnum_state_d;
      fnum_count_q <= fnum_count_d;
      for (int f = 0; f < NumFnums; f++) fnum_busy_q[f] <= (fnum_state_d[f] != FnumIdle);
    end
  end

  // An element leaves its frame's count when it takes its response entry, or when it is dropped,
  // because from then on only its entry says which frame it belongs to. A frame number is free
  // again once its frame has ended, every element has left and its list has been spliced, so HBM
  // latency no longer holds numbers. Dropped writes and entries taken leave the count a cycle
  // late, which keeps the read and write picks out of the frame state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_drop_valid_q <= 1'b0;
      wr_drop_fnum_q <= '0;
      rd_taken_q <= 1'b0;
      rd_taken_fnum_q <= '0;
      wr_taken_q <= 1'b0;
      wr_taken_fnum_q <= '0;
    end else begin
      wr_drop_valid_q <= wr_drop_valid;
      wr_drop_fnum_q <= wr_drop_fnum;
      rd_taken_q <= rd_alloc_valid && rd_alloc_ready;
      rd_taken_fnum_q <= rd_alloc.fnum;
      wr_taken_q <= (walloc_valid && walloc_ready) || (wr_ralloc_valid && wr_ralloc_ready);
      wr_taken_fnum_q <= wr_alloc.fnum;
    end
  end

  // Source of each open frame, from its first push
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fnum_src_q <= '0;
    end else begin
      if (rd_elem_valid_i && (fnum_state_q[rd_elem_i.fnum] == FnumIdle)) begin
        fnum_src_q[rd_elem_i.fnum] <= rd_elem_i.src;
      end
      if (wr_elem_valid_i && (fnum_state_q[wr_elem_i.fnum] == FnumIdle)) begin
        fnum_src_q[wr_elem_i.fnum] <= wr_elem_i.src;
      end
    end
  end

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
          restart_gen: restart_gen_q[rd_elem_i.src]
      };

  // Session restarts
  // Every element carries its source's restart count from its push. An answer whose count is
  // behind at allocation belongs to an abandoned session and is dropped. An element pushed in the
  // restart cycle still belongs to the old session.
  always_comb begin
    restart_gen_now = restart_gen_q;
    if (abandon_i.valid) begin
      restart_gen_now[abandon_i.peer] = restart_gen_q[abandon_i.peer] + 1'b1;
    end
  end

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
      .push_restart_gen_i  (restart_gen_q[wr_elem_i.src]),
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
  // A read or data-returning atomic answers from its response unit and takes no write-class entry,
  // so the entry count covers writes and AtomicStore only.
  assign push_wr_unit = wr_elem_valid_i && wr_elem_i.is_atomic && (wr_elem_i.atop[5:4] != AtopStore);
  assign push_wr_entry = wr_elem_valid_i && !push_wr_unit;

  assign free_entries_d = free_entries_q + (RspEntryW + 1)'(entries_freed) +
      (RspEntryW + 1)'(wr_drop_entry) - (RspEntryW + 1)'(push_wr_entry);
  // Units are counted per line of the block. A read of both lines and an atomic take one of each.
  assign push_rd_lines = rd_elem_valid_i ? unit_lines(
      rd_elem_i.first_byte, rd_elem_i.last_byte
  ) : '0;
  assign push_wr_lines = push_wr_unit ? 2'b11 : '0;

  always_comb begin
    for (int h = 0; h < LinesPerBlock; h++) begin
      free_units_d[h] = free_units_q[h] + RspUnitW'(units_freed[h]) +
          RspUnitW'(rd_drop_valid && rd_drop_lines[h]) +
          RspUnitW'(wr_drop_unit && wr_drop_unit_lines[h]) - RspUnitW'(push_rd_lines[h]) -
          RspUnitW'(push_wr_lines[h]);
    end
  end
  assign free_rd_queue_d = free_rd_queue_q + 8'(rdq_pop) - 8'(rd_elem_valid_i);
  // A write queue slot is counted free a cycle after it is, when the queue's next free slot can
  // see it.
  assign free_wr_queue_d = free_wr_queue_q + 8'(wr_remove_q) - 8'(wr_elem_valid_i);
  assign free_hazards_d = hazard_count + (HazIdxW + 1)'(hazard_free_num_q) -
      (HazIdxW + 1)'(wr_elem_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_entries_q <= (RspEntryW + 1)'(WrEntries);
      free_units_q <= {LinesPerBlock{RspUnitW'(RspWords)}};
      free_rd_queue_q <= 8'(Cfg.RdElemDepth);
      free_wr_queue_q <= 8'(Cfg.WrElemDepth);
      wr_remove_q <= 1'b0;
    end else begin
      wr_remove_q <= wr_remove;
      free_entries_q <= free_entries_d;
      free_units_q <= free_units_d;
      free_rd_queue_q <= free_rd_queue_d;
      free_wr_queue_q <= free_wr_queue_d;
    end
  end

  // Refused-source claim
  // A frame counts as accepted for the claim at its frame end, under the source of its first push.
  assign accept_valid = fend_valid_i && fend_i.accept && (fnum_state_q[fend_i.fnum] != FnumIdle);
  assign accept_src   = fnum_src_q[fend_i.fnum];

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

  // Other sources see the counts less the claimant's need. The need is a cycle behind the counts,
  // which only delays the hold by a cycle when a claim is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_entries_q <= (RspEntryW + 1)'(WrEntries);
      other_units_q <= {LinesPerBlock{RspUnitW'(RspWords)}};
      other_rd_queue_q <= 8'(Cfg.RdElemDepth);
      other_wr_queue_q <= 8'(Cfg.WrElemDepth);
      other_hazards_q <= (HazIdxW + 1)'(HazEntries);
    end else begin
      other_entries_q <= (RspEntryW + 1)'(left_over(9'(free_entries_d), claim_need.rsp_entries));
      for (int h = 0; h < LinesPerBlock; h++) begin
        other_units_q[h] <= RspUnitW'(left_over(9'(free_units_d[h]), claim_need.rsp_units[h]));
      end
      other_rd_queue_q <= 8'(left_over(9'(free_rd_queue_d), claim_need.rd_queue));
      other_wr_queue_q <= 8'(left_over(9'(free_wr_queue_d), claim_need.wr_queue));
      other_hazards_q  <= (HazIdxW + 1)'(left_over(9'(free_hazards_d), claim_need.hazards));
    end
  end

  always_comb begin
    rsv_o = '0;
    rsv_o.rsp_entries = free_entries_q;
    rsv_o.rsp_units = free_units_q;
    rsv_o.hazards = ($clog2(HazardEntries) + 1)'(hazard_count);
    rsv_o.rd_queue = free_rd_queue_q;
    rsv_o.wr_queue = free_wr_queue_q;
    rsv_o.fnum_busy = fnum_busy_q;
  end

  assign claim_o = '{
          valid: claim_valid,
          src: claim_src,
          rsp_entries: other_entries_q,
          rsp_units: other_units_q,
          hazards: ($clog2(HazardEntries) + 1)'(other_hazards_q),
          rd_queue: other_rd_queue_q,
          wr_queue: other_wr_queue_q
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
  a_rd_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_elem_valid_i |-> free_rd_queue_q != '0 &&
                          (!push_rd_lines[0] || free_units_q[0] != '0) &&
                          (!push_rd_lines[1] || free_units_q[1] != '0))
  else $error("hsk_target: read pushed without a reservation");

  a_wr_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_elem_valid_i |-> free_wr_queue_q != '0 && hazard_next_valid &&
                          (push_wr_unit ? free_units_q[0] != '0 && free_units_q[1] != '0 :
                                          free_entries_q != '0))
  else $error("hsk_target: write pushed without a reservation");

  a_push_open_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_elem_valid_i |-> fnum_state_q[rd_elem_i.fnum] inside {FnumIdle, FnumOpen})
  else $error("hsk_target: element pushed into a frame that has ended");

  a_decision_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fend_valid_i |-> !(early_accept_q[fend_i.fnum] && !fend_i.accept) &&
                       !(early_discard_q[fend_i.fnum] && fend_i.accept))
  else $error("hsk_target: frame end disagrees with the decision");

  a_counts_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(free_entries_q) <= WrEntries && int'(free_units_q[0]) <= RspWords &&
      int'(free_units_q[1]) <= RspWords &&
      int'(free_rd_queue_q) <= Cfg.RdElemDepth && int'(free_wr_queue_q) <= Cfg.WrElemDepth);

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
