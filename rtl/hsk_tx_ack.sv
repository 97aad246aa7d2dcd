// Acknowledgement deadlines of the open data frame: when it must end, when its first beat must
// go, and when its slot 0 takes the link state again.
//
// Every acknowledgement has to reach the wire within Budget cycles of rx's report, counting only
// cycles in which MAC TX does not stall. A frame carries the news its peer had when it opened, and
// the age of that news bounds the time to the frame's first beat. News for the frame's peer that
// comes later goes into its slot 0 while the first beat waits, or else ends the frame at the last
// element that still lets the next frame to the peer leave in time. Every input comes from flops.
module hsk_tx_ack
  import hsk_pkg::*;
#(
    parameter int unsigned NumPeers = 64,
    parameter int unsigned Budget = 12,
    parameter int unsigned CountW = 3,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    localparam int unsigned AgeW = AckAgeW
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // per peer, from the control-frame picks: owed a frame, and the age of what none carries yet
    input  logic [NumPeers-1:0]           owed_i,
    input  logic [NumPeers-1:0][AgeW-1:0] age_i,
    input  logic                          stall_i,
    // a data frame opens, and the open frame
    input  logic                          start_i,
    input  logic [   PeerW-1:0]           start_peer_i,
    input  logic                          open_i,
    input  logic [   PeerW-1:0]           frame_peer_i,
    input  logic                          first_held_i,
    input  logic [         2:0]           hold_count_i,
    input  logic [         3:0]           head_slots_i,
    input  logic [  CountW-1:0]           out_count_i,
    input  logic                          restart_valid_i,
    input  logic [   PeerW-1:0]           restart_peer_i,
    // slot 0 may be sampled again, and nothing that can open in this cycle names another peer
    input  logic                          sample_ok_i,
    input  logic                          peer_alone_i,
    // decisions
    output logic                          own_cut_o,
    output logic                          own_close_o,
    output logic                          first_close_o,
    output logic                          first_due_o,
    output logic                          sample_o,
    output logic [    AgeW-1:0]           carry_age_o
);

  localparam int unsigned SumW = AgeW + 4;

  logic [AgeW-1:0] carry_age_q;
  logic restarted_q;
  logic [AgeW-1:0] own_age;
  logic [AgeW:0] open_age;
  logic [SumW-1:0] lead_time;
  logic [SumW-1:0] own_take;
  logic [SumW-1:0] own_stop;
  logic restart_now;

  assign own_age = age_i[PeerIdxW'(frame_peer_i)];
  assign open_age = (AgeW + 1)'(age_i[PeerIdxW'(start_peer_i)]) + (AgeW + 1)'(!stall_i);
  assign restart_now = restart_valid_i && restart_peer_i == frame_peer_i;

  // Carried age: the age of the news for the opening peer, 0 when there is none, then one more
  // in every cycle that MAC TX does not stall.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_age_q <= '0;
      restarted_q <= 1'b0;
    end else begin
      if (start_i) carry_age_q <= open_age[AgeW] ? '1 : open_age[AgeW-1:0];
      else if (!stall_i && carry_age_q != '1) carry_age_q <= carry_age_q + 1'b1;
      if (start_i) restarted_q <= 1'b0;
      else if (restart_now) restarted_q <= 1'b1;
    end
  end

  // First beat. Pushed in this cycle behind n queued beats, it leaves by n cycles from now (one
  // when none wait), and that sum grows by at most one a cycle, so the frame ends as the sum
  // reaches the budget. Held at the head, it goes at the budget.
  assign lead_time = SumW'(carry_age_q) +
      SumW'((out_count_i >= CountW'(1)) ? 4'(out_count_i) : 4'd1);
  assign first_close_o = first_held_i && lead_time >= SumW'(Budget);
  assign first_due_o = open_i && carry_age_q >= AgeW'(Budget);

  // News for the frame's own peer that no slot 0 carries. The head element is taken only if,
  // with it as the frame's last, the next frame's first beat still leaves in time: behind the
  // queued beats and the beats still to push, and no earlier than the cycle after the element's
  // last group of slots. With no element at hand the frame ends as closing it now just makes it.
  always_comb begin
    logic [4:0] beats_after;
    logic [4:0] beats_element;
    beats_after = 5'(out_count_i) + ((5'(hold_count_i) + 5'(head_slots_i) + 5'd3) >> 2);
    beats_element = ((5'(head_slots_i) + 5'd3) >> 2) + 5'd1;
    own_take = SumW'(own_age) + SumW'((beats_after > beats_element) ? beats_after : beats_element);
    own_stop = SumW'(own_age) +
        SumW'((out_count_i >= CountW'(1)) ? 4'(4'(out_count_i) + 4'd1) : 4'd2);
  end
  assign own_cut_o = own_take > SumW'(Budget);
  assign own_close_o = own_stop >= SumW'(Budget);

  // A restart of the peer since the frame opened leaves its session in slot 0 stale, so nothing
  // new goes in.
  assign sample_o = sample_ok_i && peer_alone_i && owed_i[PeerIdxW'(frame_peer_i)] &&
      !restarted_q && !restart_now;

  assign carry_age_o = carry_age_q;

`ifndef SYNTHESIS
  // the head slots are unknown while no element is queued
  a_no_cut_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_age == '0 |-> !own_close_o && (!own_cut_o || $isunknown(
      head_slots_i
  )))
  else $error("hsk_tx_ack: frame ended for its own peer with no news waiting");
  a_sample_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_o |-> open_i && owed_i[PeerIdxW'(frame_peer_i)])
  else $error("hsk_tx_ack: slot 0 sampled again with nothing owed to its peer");
`endif

endmodule
