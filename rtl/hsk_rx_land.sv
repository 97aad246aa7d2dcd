// Landing buffer: write data of request frames, realigned into the HBM lines of its block.
// Lines come from one free list per bank and are written once, when their last slot has arrived.
// Consecutive allocations alternate banks, so the two lines that can complete in one beat never
// share a bank. The target's reads yield to these writes and free the line they read.
module hsk_rx_land
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned BankLines = Cfg.NumLandLines / 2,
    localparam int unsigned BankIdxW = $clog2(BankLines),
    localparam int unsigned BankCountW = $clog2(BankLines + 1)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // allocation by the parser
    output logic       [             1:0][BankCountW-1:0]                free_o,
    output logic       [             1:0][           1:0][ BankIdxW-1:0] head_o,
    input  logic       [             1:0][           1:0]                pop_i,
    // lines of writes that never reached the target
    input  logic       [             1:0][           1:0]                free_valid_i,
    input  logic       [             1:0][           1:0][LandLineW-1:0] free_line_i,
    // data lanes
    input  logic                                                         s2_valid_i,
    input  logic       [       DataW-1:0]                                s2_data_i,
    input  logic       [SlotsPerBeat-1:0]                                s2_mask_i,
    input  logic       [SlotsPerBeat-1:0]                                s2_land_i,
    input  logic       [SlotsPerBeat-1:0][  SlotIdxW-1:0]                s2_block_slot_i,
    input  logic       [SlotsPerBeat-1:0][ LandLineW-1:0]                s2_line_i,
    input  logic       [SlotsPerBeat-1:0]                                s2_line_start_i,
    input  logic       [SlotsPerBeat-1:0]                                s2_line_last_i,
    input  logic                                                         s2_frame_last_i,
    // target reads
    input  logic                                                         rd_valid_i,
    input  logic       [   LandLineW-1:0]                                rd_line_i,
    output logic                                                         rd_ready_o,
    output land_line_t                                                   rd_data_o
);

  localparam int unsigned NumBuilders = 3;
  localparam int unsigned LineW = $bits(land_line_t);
  localparam int unsigned MaskW = SlotBytes * SlotsPerBlock;

  // -------------------------------------------------------------------------
  // Free lists
  // -------------------------------------------------------------------------

  logic [1:0][2:0] push_valid;
  logic [1:0][2:0][BankIdxW-1:0] push_idx;
  logic rd_grant;

  always_comb begin
    push_valid = '0;
    push_idx   = '0;
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < 2; k++) begin
        push_valid[b][k] = free_valid_i[b][k];
        push_idx[b][k]   = BankIdxW'(free_line_i[b][k] >> 1);
      end
      push_valid[b][2] = rd_grant && (rd_line_i[0] == 1'(b));
      push_idx[b][2]   = BankIdxW'(rd_line_i >> 1);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_free
    hsk_rx_freelist #(
        .Depth(BankLines)
    ) u_free (
        .clk_i,
        .rst_ni,
        .pop_i       (pop_i[b]),
        .head_o      (head_o[b]),
        .count_o     (free_o[b]),
        .push_valid_i(push_valid[b]),
        .push_idx_i  (push_idx[b])
    );
  end

  // -------------------------------------------------------------------------
  // Line assembly
  // -------------------------------------------------------------------------

  logic [MaskW-1:0] mask_q;
  logic open_valid_q;
  logic [LandLineW-1:0] open_line_q;
  land_line_t open_q;

  logic [SlotsPerBeat-1:0][MaskW-1:0] lane_mask;
  logic [NumBuilders-1:0] touched;
  logic [NumBuilders-1:0] complete;
  logic [NumBuilders-1:0][LandLineW-1:0] builder_line;
  land_line_t [NumBuilders-1:0] builder;
  logic [MaskW-1:0] mask_d;

  // mask of each lane's element: the latest mask slot before it
  always_comb begin
    logic [MaskW-1:0] mask;
    mask = mask_q;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      lane_mask[j] = mask;
      if (s2_valid_i && s2_mask_i[j]) mask = s2_data_i[SlotW*j+:SlotW];
    end
    mask_d = mask;
  end

  always_comb begin
    logic [1:0] starts;
    starts = '0;
    builder[0] = open_q;
    builder[1] = '0;
    builder[2] = '0;
    builder_line[0] = open_line_q;
    builder_line[1] = '0;
    builder_line[2] = '0;
    touched = '0;
    complete = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      logic [1:0] pos;
      if (s2_land_i[j] && s2_line_start_i[j]) starts = starts + 2'd1;
      pos = s2_block_slot_i[j][1:0];
      if (s2_valid_i && s2_land_i[j]) begin
        builder[starts].data[SlotW*pos+:SlotW] = s2_data_i[SlotW*j+:SlotW];
        builder[starts].strb[SlotBytes*pos+:SlotBytes] =
            lane_mask[j][SlotBytes*s2_block_slot_i[j]+:SlotBytes];
        builder_line[starts] = s2_line_i[j];
        touched[starts] = 1'b1;
        if (s2_line_last_i[j]) complete[starts] = 1'b1;
      end
    end
  end

  // completed lines, at most one a bank
  logic [1:0] bank_we;
  logic [1:0][BankIdxW-1:0] bank_we_idx;
  logic [1:0][LineW-1:0] bank_wdata;

  always_comb begin
    bank_we = '0;
    bank_we_idx = '0;
    bank_wdata = '0;
    for (int g = 0; g < NumBuilders; g++) begin
      if (complete[g]) begin
        bank_we[builder_line[g][0]] = 1'b1;
        bank_we_idx[builder_line[g][0]] = BankIdxW'(builder_line[g] >> 1);
        bank_wdata[builder_line[g][0]] = builder[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_line_q  <= '0;
    end else if (s2_valid_i) begin
      for (int g = 0; g < NumBuilders; g++) begin
        if (touched[g]) begin
          open_valid_q <= !complete[g];
          open_line_q  <= builder_line[g];
        end
      end
      if (s2_frame_last_i) open_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      mask_q <= mask_d;
      for (int g = 0; g < NumBuilders; g++) begin
        if (touched[g]) open_q <= builder[g];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Banks and target reads
  // -------------------------------------------------------------------------

  logic rd_bank;
  logic rd_bank_q;
  logic [1:0][LineW-1:0] bank_rdata;

  assign rd_bank = rd_line_i[0];
  assign rd_ready_o = rd_valid_i && !bank_we[rd_bank];
  assign rd_grant = rd_ready_o;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hsk_ram_1p #(
        .Depth(BankLines),
        .Width(LineW)
    ) u_ram (
        .clk_i,
        .req_i  (bank_we[b] || (rd_grant && (rd_bank == 1'(b)))),
        .we_i   (bank_we[b]),
        .addr_i (bank_we[b] ? bank_we_idx[b] : BankIdxW'(rd_line_i >> 1)),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_grant) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data_o = land_line_t'(bank_rdata[rd_bank_q]);

`ifndef SYNTHESIS
  // every line is held by at most one owner
  logic [Cfg.NumLandLines-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k < 2; k++) begin
          if (pop_i[b][k]) begin
            assert (!held_q[{head_o[b][k], 1'(b)}])
            else $error("landing line %0d allocated twice", {head_o[b][k], 1'(b)});
            held_q[{head_o[b][k], 1'(b)}] <= 1'b1;
          end
        end
        for (int k = 0; k < 3; k++) begin
          if (push_valid[b][k]) begin
            assert (held_q[{push_idx[b][k], 1'(b)}])
            else $error("landing line %0d freed while free", {push_idx[b][k], 1'(b)});
            held_q[{push_idx[b][k], 1'(b)}] <= 1'b0;
          end
        end
      end
    end
  end

  a_two_writes_two_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      complete
  ) <= 2 && ($countones(
      complete
  ) < 2 || builder_line[0][0] != builder_line[1][0] || !complete[0] || !complete[1]));
  a_open_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_i && touched[0] |-> open_valid_q);
  a_line_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> int'(rd_line_i) < Cfg.NumLandLines);
`endif

endmodule
