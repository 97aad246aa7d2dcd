// Free counts that the target exports to rx, and the same counts less the claimant's need.
// Both are registered from the next-cycle counts, so a push is taken off in the cycle after it.
module hsk_target_counts
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned WrEntries = Cfg.NumRspEntries - Cfg.NumRspUnits,
    localparam int unsigned HazIdxW = $clog2(Cfg.NumHazardEntries)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // pushes
    input  logic                                         rd_push_i,
    input  line_mask_t                                   rd_push_lines_i,
    input  logic                                         wr_push_i,
    input  logic                                         wr_push_unit_i,
    // returns
    input  logic       [              1:0]               entries_freed_i,
    input  logic       [LinesPerBlock-1:0][         1:0] units_freed_i,
    input  logic                                         rd_drop_i,
    input  line_mask_t                                   rd_drop_lines_i,
    input  logic                                         wr_drop_entry_i,
    input  logic                                         wr_drop_unit_i,
    input  line_mask_t                                   wr_drop_unit_lines_i,
    input  logic                                         rdq_pop_i,
    input  logic                                         wr_remove_i,
    input  logic       [        HazIdxW:0]               hazard_count_i,
    input  logic       [              1:0]               hazard_free_num_i,
    // what the claimant needs
    input  rsv_need_t                                    claim_need_i,
    // counts for every source, and for all but the claimant
    output logic       [      RspEntryW:0]               free_entries_o,
    output logic       [LinesPerBlock-1:0][RspUnitW-1:0] free_units_o,
    output logic       [              7:0]               free_rd_queue_o,
    output logic       [              7:0]               free_wr_queue_o,
    output logic       [      RspEntryW:0]               other_entries_o,
    output logic       [LinesPerBlock-1:0][RspUnitW-1:0] other_units_o,
    output logic       [              7:0]               other_rd_queue_o,
    output logic       [              7:0]               other_wr_queue_o,
    output logic       [        HazIdxW:0]               other_hazards_o
);

  logic push_wr_entry;
  line_mask_t push_wr_lines;
  logic wr_remove_q;
  logic [1:0] entries_freed_q;
  logic [LinesPerBlock-1:0][1:0] units_freed_q;
  logic rd_drop_q;
  line_mask_t rd_drop_lines_q;
  logic wr_drop_entry_q;
  logic wr_drop_unit_q;
  line_mask_t wr_drop_unit_lines_q;
  logic rdq_pop_q;
  logic [RspEntryW:0] free_entries_d;
  logic [LinesPerBlock-1:0][RspUnitW-1:0] free_units_d;
  logic [7:0] free_rd_queue_d;
  logic [7:0] free_wr_queue_d;
  logic [HazIdxW:0] free_hazards_d;

  function automatic logic [8:0] left_over(input logic [8:0] free,
                                           input logic [FrameElemW-1:0] need);
    return (free > 9'(need)) ? free - 9'(need) : '0;
  endfunction

  // Free counts for rx
  // A read or data-returning atomic answers from its response unit and takes no write-class entry,
  // so the entry count covers writes and AtomicStore only. Units are counted per line of the block,
  // and a read of both lines and an atomic take one of each.
  assign push_wr_entry = wr_push_i && !wr_push_unit_i;
  assign push_wr_lines = wr_push_unit_i ? 2'b11 : '0;

  // Returns are counted a cycle late, which keeps the read and write picks and the pop's choice of
  // entry off the paths into the counts. Pushes are taken off at once.
  assign free_entries_d = free_entries_o + (RspEntryW + 1)'(entries_freed_q) +
      (RspEntryW + 1)'(wr_drop_entry_q) - (RspEntryW + 1)'(push_wr_entry);

  always_comb begin
    for (int h = 0; h < LinesPerBlock; h++) begin
      free_units_d[h] = free_units_o[h] + RspUnitW'(units_freed_q[h]) +
          RspUnitW'(rd_drop_q && rd_drop_lines_q[h]) +
          RspUnitW'(wr_drop_unit_q && wr_drop_unit_lines_q[h]) -
          RspUnitW'(rd_push_i && rd_push_lines_i[h]) - RspUnitW'(push_wr_lines[h]);
    end
  end

  assign free_rd_queue_d = free_rd_queue_o + 8'(rdq_pop_q) - 8'(rd_push_i);
  // A write queue slot is counted free a cycle after it is, when the queue's next free slot can
  // see it.
  assign free_wr_queue_d = free_wr_queue_o + 8'(wr_remove_q) - 8'(wr_push_i);
  assign free_hazards_d = hazard_count_i + (HazIdxW + 1)'(hazard_free_num_i) -
      (HazIdxW + 1)'(wr_push_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_entries_o <= (RspEntryW + 1)'(WrEntries);
      free_units_o <= {LinesPerBlock{RspUnitW'(RspWords)}};
      free_rd_queue_o <= 8'(Cfg.RdElemDepth);
      free_wr_queue_o <= 8'(Cfg.WrElemDepth);
      wr_remove_q <= 1'b0;
      entries_freed_q <= '0;
      units_freed_q <= '0;
      rd_drop_q <= 1'b0;
      rd_drop_lines_q <= '0;
      wr_drop_entry_q <= 1'b0;
      wr_drop_unit_q <= 1'b0;
      wr_drop_unit_lines_q <= '0;
      rdq_pop_q <= 1'b0;
    end else begin
      wr_remove_q <= wr_remove_i;
      entries_freed_q <= entries_freed_i;
      units_freed_q <= units_freed_i;
      rd_drop_q <= rd_drop_i;
      rd_drop_lines_q <= rd_drop_lines_i;
      wr_drop_entry_q <= wr_drop_entry_i;
      wr_drop_unit_q <= wr_drop_unit_i;
      wr_drop_unit_lines_q <= wr_drop_unit_lines_i;
      rdq_pop_q <= rdq_pop_i;
      free_entries_o <= free_entries_d;
      free_units_o <= free_units_d;
      free_rd_queue_o <= free_rd_queue_d;
      free_wr_queue_o <= free_wr_queue_d;
    end
  end

  // Counts for other sources
  // The need is a cycle behind the counts, which only delays the hold by a cycle when a claim is
  // taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_entries_o <= (RspEntryW + 1)'(WrEntries);
      other_units_o <= {LinesPerBlock{RspUnitW'(RspWords)}};
      other_rd_queue_o <= 8'(Cfg.RdElemDepth);
      other_wr_queue_o <= 8'(Cfg.WrElemDepth);
      other_hazards_o <= (HazIdxW + 1)'(Cfg.NumHazardEntries);
    end else begin
      other_entries_o <= (RspEntryW + 1)'(left_over(9'(free_entries_d), claim_need_i.rsp_entries));
      for (int h = 0; h < LinesPerBlock; h++) begin
        other_units_o[h] <= RspUnitW'(left_over(9'(free_units_d[h]), claim_need_i.rsp_units[h]));
      end
      other_rd_queue_o <= 8'(left_over(9'(free_rd_queue_d), claim_need_i.rd_queue));
      other_wr_queue_o <= 8'(left_over(9'(free_wr_queue_d), claim_need_i.wr_queue));
      other_hazards_o  <= (HazIdxW + 1)'(left_over(9'(free_hazards_d), claim_need_i.hazards));
    end
  end

`ifndef SYNTHESIS
  a_rd_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_push_i |-> free_rd_queue_o != '0 &&
                    (!rd_push_lines_i[0] || free_units_o[0] != '0) &&
                    (!rd_push_lines_i[1] || free_units_o[1] != '0))
  else $error("hsk_target_counts: read pushed without a reservation");

  a_wr_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_push_i |-> free_wr_queue_o != '0 &&
                    (wr_push_unit_i ? free_units_o[0] != '0 && free_units_o[1] != '0 :
                                      free_entries_o != '0))
  else $error("hsk_target_counts: write pushed without a reservation");

  a_counts_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(free_entries_o) <= WrEntries && int'(free_units_o[0]) <= RspWords &&
      int'(free_units_o[1]) <= RspWords &&
      int'(free_rd_queue_o) <= Cfg.RdElemDepth && int'(free_wr_queue_o) <= Cfg.WrElemDepth);
`endif

endmodule
