// W channel, block assembly and the write-data buffer.
// Each W beat belongs to the oldest issued AW whose WLAST has not been seen. Beats are
// merged into a block-sized assembly register, and the touched slots and the byte mask
// are written to the slot macros in one cycle at WLAST, because the macros have no
// write mask. tx reads of the macros always win, so a WLAST beat waits while tx reads
// any macro it needs.
module hsk_ingress_wdata
  import hsk_pkg::*;
#(
    parameter int unsigned InfoDepth = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               active_i,
    input  logic                               aw_accept_i,
    // fabric W
    input  logic                               w_valid_i,
    output logic                               w_ready_o,
    input  logic [      DataW-1:0]             w_data_i,
    input  logic [      StrbW-1:0]             w_strb_i,
    input  logic                               w_last_i,
    // one entry per issued AW, in acceptance order
    input  logic                               info_valid_i,
    output logic                               info_ready_o,
    input  logic [     WrTagW-1:0]             info_wtag_i,
    input  logic                               info_drop_i,
    input  logic [   ByteIdxW-1:0]             info_addr_i,
    input  logic [            7:0]             info_len_i,
    input  logic [            2:0]             info_size_i,
    input  logic                               info_wrap_i,
    input  logic [   ByteIdxW-1:0]             info_first_byte_i,
    input  logic [   ByteIdxW-1:0]             info_last_byte_i,
    // tx reads, data on the next cycle
    input  logic [SlotsPerBlock:0]             rd_valid_i,
    input  logic [SlotsPerBlock:0][WrTagW-1:0] rd_wtag_i,
    output logic [SlotsPerBlock:0][ SlotW-1:0] rd_data_o,
    // last beat written
    output logic                               wdone_valid_o,
    output logic [     WrTagW-1:0]             wdone_wtag_o,
    output logic                               wdone_mapped_o
);

  localparam int unsigned LineIdxW = $clog2(StrbW);
  localparam int unsigned NumMacros = SlotsPerBlock + 1;
  localparam int unsigned MaskMacro = SlotsPerBlock;
  localparam int unsigned OwedW = $clog2(InfoDepth + 8) + 1;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [WrTagW-1:0] wtag;
    logic drop;
    logic [ByteIdxW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic wrap;
    logic [ByteIdxW-1:0] wrap_mask;
    logic [SlotIdxW-1:0] first_slot;
    logic [SlotIdxW-1:0] last_slot;
  } info_t;

  logic [OwedW-1:0] owed_q;
  logic beat_push_ready;
  logic beat_valid;
  logic beat_pop;
  beat_t beat_in;
  beat_t beat;
  logic info_valid;
  logic info_pop;
  info_t info_in;
  info_t info;

  logic first_q;
  logic [ByteIdxW-1:0] beat_addr_q;
  logic [BlockBytes-1:0][7:0] asm_data_q;
  logic [BlockBytes-1:0] asm_mask_q;
  logic wdone_valid_q;
  logic [WrTagW-1:0] wdone_wtag_q;
  logic wdone_mapped_q;

  logic [ByteIdxW-1:0] addr;
  logic [ByteIdxW-1:0] size_mask;
  logic [ByteIdxW-1:0] step;
  logic [ByteIdxW-1:0] next_addr;
  logic [StrbW-1:0] lanes;
  logic [StrbW-1:0] strb;
  logic [BlockBytes-1:0][7:0] merged_data;
  logic [BlockBytes-1:0] merged_mask;
  logic [NumMacros-1:0] needed;
  logic [NumMacros-1:0] we;
  logic [NumMacros-1:0][SlotW-1:0] wdata;
  logic busy;
  logic proceed;
  logic flush;

  // W is taken only for an AW that has been accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(aw_accept_i) - OwedW'(w_valid_i && w_ready_o && w_last_i);
    end
  end

  assign w_ready_o = active_i && beat_push_ready && (owed_q != '0);

  // beat and AW queues
  assign beat_in   = '{data: w_data_i, strb: w_strb_i, last: w_last_i};

  hsk_fifo #(
      .data_t(beat_t),
      .Depth (2)
  ) u_beats (
      .clk_i,
      .rst_ni,
      .push_valid_i(w_valid_i && w_ready_o),
      .push_ready_o(beat_push_ready),
      .push_data_i (beat_in),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat),
      .count_o     ()
  );

  assign info_in = '{
          wtag: info_wtag_i,
          drop: info_drop_i,
          addr: info_addr_i,
          len: info_len_i,
          size: info_size_i,
          wrap: info_wrap_i,
          wrap_mask: info_last_byte_i - info_first_byte_i,
          first_slot: info_first_byte_i[ByteIdxW-1-:SlotIdxW],
          last_slot: info_last_byte_i[ByteIdxW-1-:SlotIdxW]
      };

  hsk_fifo #(
      .data_t(info_t),
      .Depth (InfoDepth)
  ) u_infos (
      .clk_i,
      .rst_ni,
      .push_valid_i(info_valid_i),
      .push_ready_o(info_ready_o),
      .push_data_i (info_in),
      .pop_valid_o (info_valid),
      .pop_ready_i (info_pop),
      .pop_data_o  (info),
      .count_o     ()
  );

  // beat address and byte lanes
  assign addr = first_q ? info.addr : beat_addr_q;
  assign size_mask = ByteIdxW'((9'd1 << info.size) - 9'd1);
  assign step = ByteIdxW'(9'd1 << info.size);
  assign next_addr = info.wrap ? ((addr & ~info.wrap_mask) | ((addr + step) & info.wrap_mask)) :
      ((addr & ~size_mask) + step);

  always_comb begin
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      lanes[lane] = (LineIdxW'(lane) >= addr[LineIdxW-1:0]) &&
          ((LineIdxW'(lane) & ~size_mask[LineIdxW-1:0]) ==
           (addr[LineIdxW-1:0] & ~size_mask[LineIdxW-1:0]));
    end
  end

  assign strb = beat.strb & lanes;

  // merge into the assembly register
  always_comb begin
    for (int unsigned idx = 0; idx < BlockBytes; idx++) begin
      if ((idx / StrbW == int'(addr[ByteIdxW-1])) && strb[idx%StrbW]) begin
        merged_data[idx] = beat.data[(idx%StrbW)*8+:8];
        merged_mask[idx] = 1'b1;
      end else begin
        merged_data[idx] = asm_data_q[idx];
        merged_mask[idx] = asm_mask_q[idx];
      end
    end
  end

  // touched slots and the mask macro are written together at WLAST
  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBlock; slot++) begin
      needed[slot] = (SlotIdxW'(slot) >= info.first_slot) && (SlotIdxW'(slot) <= info.last_slot);
    end
    needed[MaskMacro] = 1'b1;
  end

  assign busy = beat_valid && info_valid;
  assign proceed = busy && (!beat.last || info.drop || ((needed & rd_valid_i) == '0));
  assign flush = proceed && beat.last;
  assign beat_pop = proceed;
  assign info_pop = flush;
  assign we = (flush && !info.drop) ? needed : '0;

  // Bytes outside the mask are written as zero, so the assembly data needs no clear.
  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBlock; slot++) begin
      for (int unsigned idx = 0; idx < SlotBytes; idx++) begin
        wdata[slot][idx*8+:8] = merged_mask[slot*SlotBytes+idx] ?
            merged_data[slot*SlotBytes+idx] : 8'h00;
      end
    end
    wdata[MaskMacro] = merged_mask;
  end

  for (genvar macro = 0; macro < NumMacros; macro++) begin : gen_macro
    hsk_ram_1p #(
        .Depth(MaxWrTags),
        .Width(SlotW)
    ) u_ram (
        .clk_i,
        .req_i  (rd_valid_i[macro] || we[macro]),
        .we_i   (we[macro]),
        .addr_i (we[macro] ? info.wtag : rd_wtag_i[macro]),
        .wdata_i(wdata[macro]),
        .rdata_o(rd_data_o[macro])
    );
  end

  // burst state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      beat_addr_q <= '0;
      asm_mask_q <= '0;
      wdone_valid_q <= 1'b0;
      wdone_wtag_q <= '0;
      wdone_mapped_q <= 1'b0;
    end else begin
      wdone_valid_q <= flush;
      if (flush) begin
        first_q <= 1'b1;
        asm_mask_q <= '0;
        wdone_wtag_q <= info.wtag;
        wdone_mapped_q <= !info.drop;
      end else if (proceed) begin
        first_q <= 1'b0;
        beat_addr_q <= next_addr;
        if (!info.drop) asm_mask_q <= merged_mask;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (proceed && !beat.last && !info.drop) asm_data_q <= merged_data;
  end

  assign wdone_valid_o = wdone_valid_q;
  assign wdone_wtag_o  = wdone_wtag_q;
  assign wdone_mapped_o = wdone_mapped_q;

`ifndef SYNTHESIS
  logic [8:0] beat_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_count_q <= '0;
    else if (flush) beat_count_q <= '0;
    else if (proceed) beat_count_q <= beat_count_q + 1'b1;
  end

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_i && !w_ready_o |=> w_valid_i && $stable(
      {w_data_i, w_strb_i, w_last_i}
  ))
  else $error("W changed while waiting");
  a_wlast_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy |-> beat.last == (beat_count_q == {1'b0, info.len}))
  else $error("WLAST does not match AWLEN");
  a_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q != '1);
  a_no_write_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (we & rd_valid_i) == '0);
`endif

endmodule
