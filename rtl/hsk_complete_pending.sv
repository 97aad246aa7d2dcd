// Response headers that matched, held until their frame ends, then replayed one a cycle.
// Every matched header is queued with the frame it arrived in; at the frame's end a mark with
// the frame's count and verdict is queued behind it. The walker replays the headers of the
// oldest marked frame one per cycle, as commits when the frame was accepted and as drops
// otherwise, so it keeps pace with rx delivering one header a cycle.
module hsk_complete_pending
  import hsk_pkg::*;
  import hsk_complete_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    // matched headers
    input  logic      push_valid_i,
    input  cpl_pend_t push_i,
    // frame end
    input  logic      fend_valid_i,
    input  logic      fend_accept_i,
    // one header a cycle back out
    output logic      walk_valid_o,
    output logic      walk_accept_o,
    output cpl_pend_t walk_o
);

  localparam int unsigned PendCountW = $clog2(PendDepth + 1);
  localparam int unsigned MarkCountW = $clog2(FrameMarkDepth + 1);

  logic entry_push_ready;
  logic entry_pop_valid;
  logic entry_pop;
  logic [PendCountW-1:0] entry_count;

  logic mark_push_ready;
  logic mark_pop_valid;
  logic mark_pop;
  cpl_frame_mark_t mark_push;
  cpl_frame_mark_t mark_head;
  logic [MarkCountW-1:0] mark_count;

  logic [FrameSlotW-1:0] frame_count_q;
  logic [FrameSlotW-1:0] walked_q;

  // headers
  hsk_fifo #(
      .data_t(cpl_pend_t),
      .Depth (PendDepth)
  ) u_entries (
      .clk_i,
      .rst_ni,
      .push_valid_i,
      .push_ready_o(entry_push_ready),
      .push_data_i (push_i),
      .pop_valid_o (entry_pop_valid),
      .pop_ready_i (entry_pop),
      .pop_data_o  (walk_o),
      .count_o     (entry_count)
  );

  // A header pushed in the fend cycle came from the cycle before, so it belongs to this frame.
  assign mark_push.accept = fend_accept_i;
  assign mark_push.count  = frame_count_q + FrameSlotW'(push_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q <= '0;
    end else if (fend_valid_i) begin
      frame_count_q <= '0;
    end else if (push_valid_i) begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  // Short frames can end every cycle while the walker is still on a long one, so the marks get
  // as much room as the headers.
  hsk_fifo #(
      .data_t(cpl_frame_mark_t),
      .Depth (FrameMarkDepth)
  ) u_marks (
      .clk_i,
      .rst_ni,
      .push_valid_i(fend_valid_i),
      .push_ready_o(mark_push_ready),
      .push_data_i (mark_push),
      .pop_valid_o (mark_pop_valid),
      .pop_ready_i (mark_pop),
      .pop_data_o  (mark_head),
      .count_o     (mark_count)
  );

  // walker
  assign entry_pop = mark_pop_valid && (mark_head.count != '0);
  assign mark_pop = mark_pop_valid && ((mark_head.count == '0) || (walked_q + 1'b1 == mark_head.count));
  assign walk_valid_o = entry_pop;
  assign walk_accept_o = mark_head.accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walked_q <= '0;
    end else if (mark_pop) begin
      walked_q <= '0;
    end else if (entry_pop) begin
      walked_q <= walked_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_entries_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> entry_push_ready)
  else $error("hsk_complete_pending: header store overflow");
  a_marks_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fend_valid_i |-> mark_push_ready)
  else $error("hsk_complete_pending: frame mark overflow");
  a_walk_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_pop |-> entry_pop_valid);
  a_frame_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fend_valid_i |-> mark_push.count < FrameSlotW'(MaxFrameSlots));
  a_two_frames_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_count <= PendCountW'(2 * (MaxFrameSlots - 1)));
  a_counts_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_count == '0 |-> entry_count == PendCountW'(frame_count_q));
`endif

endmodule
