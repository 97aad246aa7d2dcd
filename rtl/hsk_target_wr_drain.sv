// Landing line jobs of released, refused and dropped writes, drained one line a cycle into W
module hsk_target_wr_drain
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter type hbm_w_t = hsk_pkg::hbm_w_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // job of one element: its landing lines, and whether they are thrown away
    input  logic                                          job_push_i,
    input  logic       [LinesPerBlock-1:0][LandLineW-1:0] job_lines_i,
    input  line_mask_t                                    job_used_i,
    input  logic                                          job_discard_i,
    output logic                                          job_room_o,
    // landing buffer
    output logic                                          land_rd_valid_o,
    output logic       [    LandLineW-1:0]                land_rd_line_o,
    input  logic                                          land_rd_ready_i,
    input  land_line_t                                    land_rd_data_i,
    // HBM W
    output logic                                          w_valid_o,
    output hbm_w_t                                        w_o,
    input  logic                                          w_ready_i
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned WDepth = 3;

  typedef struct packed {
    logic [LinesPerBlock-1:0][LandLineW-1:0] line;
    line_mask_t used;
    logic discard;
  } job_t;

  logic job_push_ready;
  job_t job_push_data;
  logic job_valid;
  job_t job_head;
  logic job_pop;
  logic [$clog2(JobDepth+1)-1:0] job_count;
  logic drain_second_q;
  logic drain_line_sel;
  logic drain_last;
  logic drain_room;
  logic land_fire;
  logic inflight_q;
  logic inflight_last_q;
  logic inflight_discard_q;
  logic w_push;
  logic w_push_ready;
  hbm_w_t w_push_data;
  logic [$clog2(WDepth+1)-1:0] w_count;

  // Landing line jobs
  // Dropped and refused writes still read their lines, because a granted read is what frees a line.
  assign job_push_data = '{line: job_lines_i, used: job_used_i, discard: job_discard_i};
  assign job_room_o = (job_count < ($clog2(JobDepth + 1))'(JobDepth));

  hsk_fifo #(
      .data_t(job_t),
      .Depth (JobDepth)
  ) u_job_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(job_push_i),
      .push_ready_o(job_push_ready),
      .push_data_i (job_push_data),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job_head),
      .count_o     (job_count)
  );

  always_comb begin
    if (drain_second_q || !job_head.used[0]) drain_line_sel = 1'b1;
    else drain_line_sel = 1'b0;
  end

  assign drain_last = drain_line_sel || !job_head.used[1];
  assign drain_room = job_head.discard || (int'(w_count) + int'(inflight_q) < WDepth);
  assign land_rd_valid_o = job_valid && (job_head.used != '0) && drain_room;
  assign land_rd_line_o = job_head.line[drain_line_sel];
  assign land_fire = land_rd_valid_o && land_rd_ready_i;
  assign job_pop = job_valid && ((job_head.used == '0) || (land_fire && drain_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_second_q <= 1'b0;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_discard_q <= 1'b0;
    end else begin
      if (job_pop) drain_second_q <= 1'b0;
      else if (land_fire) drain_second_q <= 1'b1;
      inflight_q <= land_fire;
      inflight_last_q <= drain_last;
      inflight_discard_q <= job_head.discard;
    end
  end

  // W buffer
  assign w_push = inflight_q && !inflight_discard_q;
  assign w_push_data = '{
          data: land_rd_data_i.data,
          strb: land_rd_data_i.strb,
          last: inflight_last_q
      };

  hsk_fifo #(
      .data_t(hbm_w_t),
      .Depth (WDepth)
  ) u_w_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(w_push),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push_data),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_ready_i),
      .pop_data_o  (w_o),
      .count_o     (w_count)
  );

`ifndef SYNTHESIS
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  a_job_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push_i |-> job_push_ready);

  a_w_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> w_push_ready)
  else $error("hsk_target_wr_drain: W buffer overflow");
`endif

endmodule
