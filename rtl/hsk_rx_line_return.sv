// Landing lines of writes that the frame stage did not reserve, back to their free lists
module hsk_rx_line_return
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic     [SlotsPerBeat-1:0]                     is_req_i,
    input  logic     [SlotsPerBeat-1:0]                     reserve_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the landing lines count here
    input  rx_elem_t [SlotsPerBeat-1:0]                     elem_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic     [             1:0][1:0]                free_valid_o,
    output logic     [             1:0][1:0][LandLineW-1:0] free_line_o
);

  // The refused lines are registered as they stand, and packed into the free ports from the flops,
  // because the reservations that pick them come late in the cycle.
  logic [SlotsPerBeat-1:0][LinesPerBlock-1:0] refused_line_q;
  logic [SlotsPerBeat-1:0][LinesPerBlock-1:0][LandLineW-1:0] refused_line_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_line_q <= '0;
    end else begin
      for (int j = 0; j < SlotsPerBeat; j++) begin
        refused_line_q[j] <= (is_req_i[j] && elem_i[j].land_ok && !reserve_i[j]) ?
            elem_i[j].line_used : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SlotsPerBeat; j++) refused_line_num_q[j] <= elem_i[j].line;
  end

  // two free ports per bank
  always_comb begin
    logic [1:0][1:0] slot_used;
    logic bank;
    slot_used = '0;
    bank = 1'b0;
    free_valid_o = '0;
    free_line_o = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      for (int l = 0; l < LinesPerBlock; l++) begin
        bank = refused_line_num_q[j][l][0];
        if (refused_line_q[j][l]) begin
          free_valid_o[bank][slot_used[bank][0]] = 1'b1;
          free_line_o[bank][slot_used[bank][0]] = refused_line_num_q[j][l];
          slot_used[bank] = {slot_used[bank][0], 1'b1};
        end
      end
    end
  end

`ifndef SYNTHESIS
  // A beat holds at most two write headers and their lines alternate banks, so no bank gets more
  // than its two ports.
  logic [1:0][2:0] bank_lines;

  always_comb begin
    bank_lines = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      for (int l = 0; l < LinesPerBlock; l++) begin
        if (refused_line_q[j][l]) begin
          bank_lines[refused_line_num_q[j][l][0]] = bank_lines[refused_line_num_q[j][l][0]] + 1'b1;
        end
      end
    end
  end

  a_two_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_lines[0] <= 3'd2 && bank_lines[1] <= 3'd2);
`endif

endmodule
