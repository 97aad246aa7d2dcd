// Response lane queue: up to four items in and one out a cycle, deep enough for an answer to every
// tag. Items are staged in flops for a cycle and then written to four register-file banks in
// arrival order (item n to bank n mod 4), so that the four items of a beat always go to four
// banks. The banks are read in order into a small head in flops that feeds the lane. While the banks
// are empty, staged items go straight into the head, and with nothing held at all the first item
// falls through to the lane in the cycle it arrives.
module hsk_rx_rsp_queue
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter type item_t = rx_rsp_item_t,
    parameter int unsigned Depth = RspItemDepth,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic  [SlotsPerBeat-1:0] push_valid_i,
    input  item_t [SlotsPerBeat-1:0] push_item_i,
    input  logic                     pop_ready_i,
    output logic                     pop_valid_o,
    output item_t                    pop_item_o,
    output logic  [      CountW-1:0] free_o,
    // An amend decided in this cycle can be made in the next: the newest item will still be held
    // and will not leave in that cycle.
    output logic                     amend_ok_o,
    // Rewrites the masked bits of the newest item. No item may be pushed in the cycle before.
    input  logic                     amend_valid_i,
    input  item_t                    amend_mask_i,
    input  item_t                    amend_item_i
);

  localparam int unsigned NumBanks = SlotsPerBeat;
  localparam int unsigned BankDepth = Depth / NumBanks;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned RowW = PtrW - LaneIdxW;
  localparam int unsigned RankW = LaneIdxW + 1;
  localparam int unsigned WordW = 64;
  localparam int unsigned ItemW = $bits(item_t);
  localparam int unsigned HeadDepth = 4;
  localparam int unsigned HeadPtrW = $clog2(HeadDepth);
  localparam int unsigned HeadCountW = $clog2(HeadDepth + 1);

  function automatic item_t amended(input item_t item);
    return (item & ~amend_mask_i) | (amend_item_i & amend_mask_i);
  endfunction

  logic [CountW-1:0] count_q;

  // staged items, packed in arrival order
  logic [RankW-1:0] stage_count_q;
  item_t [SlotsPerBeat-1:0] stage_item_q;

  // head
  item_t head_q[HeadDepth];
  logic [HeadPtrW-1:0] head_rd_q;
  logic [HeadCountW-1:0] head_count_q;

  // banks
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] bank_count_q;
  logic arrive_q;
  logic [LaneIdxW-1:0] arrive_bank_q;
  item_t newest_q;
  logic banks_busy;

  // Items go to the banks as soon as the banks hold anything or a read is on its way, which keeps
  // them in order behind the items already there.
  assign banks_busy = (bank_count_q != '0) || arrive_q;

  // -------------------------------------------------------------------------
  // Pop
  // -------------------------------------------------------------------------

  logic [LaneIdxW-1:0] push_first;
  logic head_empty;
  logic stage_empty;
  logic pop;
  logic pop_head;
  logic through;

  always_comb begin
    push_first = '0;
    for (int j = SlotsPerBeat - 1; j >= 0; j--) begin
      if (push_valid_i[j]) push_first = LaneIdxW'(j);
    end
  end

  assign head_empty = (head_count_q == '0);
  assign stage_empty = (stage_count_q == '0);

  // Staged items that go to the head count as the head's for the pop. The first of them leaves at
  // once when the head is empty.
  assign pop_valid_o = !head_empty || (!banks_busy && (!stage_empty || (push_valid_i != '0)));
  assign pop_item_o = !head_empty ? head_q[head_rd_q] :
      (!stage_empty ? stage_item_q[0] : push_item_i[push_first]);
  assign pop = pop_valid_o && pop_ready_i;
  assign through = pop && head_empty && stage_empty;
  assign pop_head = pop && !through;

  // -------------------------------------------------------------------------
  // Staging: the pushed items packed, less the one that falls through
  // -------------------------------------------------------------------------

  logic [SlotsPerBeat-1:0][RankW-1:0] push_rank;
  logic [RankW-1:0] push_count;
  item_t [SlotsPerBeat:0] packed_items;
  logic [RankW-1:0] stored;

  always_comb begin
    logic [RankW-1:0] rank;
    rank = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      push_rank[j] = rank;
      rank = rank + RankW'(push_valid_i[j]);
    end
    push_count   = rank;

    packed_items = '0;
    for (int k = 0; k < SlotsPerBeat; k++) begin
      for (int j = 0; j < SlotsPerBeat; j++) begin
        if (push_valid_i[j] && (push_rank[j] == RankW'(k))) packed_items[k] = push_item_i[j];
      end
    end
    stored = push_count - RankW'(through);
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i != '0) begin
      for (int k = 0; k < SlotsPerBeat; k++) begin
        stage_item_q[k] <= through ? packed_items[k+1] : packed_items[k];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Where the staged items go: the head's free room first while the banks are idle, the rest to
  // the banks
  // -------------------------------------------------------------------------

  logic [HeadCountW-1:0] head_room;
  logic [RankW-1:0] head_take;
  logic [RankW-1:0] bank_take;

  assign head_room = banks_busy ? '0 : HeadCountW'(HeadDepth) - head_count_q;
  assign head_take = (HeadCountW'(stage_count_q) < head_room) ? stage_count_q : RankW'(head_room);
  assign bank_take = stage_count_q - head_take;

  // -------------------------------------------------------------------------
  // Banks
  // -------------------------------------------------------------------------

  // The newest item is where the amend finds it: in the banks while they hold anything, else on
  // its way to the head, else in the head.
  logic amend_banks;
  logic amend_arrive;
  logic amend_head;

  assign amend_banks  = amend_valid_i && (bank_count_q != '0);
  assign amend_arrive = amend_valid_i && (bank_count_q == '0) && arrive_q;
  assign amend_head   = amend_valid_i && (bank_count_q == '0) && !arrive_q;

  logic read;
  logic [LaneIdxW-1:0] wr_low;
  logic [RowW-1:0] wr_row;
  logic [RowW-1:0] wr_row_next;
  logic [PtrW-1:0] tail_ptr;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][RowW-1:0] bank_waddr;
  logic [NumBanks-1:0][WordW-1:0] bank_wdata;
  logic [NumBanks-1:0] bank_re;
  logic [NumBanks-1:0][WordW-1:0] bank_rdata;

  // A read is made while the head and the read on its way leave room for it. It waits a cycle
  // where it would read the word being amended.
  assign read = (bank_count_q != '0) &&
      ((HeadCountW + 1)'(head_count_q) + (HeadCountW + 1)'(arrive_q) < (HeadCountW + 1)'(HeadDepth))
      && !(amend_banks && (bank_count_q == CountW'(1)));

  assign wr_low = wr_ptr_q[LaneIdxW-1:0];
  assign wr_row = wr_ptr_q[PtrW-1:LaneIdxW];
  assign wr_row_next = wr_row + 1'b1;
  assign tail_ptr = wr_ptr_q - 1'b1;

  // Bank b takes the staged item at its distance from the write pointer, past those that go to the
  // head. A bank below the pointer's bank is on the next row.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [LaneIdxW-1:0] offset;
      logic [LaneIdxW-1:0] index;
      offset = LaneIdxW'(b) - wr_low;
      index = offset + LaneIdxW'(head_take);
      bank_we[b] = (RankW'(offset) < bank_take);
      bank_waddr[b] = (LaneIdxW'(b) < wr_low) ? wr_row_next : wr_row;
      bank_wdata[b] = WordW'(stage_item_q[index]);
      bank_re[b] = read && (rd_ptr_q[LaneIdxW-1:0] == LaneIdxW'(b));

      // The cycle of an amend follows a beat that pushed nothing, so no staged item competes for
      // the bank. The newest item is kept in flops, so that the amend writes a whole word.
      if (amend_banks && (tail_ptr[LaneIdxW-1:0] == LaneIdxW'(b))) begin
        bank_we[b] = 1'b1;
        bank_waddr[b] = tail_ptr[PtrW-1:LaneIdxW];
        bank_wdata[b] = WordW'(amended(newest_q));
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    hsk_ram_2p #(
        .Depth(BankDepth),
        .Width(WordW)
    ) u_ram (
        .clk_i,
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .wmask_i('1),
        .re_i   (bank_re[b]),
        .raddr_i(rd_ptr_q[PtrW-1:LaneIdxW]),
        .rdata_o(bank_rdata[b])
    );
  end

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      stage_count_q <= '0;
      head_rd_q     <= '0;
      head_count_q  <= '0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      bank_count_q  <= '0;
      arrive_q      <= 1'b0;
      arrive_bank_q <= '0;
    end else begin
      count_q <= count_q + CountW'(stored) - CountW'(pop_head);
      stage_count_q <= stored;
      head_rd_q <= head_rd_q + HeadPtrW'(pop_head);
      head_count_q <= head_count_q + HeadCountW'(head_take) + HeadCountW'(arrive_q) -
          HeadCountW'(pop_head);
      wr_ptr_q <= wr_ptr_q + PtrW'(bank_take);
      rd_ptr_q <= rd_ptr_q + PtrW'(read);
      bank_count_q <= bank_count_q + CountW'(bank_take) - CountW'(read);
      arrive_q <= read;
      arrive_bank_q <= rd_ptr_q[LaneIdxW-1:0];
    end
  end

  // the newest item in the banks: the last staged one, since the banks take the tail of the stage
  always_ff @(posedge clk_i) begin
    if (bank_take != '0) newest_q <= stage_item_q[LaneIdxW'(stage_count_q-1'b1)];
    else if (amend_banks) newest_q <= amended(newest_q);
  end

  // Head writes: the staged items taken in this cycle, or the bank item that arrives, never both
  item_t arrive_item;
  logic [HeadPtrW-1:0] head_tail;
  logic [HeadPtrW-1:0] head_newest_ptr;

  assign arrive_item = item_t'(bank_rdata[arrive_bank_q][ItemW-1:0]);
  assign head_tail = head_rd_q + HeadPtrW'(head_count_q);
  assign head_newest_ptr = head_tail - 1'b1;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SlotsPerBeat; k++) begin
      if (RankW'(k) < head_take) head_q[head_tail+HeadPtrW'(k)] <= stage_item_q[k];
    end
    if (arrive_q) head_q[head_tail] <= amend_arrive ? amended(arrive_item) : arrive_item;
    if (amend_head) head_q[head_newest_ptr] <= amended(head_q[head_newest_ptr]);
  end

  // With three items held, the pops of this cycle and the next leave the newest in place.
  assign amend_ok_o = (count_q >= CountW'(3));
  assign free_o = CountW'(Depth) - count_q;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) + int'(stored) <= Depth);
  a_head_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(head_count_q) <= HeadDepth);
  a_one_head_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(arrive_q && (head_take != '0)));
  a_amend_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      amend_valid_i |-> stage_empty && (count_q > CountW'(1)));
  a_amend_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      amend_head |-> head_count_q > HeadCountW'(1));
  a_counts_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(count_q) == int'(head_count_q) + int'(arrive_q) + int'(bank_count_q) +
      int'(stage_count_q));
`endif

  if (ItemW > WordW) begin : g_width_check
    $error("response items do not fit the register file word");
  end

endmodule
