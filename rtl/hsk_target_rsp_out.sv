// Output side of the target's answers: descriptor RAMs, the pop pipeline and the buffer towards tx.
// A popped entry reads its descriptor in the next cycle and lands in a four-entry buffer that drives
// rsp_o. The descriptors sit in two one-port banks per class, by entry parity, and an allocation
// writes the bank that the pop does not read.
module hsk_target_rsp_out
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned Units = Cfg.NumRspUnits,
    localparam int unsigned WrEntries = Cfg.NumRspEntries - Cfg.NumRspUnits
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // descriptor writes at allocation, one per class
    input  logic      [1:0]                desc_we_i,
    input  logic      [1:0]                desc_bank_i,
    input  logic      [1:0][ClassIdxW-1:0] desc_idx_i,
    input  rsp_info_t [1:0]                desc_info_i,
    // pop of an entry that is not dropped
    output logic                           pop_room_o,
    input  logic                           pop_read_i,
    input  entry_t                         pop_entry_i,
    output logic                           desc_rd_valid_o,
    output entry_t                         desc_rd_entry_o,
    // state of the entry behind the descriptor read and of the buffer head
    output entry_t                         desc_entry_o,
    input  logic      [1:0]                desc_status_i,
    input  logic                           desc_fail_i,
    input  logic                           desc_drop_i,
    output entry_t                         head_entry_o,
    input  logic                           head_drop_i,
    // an abandonment in this cycle
    input  logic                           abandon_i,
    // tx
    output logic                           rsp_valid_o,
    input  logic                           rsp_ready_i,
    output rsp_desc_t                      rsp_o,
    // an answer leaves the buffer: taken, or withdrawn by a restart
    output logic                           out_free_o,
    output entry_t                         out_free_entry_o,
    // guard refusals
    output logic                           fault_valid_o,
    output fault_t                         fault_o
);

  localparam int unsigned WrBankDepth = WrEntries / 2;
  localparam int unsigned RdBankDepth = Units / 2;
  localparam int unsigned OutDepth = 4;

  typedef struct packed {
    rsp_desc_t desc;
    entry_t entry;
  } out_t;

  logic rrd_valid_q;
  entry_t rrd_entry_q;
  logic rdp_valid_q;
  entry_t rdp_entry_q;
  logic [1:0][1:0] ram_rd;
  logic [1:0][1:0] ram_we;
  rsp_info_t [1:0][1:0] ram_rdata;
  rsp_info_t rdp_info;
  logic out_push;
  logic out_push_ready;
  out_t out_push_data;
  logic out_valid;
  out_t out_head;
  logic out_pop;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_head_drop;
  logic rsp_fire;

  // Pop pipeline
  // Room is decided a cycle ahead from the buffer and the two stages, which keeps the allocation
  // ready signals on flops.
  assign pop_room_o = int'(out_count) + int'(rrd_valid_q) + int'(rdp_valid_q) < OutDepth;
  assign desc_rd_valid_o = rrd_valid_q;
  assign desc_rd_entry_o = rrd_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rrd_valid_q <= 1'b0;
      rrd_entry_q <= '0;
      rdp_valid_q <= 1'b0;
      rdp_entry_q <= '0;
    end else begin
      rrd_valid_q <= pop_read_i;
      if (pop_read_i) rrd_entry_q <= pop_entry_i;
      rdp_valid_q <= rrd_valid_q;
      if (rrd_valid_q) rdp_entry_q <= rrd_entry_q;
    end
  end

  // Descriptor RAMs
  // Write enable and address are steered by the pop's read, which comes from flops, and not by the
  // allocation, which is decided late in the cycle. The two never meet on one bank.
  for (genvar c = 0; c < 2; c++) begin : g_desc
    for (genvar b = 0; b < 2; b++) begin : g_bank
      localparam int unsigned BankDepth = (c == 0) ? WrBankDepth : RdBankDepth;
      localparam int unsigned BankAddrW = $clog2(BankDepth);

      assign ram_we[c][b] = desc_we_i[c] && (desc_bank_i[c] == 1'(b));
      assign ram_rd[c][b] = rrd_valid_q && (rrd_entry_q[RspEntryW-1] == 1'(c)) &&
          (rrd_entry_q[0] == 1'(b));

      hsk_ram_1p #(
          .Depth(BankDepth),
          .Width($bits(rsp_info_t))
      ) u_ram (
          .clk_i,
          .req_i  (ram_we[c][b] || ram_rd[c][b]),
          .we_i   (!ram_rd[c][b]),
          .addr_i (ram_rd[c][b] ? rrd_entry_q[BankAddrW:1] : desc_idx_i[c][BankAddrW:1]),
          .wdata_i(desc_info_i[c]),
          .rdata_o(ram_rdata[c][b])
      );
    end
  end

  // Output buffer
  assign desc_entry_o = rdp_entry_q;
  assign rdp_info = ram_rdata[rdp_entry_q[RspEntryW-1]][rdp_entry_q[0]];
  assign out_push = rdp_valid_q;

  always_comb begin
    out_push_data.entry = rdp_entry_q;
    out_push_data.desc = '{
        peer: rdp_info.peer,
        kind: rdp_info.kind,
        part: rdp_info.part,
        wtag: rdp_info.wtag,
        wgen: rdp_info.wgen,
        rtag: rdp_info.rtag,
        rgen: rdp_info.rgen,
        status: desc_status_i,
        first_byte: rdp_info.first_byte,
        last_byte: rdp_info.last_byte,
        has_data: rdp_entry_q[RspEntryW-1] && (desc_status_i == RespOkay),
        unit: RspUnitW'(rdp_entry_q[ClassIdxW-1:0])
    };
  end

  hsk_fifo #(
      .data_t(out_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_push_data),
      .pop_valid_o (out_valid),
      .pop_ready_i (out_pop),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  // A restart withdraws a response that tx has not taken yet. The entries of the abandoned peer are
  // marked a cycle after the abandonment, but tx already takes under the peer's new stream in the
  // abandonment's own cycle, so we hold back every head then. That costs tx one cycle of answers
  // per abandonment and keeps the path from abandon_i to rsp_valid_o at a single gate.
  assign head_entry_o = out_head.entry;
  assign out_head_drop = out_valid && head_drop_i;
  assign rsp_valid_o = out_valid && !head_drop_i && !abandon_i;
  assign rsp_o = out_head.desc;
  assign rsp_fire = rsp_valid_o && rsp_ready_i;
  assign out_pop = rsp_fire || out_head_drop;

  // A unit with data stays until tx releases it.
  assign out_free_o = out_head_drop || (rsp_fire && !out_head.desc.has_data);
  assign out_free_entry_o = out_head.entry;

  // Guard refusals are logged as their answer heads for tx.
  assign fault_valid_o = rdp_valid_q && desc_fail_i && !desc_drop_i;
  always_comb begin
    fault_o = '0;
    fault_o.code = FaultGuard;
    fault_o.part = rdp_info.part;
    fault_o.peer = rdp_info.peer;
    fault_o.addr = FabAddrW'({rdp_info.block, rdp_info.first_byte});
  end

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_push_ready);

  a_bank_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ram_we & ram_rd) == '0);
`endif

endmodule
