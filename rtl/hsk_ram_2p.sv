// Two-port RAM wrapper: one write with a bit mask and one read per cycle, read data on the next cycle
module hsk_ram_2p #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifndef HSK_RAM_MACROS

  // Behavioural model
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    if (re_i) rdata_q <= mem_q[raddr_i];
  end

  assign rdata_o = rdata_q;

`else

  // ASAP7 register file macro, 128 words of 64 bits
  localparam int unsigned RegisterDepth = 16;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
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
      if (we_i) word_q[waddr_i] <= (word_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      if (re_i) rdata_q <= word_q[raddr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] wmask_pad;
    logic [Rows-1:0][PadW-1:0] row_rdata;

    // Address split
    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign wrow = RowW'(waddr_i[AddrW-1:MacroAddrW]);
      assign rrow = RowW'(raddr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign wrow = '0;
      assign rrow = '0;
    end

    assign wdata_pad = PadW'(wdata_i);
    assign wmask_pad = PadW'(wmask_i);

    // Read row select
    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] rrow_q;

      always_ff @(posedge clk_i) begin
        if (re_i) rrow_q <= rrow;
      end

      assign rdata_o = row_rdata[rrow_q][Width-1:0];
    end else begin : g_no_mux
      assign rdata_o = row_rdata[0][Width-1:0];
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (wrow == RowW'(r));
      assign row_re = re_i && (rrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_pad[c*MacroWidth+:MacroWidth]),
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

  end

`endif

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) (we_i |-> int'(waddr_i) < Depth) and
                   (re_i |-> int'(raddr_i) < Depth))
  else $error("hsk_ram_2p: address out of range");
  // the macro does not define what a read returns while the same word is written
  a_no_read_of_write :
  assert property (@(posedge clk_i) we_i && re_i |-> waddr_i != raddr_i)
  else $error("hsk_ram_2p: read of the word being written");
`endif

endmodule
