// One-port RAM wrapper: one access per cycle, read data on the next cycle
module hsk_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifndef HSK_RAM_MACROS

  // Behavioural model
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    if (req_i && !we_i) rdata_q <= mem_q[addr_i];
  end

  assign rdata_o = rdata_q;

`else

  // ASAP7 macro kinds
  localparam int unsigned NumKinds = 9;
  localparam int unsigned RegisterDepth = 16;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // We score a macro by its footprint with the 2 um placement halo plus 250 um2 for straps and pin
  // escape (um2). Without the fixed share a wide array would be cut into dozens of 64x28 macros.
  function automatic int unsigned kind_cost(int unsigned kind);
    case (kind)
      0: return 395;
      1: return 421;
      2: return 436;
      3: return 2142;
      4: return 780;
      5: return 819;
      6: return 845;
      7: return 3528;
      default: return 4401;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((Depth + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((Width + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (tile_count(kind) * kind_cost(kind) < tile_count(best) * kind_cost(best)) best = kind;
    end
    return best;
  endfunction

  localparam int unsigned Kind = best_kind();
  localparam int unsigned MacroDepth = kind_depth(Kind);
  localparam int unsigned MacroWidth = kind_width(Kind);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
  localparam int unsigned PadW = Cols * MacroWidth;

  if (Depth <= RegisterDepth) begin : g_regs

    // A shallow array is cheaper in flops than in a mostly empty macro. The packed rows keep it
    // out of memory inference.
    logic [Depth-1:0][Width-1:0] word_q;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) word_q[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= word_q[addr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] row_rdata;

    // Address split
    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = RowW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row = '0;
    end

    assign wdata_pad = PadW'(wdata_i);

    // Read row select
    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) row_q <= row;
      end

      assign rdata_o = row_rdata[row_q][Width-1:0];
    end else begin : g_no_mux
      assign rdata_o = row_rdata[0][Width-1:0];
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Kind)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

  end

`endif

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < Depth)
  else $error("hsk_ram_1p: address out of range");
`endif

endmodule
