// Proof stand-in for the RAM wrapper: read data is left free, because no proof depends on it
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

  (* anyseq *) logic [Width-1:0] free_data;

  assign rdata_o = free_data;

endmodule
