// Proof harness for the replay free list
module hsk_tx_replay_buf_formal
  import hsk_pkg::*;
#(
    parameter int unsigned ReplayLines = 4,
    localparam int unsigned LineW = $clog2(ReplayLines)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             alloc_valid_i,
    input logic             alloc_eof_i,
    input logic [      1:0] alloc_slots_i,
    input logic             link_valid_i,
    input logic [LineW-1:0] link_line_i,
    input logic             free_valid_i,
    input logic [LineW-1:0] free_line_i,
    input logic [LineW-1:0] look_line_i,
    input logic             rd_valid_i,
    input logic [LineW-1:0] rd_line_i
);

  function automatic hsk_cfg_t proof_cfg();
    hsk_cfg_t cfg;
    cfg = DefaultCfg;
    cfg.NumReplayLines = ReplayLines;
    return cfg;
  endfunction

  localparam hsk_cfg_t Cfg = proof_cfg();
  localparam int unsigned CountW = $clog2(ReplayLines + 1);

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  logic [LineW-1:0] alloc_line;
  logic [CountW-1:0] free_count;

  // Replay control allocates only from a non-empty list, returns only lines it holds, and links
  // a held line to the line allocated in the same cycle.
  logic [ReplayLines-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (free_valid_i) held_q[free_line_i] <= 1'b0;
      if (alloc_valid_i) held_q[alloc_line] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!alloc_valid_i || free_count != '0);
      assume (!free_valid_i || held_q[free_line_i]);
      assume (!link_valid_i || (alloc_valid_i && held_q[link_line_i]));
    end
  end

  hsk_tx_replay_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i,
      .rst_ni,
      .alloc_valid_i,
      .alloc_line_o (alloc_line),
      .alloc_eof_i,
      .alloc_slots_i,
      .alloc_data_i ('0),
      .link_valid_i,
      .link_line_i,
      .free_valid_i,
      .free_line_i,
      .free_count_o (free_count),
      .look_line_i,
      .look_next_o  (),
      .look_eof_o   (),
      .rd_valid_i,
      .rd_line_i,
      .rd_next_o    (),
      .rd_eof_o     (),
      .rd_slots_o   (),
      .rd_data_o    ()
  );

endmodule
