// Behavioural models of the ASAP7 fakeram7 and fakeregfile macros for gate-level simulation
`timescale 1ns / 1ps

module hsk_gate_fakeram #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  // Random start
  // The simulator starts only the cell flops random, so the arrays and the read port get random
  // contents here, as a macro has after power-up.
  initial begin
    if ($test$plusargs("init=random")) begin
      for (int unsigned word = 0; word < Depth; word++) mem[word] = random_word();
      rd_out = random_word();
    end
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      value = (value << 32) | Width'($urandom);
    end
    return value;
  endfunction

  // A write leaves rd_out alone, as the RAM wrapper's own model does. An access with an unknown
  // enable or address spoils every word it might have written and the read port, so that it
  // cannot pass for a clean one further on.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
        mem[addr_in] <= wd_in;
      end else if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
        rd_out <= mem[addr_in];
      end else begin
        if (we_in !== 1'b0) begin
          for (int unsigned word = 0; word < Depth; word++) mem[word] <= 'x;
        end
        if (we_in !== 1'b1) rd_out <= 'x;
      end
    end
  end

endmodule

module fakeram7_64x21 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [20:0] wd_in,
    output logic [20:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(64),
      .Width(21)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_64x25 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [24:0] wd_in,
    output logic [24:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(64),
      .Width(25)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_64x28 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [27:0] wd_in,
    output logic [27:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(64),
      .Width(28)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(64),
      .Width(256)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(128),
      .Width(64)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_256x32 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(256),
      .Width(32)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_256x34 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(256),
      .Width(34)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_256x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(256),
      .Width(256)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

module fakeram7_2048x39 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in,
    input logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  hsk_gate_fakeram #(
      .Depth(2048),
      .Width(39)
  ) u_array (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );
endmodule

// One write port with a bit mask and one read port. As in the one-port model, a port with an unknown
// enable or address spoils what it might have reached.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  initial begin
    if ($test$plusargs("init=random")) begin
      for (int unsigned word = 0; word < 128; word++) mem[word] = {$urandom, $urandom};
      rdata_out = {$urandom, $urandom};
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int unsigned word = 0; word < 128; word++) mem[word] <= 'x;
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
