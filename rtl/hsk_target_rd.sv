// Read issue and read data path of the target.
// The head of the read queue is checked against older overlapping writes from its source, and a
// blocked read parks until those writes are answered while later reads pass it. An issued read takes its
// response unit, which is also its HBM ID, and its R beats are written into the response data buffer
// lanes of that unit. R beats of atomics, which carry the atomic's write ID, go to the atomic's unit.
module hsk_target_rd
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type hbm_ar_t = hsk_pkg::hbm_ar_t,
    parameter type hbm_r_t = hsk_pkg::hbm_r_t,
    localparam int unsigned Units = Cfg.NumRspUnits,
    localparam int unsigned HazEntries = Cfg.NumHazardEntries
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // read queue head
    input  logic                                          head_valid_i,
    input  rd_item_t                                      head_i,
    output logic                                          head_pop_o,
    input  logic     [     MaxPeers-1:0][RestartGenW-1:0] restart_gen_i,
    // frame state, this cycle's frame end included
    input  logic     [     NumFnums-1:0]                  fnum_discard_i,
    // hazard table
    output logic     [        PeerW-1:0]                  query_src_o,
    output logic     [       BlockW-1:0]                  query_block_o,
    output logic     [              3:0]                  query_lines_o,
    output logic     [        WseqW-1:0]                  query_mark_o,
    input  logic     [   HazEntries-1:0]                  query_match_i,
    input  logic     [   HazEntries-1:0]                  hazard_free_i,
    // response unit allocation
    output logic                                          alloc_valid_o,
    input  logic                                          alloc_ready_i,
    input  logic     [     RspUnitW-1:0]                  alloc_unit_i,
    output alloc_t                                        alloc_o,
    // completions
    output logic                                          done_valid_o,
    input  logic                                          done_ready_i,
    output done_t                                         done_o,
    output logic                                          fail_valid_o,
    input  logic                                          fail_ready_i,
    output done_t                                         fail_o,
    // reads dropped before issue
    output logic                                          drop_valid_o,
    output logic     [        FnumW-1:0]                  drop_fnum_o,
    output logic     [LinesPerBlock-1:0]                  drop_lines_o,
    // accesses answered: issue stage and R path
    output logic     [              1:0]                  epoch_done_valid_o,
    output logic     [              1:0][     EpochW-1:0] epoch_done_o,
    // atomics
    input  logic     [     MaxPeers-1:0][   RspUnitW-1:0] atomic_unit_i,
    input  logic                                          atomic_alloc_i,
    input  logic     [     RspUnitW-1:0]                  atomic_alloc_unit_i,
    input  logic     [     SlotIdxW-1:0]                  atomic_alloc_first_i,
    input  logic     [     SlotIdxW-1:0]                  atomic_alloc_last_i,
    input  logic     [     MaxPeers-1:0]                  atomic_r_wait_i,
    output logic                                          atomic_r_done_o,
    output logic     [        PeerW-1:0]                  atomic_r_src_o,
    output logic     [              1:0]                  atomic_r_status_o,
    // HBM read channels
    output logic                                          ar_valid_o,
    output hbm_ar_t                                       ar_o,
    input  logic                                          ar_ready_i,
    input  logic                                          r_valid_i,
    input  hbm_r_t                                        r_i,
    output logic                                          r_ready_o,
    output logic                                          r_stray_o,
    // response data buffer, tx side
    input  logic     [SlotsPerBlock-1:0]                  rsb_rd_valid_i,
    input  logic     [SlotsPerBlock-1:0][   RspUnitW-1:0] rsb_rd_unit_i,
    output logic     [SlotsPerBlock-1:0][      SlotW-1:0] rsb_rd_data_o
);

  localparam int unsigned ParkSlots = 4;
  localparam int unsigned ParkIdxW = $clog2(ParkSlots);
  localparam int unsigned RDepth = 2;
  localparam int unsigned RPtrW = $clog2(RDepth);
  localparam int unsigned RCountW = $clog2(RDepth + 1);

  // park table
  logic [ParkSlots-1:0] park_valid_q;
  tgt_rd_elem_t [ParkSlots-1:0] park_item_q;
  logic [ParkSlots-1:0][RestartGenW-1:0] park_gen_q;
  logic [ParkSlots-1:0][HazEntries-1:0] park_wait_q;
  logic [ParkSlots-1:0] park_go;
  logic park_any_go;
  logic [ParkIdxW-1:0] park_go_idx;
  logic park_any_free;
  logic [ParkIdxW-1:0] park_free_idx;

  // issue stage
  logic cand_valid;
  logic from_park;
  tgt_rd_elem_t cand;
  logic [RestartGenW-1:0] cand_gen;
  logic cand_discard;
  logic blocked;
  logic ar_free;
  logic do_drop;
  logic do_fail;
  logic do_park;
  logic do_issue;
  logic take;
  logic first_line;
  logic last_line;

  // per unit
  logic [Units-1:0][SlotIdxW-1:0] unit_first_q;
  logic [Units-1:0][SlotIdxW-1:0] unit_last_q;
  logic [Units-1:0] unit_beat_q;
  logic [Units-1:0][1:0] unit_status_q;
  logic [Units-1:0][EpochW-1:0] unit_epoch_q;
  logic [Units-1:0] unit_busy_q;

  // R path
  typedef struct packed {
    hbm_r_t r;
    logic [RspUnitW-1:0] unit;
    logic first_line;
    logic [SlotsPerBlock-1:0] slots;
  } r_beat_t;

  logic r_in_valid_q;
  hbm_r_t r_in_q;
  r_beat_t r_in_beat;
  r_beat_t [RDepth-1:0] r_buf_q;
  logic [RPtrW-1:0] r_rd_ptr_q;
  logic [RPtrW-1:0] r_wr_ptr_q;
  logic [RCountW-1:0] r_count_q;
  logic r_head_valid;
  r_beat_t r_head_beat;
  hbm_r_t r_head;
  logic r_head_pop;
  logic r_is_read;
  logic r_is_atomic;
  logic r_known;
  logic [RspUnitW-1:0] r_unit;
  logic r_line;
  logic [SlotsPerBlock-1:0] r_lanes;
  logic r_write;
  logic [1:0] r_status;

  // atomic release
  logic atomic_alloc_q;
  logic [RspUnitW-1:0] atomic_alloc_unit_q;
  logic [SlotIdxW-1:0] atomic_alloc_first_q;
  logic [SlotIdxW-1:0] atomic_alloc_last_q;

  // completion register
  logic done_valid_q;
  done_t done_q;

  // AR register and skid
  logic ar_valid_q;
  hbm_ar_t ar_q;
  logic ar_skid_valid_q;
  hbm_ar_t ar_skid_q;
  hbm_ar_t ar_next;

  // Parked reads
  // A parked read goes when every write it waited for is answered, or at once if its frame was
  // discarded.
  always_comb begin
    park_any_go   = 1'b0;
    park_go_idx   = '0;
    park_any_free = 1'b0;
    park_free_idx = '0;
    for (int s = ParkSlots - 1; s >= 0; s--) begin
      park_go[s] = park_valid_q[s] &&
          ((park_wait_q[s] == '0) || fnum_discard_i[park_item_q[s].fnum]);
      if (park_go[s]) begin
        park_any_go = 1'b1;
        park_go_idx = ParkIdxW'(s);
      end
      if (!park_valid_q[s]) begin
        park_any_free = 1'b1;
        park_free_idx = ParkIdxW'(s);
      end
    end
  end

  // Candidate
  assign from_park = park_any_go;
  assign cand_valid = park_any_go || head_valid_i;
  assign cand = park_any_go ? park_item_q[park_go_idx] : head_i.elem;
  assign cand_gen = park_any_go ? park_gen_q[park_go_idx] : head_i.restart_gen;
  assign cand_discard = fnum_discard_i[cand.fnum];
  assign first_line = cand.first_byte[ByteIdxW-1];
  assign last_line = cand.last_byte[ByteIdxW-1];

  assign query_src_o = head_i.elem.src;
  assign query_block_o = head_i.elem.block;
  assign query_lines_o = line64_mask(
      head_i.elem.first_byte[ByteIdxW-1-:2], head_i.elem.last_byte[ByteIdxW-1-:2]
  );
  assign query_mark_o = head_i.mark;
  // A write answered in this cycle still blocks, and the read parks for one cycle. Masking it here
  // would put the write side's B and atomic completion picks in front of every read issue.
  assign blocked = !from_park && (query_match_i != '0);

  // A read issues while the skid register is empty, so ARREADY stays out of the decision.
  assign ar_free = !ar_skid_valid_q;

  // Decision
  always_comb begin
    do_drop  = 1'b0;
    do_fail  = 1'b0;
    do_park  = 1'b0;
    do_issue = 1'b0;
    if (cand_valid) begin
      if (cand_discard) do_drop = 1'b1;
      else if (!cand.guard_ok) do_fail = alloc_ready_i && fail_ready_i;
      else if (blocked) do_park = park_any_free;
      else do_issue = alloc_ready_i && ar_free;
    end
  end

  assign take = do_drop || do_fail || do_park || do_issue;
  assign head_pop_o = take && !from_park;

  assign alloc_valid_o = cand_valid && !cand_discard &&
      (!cand.guard_ok ? fail_ready_i : (!blocked && ar_free));
  always_comb begin
    alloc_o = '0;
    alloc_o.info.peer = cand.src;
    alloc_o.info.kind = ElemRdRsp;
    alloc_o.info.part = cand.part;
    alloc_o.info.rtag = cand.rtag;
    alloc_o.info.rgen = cand.rgen;
    alloc_o.info.first_byte = cand.first_byte;
    alloc_o.info.last_byte = cand.last_byte;
    alloc_o.info.block = cand.block;
    alloc_o.fnum = cand.fnum;
    alloc_o.guard_fail = !cand.guard_ok;
    alloc_o.stale = (cand_gen != restart_gen_i[cand.src]);
  end

  assign fail_valid_o = do_fail;
  assign fail_o = '{entry: {1'b1, ClassIdxW'(alloc_unit_i)}, status: RespSlvErr};

  assign drop_valid_o = do_drop;
  assign drop_fnum_o = cand.fnum;
  assign drop_lines_o = unit_lines(cand.first_byte, cand.last_byte);

  // Park table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
      park_wait_q  <= '0;
    end else begin
      for (int s = 0; s < ParkSlots; s++) begin
        park_wait_q[s] <= park_wait_q[s] & ~hazard_free_i;
      end
      if (take && from_park) park_valid_q[park_go_idx] <= 1'b0;
      if (do_park) begin
        park_valid_q[park_free_idx] <= 1'b1;
        park_wait_q[park_free_idx]  <= query_match_i & ~hazard_free_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_park) begin
      park_item_q[park_free_idx] <= head_i.elem;
      park_gen_q[park_free_idx]  <= head_i.restart_gen;
    end
  end

  // AR register and skid
  always_comb begin
    ar_next = '0;
    ar_next.id = {1'b1, (HbmIdW - 1)'(alloc_unit_i)};
    ar_next.addr = {cand.block, first_line, 7'b0};
    ar_next.len = 8'(last_line) - 8'(first_line);
    ar_next.size = 3'd7;
    ar_next.burst = BurstIncr;
    ar_next.user = {cand.src, cand.part};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      ar_skid_valid_q <= 1'b0;
      ar_skid_q <= '0;
    end else if (!ar_valid_q || ar_ready_i) begin
      ar_valid_q <= ar_skid_valid_q || do_issue;
      if (ar_skid_valid_q) ar_q <= ar_skid_q;
      else if (do_issue) ar_q <= ar_next;
      ar_skid_valid_q <= 1'b0;
    end else if (do_issue) begin
      ar_skid_valid_q <= 1'b1;
      ar_skid_q <= ar_next;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // R port register
  // Every R beat is registered at the port, because the input delay and the hold padding leave no
  // time for a wire across the core. RREADY counts the registered beat as taken, and the beat is
  // written on from the register when the buffer behind it is empty, so the register adds no cycle.
  assign r_ready_o = (int'(r_count_q) + int'(r_in_valid_q)) < RDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r_in_valid_q <= 1'b0;
    else r_in_valid_q <= r_valid_i && r_ready_o;
  end

  always_ff @(posedge clk_i) begin
    r_in_q <= r_i;
  end

  // A beat takes its unit and the unit's slots in the port register. They are set when the read
  // issues, or a cycle after an atomic's release, before its R can reach the port register, and
  // stay until the last beat is written.
  always_comb begin
    r_in_beat.r = r_in_q;
    r_in_beat.unit = r_in_q.id[HbmIdW-1] ? r_in_q.id[RspUnitW-1:0] :
        atomic_unit_i[r_in_q.id[PeerW-1:0]];
    r_in_beat.first_line = unit_first_q[r_in_beat.unit][SlotIdxW-1];
    for (int lane = 0; lane < SlotsPerBlock; lane++) begin
      r_in_beat.slots[lane] = (SlotIdxW'(lane) >= unit_first_q[r_in_beat.unit]) &&
          (SlotIdxW'(lane) <= unit_last_q[r_in_beat.unit]);
    end
  end

  // R buffer
  // Every registered beat is written into the buffer, also one that leaves at once, whose entry is
  // then read out in the same cycle.
  assign r_head_valid = (r_count_q != '0) || r_in_valid_q;
  assign r_head_beat  = (r_count_q == '0) ? r_in_beat : r_buf_q[r_rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_rd_ptr_q <= '0;
      r_wr_ptr_q <= '0;
      r_count_q  <= '0;
    end else begin
      if (r_in_valid_q) r_wr_ptr_q <= (r_wr_ptr_q == RPtrW'(RDepth - 1)) ? '0 : r_wr_ptr_q + 1'b1;
      if (r_head_pop) r_rd_ptr_q <= (r_rd_ptr_q == RPtrW'(RDepth - 1)) ? '0 : r_rd_ptr_q + 1'b1;
      r_count_q <= r_count_q + RCountW'(r_in_valid_q) - RCountW'(r_head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_in_valid_q) r_buf_q[r_wr_ptr_q] <= r_in_beat;
  end

  // R beat to its unit
  // The response data buffer macros give tx priority, so a beat waits while tx reads any of its lanes.
  assign r_head = r_head_beat.r;
  assign r_is_read = r_head.id[HbmIdW-1];
  assign r_is_atomic = (r_head.id[HbmIdW-1-:2] == 2'b01);
  assign r_unit = r_head_beat.unit;
  // Only the touched slots of the line are written, as they are all that tx will read, and the
  // fewer lanes a beat needs, the less often it waits for tx.
  assign r_line = r_head_beat.first_line ^ unit_beat_q[r_unit];
  always_comb begin
    for (int lane = 0; lane < SlotsPerBlock; lane++) begin
      r_lanes[lane] = (lane[SlotIdxW-1] == r_line) && r_head_beat.slots[lane];
    end
  end
  assign r_status = (unit_status_q[r_unit] != RespOkay) ? unit_status_q[r_unit] : r_head.resp;

  // Stray beats
  // HBM is not reset with us, so after a reset it may still answer reads issued before it. A beat
  // whose ID has nothing outstanding is taken and thrown away.
  assign r_known = r_is_read ? unit_busy_q[r_unit] :
      (r_is_atomic && atomic_r_wait_i[r_head.id[PeerW-1:0]]);
  assign r_write = r_head_valid && r_known && ((rsb_rd_valid_i & r_lanes) == '0) &&
      (!(r_head.last && r_is_read) || !done_valid_q || done_ready_i);
  assign r_head_pop = r_write || (r_head_valid && !r_known);
  assign r_stray_o = r_head_valid && !r_known;

  // The completion of a read is registered before it goes to the response manager.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      if (done_ready_i) done_valid_q <= 1'b0;
      if (r_write && r_is_read && r_head.last) begin
        done_valid_q <= 1'b1;
        done_q <= '{entry: {1'b1, ClassIdxW'(r_unit)}, status: r_status};
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  assign atomic_r_done_o = r_write && r_is_atomic && r_head.last;
  assign atomic_r_src_o = r_head.id[PeerW-1:0];
  assign atomic_r_status_o = r_status;

  // Epochs answered
  assign epoch_done_valid_o[0] = do_drop || do_fail;
  assign epoch_done_o[0] = cand.epoch;
  assign epoch_done_valid_o[1] = r_write && r_is_read && r_head.last;
  assign epoch_done_o[1] = unit_epoch_q[r_unit];

  // Per-unit state
  // An atomic's slots are recorded a cycle after its release, long before its R can return.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_alloc_q <= 1'b0;
      atomic_alloc_unit_q <= '0;
      atomic_alloc_first_q <= '0;
      atomic_alloc_last_q <= '0;
    end else begin
      atomic_alloc_q <= atomic_alloc_i;
      atomic_alloc_unit_q <= atomic_alloc_unit_i;
      atomic_alloc_first_q <= atomic_alloc_first_i;
      atomic_alloc_last_q <= atomic_alloc_last_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_first_q  <= '0;
      unit_last_q   <= '0;
      unit_beat_q   <= '0;
      unit_status_q <= '0;
      unit_busy_q   <= '0;
    end else begin
      if (r_write) begin
        unit_beat_q[r_unit]   <= !r_head.last;
        unit_status_q[r_unit] <= r_head.last ? RespOkay : r_status;
        if (r_head.last && r_is_read) unit_busy_q[r_unit] <= 1'b0;
      end
      if (do_issue) begin
        unit_first_q[alloc_unit_i] <= cand.first_byte[ByteIdxW-1-:SlotIdxW];
        unit_last_q[alloc_unit_i]  <= cand.last_byte[ByteIdxW-1-:SlotIdxW];
        unit_busy_q[alloc_unit_i]  <= 1'b1;
      end
      if (atomic_alloc_q) begin
        unit_first_q[atomic_alloc_unit_q] <= atomic_alloc_first_q;
        unit_last_q[atomic_alloc_unit_q]  <= atomic_alloc_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_issue) unit_epoch_q[alloc_unit_i] <= cand.epoch;
  end

  // Response data buffer
  // Both units of a word use its lanes, the unit of line 1 only lanes 4 to 7.
  logic [RspWordW-1:0] r_word_of_unit;
  assign r_word_of_unit = r_unit[RspWordW-1:0];

  for (genvar lane = 0; lane < SlotsPerBlock; lane++) begin : g_rsb
    logic lane_write;
    assign lane_write = r_write && r_lanes[lane];

    hsk_ram_1p #(
        .Depth(RspWords),
        .Width(SlotW)
    ) u_ram (
        .clk_i,
        .req_i(rsb_rd_valid_i[lane] || lane_write),
        .we_i(!rsb_rd_valid_i[lane]),
        .addr_i(rsb_rd_valid_i[lane] ? rsb_rd_unit_i[lane][RspWordW-1:0] : r_word_of_unit),
        .wdata_i(r_head.data[SlotW*(lane%SlotsPerBeat)+:SlotW]),
        .rdata_o(rsb_rd_data_o[lane])
    );
  end

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_r_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_write |-> (r_is_read && unit_busy_q[r_unit]) ||
                  (r_is_atomic && atomic_r_wait_i[r_head.id[PeerW-1:0]]))
  else $error("hsk_target_rd: R beat written for an ID with nothing outstanding");

  a_r_stray_no_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_head_pop && !r_known |-> !r_write && !atomic_r_done_o)
  else $error("hsk_target_rd: stray R beat took effect");

  a_issue_unit_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_issue |-> !unit_busy_q[alloc_unit_i])
  else $error("hsk_target_rd: unit issued twice");

  a_r_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_in_valid_q |-> int'(r_count_q) < RDepth)
  else $error("hsk_target_rd: R beat registered at the port without room in the buffer");

  a_r_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(r_count_q) <= RDepth);

  a_r_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_head_valid && !r_head_pop |=> r_head_valid && $stable(
      r_head
  ));

  a_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {do_drop, do_fail, do_park, do_issue}
  ));
`endif

endmodule
