// One-port RAM wrapper: one access per cycle, read data on the next cycle
module hsk_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Behavioural model; synthesis maps this wrapper onto the PDK macros.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    if (req_i && !we_i) rdata_q <= mem_q[addr_i];
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < Depth)
  else $error("hsk_ram_1p: address out of range");
`endif

endmodule
