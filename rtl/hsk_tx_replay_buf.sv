// Replay buffer lines and their free list.
//
// Every sequenced frame is written here one line (one beat) at a time. Free lines form a linked
// list, so the lines of a frame are popped one after another and stay linked in that order, and
// the owner links the frames of one stream by rewriting the next pointer of a stream's last line.
// Lines come back one a cycle and are appended at the tail of the free list.
module hsk_tx_replay_buf
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumLines = Cfg.NumReplayLines,
    localparam int unsigned LineW = $clog2(NumLines),
    localparam int unsigned CountW = $clog2(NumLines + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // allocation and write of one line
    input  logic              alloc_valid_i,
    output logic [ LineW-1:0] alloc_line_o,
    input  logic              alloc_eof_i,
    // the line is its frame's first, or its frame's AckLongBeats-th
    input  logic              alloc_first_i = 1'b0,
    input  logic              alloc_long_i = 1'b0,
    input  logic [       1:0] alloc_slots_i,
    input  logic [ DataW-1:0] alloc_data_i,
    input  logic              link_valid_i,
    input  logic [ LineW-1:0] link_line_i,
    // return of one line
    input  logic              free_valid_i,
    input  logic [ LineW-1:0] free_line_i,
    output logic [CountW-1:0] free_count_o,
    // chain lookup
    input  logic [ LineW-1:0] look_line_i,
    output logic [ LineW-1:0] look_next_o,
    output logic              look_eof_o,
    // line read for a replay, data on the next cycle
    input  logic              rd_valid_i,
    input  logic [ LineW-1:0] rd_line_i,
    output logic [ LineW-1:0] rd_next_o,
    output logic              rd_eof_o,
    output logic [       1:0] rd_slots_o,
    output logic              rd_long_o,
    output logic [ DataW-1:0] rd_data_o
);

  localparam int unsigned MacroDepth = (NumLines < 256) ? NumLines : 256;
  localparam int unsigned NumBanks = NumLines / MacroDepth;
  localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

  // The next pointers must hold a valid free list straight out of reset and are read and written
  // in the same cycle, so they are kept in flops and not in a macro.
  logic [LineW-1:0] next_q[NumLines];
  logic [NumLines-1:0] eof_q;
  // slots in a frame's last line, 0 for four
  logic [1:0] slots_q[NumLines];
  // on a frame's first line: the frame has AckLongBeats lines or more
  logic [NumLines-1:0] long_q;
  logic [LineW-1:0] first_q;
  logic [LineW-1:0] head_q;
  logic [LineW-1:0] tail_q;
  logic [CountW-1:0] count_q;

  logic [BankW-1:0] wr_bank;
  logic [BankW-1:0] rd_bank;
  logic [BankW-1:0] rd_bank_q;
  logic [MacroAddrW-1:0] wr_addr;
  logic [MacroAddrW-1:0] rd_addr;
  logic [NumBanks-1:0][SlotsPerBeat-1:0][SlotW-1:0] bank_rdata;

  assign alloc_line_o = head_q;
  assign free_count_o = count_q;
  assign look_next_o  = next_q[look_line_i];
  assign look_eof_o   = eof_q[look_line_i];
  assign rd_next_o    = next_q[rd_line_i];
  assign rd_eof_o     = eof_q[rd_line_i];
  assign rd_slots_o   = slots_q[rd_line_i];
  assign rd_long_o    = long_q[rd_line_i];

  // free list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned line = 0; line < NumLines; line++) begin
        next_q[line] <= LineW'((line + 1) % NumLines);
      end
      eof_q   <= '0;
      head_q  <= '0;
      tail_q  <= LineW'(NumLines - 1);
      count_q <= CountW'(NumLines);
    end else begin
      // A push onto an empty list still writes the stale tail, which is the line popped last.
      // That keeps a frame whose lines straddle the empty list linked in pop order.
      if (free_valid_i) next_q[tail_q] <= free_line_i;
      if (link_valid_i) next_q[link_line_i] <= head_q;
      if (alloc_valid_i) eof_q[head_q] <= alloc_eof_i;

      if (alloc_valid_i && count_q == CountW'(1)) begin
        head_q <= free_line_i;
      end else if (alloc_valid_i) begin
        head_q <= next_q[head_q];
      end else if (free_valid_i && count_q == '0) begin
        head_q <= free_line_i;
      end
      if (free_valid_i) tail_q <= free_line_i;
      count_q <= count_q + CountW'(free_valid_i) - CountW'(alloc_valid_i);
    end
  end

  // Only the last line of a frame needs its count, which is not reset because it is written with
  // the end-of-frame flag.
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) slots_q[head_q] <= alloc_slots_i;
  end

  // The mark is written with the frame's first line, as the slot count is, so it needs no reset.
  // A replay reads only lines of ended frames.
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i && alloc_first_i) begin
      long_q[head_q] <= 1'b0;
      first_q <= head_q;
    end
    if (alloc_valid_i && alloc_long_i) long_q[first_q] <= 1'b1;
  end

  // line storage
  assign wr_addr = MacroAddrW'(head_q);
  assign rd_addr = MacroAddrW'(rd_line_i);
  if (NumBanks > 1) begin : gen_bank_sel
    assign wr_bank = head_q[LineW-1-:BankW];
    assign rd_bank = rd_line_i[LineW-1-:BankW];
  end else begin : gen_one_bank
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic bank_wr;
    logic bank_rd;
    assign bank_wr = alloc_valid_i && (wr_bank == BankW'(bank));
    assign bank_rd = rd_valid_i && (rd_bank == BankW'(bank));
    for (genvar lane = 0; lane < SlotsPerBeat; lane++) begin : gen_lane
      hsk_ram_1p #(
          .Depth(MacroDepth),
          .Width(SlotW)
      ) u_ram (
          .clk_i,
          .req_i  (bank_wr || bank_rd),
          .we_i   (bank_wr),
          .addr_i (bank_wr ? wr_addr : rd_addr),
          .wdata_i(alloc_data_i[lane*SlotW+:SlotW]),
          .rdata_o(bank_rdata[bank][lane])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_valid_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

`ifndef SYNTHESIS
  // shadow of which lines are free
  logic [NumLines-1:0] shadow_free_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_free_q <= '1;
    end else begin
      if (alloc_valid_i) shadow_free_q[head_q] <= 1'b0;
      if (free_valid_i) shadow_free_q[free_line_i] <= 1'b1;
    end
  end

  a_count_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) == $countones(
      shadow_free_q
  ))
  else $error("hsk_tx_replay_buf: free count does not match the free lines");
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> count_q != '0)
  else $error("hsk_tx_replay_buf: line allocated from an empty free list");
  a_pop_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> shadow_free_q[head_q])
  else $error("hsk_tx_replay_buf: allocated line is not free");
  a_no_double_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> !shadow_free_q[free_line_i] &&
                       !(alloc_valid_i && free_line_i == head_q))
  else $error("hsk_tx_replay_buf: line freed twice");
  a_link_not_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_valid_i |-> alloc_valid_i && !shadow_free_q[link_line_i])
  else $error("hsk_tx_replay_buf: link written into a free line");
  a_read_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !shadow_free_q[rd_line_i])
  else $error("hsk_tx_replay_buf: replay read of a free line");
  a_read_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && alloc_valid_i |-> rd_bank != wr_bank)
  else $error("hsk_tx_replay_buf: read and write of one bank in a cycle");
`endif

endmodule
