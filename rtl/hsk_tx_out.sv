// Output queue to MAC TX: a few beats in order, with the first beat of a data frame held back.
//
// The packer pushes whole beats. A beat marked as the first of a data frame is held at the head
// (TVALID low) until the queue gives its frame a lead of LeadBeats, its last beat is queued, or
// the packer lets it go. Lane 0 of the youngest marked beat can be rewritten until that beat is
// shown, and in the cycle of the rewrite the new lane goes straight to the MAC if the beat is at
// the head already.
module hsk_tx_out
  import hsk_pkg::*;
#(
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t,
    parameter int unsigned Depth = 4,
    parameter int unsigned LeadBeats = 2,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // beats from the packer, first beats of data frames marked in user
    input  logic                   push_valid_i,
    input  axis_t                  push_beat_i,
    output logic      [CountW-1:0] count_o,
    // a held first beat may go without its lead
    input  logic                   go_i,
    // new lane 0 for the youngest marked beat
    input  logic                   rewrite_valid_i,
    input  logic      [ SlotW-1:0] rewrite_slot_i,
    // state for the packer
    output logic                   show_o,
    output logic                   leaving_o,
    output logic                   held_o,
    output logic                   youngest_head_o,
    // MAC TX
    output axis_req_t              mac_tx_req_o,
    input  axis_rsp_t              mac_tx_rsp_i
);

  localparam int unsigned LaneW = SlotW + SlotBytes;

  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic [Depth-1:0][1:0] flags_q;
  logic [PtrW-1:0] youngest_q;
  logic [CountW-1:0] marked_q;
  logic shown_q;

  axis_t head;
  logic head_valid;
  logic push;
  logic pop;
  logic release_beat;
  logic rewrite_head;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_valid = count_q != '0;
  assign push = push_valid_i && count_q != CountW'(Depth);
  assign pop = show_o && mac_tx_rsp_i.tready;

  // Lanes are stored apart so that no array reaches the size that synthesis turns into a memory.
  // Every lane moves with the same pointers.
  for (genvar lane = 0; lane < SlotsPerBeat; lane++) begin : gen_lane
    logic [LaneW-1:0] lane_q  [Depth];
    logic [LaneW-1:0] lane_in;

    assign lane_in = {
      push_beat_i.keep[lane*SlotBytes+:SlotBytes], push_beat_i.data[lane*SlotW+:SlotW]
    };

    always_ff @(posedge clk_i) begin
      if (push) lane_q[wr_ptr_q] <= lane_in;
      // A rewrite never meets a push of the same entry: that entry would have left already.
      if (lane == 0 && rewrite_valid_i && !(push && wr_ptr_q == youngest_q)) begin
        lane_q[youngest_q][SlotW-1:0] <= rewrite_slot_i;
      end
    end

    assign head.keep[lane*SlotBytes+:SlotBytes] = lane_q[rd_ptr_q][LaneW-1-:SlotBytes];
    assign head.data[lane*SlotW+:SlotW] = lane_q[rd_ptr_q][SlotW-1:0];
  end

  assign head.last = flags_q[rd_ptr_q][1];
  assign head.user = flags_q[rd_ptr_q][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
      flags_q <= '0;
      youngest_q <= '0;
      marked_q <= '0;
      shown_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
        flags_q[wr_ptr_q] <= {push_beat_i.last, push_beat_i.user};
        if (push_beat_i.user) youngest_q <= wr_ptr_q;
      end
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q  <= count_q + CountW'(push) - CountW'(pop);
      marked_q <= marked_q + CountW'(push && push_beat_i.user) - CountW'(pop && head.user);
      shown_q  <= show_o && !mac_tx_rsp_i.tready;
    end
  end

  // A beat shown alone stays shown until taken. Every term is a flop or comes from the packer's
  // flops, so TVALID depends on no input of the unit.
  assign release_beat = !head.user || head.last || shown_q || count_q >= CountW'(LeadBeats) || go_i;
  assign youngest_head_o = head_valid && head.user && marked_q == CountW'(1);
  assign rewrite_head = rewrite_valid_i && youngest_head_o;
  assign show_o = head_valid && release_beat;
  assign leaving_o = pop;
  assign held_o = head_valid && !release_beat;
  assign count_o = count_q;

  always_comb begin
    mac_tx_req_o = '0;
    mac_tx_req_o.t = head;
    mac_tx_req_o.t.user = 1'b0;
    if (rewrite_head) mac_tx_req_o.t.data[SlotW-1:0] = rewrite_slot_i;
    mac_tx_req_o.tvalid = show_o;
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth))
  else $error("hsk_tx_out: count out of range");
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> count_q != CountW'(Depth))
  else $error("hsk_tx_out: push into a full queue");
  a_marked_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marked_q <= count_q)
  else $error("hsk_tx_out: marked beat count out of range");
  a_youngest_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marked_q != '0 |-> flags_q[youngest_q][0])
  else $error("hsk_tx_out: youngest marked entry lost its mark");
  a_rewrite_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewrite_valid_i |-> marked_q != '0)
  else $error("hsk_tx_out: rewrite with no marked beat queued");
  a_rewrite_unseen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewrite_head |-> !shown_q)
  else $error("hsk_tx_out: rewrite of a beat already shown");
  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      show_o && !mac_tx_rsp_i.tready |=> show_o && $stable(
      mac_tx_req_o
  ))
  else $error("hsk_tx_out: beat changed while not accepted");
`endif

endmodule
