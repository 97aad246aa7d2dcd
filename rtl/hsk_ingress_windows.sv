// Fabric window table with one lookup per lane
module hsk_ingress_windows
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter int unsigned NumLanes = 2,
    localparam int unsigned PageW = FabAddrW - WinShift,
    localparam int unsigned RemotePageW = HbmAddrW - WinShift
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  fab_win_wr_t                                 win_wr_i,
    input  logic        [NumLanes-1:0][      PageW-1:0] page_i,
    output logic        [NumLanes-1:0]                  hit_o,
    output logic        [NumLanes-1:0][      PeerW-1:0] peer_o,
    output logic        [NumLanes-1:0][RemotePageW-1:0] delta_o
);

  localparam int unsigned NumWindows = Cfg.NumFabWindows;

  // We keep remote - base instead of remote, so that a lookup needs one add
  // after the select rather than a subtract and an add.
  logic [NumWindows-1:0] valid_q;
  logic [PageW-1:0] base_q[NumWindows];
  logic [PageW-1:0] limit_q[NumWindows];
  logic [PeerW-1:0] peer_q[NumWindows];
  logic [RemotePageW-1:0] delta_q[NumWindows];

  // table writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (win_wr_i.valid && (int'(win_wr_i.idx) < NumWindows)) begin
      valid_q[win_wr_i.idx] <= win_wr_i.win.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_wr_i.valid && (int'(win_wr_i.idx) < NumWindows)) begin
      base_q[win_wr_i.idx]  <= win_wr_i.win.base;
      limit_q[win_wr_i.idx] <= win_wr_i.win.limit;
      peer_q[win_wr_i.idx]  <= win_wr_i.win.peer;
      delta_q[win_wr_i.idx] <= win_wr_i.win.remote - RemotePageW'(win_wr_i.win.base);
    end
  end

  // compare and lowest-index select
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    logic [NumWindows-1:0] match;
    logic [NumWindows-1:0] first;

    always_comb begin
      for (int unsigned win = 0; win < NumWindows; win++) begin
        match[win] = valid_q[win] && (page_i[lane] >= base_q[win]) &&
            (page_i[lane] <= limit_q[win]);
      end
    end

    // The matches below each window are a prefix OR built as a tree. A running flag over the
    // windows gives a 64-gate chain behind the compares.
    always_comb begin
      logic [NumWindows-1:0] below;
      below = match << 1;
      for (int shift = 1; shift < NumWindows; shift *= 2) below |= below << shift;
      first = match & ~below;
    end

    always_comb begin
      peer_o[lane]  = '0;
      delta_o[lane] = '0;
      for (int unsigned win = 0; win < NumWindows; win++) begin
        peer_o[lane]  = peer_o[lane] | ({PeerW{first[win]}} & peer_q[win]);
        delta_o[lane] = delta_o[lane] | ({RemotePageW{first[win]}} & delta_q[win]);
      end
    end

    assign hit_o[lane] = |match;
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_assert
    a_first_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        page_i[lane]
    ) |-> $onehot0(
        gen_lane[lane].first
    ));
  end
`endif

endmodule
