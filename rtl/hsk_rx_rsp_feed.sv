// Items of a response frame's beat for the response lane, with the per-peer stream reset counts
module hsk_rx_rsp_feed
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter  int unsigned NumPeers = MaxPeers,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // beat in the frame stage
    input  logic         [SlotsPerBeat-1:0]                valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the payload is read through elem_i and only the flags are used here
    input  rx_item_t     [SlotsPerBeat-1:0]                item_i,
    input  rx_elem_t     [SlotsPerBeat-1:0]                elem_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                           is_start_i,
    input  logic                                           rsp_frame_i,
    input  logic         [     RspTagW-1:0]                rsp_tag_i,
    // frame state
    input  logic         [       PeerW-1:0]                src_i,
    input  logic                                           take_i,
    input  logic                                           take_held_i,
    input  logic                                           killed_i,
    input  logic         [SlotsPerBeat-1:0]                bad_through_i,
    input  logic                                           accept_i,
    input  logic         [    NumPeers-1:0]                stream_reset_i,
    // response lane
    output logic         [SlotsPerBeat-1:0]                push_o,
    output rx_rsp_item_t [SlotsPerBeat-1:0]                item_o,
    output logic         [    MaxPeers-1:0][ResetGenW-1:0] reset_gen_o
);

  // stream reset counts
  logic [NumPeers-1:0][ResetGenW-1:0] reset_gen_q;
  logic [NumPeers-1:0][ResetGenW-1:0] reset_gen_d;

  always_comb begin
    reset_gen_d = reset_gen_q;
    for (int p = 0; p < NumPeers; p++) begin
      if (stream_reset_i[p]) reset_gen_d[p] = reset_gen_q[p] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_gen_q <= '0;
    end else begin
      reset_gen_q <= reset_gen_d;
    end
  end

  always_comb begin
    reset_gen_o = '0;
    reset_gen_o[NumPeers-1:0] = reset_gen_q;
  end

  // A frame's own session record resets its peer's streams, so its slot 0 takes the new count.
  logic [ResetGenW-1:0] item_gen;

  assign item_gen = is_start_i ? reset_gen_d[PeerIdxW'(src_i)] : reset_gen_q[PeerIdxW'(src_i)];

  // Slot 0 rides on the next item of its beat, if there is one, to save the lane a cycle per frame.
  logic [SlotsPerBeat-1:0] rsp_start;
  logic start_merged;

  assign start_merged = is_start_i && rsp_frame_i && (valid_i[SlotsPerBeat-1:1] != '0);

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      rsp_start[j] = item_i[j].is_start || (carry && valid_i[j]);
      if (start_merged && j == 0) carry = 1'b1;
      else if (valid_i[j]) carry = 1'b0;
    end
  end

  // From beat 1 on, a frame that is not taken queues only its end, so that duplicates and gaps
  // cost the lane little. Beat 0 is queued whole, because its stream decision comes late in the
  // cycle.
  logic later_keep;

  assign later_keep = is_start_i || take_held_i;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      push_o[j] = valid_i[j] && item_i[j].rsp_frame && !item_i[j].no_lane &&
          !(start_merged && j == 0) && (later_keep || item_i[j].is_end);
      item_o[j] = '{
          is_start: rsp_start[j],
          is_elem: item_i[j].is_elem,
          is_end: item_i[j].is_end,
          send: item_i[j].is_elem && take_i && !killed_i && !bad_through_i[j],
          accept: accept_i,
          src: src_i,
          gen: item_gen,
          rsp_tag: rsp_tag_i,
          kind: elem_i[j].kind,
          wtag: elem_i[j].wtag,
          wgen: elem_i[j].wgen,
          rtag: elem_i[j].rtag,
          rgen: elem_i[j].rgen,
          status: elem_i[j].status,
          rot: elem_i[j].rot,
          elem_idx: elem_i[j].elem_idx,
          has_data: elem_i[j].has_data,
          ring_beats: item_i[j].fin.ring_beats
      };
    end
  end

`ifndef SYNTHESIS
  a_start_alone_or_merged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      push_o & {item_o[3].is_start, item_o[2].is_start, item_o[1].is_start, item_o[0].is_start}
  ) <= 1);
`endif

endmodule
