// Per-partition tag caps in the read and write pools, applied at the AW and AR handshakes.
// We count each partition's open requests in each pool from the handshake until complete
// returns the tag, so requests still on their way to the issue stage count too. Room bits per
// partition are kept in flops, computed ahead for every outcome of this cycle's handshakes, and
// the channels only select them by AxUSER.
module hsk_ingress_caps
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  cap_commit_t              commit_i,
    // fabric address channels
    input  logic                     aw_valid_i,
    input  logic        [ PartW-1:0] aw_part_i,
    input  logic                     aw_returns_data_i,
    input  logic        [ PartW-1:0] ar_part_i,
    output logic                     aw_room_o,
    output logic                     ar_room_o,
    input  logic                     aw_fire_i,
    input  logic                     ar_fire_i,
    // tags taken by the issue stage, for the owner of each tag
    input  logic                     take_rd_i,
    input  logic        [RdTagW-1:0] take_rd_tag_i,
    input  logic                     take_wr_i,
    input  logic        [WrTagW-1:0] take_wr_tag_i,
    input  logic        [ PartW-1:0] take_part_i,
    // tags returned by complete
    input  logic                     free_rd_i,
    input  logic        [RdTagW-1:0] free_rd_tag_i,
    input  logic                     free_wr_i,
    input  logic        [WrTagW-1:0] free_wr_tag_i
);

  localparam int unsigned NumRdTags = Cfg.NumRdTags;
  localparam int unsigned NumWrTags = Cfg.NumWrTags;
  localparam logic [RdCapW-1:0] ResetRdCap = RdCapW'(NumRdTags);
  localparam logic [WrCapW-1:0] ResetWrCap = WrCapW'(NumWrTags);

  // one more bit than a cap, so a count plus three never wraps
  localparam int unsigned RdSumW = RdCapW + 1;
  localparam int unsigned WrSumW = WrCapW + 1;

  logic [RdCapW-1:0] rd_cap_q[MaxParts];
  logic [WrCapW-1:0] wr_cap_q[MaxParts];
  logic [RdCapW-1:0] rd_open_q[MaxParts];
  logic [WrCapW-1:0] wr_open_q[MaxParts];

  // room for one more request in each pool, for a write and a read together, and the case where
  // an atomic would take the last read tag
  logic [MaxParts-1:0] rd_room_q;
  logic [MaxParts-1:0] wr_room_q;
  logic [MaxParts-1:0] both_room_q;
  logic [MaxParts-1:0] squeeze_q;

  logic [PartW-1:0] rd_owner_q[NumRdTags];
  logic [PartW-1:0] wr_owner_q[NumWrTags];
  logic [PartW-1:0] rd_free_part;
  logic [PartW-1:0] wr_free_part;

  logic aw_wants_rd;
  logic same_part;

  assign rd_free_part = rd_owner_q[free_rd_tag_i];
  assign wr_free_part = wr_owner_q[free_wr_tag_i];

  // Channel rooms
  // A data-returning atomic takes a read tag as well. When an AR of the same partition comes in
  // the same cycle and only one read tag is left, the atomic goes first. Both channels share the
  // other READY terms, so an atomic with room is always accepted, and the AR need not wait for
  // the AW handshake. The paths run from AxUSER to READY, so each is one select of flops.
  assign aw_room_o = aw_returns_data_i ? both_room_q[aw_part_i] : wr_room_q[aw_part_i];
  assign same_part = (aw_part_i == ar_part_i);
  assign ar_room_o = rd_room_q[ar_part_i] &&
      !(aw_valid_i && aw_returns_data_i && same_part && squeeze_q[ar_part_i]);
  assign aw_wants_rd = aw_fire_i && aw_returns_data_i;

  // owners of taken tags
  always_ff @(posedge clk_i) begin
    if (take_rd_i) rd_owner_q[take_rd_tag_i] <= take_part_i;
    if (take_wr_i) wr_owner_q[take_wr_tag_i] <= take_part_i;
  end

  // The room bits are worked out for zero, one and two new requests, and the handshakes of this
  // cycle pick one at the end.
  logic [RdCapW-1:0] rd_cap_d[MaxParts];
  logic [WrCapW-1:0] wr_cap_d[MaxParts];
  logic [RdCapW-1:0] rd_open_d[MaxParts];
  logic [WrCapW-1:0] wr_open_d[MaxParts];
  logic [MaxParts-1:0] rd_room_d;
  logic [MaxParts-1:0] rd_room2_d;
  logic [MaxParts-1:0] wr_room_d;

  always_comb begin
    for (int p = 0; p < MaxParts; p++) begin
      logic commit_here;
      logic rd_dec;
      logic wr_dec;
      logic [1:0] rd_inc;
      logic wr_inc;
      logic [RdSumW-1:0] rd_kept;
      logic [WrSumW-1:0] wr_kept;
      logic [RdSumW-1:0] rd_cap;
      logic [WrSumW-1:0] wr_cap;
      logic [3:0] rd_fits;
      logic [1:0] wr_fits;

      commit_here = commit_i.valid && (commit_i.part == PartW'(p));
      rd_cap_d[p] = commit_here ? commit_i.rd_cap : rd_cap_q[p];
      wr_cap_d[p] = commit_here ? commit_i.wr_cap : wr_cap_q[p];
      rd_cap = RdSumW'(rd_cap_d[p]);
      wr_cap = WrSumW'(wr_cap_d[p]);

      rd_dec = free_rd_i && (rd_free_part == PartW'(p));
      wr_dec = free_wr_i && (wr_free_part == PartW'(p));
      rd_kept = RdSumW'(rd_open_q[p]) - RdSumW'(rd_dec);
      wr_kept = WrSumW'(wr_open_q[p]) - WrSumW'(wr_dec);

      for (int n = 0; n < 4; n++) rd_fits[n] = (rd_kept + RdSumW'(n) < rd_cap);
      for (int n = 0; n < 2; n++) wr_fits[n] = (wr_kept + WrSumW'(n) < wr_cap);

      rd_inc = 2'(aw_wants_rd && (aw_part_i == PartW'(p))) + 2'(ar_fire_i && (ar_part_i == PartW'(p)));
      wr_inc = aw_fire_i && (aw_part_i == PartW'(p));

      rd_open_d[p] = RdCapW'(rd_kept + RdSumW'(rd_inc));
      wr_open_d[p] = WrCapW'(wr_kept + WrSumW'(wr_inc));
      rd_room_d[p] = rd_fits[rd_inc];
      rd_room2_d[p] = rd_fits[rd_inc+1];
      wr_room_d[p] = wr_fits[wr_inc];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < MaxParts; p++) begin
        rd_cap_q[p]  <= ResetRdCap;
        wr_cap_q[p]  <= ResetWrCap;
        rd_open_q[p] <= '0;
        wr_open_q[p] <= '0;
      end
      rd_room_q   <= '1;
      wr_room_q   <= '1;
      both_room_q <= '1;
      squeeze_q   <= '0;
    end else begin
      for (int p = 0; p < MaxParts; p++) begin
        rd_cap_q[p]  <= rd_cap_d[p];
        wr_cap_q[p]  <= wr_cap_d[p];
        rd_open_q[p] <= rd_open_d[p];
        wr_open_q[p] <= wr_open_d[p];
      end
      rd_room_q   <= rd_room_d;
      wr_room_q   <= wr_room_d;
      both_room_q <= wr_room_d & rd_room_d;
      squeeze_q   <= wr_room_d & ~rd_room2_d;
    end
  end

