// Response data: beats with response data wait in a ring until complete has answered for their
// elements, then the data slots of matched elements are written to the read-data buffer.
// The ring is two one-port banks (even and odd beats) that hold each beat with its lanes' element
// numbers, and where the parser writes a bank the read waits a cycle. The head beat is read ahead
// into a holding register, even before its frame begins, so that it leaves in the cycle its last
// element is answered. A frame is done once as many of its beats have left as the parser stored.
module hsk_rx_rspdata
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter int unsigned RingDepth = RspRingDepth,
    localparam int unsigned PtrW = $clog2(RingDepth),
    localparam int unsigned CountW = $clog2(RingDepth + 1),
    localparam int unsigned NumElems = 2 ** ElemIdxW
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // beats from the parser
    input  logic                             wr_valid_i,
    input  logic         [        DataW-1:0] wr_data_i,
    input  rx_rsp_beat_t                     wr_beat_i,
    output logic         [RspRingCountW-1:0] free_o,
    // element results from the element pipeline
    input  logic                             begin_i,
    input  logic         [      RspTagW-1:0] tag_i,
    input  logic                             resolve_valid_i,
    input  logic         [     ElemIdxW-1:0] resolve_idx_i,
    input  logic                             resolve_ok_i,
    input  logic         [       RdTagW-1:0] resolve_rtag_i,
    input  logic                             resolve_all_i,
    input  logic                             end_i,
    input  logic         [   RingBeatsW-1:0] end_beats_i,
    output logic                             busy_o,
    // read-data buffer
    output rdb_wr_t      [SlotsPerBlock-1:0] rdb_wr_o
);

  localparam int unsigned BankDepth = RingDepth / 2;
  localparam int unsigned MetaW = $bits(rx_rsp_beat_t);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic active_q;

  logic [NumElems-1:0] resolved_q;
  logic [NumElems-1:0] ok_q;
  logic [NumElems-1:0][RdTagW-1:0] rtag_q;

  // -------------------------------------------------------------------------
  // Ring banks
  // -------------------------------------------------------------------------

  logic hold_valid_q;
  logic hold_bank_q;
  rx_rsp_beat_t hold_meta_q;
  rx_rsp_beat_t hold_meta;
  logic hold_current;
  logic hold_retire;
  logic read;
  logic [1:0] bank_req;
  logic [1:0] bank_we;
  logic [1:0][PtrW-2:0] bank_addr;
  logic [1:0][MetaW+DataW-1:0] bank_rdata;

  assign hold_current = hold_valid_q && active_q && (hold_meta.rsp_tag == tag_i);
  assign read = (count_q != '0) && (!hold_valid_q || hold_retire) &&
      !(wr_valid_i && (wr_ptr_q[0] == rd_ptr_q[0]));

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_we[b]   = wr_valid_i && (wr_ptr_q[0] == 1'(b));
      bank_req[b]  = bank_we[b] || (read && (rd_ptr_q[0] == 1'(b)));
      bank_addr[b] = bank_we[b] ? wr_ptr_q[PtrW-1:1] : rd_ptr_q[PtrW-1:1];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hsk_ram_1p #(
        .Depth(BankDepth),
        .Width(MetaW + DataW)
    ) u_ram (
        .clk_i,
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i({wr_beat_i, wr_data_i}),
        .rdata_o(bank_rdata[b])
    );
  end

  // -------------------------------------------------------------------------
  // Held beat: every data lane's element answered, or the frame has ended
  // -------------------------------------------------------------------------

  logic [DataW-1:0] hold_data;
  logic [SlotsPerBeat-1:0] lane_ready;
  logic [SlotsPerBeat-1:0] lane_ok;
  logic [SlotsPerBeat-1:0][RdTagW-1:0] lane_rtag;

  // A RAM's read data holds only in the cycle after the read, and the banks are macros, so the beat
  // is kept in flops from then on.
  logic read_q;
  logic [DataW-1:0] hold_data_q;
  logic [MetaW+DataW-1:0] read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  assign read_word = bank_rdata[hold_bank_q];

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      hold_data_q <= read_word[DataW-1:0];
      hold_meta_q <= rx_rsp_beat_t'(read_word[MetaW+DataW-1:DataW]);
    end
  end

  assign hold_data = read_q ? read_word[DataW-1:0] : hold_data_q;
  assign hold_meta = read_q ? rx_rsp_beat_t'(read_word[MetaW+DataW-1:DataW]) : hold_meta_q;

  // an answer of this cycle counts already
  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      logic now;
      now = resolve_valid_i && (resolve_idx_i == hold_meta.lane_elem[j]);
      lane_ready[j] = !hold_meta.lane_data[j] || resolved_q[hold_meta.lane_elem[j]] || now ||
          resolve_all_i;
      lane_ok[j] = now ? resolve_ok_i :
          (resolved_q[hold_meta.lane_elem[j]] && ok_q[hold_meta.lane_elem[j]]);
      lane_rtag[j] = now ? resolve_rtag_i : rtag_q[hold_meta.lane_elem[j]];
    end
  end

  assign hold_retire = hold_current && (lane_ready == '1);

  // beats of the current frame that have left, this cycle's included
  logic [RingBeatsW-1:0] retired_q;
  logic [RingBeatsW-1:0] retired_now;

  assign retired_now = retired_q + RingBeatsW'(hold_retire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      hold_valid_q <= 1'b0;
      hold_bank_q  <= 1'b0;
      active_q     <= 1'b0;
      retired_q    <= '0;
    end else begin
      if (wr_valid_i) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (read) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q <= count_q + CountW'(wr_valid_i) - CountW'(read);
      if (read) begin
        hold_valid_q <= 1'b1;
        hold_bank_q  <= rd_ptr_q[0];
      end else if (hold_retire) begin
        hold_valid_q <= 1'b0;
      end
      // the next frame may begin in the cycle this one ends
      if (end_i) active_q <= 1'b0;
      if (begin_i) active_q <= 1'b1;
      retired_q <= begin_i ? '0 : retired_now;
    end
  end

  // element results of the current frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q <= '0;
      ok_q <= '0;
    end else begin
      if (resolve_valid_i) begin
        resolved_q[resolve_idx_i] <= 1'b1;
        ok_q[resolve_idx_i] <= resolve_ok_i;
      end
      if (begin_i) resolved_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resolve_valid_i) rtag_q[resolve_idx_i] <= resolve_rtag_i;
  end

  // -------------------------------------------------------------------------
  // Read-data buffer writes, bank = frame slot mod 8
  // -------------------------------------------------------------------------

  logic [SlotsPerBlock-1:0] bank_valid_q;
  logic [SlotsPerBlock-1:0][RdTagW-1:0] bank_rtag_q;
  logic [SlotsPerBlock-1:0][SlotW-1:0] bank_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= '0;
    end else begin
      bank_valid_q <= '0;
      if (hold_retire) begin
        for (int j = 0; j < SlotsPerBeat; j++) begin
          logic [SlotIdxW-1:0] bank;
          bank = SlotIdxW'(hold_meta.slot_base + FrameSlotIdxW'(j));
          if (hold_meta.lane_data[j] && lane_ok[j]) bank_valid_q[bank] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_retire) begin
      for (int j = 0; j < SlotsPerBeat; j++) begin
        logic [SlotIdxW-1:0] bank;
        bank = SlotIdxW'(hold_meta.slot_base + FrameSlotIdxW'(j));
        bank_rtag_q[bank] <= lane_rtag[j];
        bank_data_q[bank] <= hold_data[SlotW*j+:SlotW];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < SlotsPerBlock; b++) begin
      rdb_wr_o[b] = '{valid: bank_valid_q[b], rtag: bank_rtag_q[b], data: bank_data_q[b]};
    end
  end

  // The frame may end in the cycle that its last beat leaves the ring, a cycle before its slots
  // reach the read-data buffer, because complete reads a response's data no earlier than three
  // cycles after the frame's end.
  assign busy_o = (retired_now < end_beats_i);
  assign free_o = RspRingCountW'(RingDepth) - RspRingCountW'(count_q);

`ifndef SYNTHESIS
  a_ring_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> int'(count_q) < RingDepth);
  a_banks_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(bank_valid_q) <= SlotsPerBeat);
  a_end_counts_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_i |-> retired_now == end_beats_i);
  a_hold_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      end_i && !begin_i |-> !hold_current || hold_retire);
`endif

endmodule
