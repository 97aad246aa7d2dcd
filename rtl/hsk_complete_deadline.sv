// End-to-end deadline, stale generations and tag return for one tag pool.
// A tag is armed at its grant with the current epoch (an eighth of the timeout) and expires once
// nine epoch boundaries have passed, that is between 8/8 and 9/8 of the timeout after the grant.
// The generation of an expired tag stays stale until its late response or a session restart of
// its peer, and a finished tag is held back from the pool while its next generation is stale. A tag
// whose peer restarted after its grant, or in the cycle before it, expires without a mark, since
// no late response can come.
// A header that matched before the expiry but whose frame is walked after it clears the mark then.
module hsk_complete_deadline
  import hsk_pkg::*;
#(
    parameter int unsigned NumTags = 256,
    parameter int unsigned TagW = 8,
    parameter int unsigned AgeW = 4
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // epochs
    input  logic               enable_i,
    input  logic [   AgeW-1:0] epoch_i,
    // grant
    input  logic               arm_valid_i,
    input  logic [   AgeW-1:0] arm_epoch_i,
    input  logic [   TagW-1:0] arm_tag_i,
    input  logic [  PartW-1:0] arm_part_i,
    input  logic [  PeerW-1:0] arm_peer_i,
    // tag rows
    input  logic [NumTags-1:0] await_i,
    input  logic [NumTags-1:0] quiet_i,
    input  logic [   GenW-1:0] gen_i          [NumTags],
    input  logic [  PeerW-1:0] peer_i         [NumTags],
    output logic [NumTags-1:0] expire_o,
    // late responses and session restarts
    input  logic               late_valid_i,
    input  logic [   TagW-1:0] late_tag_i,
    input  logic [   GenW-1:0] late_gen_i,
    input  logic [  PeerW-1:0] late_peer_i,
    input  logic               restart_valid_i,
    input  logic [  PeerW-1:0] restart_peer_i,
    // headers walked out of accepted frames
    input  logic               walk_valid_i,
    input  logic [   TagW-1:0] walk_tag_i,
    input  logic [   GenW-1:0] walk_gen_i,
    input  logic [  PeerW-1:0] walk_peer_i,
    // finished at the fabric, then returned to the pool
    input  logic               finish_valid_i,
    input  logic [   TagW-1:0] finish_tag_i,
    output logic               free_valid_o,
    output logic [   TagW-1:0] free_tag_o,
    // timeout reports
    output logic               report_valid_o,
    input  logic               report_ready_i,
    output logic [  PartW-1:0] report_part_o,
    output logic [  PeerW-1:0] report_peer_o
);

  localparam logic [AgeW-1:0] ExpireAge = AgeW'(9);

  logic [NumTags-1:0] armed_q;
  logic [AgeW-1:0] start_q[NumTags];
  logic [PartW-1:0] part_q[NumTags];
  logic [NumTags-1:0] stale_q;
  logic [GenW-1:0] stale_gen_q[NumTags];
  logic [PeerW-1:0] stale_peer_q[NumTags];
  logic [NumTags-1:0] second_q;
  logic [NumTags-1:0] restarted_q;
  logic restart_q;
  logic [PeerW-1:0] restart_peer_q;
  logic restart_early_q;
  logic [PeerW-1:0] restart_early_peer_q;
  logic walk_valid_q;
  logic [TagW-1:0] walk_tag_q;
  logic [GenW-1:0] walk_gen_q;
  logic [PeerW-1:0] walk_peer_q;
  logic [NumTags-1:0] finished_q;
  logic [NumTags-1:0] report_q;

  logic [NumTags-1:0] hold;
  logic [NumTags-1:0] releasable;
  logic [NumTags-1:0] clear_first;
  logic [NumTags-1:0] clear_second;
  logic [NumTags-1:0] restart_hit;
  logic [NumTags-1:0] walk_hit;
  logic [NumTags-1:0] late_possible;
  logic arm_restarted;
  logic free_valid_q;
  logic [TagW-1:0] free_tag_q;
  logic [NumTags-1:0] free_pick;
  logic [TagW-1:0] free_index;
  logic [NumTags-1:0] report_pick;

  // lowest set bit through a prefix OR tree, since a priority loop becomes a chain of muxes
  function automatic logic [NumTags-1:0] lowest_onehot(input logic [NumTags-1:0] bits);
    logic [NumTags-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NumTags; shift *= 2) below |= below << shift;
    return bits & ~below;
  endfunction

  // Restarts since the grant
  // The grant reaches us a cycle after complete took it, and tx moves the peer's stream generation
  // a cycle after the restart reaches complete. A grant taken in the cycle after a restart is still
  // sent in the old stream, so the arm also counts a restart from two cycles back. One more cycle
  // would catch grants of the new generation, whose marks must stay.
  assign arm_restarted = (restart_early_q && (restart_early_peer_q == arm_peer_i)) ||
      (restart_q && (restart_peer_q == arm_peer_i)) ||
      (restart_valid_i && (restart_peer_i == arm_peer_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
      restart_peer_q <= '0;
      restart_early_q <= 1'b0;
      restart_early_peer_q <= '0;
    end else begin
      restart_q <= restart_valid_i;
      restart_peer_q <= restart_peer_i;
      restart_early_q <= restart_q;
      restart_early_peer_q <= restart_peer_q;
    end
  end

  // Walked headers
  // A header that matched before the expiry cannot clear a mark on arrival, and no later copy will
  // come once its frame is accepted. We clear with the walk instead, which also keeps the mark
  // until the header has left the pending store, so the old response can never commit to a reused
  // tag. The walk is registered to stay off the commit path, and it still follows an expiry of
  // its own cycle, whose mark is set by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_tag_q   <= '0;
      walk_gen_q   <= '0;
      walk_peer_q  <= '0;
    end else begin
      walk_valid_q <= walk_valid_i;
      if (walk_valid_i) begin
        walk_tag_q  <= walk_tag_i;
        walk_gen_q  <= walk_gen_i;
        walk_peer_q <= walk_peer_i;
      end
    end
  end

  // expiry, stale marks and what clears them
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      expire_o[t] = enable_i && armed_q[t] && await_i[t] && (epoch_i - start_q[t] >= ExpireAge);
      restart_hit[t] = restart_valid_i && (restart_peer_i == peer_i[t]);
      late_possible[t] = !restarted_q[t] && !restart_hit[t];
      walk_hit[t] = walk_valid_q && (walk_tag_q == TagW'(t));

      // The second mark is the current allocation itself, so it matches the row's own fields.
      clear_first[t] = stale_q[t] && ((late_valid_i && (late_tag_i == TagW'(t))
          && (late_gen_i == stale_gen_q[t]) && (late_peer_i == stale_peer_q[t]))
          || (walk_hit[t] && (walk_gen_q == stale_gen_q[t]) && (walk_peer_q == stale_peer_q[t]))
          || (restart_valid_i && (restart_peer_i == stale_peer_q[t])));
      clear_second[t] = second_q[t] && ((late_valid_i && (late_tag_i == TagW'(t))
          && (late_gen_i == gen_i[t]) && (late_peer_i == peer_i[t]))
          || (walk_hit[t] && (walk_gen_q == gen_i[t]) && (walk_peer_q == peer_i[t]))
          || restart_hit[t]);

      // A tag also waits for its timeout report, which reads the row's peer.
      hold[t] = second_q[t] || report_q[t] || (stale_q[t] && (stale_gen_q[t] == gen_i[t] + 1'b1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      stale_q <= '0;
      second_q <= '0;
      restarted_q <= '0;
      finished_q <= '0;
      report_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        start_q[t] <= '0;
        part_q[t] <= '0;
        stale_gen_q[t] <= '0;
        stale_peer_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (arm_valid_i && (arm_tag_i == TagW'(t))) begin
          armed_q[t] <= 1'b1;
          start_q[t] <= arm_epoch_i;
          part_q[t] <= arm_part_i;
          restarted_q[t] <= arm_restarted;
        end else if (restart_hit[t]) begin
          restarted_q[t] <= 1'b1;
        end

        // A second timeout while a mark is held stays on the row until the first mark clears.
        if (clear_first[t]) begin
          stale_q[t] <= second_q[t] && !clear_second[t];
          stale_gen_q[t] <= gen_i[t];
          stale_peer_q[t] <= peer_i[t];
          second_q[t] <= 1'b0;
        end else if (clear_second[t]) begin
          second_q[t] <= 1'b0;
        end
        if (expire_o[t]) begin
          armed_q[t]  <= 1'b0;
          report_q[t] <= !quiet_i[t];
          if (late_possible[t] && stale_q[t] && !clear_first[t]) begin
            second_q[t] <= 1'b1;
          end else if (late_possible[t]) begin
            stale_q[t] <= 1'b1;
            stale_gen_q[t] <= gen_i[t];
            stale_peer_q[t] <= peer_i[t];
          end
        end
        if (report_valid_o && report_ready_i && report_pick[t]) report_q[t] <= 1'b0;

        if (finish_valid_i && (finish_tag_i == TagW'(t))) finished_q[t] <= 1'b1;
        if (free_pick[t]) begin
          finished_q[t] <= 1'b0;
          armed_q[t] <= 1'b0;
        end
      end
    end
  end

  // return to the pool, one tag a cycle
  assign releasable = finished_q & ~hold;
  assign free_pick  = lowest_onehot(releasable);

  hsk_onehot_index #(
      .Width(NumTags)
  ) u_free_index (
      .onehot_i(free_pick),
      .index_o (free_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_tag_q   <= '0;
    end else begin
      free_valid_q <= |releasable;
      if (|releasable) free_tag_q <= free_index;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_tag_o = free_tag_q;

  // timeout reports, one a cycle
  assign report_pick = lowest_onehot(report_q);
  assign report_valid_o = |report_q;

  always_comb begin
    report_part_o = '0;
    report_peer_o = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      report_part_o = report_part_o | ({PartW{report_pick[t]}} & part_q[t]);
      report_peer_o = report_peer_o | ({PeerW{report_pick[t]}} & peer_i[t]);
    end
  end

`ifndef SYNTHESIS
  a_free_not_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_q |-> !second_q[free_tag_q]
      && !(stale_q[free_tag_q] && stale_gen_q[free_tag_q] == gen_i[free_tag_q] + 1'b1))
  else $error("hsk_complete_deadline: tag %0d returned into a stale generation", free_tag_q);
  a_finish_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_valid_i |-> !finished_q[finish_tag_i]);
`endif

endmodule
