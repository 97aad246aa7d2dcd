// Frame and peer lists of the target's answers, and the pop towards tx.
// A completion whose frame is still open joins that frame's list, any other joins its peer's list,
// and a frame list is spliced whole onto its peer's list a cycle after the frame end. We pop from
// one peer list at a time, for up to a frame's worth of answers, then move round-robin.
module hsk_target_rsp_lists
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    localparam int unsigned NumEntries = 2 ** RspEntryW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // registered completion, routed here unless a splice takes the cycle
    input  logic                  comp_pending_i,
    input  logic                  comp_to_flist_i,
    input  entry_t                comp_entry_i,
    input  logic   [   FnumW-1:0] comp_fnum_i,
    input  logic   [   PeerW-1:0] comp_peer_i,
    // registered frame end
    input  logic                  fend_valid_i,
    input  logic   [   FnumW-1:0] fend_fnum_i,
    output logic                  splice_o,
    output logic   [   FnumW-1:0] splice_fnum_o,
    output entry_t                splice_head_o,
    output logic   [   PeerW-1:0] splice_peer_o,
    output logic   [NumFnums-1:0] flist_busy_o,
    // pop
    input  logic                  pop_room_i,
    output logic                  pop_o,
    output entry_t                pop_entry_o
);

  localparam int unsigned PopBurst = 32;
  localparam int unsigned BurstW = $clog2(PopBurst + 1);

  logic [NumFnums-1:0][RspEntryW-1:0] fhead_q;
  logic [NumFnums-1:0][RspEntryW-1:0] ftail_q;
  logic [NumFnums-1:0] fnonempty_q;
  logic [NumFnums-1:0][PeerW-1:0] fpeer_q;
  logic [NumFnums-1:0] splice_pending_q;
  logic [MaxPeers-1:0][RspEntryW-1:0] phead_q;
  logic [MaxPeers-1:0][RspEntryW-1:0] ptail_q;
  logic [MaxPeers-1:0] pnonempty_q;
  logic [NumEntries-1:0][RspEntryW-1:0] next_q;

  logic comp_valid;
  logic app_valid;
  logic [PeerW-1:0] app_peer;
  entry_t app_first;
  entry_t app_last;
  entry_t pop_next;
  logic [PeerW-1:0] cur_peer_q;
  logic [BurstW-1:0] burst_q;
  logic next_peer_found;
  logic [PeerW-1:0] next_peer;
  logic next_peer_valid_q;
  logic [PeerW-1:0] next_peer_q;
  logic [MaxPeers-1:0] above_mask_q;
  logic switch_peer;

  assign comp_valid = comp_pending_i && !splice_o;

  // Splice
  always_comb begin
    splice_o = 1'b0;
    splice_fnum_o = '0;
    for (int f = NumFnums - 1; f >= 0; f--) begin
      if (splice_pending_q[f]) begin
        splice_o = 1'b1;
        splice_fnum_o = FnumW'(f);
      end
    end
  end

  // Every entry of a frame list has the frame's source, which is kept with the list so that the
  // splice does not have to look it up through the head entry.
  assign splice_peer_o = fpeer_q[splice_fnum_o];
  assign splice_head_o = fhead_q[splice_fnum_o];
  assign flist_busy_o  = fnonempty_q | splice_pending_q;

  // One append to a peer list per cycle
  always_comb begin
    app_valid = 1'b0;
    app_peer  = '0;
    app_first = '0;
    app_last  = '0;
    if (splice_o) begin
      app_valid = 1'b1;
      app_peer  = splice_peer_o;
      app_first = fhead_q[splice_fnum_o];
      app_last  = ftail_q[splice_fnum_o];
    end else if (comp_valid && !comp_to_flist_i) begin
      app_valid = 1'b1;
      app_peer  = comp_peer_i;
      app_first = comp_entry_i;
      app_last  = comp_entry_i;
    end
  end

  // Pop
  assign pop_entry_o = phead_q[cur_peer_q];
  assign pop_next = next_q[pop_entry_o];
  assign pop_o = pnonempty_q[cur_peer_q] && pop_room_i;

  // Lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fhead_q <= '0;
      ftail_q <= '0;
      fnonempty_q <= '0;
      fpeer_q <= '0;
      splice_pending_q <= '0;
      phead_q <= '0;
      ptail_q <= '0;
      pnonempty_q <= '0;
    end else begin
      // frame lists
      if (splice_o) begin
        fnonempty_q[splice_fnum_o] <= 1'b0;
        splice_pending_q[splice_fnum_o] <= 1'b0;
      end
      if (fend_valid_i && fnonempty_q[fend_fnum_i]) splice_pending_q[fend_fnum_i] <= 1'b1;
      if (comp_valid && comp_to_flist_i) begin
        if (!fnonempty_q[comp_fnum_i]) begin
          fhead_q[comp_fnum_i] <= comp_entry_i;
          fpeer_q[comp_fnum_i] <= comp_peer_i;
        end
        ftail_q[comp_fnum_i] <= comp_entry_i;
        fnonempty_q[comp_fnum_i] <= 1'b1;
      end

      // peer lists: one pop and one append, possibly on the same list
      for (int p = 0; p < MaxPeers; p++) begin
        logic popping;
        logic appending;
        logic nonempty_after_pop;
        popping = pop_o && (cur_peer_q == PeerW'(p));
        appending = app_valid && (app_peer == PeerW'(p));
        nonempty_after_pop = pnonempty_q[p] && !(popping && (phead_q[p] == ptail_q[p]));
        if (popping) phead_q[p] <= pop_next;
        if (appending) begin
          if (!nonempty_after_pop) phead_q[p] <= app_first;
          ptail_q[p] <= app_last;
          pnonempty_q[p] <= 1'b1;
        end else begin
          pnonempty_q[p] <= nonempty_after_pop;
        end
      end
    end
  end

  // one link write per cycle: peer append or frame append
  always_ff @(posedge clk_i) begin
    if (app_valid && pnonempty_q[app_peer] &&
        !(pop_o && (cur_peer_q == app_peer) && (phead_q[app_peer] == ptail_q[app_peer]))) begin
      next_q[ptail_q[app_peer]] <= app_first;
    end else if (comp_valid && comp_to_flist_i && fnonempty_q[comp_fnum_i]) begin
      next_q[ftail_q[comp_fnum_i]] <= comp_entry_i;
    end
  end

  // Peer rotation
  // The next peer is registered, so a switch may land on a peer that emptied meanwhile and move
  // again.
  always_comb begin
    logic [MaxPeers-1:0] above;
    logic found_above;
    logic [PeerW-1:0] first_above;
    logic [PeerW-1:0] first_any;
    above = pnonempty_q & above_mask_q;
    found_above = 1'b0;
    first_above = '0;
    first_any = '0;
    for (int p = MaxPeers - 1; p >= 0; p--) begin
      if (above[p]) begin
        found_above = 1'b1;
        first_above = PeerW'(p);
      end
      if (pnonempty_q[p]) first_any = PeerW'(p);
    end
    next_peer_found = (pnonempty_q != '0);
    next_peer = found_above ? first_above : first_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_peer_valid_q <= 1'b0;
      next_peer_q <= '0;
    end else begin
      next_peer_valid_q <= next_peer_found;
      next_peer_q <= next_peer;
    end
  end

  assign switch_peer = (!pnonempty_q[cur_peer_q] || (burst_q == BurstW'(PopBurst))) &&
      next_peer_valid_q;

  // peers after the current one, kept with it so that the search starts from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) above_mask_q <= '1 << 1;
    else if (switch_peer) above_mask_q <= '1 << (next_peer_q + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_peer_q <= '0;
      burst_q <= '0;
    end else if (switch_peer) begin
      cur_peer_q <= next_peer_q;
      burst_q <= '0;
    end else if (pop_o) begin
      burst_q <= burst_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_flist_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comp_valid && comp_to_flist_i && fnonempty_q[comp_fnum_i] |-> comp_peer_i == fpeer_q[comp_fnum_i])
  else $error("hsk_target_rsp_lists: frame list joined by another peer's answer");

  a_burst_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(burst_q) <= PopBurst);
`endif

endmodule
