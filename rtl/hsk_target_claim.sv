// Claim on freed target resources for the longest-refused source.
// Sources whose request frames were refused BUSY wait in the order of their first refusal, and the
// oldest one holds the claim: the top module keeps what its refused frame needs out of the counts
// that frames from other sources see. The claim passes on when the claimant has a frame accepted,
// when its streams are abandoned, or when it has not been refused for the timeout.
module hsk_target_claim
  import hsk_pkg::*;
  import hsk_target_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  tgt_refusal_t             refusal_i,
    input  logic                     accept_valid_i,
    input  logic         [PeerW-1:0] accept_src_i,
    input  peer_event_t              abandon_i,
    input  logic         [ TimerW:0] timeout_i,
    output logic                     claim_valid_o,
    output logic         [PeerW-1:0] claim_src_o,
    output rsv_need_t                need_o
);

  typedef struct packed {
    logic [FrameElemW-1:0] reads;
    logic [FrameElemW-1:0] writes;
    logic [FrameElemW-1:0] atomics;
    logic [LinesPerBlock-1:0][FrameElemW-1:0] line_units;
  } frame_mix_t;

  // Every element is charged an entry by rx, reads included.
  function automatic rsv_need_t need_of(input frame_mix_t mix);
    rsv_need_t need;
    need.rsp_entries = mix.reads + mix.writes + mix.atomics;
    need.rsp_units = mix.line_units;
    need.hazards = mix.writes + mix.atomics;
    need.rd_queue = mix.reads;
    need.wr_queue = mix.writes + mix.atomics;
    return need;
  endfunction

  logic [MaxPeers-1:0] waiting_q;
  logic [MaxPeers-1:0] queued_q;
  frame_mix_t [MaxPeers-1:0] mix_q;
  frame_mix_t refusal_mix;

  logic claim_valid_q;
  logic [PeerW-1:0] claim_src_q;
  rsv_need_t need_q;
  logic [TimerW:0] idle_q;

  logic order_push;
  logic order_push_ready;
  logic order_valid;
  logic order_pop;
  logic [PeerW-1:0] order_head;

  logic refused_claimant;
  logic claimant_accepted;
  logic claimant_abandoned;
  logic claimant_idle;
  logic claim_end;
  logic promote;
  frame_mix_t promote_mix;

  assign refusal_mix = '{
          reads: refusal_i.reads,
          writes: refusal_i.writes,
          atomics: refusal_i.atomics,
          line_units: refusal_i.line_units
      };

  // Claimant events
  assign refused_claimant = refusal_i.valid && claim_valid_q && (refusal_i.src == claim_src_q);
  assign claimant_accepted = accept_valid_i && (accept_src_i == claim_src_q);
  assign claimant_abandoned = abandon_i.valid && (abandon_i.peer == claim_src_q);
  assign claimant_idle = (idle_q >= timeout_i) && !refused_claimant;
  assign claim_end = claim_valid_q && (claimant_accepted || claimant_abandoned || claimant_idle);

  // Order of first refusal
  // A source is queued once. One that was accepted or abandoned while queued keeps its place
  // until it reaches the head, where it is skipped.
  assign order_push = refusal_i.valid && !queued_q[refusal_i.src] &&
      !(claim_valid_q && (refusal_i.src == claim_src_q)) &&
      !(abandon_i.valid && (abandon_i.peer == refusal_i.src));
  assign order_pop = order_valid && !claim_valid_q;

  hsk_fifo #(
      .data_t(logic [PeerW-1:0]),
      .Depth (MaxPeers)
  ) u_order (
      .clk_i,
      .rst_ni,
      .push_valid_i(order_push),
      .push_ready_o(order_push_ready),
      .push_data_i (refusal_i.src),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      .count_o     ()
  );

  assign promote = order_pop && (waiting_q[order_head] || (refusal_i.valid &&
      (refusal_i.src == order_head))) && !(accept_valid_i && (accept_src_i == order_head)) &&
      !(abandon_i.valid && (abandon_i.peer == order_head));
  assign promote_mix = (refusal_i.valid && (refusal_i.src == order_head)) ? refusal_mix :
      mix_q[order_head];

  // Waiting sources
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      queued_q  <= '0;
    end else begin
      if (order_pop) queued_q[order_head] <= 1'b0;
      if (order_push) queued_q[refusal_i.src] <= 1'b1;

      if (claim_end && claimant_idle) waiting_q[claim_src_q] <= 1'b0;
      if (refusal_i.valid) waiting_q[refusal_i.src] <= 1'b1;
      if (accept_valid_i) waiting_q[accept_src_i] <= 1'b0;
      if (abandon_i.valid) waiting_q[abandon_i.peer] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refusal_i.valid) mix_q[refusal_i.src] <= refusal_mix;
  end

  // Claim
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
      claim_src_q <= '0;
      need_q <= '0;
      idle_q <= '0;
    end else begin
      if (claim_end) begin
        claim_valid_q <= 1'b0;
        need_q <= '0;
      end else if (promote) begin
        claim_valid_q <= 1'b1;
        claim_src_q <= order_head;
        need_q <= need_of(promote_mix);
      end else if (refused_claimant) begin
        need_q <= need_of(refusal_mix);
      end

      if (promote || refused_claimant) idle_q <= '0;
      else if (claim_valid_q && !claimant_idle) idle_q <= idle_q + 1'b1;
    end
  end

  assign claim_valid_o = claim_valid_q;
  assign claim_src_o = claim_src_q;
  assign need_o = need_q;

`ifndef SYNTHESIS
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push |-> order_push_ready)
  else $error("hsk_target_claim: refusal order overflow");

  a_claimant_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_valid_q |-> !(order_push && refusal_i.src == claim_src_q));

  a_need_only_with_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_valid_q |-> need_q == '0);
`endif

endmodule