`ifndef SYNTHESIS
  int unsigned rd_total;
  int unsigned wr_total;

  always_comb begin
    rd_total = 0;
    wr_total = 0;
    for (int p = 0; p < MaxParts; p++) begin
      rd_total += int'(rd_open_q[p]);
      wr_total += int'(wr_open_q[p]);
    end
  end

  a_aw_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire_i |-> wr_room_q[aw_part_i] && (!aw_returns_data_i || rd_room_q[aw_part_i]))
  else $error("ingress caps: partition %0d accepted an AW at its cap", aw_part_i);
  a_ar_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire_i |-> rd_room_q[ar_part_i])
  else $error("ingress caps: partition %0d accepted an AR at its cap", ar_part_i);
  a_two_reads_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire_i && aw_wants_rd && same_part |-> RdSumW'(rd_open_q[ar_part_i]) + 2 <= RdSumW'(
      rd_cap_q[ar_part_i]))
  else $error("ingress caps: partition %0d took two read tags with room for one", ar_part_i);
  a_rd_free_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_rd_i |-> rd_open_q[rd_free_part] != '0);
  a_wr_free_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_wr_i |-> wr_open_q[wr_free_part] != '0);
  // tags held, plus at most three bundles between the handshakes and the issue stage
  a_rd_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_total <= NumRdTags + 6);
  a_wr_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_total <= NumWrTags + 3);
`endif

endmodule
