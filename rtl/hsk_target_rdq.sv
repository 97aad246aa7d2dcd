// Read element queue: one-port RAM with a flop prefetch buffer and an empty-queue bypass
module hsk_target_rdq
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned Depth = Cfg.RdElemDepth,
    localparam int unsigned PtrW = $clog2(Depth)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     push_i,
    input  rd_item_t push_item_i,
    output logic     pop_valid_o,
    input  logic     pop_i,
    output rd_item_t pop_item_o
);

  localparam int unsigned BufDepth = 4;
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] ram_count_q;
  logic inflight_q;
  logic bypass;
  logic ram_write;
  logic ram_read;
  rd_item_t ram_rdata;
  logic buf_push;
  logic buf_push_ready;
  rd_item_t buf_push_item;
  logic [BufCountW-1:0] buf_count;

  // Bypass and RAM access
  // The writer wins the RAM port, and a read waits for a cycle without a push into the RAM.
  assign bypass = push_i && (ram_count_q == '0) && !inflight_q && buf_push_ready;
  assign ram_write = push_i && !bypass;
  assign ram_read = !ram_write && (ram_count_q != '0) &&
      (int'(buf_count) + int'(inflight_q) < BufDepth);

  hsk_ram_1p #(
      .Depth(Depth),
      .Width($bits(rd_item_t))
  ) u_ram (
      .clk_i,
      .req_i  (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? wr_ptr_q : rd_ptr_q),
      .wdata_i(push_item_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (ram_write) wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + (PtrW + 1)'(ram_write) - (PtrW + 1)'(ram_read);
      inflight_q  <= ram_read;
    end
  end

  // Prefetch buffer
  assign buf_push = bypass || inflight_q;
  assign buf_push_item = inflight_q ? ram_rdata : push_item_i;

  hsk_fifo #(
      .data_t(rd_item_t),
      .Depth (BufDepth)
  ) u_buf (
      .clk_i,
      .rst_ni,
      .push_valid_i(buf_push),
      .push_ready_o(buf_push_ready),
      .push_data_i (buf_push_item),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (pop_item_o),
      .count_o     (buf_count)
  );

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(ram_count_q) + int'(inflight_q) + int'(buf_count) <= Depth)
  else $error("hsk_target_rdq: more reads than queue slots");

  a_landing_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> buf_push_ready);

  a_bypass_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> !inflight_q);
`endif

endmodule
