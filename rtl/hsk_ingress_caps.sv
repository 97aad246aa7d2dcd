// Per-partition tag caps in the read and write pools.
// We count the tags each partition holds in each pool and keep a registered room bit per partition,
// computed from next cycle's count, so the issue stage only selects a bit by partition. Freed tags
// are charged back to the partition recorded when they were taken.
module hsk_ingress_caps
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter int unsigned NumLanes = 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  cap_commit_t                           commit_i,
    // partitions waiting in the issue stage, one per lane
    input  logic        [NumLanes-1:0][PartW-1:0] lane_part_i,
    output logic        [NumLanes-1:0]            rd_room_o,
    output logic        [NumLanes-1:0]            wr_room_o,
    // tags taken by the issue stage
    input  logic                                  take_rd_i,
    input  logic        [  RdTagW-1:0]            take_rd_tag_i,
    input  logic                                  take_wr_i,
    input  logic        [  WrTagW-1:0]            take_wr_tag_i,
    input  logic        [   PartW-1:0]            take_part_i,
    // tags returned by complete
    input  logic                                  free_rd_i,
    input  logic        [  RdTagW-1:0]            free_rd_tag_i,
    input  logic                                  free_wr_i,
    input  logic        [  WrTagW-1:0]            free_wr_tag_i
);

  localparam int unsigned NumRdTags = Cfg.NumRdTags;
  localparam int unsigned NumWrTags = Cfg.NumWrTags;
  localparam logic [RdCapW-1:0] ResetRdCap = RdCapW'(NumRdTags);
  localparam logic [WrCapW-1:0] ResetWrCap = WrCapW'(NumWrTags);

  logic [RdCapW-1:0] rd_cap_q[MaxParts];
  logic [WrCapW-1:0] wr_cap_q[MaxParts];
  logic [RdCapW-1:0] rd_used_q[MaxParts];
  logic [WrCapW-1:0] wr_used_q[MaxParts];
  logic [MaxParts-1:0] rd_room_q;
  logic [MaxParts-1:0] wr_room_q;
  logic [PartW-1:0] rd_owner_q[NumRdTags];
  logic [PartW-1:0] wr_owner_q[NumWrTags];

  logic [PartW-1:0] rd_free_part;
  logic [PartW-1:0] wr_free_part;

  assign rd_free_part = rd_owner_q[free_rd_tag_i];
  assign wr_free_part = wr_owner_q[free_wr_tag_i];

  // owners of taken tags
  always_ff @(posedge clk_i) begin
    if (take_rd_i) rd_owner_q[take_rd_tag_i] <= take_part_i;
    if (take_wr_i) wr_owner_q[take_wr_tag_i] <= take_part_i;
  end

  // Each room bit is worked out for both outcomes of the take, which is the issue decision of
  // this cycle, and picked last.
  logic [  RdCapW-1:0] rd_cap_d  [MaxParts];
  logic [  WrCapW-1:0] wr_cap_d  [MaxParts];
  logic [  RdCapW-1:0] rd_used_d [MaxParts];
  logic [  WrCapW-1:0] wr_used_d [MaxParts];
  logic [MaxParts-1:0] rd_room_d;
  logic [MaxParts-1:0] wr_room_d;

  always_comb begin
    for (int p = 0; p < MaxParts; p++) begin
      logic rd_dec;
      logic wr_dec;
      logic rd_inc;
      logic wr_inc;
      logic [RdCapW-1:0] rd_kept;
      logic [WrCapW-1:0] wr_kept;
      logic commit_here;

      commit_here = commit_i.valid && (commit_i.part == PartW'(p));
      rd_cap_d[p] = commit_here ? commit_i.rd_cap : rd_cap_q[p];
      wr_cap_d[p] = commit_here ? commit_i.wr_cap : wr_cap_q[p];

      rd_dec = free_rd_i && (rd_free_part == PartW'(p));
      wr_dec = free_wr_i && (wr_free_part == PartW'(p));
      rd_inc = take_rd_i && (take_part_i == PartW'(p));
      wr_inc = take_wr_i && (take_part_i == PartW'(p));
      rd_kept = rd_used_q[p] - RdCapW'(rd_dec);
      wr_kept = wr_used_q[p] - WrCapW'(wr_dec);

      rd_used_d[p] = rd_kept + RdCapW'(rd_inc);
      wr_used_d[p] = wr_kept + WrCapW'(wr_inc);
      rd_room_d[p] = rd_inc ? (rd_kept + 1'b1 < rd_cap_d[p]) : (rd_kept < rd_cap_d[p]);
      wr_room_d[p] = wr_inc ? (wr_kept + 1'b1 < wr_cap_d[p]) : (wr_kept < wr_cap_d[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < MaxParts; p++) begin
        rd_cap_q[p]  <= ResetRdCap;
        wr_cap_q[p]  <= ResetWrCap;
        rd_used_q[p] <= '0;
        wr_used_q[p] <= '0;
      end
      rd_room_q <= '1;
      wr_room_q <= '1;
    end else begin
      for (int p = 0; p < MaxParts; p++) begin
        rd_cap_q[p]  <= rd_cap_d[p];
        wr_cap_q[p]  <= wr_cap_d[p];
        rd_used_q[p] <= rd_used_d[p];
        wr_used_q[p] <= wr_used_d[p];
      end
      rd_room_q <= rd_room_d;
      wr_room_q <= wr_room_d;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    assign rd_room_o[lane] = rd_room_q[lane_part_i[lane]];
    assign wr_room_o[lane] = wr_room_q[lane_part_i[lane]];
  end

`ifndef SYNTHESIS
  int unsigned rd_total;
  int unsigned wr_total;

  always_comb begin
    rd_total = 0;
    wr_total = 0;
    for (int p = 0; p < MaxParts; p++) begin
      rd_total += int'(rd_used_q[p]);
      wr_total += int'(wr_used_q[p]);
    end
  end

  a_rd_take_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_rd_i |-> rd_room_q[take_part_i])
  else $error("ingress caps: partition %0d took a read tag at its cap", take_part_i);
  a_wr_take_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_wr_i |-> wr_room_q[take_part_i])
  else $error("ingress caps: partition %0d took a write tag at its cap", take_part_i);
  a_rd_free_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_rd_i |-> rd_used_q[rd_free_part] != '0);
  a_wr_free_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_wr_i |-> wr_used_q[wr_free_part] != '0);
  a_rd_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_total <= NumRdTags);
  a_wr_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_total <= NumWrTags);
`endif

endmodule
