// Request descriptors by qid. One write and one tx read every cycle need two
// accesses, so each table has two one-port banks: a write goes to a bank that tx
// is not reading, and a bank bit per qid tells the read side where the entry is.
module hsk_ingress_req_table
  import hsk_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // write from the issue stage, never refused
    input  logic                 wr_valid_i,
    input  logic      [QidW-1:0] wr_qid_i,
    input  req_desc_t            wr_desc_i,
    // tx read, data on the next cycle
    input  logic                 rd_valid_i,
    input  logic      [QidW-1:0] rd_qid_i,
    output req_desc_t            rd_desc_o
);

  localparam int unsigned DescW = $bits(req_desc_t);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned WriteTable = 0;
  localparam int unsigned ReadTable = 1;

  logic [MaxWrTags-1:0] wtable_bank_q;
  logic [MaxRdTags-1:0] rtable_bank_q;
  logic rd_table;
  logic rd_bank;
  logic wr_table;
  logic wr_bank;
  logic rd_table_q;
  logic rd_bank_q;
  logic [RdTagW-1:0] rd_index;
  logic [RdTagW-1:0] wr_index;
  logic [1:0][NumBanks-1:0] rd_sel;
  logic [1:0][NumBanks-1:0] wr_sel;
  logic [1:0][NumBanks-1:0][DescW-1:0] rdata;

  // qids from MaxWrTags up are read tags
  assign rd_table = (rd_qid_i >= QidW'(MaxWrTags));
  assign wr_table = (wr_qid_i >= QidW'(MaxWrTags));
  assign rd_index = rd_table ? RdTagW'(rd_qid_i - QidW'(MaxWrTags)) : RdTagW'(rd_qid_i);
  assign wr_index = wr_table ? RdTagW'(wr_qid_i - QidW'(MaxWrTags)) : RdTagW'(wr_qid_i);
  assign rd_bank  = rd_table ? rtable_bank_q[rd_index] : wtable_bank_q[WrTagW'(rd_index)];

  // take bank 1 only when tx reads bank 0 of the same table
  assign wr_bank  = rd_valid_i && (rd_table == wr_table) && !rd_bank;

  always_comb begin
    rd_sel = '0;
    wr_sel = '0;
    if (rd_valid_i) rd_sel[rd_table][rd_bank] = 1'b1;
    if (wr_valid_i) wr_sel[wr_table][wr_bank] = 1'b1;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    hsk_ram_1p #(
        .Depth(MaxWrTags),
        .Width(DescW)
    ) u_write_descs (
        .clk_i,
        .req_i  (rd_sel[WriteTable][bank] || wr_sel[WriteTable][bank]),
        .we_i   (wr_sel[WriteTable][bank]),
        .addr_i (wr_sel[WriteTable][bank] ? WrTagW'(wr_index) : WrTagW'(rd_index)),
        .wdata_i(wr_desc_i),
        .rdata_o(rdata[WriteTable][bank])
    );

    hsk_ram_1p #(
        .Depth(MaxRdTags),
        .Width(DescW)
    ) u_read_descs (
        .clk_i,
        .req_i  (rd_sel[ReadTable][bank] || wr_sel[ReadTable][bank]),
        .we_i   (wr_sel[ReadTable][bank]),
        .addr_i (wr_sel[ReadTable][bank] ? wr_index : rd_index),
        .wdata_i(wr_desc_i),
        .rdata_o(rdata[ReadTable][bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wtable_bank_q <= '0;
      rtable_bank_q <= '0;
      rd_table_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      if (wr_valid_i && wr_table) rtable_bank_q[wr_index] <= wr_bank;
      if (wr_valid_i && !wr_table) wtable_bank_q[WrTagW'(wr_index)] <= wr_bank;
      if (rd_valid_i) begin
        rd_table_q <= rd_table;
        rd_bank_q  <= rd_bank;
      end
    end
  end

  assign rd_desc_o = req_desc_t'(rdata[rd_table_q][rd_bank_q]);

`ifndef SYNTHESIS
  a_rd_qid_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> rd_qid_i < QidW'(NumQids))
  else $error("request table: qid %0d out of range", rd_qid_i);
  a_wr_qid_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> wr_qid_i < QidW'(NumQids));
  a_no_bank_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_sel & wr_sel) == '0);
  a_not_read_while_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && wr_valid_i |-> rd_qid_i != wr_qid_i)
  else $error("request table: tx reads qid %0d in the cycle it is written", rd_qid_i);
`endif

endmodule
