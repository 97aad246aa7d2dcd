// Request frame numbers at the target: state, decision and the elements still without an entry.
// A number opens with its first push and is accepted or discarded at its frame end. It is idle
// again once its frame has ended, every element has taken its response entry or been dropped, and
// its answer list has been spliced, so HBM latency never holds a number. A frame accepted before
// an abandonment of its source is marked old until its end, so that its later pushes are dropped.
module hsk_target_frames
  import hsk_pkg::*;
  import hsk_target_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // pushes
    input  logic                       rd_push_i,
    input  logic        [   FnumW-1:0] rd_push_fnum_i,
    input  logic        [   PeerW-1:0] rd_push_src_i,
    input  logic                       wr_push_i,
    input  logic        [   FnumW-1:0] wr_push_fnum_i,
    input  logic        [   PeerW-1:0] wr_push_src_i,
    // decision and end of a frame
    input  logic                       fdec_valid_i,
    input  tgt_fend_t                  fdec_i,
    input  logic        [   PeerW-1:0] fdec_src_i,
    input  logic                       fend_valid_i,
    input  tgt_fend_t                  fend_i,
    // elements leaving their frame's count
    input  logic                       rd_drop_i,
    input  logic        [   FnumW-1:0] rd_drop_fnum_i,
    input  logic                       wr_drop_i,
    input  logic        [   FnumW-1:0] wr_drop_fnum_i,
    input  logic                       rd_taken_i,
    input  logic        [   FnumW-1:0] rd_taken_fnum_i,
    input  logic                       wr_taken_i,
    input  logic        [   FnumW-1:0] wr_taken_fnum_i,
    // frame lists not yet spliced
    input  logic        [NumFnums-1:0] splice_busy_i,
    // abandoned streams
    input  peer_event_t                abandon_i,
    // state, this cycle's acceptance included
    output logic        [NumFnums-1:0] accept_o,
    output logic        [NumFnums-1:0] discard_o,
    output logic        [NumFnums-1:0] open_o,
    output logic        [NumFnums-1:0] busy_o,
    // accepted before an abandonment of its source, and not ended yet
    output logic        [NumFnums-1:0] old_o,
    // a frame accepted at its end, under the source of its first push
    output logic                       accept_valid_o,
    output logic        [   PeerW-1:0] accept_src_o
);

  localparam int unsigned ElemCountW = 7;

  typedef enum logic [1:0] {
    FnumIdle,
    FnumOpen,
    FnumAccepted,
    FnumDiscarded
  } fnum_state_e;

  fnum_state_e [NumFnums-1:0] state_q;
  fnum_state_e [NumFnums-1:0] state_d;
  logic [NumFnums-1:0][ElemCountW-1:0] count_q;
  logic [NumFnums-1:0][ElemCountW-1:0] count_d;
  logic [NumFnums-1:0][PeerW-1:0] src_q;
  logic [NumFnums-1:0] early_accept_q;
  logic [NumFnums-1:0] early_discard_q;
  logic [NumFnums-1:0] old_q;
  logic wr_drop_q;
  logic [FnumW-1:0] wr_drop_fnum_q;
  logic rd_taken_q;
  logic [FnumW-1:0] rd_taken_fnum_q;
  logic wr_taken_q;
  logic [FnumW-1:0] wr_taken_fnum_q;

  // Frame state, this cycle's acceptance included
  // The decision can come before the last elements of its frame are pushed. It releases writes and
  // drops reads, while the frame end after the last push still drives the state below. A discard
  // is seen a cycle later, which keeps the frame decision out of the read and write picks; a read
  // issued in that cycle is marked to be dropped at the frame end like any other.
  always_comb begin
    for (int f = 0; f < NumFnums; f++) begin
      logic ends_now;
      logic decided_now;
      ends_now = fend_valid_i && (fend_i.fnum == FnumW'(f));
      decided_now = fdec_valid_i && (fdec_i.fnum == FnumW'(f));
      accept_o[f] = (state_q[f] == FnumAccepted) || early_accept_q[f] ||
          (decided_now && fdec_i.accept) || (ends_now && fend_i.accept);
      discard_o[f] = (state_q[f] == FnumDiscarded) || early_discard_q[f];
      open_o[f] = (state_q[f] == FnumOpen);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_accept_q  <= '0;
      early_discard_q <= '0;
    end else begin
      for (int f = 0; f < NumFnums; f++) begin
        if (fend_valid_i && (fend_i.fnum == FnumW'(f))) begin
          early_accept_q[f]  <= 1'b0;
          early_discard_q[f] <= 1'b0;
        end else if (fdec_valid_i && (fdec_i.fnum == FnumW'(f))) begin
          early_accept_q[f]  <= fdec_i.accept;
          early_discard_q[f] <= !fdec_i.accept;
        end
      end
    end
  end

  // Counts
  // An element leaves its frame's count when it takes its response entry, or when it is dropped,
  // because from then on only its entry says which frame it belongs to. Dropped writes and entries
  // taken leave the count a cycle late, which keeps the read and write picks out of the frame
  // state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_drop_q <= 1'b0;
      wr_drop_fnum_q <= '0;
      rd_taken_q <= 1'b0;
      rd_taken_fnum_q <= '0;
      wr_taken_q <= 1'b0;
      wr_taken_fnum_q <= '0;
    end else begin
      wr_drop_q <= wr_drop_i;
      wr_drop_fnum_q <= wr_drop_fnum_i;
      rd_taken_q <= rd_taken_i;
      rd_taken_fnum_q <= rd_taken_fnum_i;
      wr_taken_q <= wr_taken_i;
      wr_taken_fnum_q <= wr_taken_fnum_i;
    end
  end

  always_comb begin
    for (int f = 0; f < NumFnums; f++) begin
      count_d[f] = count_q[f] + ElemCountW'(rd_push_i && (rd_push_fnum_i == FnumW'(f))) +
          ElemCountW'(wr_push_i && (wr_push_fnum_i == FnumW'(f))) -
          ElemCountW'(rd_drop_i && (rd_drop_fnum_i == FnumW'(f))) -
          ElemCountW'(wr_drop_q && (wr_drop_fnum_q == FnumW'(f))) -
          ElemCountW'(rd_taken_q && (rd_taken_fnum_q == FnumW'(f))) -
          ElemCountW'(wr_taken_q && (wr_taken_fnum_q == FnumW'(f)));
      state_d[f] = state_q[f];
      if ((rd_push_i && (rd_push_fnum_i == FnumW'(f))) ||
          (wr_push_i && (wr_push_fnum_i == FnumW'(f)))) begin
        state_d[f] = FnumOpen;
      end
      if (fend_valid_i && (fend_i.fnum == FnumW'(f))) begin
        state_d[f] = fend_i.accept ? FnumAccepted : FnumDiscarded;
      end
      if ((state_d[f] inside {FnumAccepted, FnumDiscarded}) && (count_d[f] == '0) &&
          !splice_busy_i[f]) begin
        state_d[f] = FnumIdle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumFnums{FnumIdle}};
      count_q <= '0;
      busy_o  <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      for (int f = 0; f < NumFnums; f++) busy_o[f] <= (state_d[f] != FnumIdle);
    end
  end

  // Source of each open frame, from its first push or its decision
  // rx decides a frame as soon as its last beat is in, and its first element can be pushed much
  // later, so the decision brings the source along.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q <= '0;
    end else begin
      if (rd_push_i && (state_q[rd_push_fnum_i] == FnumIdle))
        src_q[rd_push_fnum_i] <= rd_push_src_i;
      if (wr_push_i && (state_q[wr_push_fnum_i] == FnumIdle))
        src_q[wr_push_fnum_i] <= wr_push_src_i;
      if (fdec_valid_i) src_q[fdec_i.fnum] <= fdec_src_i;
    end
  end

  // Frames of an abandoned session
  // rx accepts a frame under the session it checked at slot 0, and an accepted frame's elements
  // reach us one a cycle through rx's lanes, some after the abandonment. A frame whose acceptance
  // came in an earlier cycle than the abandonment belongs to the old session. A frame decided in
  // the abandonment's own cycle or later began after rx had reset the streams, or was cut by that
  // reset and discarded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q <= '0;
    end else begin
      for (int f = 0; f < NumFnums; f++) begin
        if (fend_valid_i && (fend_i.fnum == FnumW'(f))) old_q[f] <= 1'b0;
        else if (abandon_i.valid && early_accept_q[f] && (src_q[f] == abandon_i.peer))
          old_q[f] <= 1'b1;
      end
    end
  end

  assign old_o = old_q;

  assign accept_valid_o = fend_valid_i && fend_i.accept && (state_q[fend_i.fnum] != FnumIdle);
  assign accept_src_o = src_q[fend_i.fnum];

`ifndef SYNTHESIS
  a_push_open_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_push_i |-> state_q[rd_push_fnum_i] inside {FnumIdle, FnumOpen})
  else $error("hsk_target_frames: element pushed into a frame that has ended");

  a_push_decided_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rd_push_i && early_accept_q[rd_push_fnum_i] && (rd_push_src_i != src_q[rd_push_fnum_i])) &&
      !(wr_push_i && early_accept_q[wr_push_fnum_i] && (wr_push_src_i != src_q[wr_push_fnum_i])))
  else $error("hsk_target_frames: element pushed from another source than its frame's decision");

  a_old_decided :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (old_q & ~early_accept_q) == '0)
  else $error("hsk_target_frames: frame marked old without an early acceptance");

  a_decision_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fend_valid_i |-> !(early_accept_q[fend_i.fnum] && !fend_i.accept) &&
                       !(early_discard_q[fend_i.fnum] && fend_i.accept))
  else $error("hsk_target_frames: frame end disagrees with the decision");

  function automatic logic idle_counts_zero(input fnum_state_e [NumFnums-1:0] state,
                                            input logic [NumFnums-1:0][ElemCountW-1:0] count);
    for (int f = 0; f < NumFnums; f++) begin
      if ((state[f] == FnumIdle) && (count[f] != '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_counts_zero(state_q, count_q))
  else $error("hsk_target_frames: idle frame number with elements counted");
`endif

endmodule
