// Transmit front end: takes at most one grant or response a cycle for the element fetch.
//
// A run continues for one stream while the shaper or the target keeps offering elements for the
// same peer. At a run boundary a deficit counter of slots splits the link between requests and the
// response side, which wins while the counter is zero or above. Grants to a peer that is down are
// accepted here and completed locally.
module hsk_tx_arb
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumPeers = Cfg.NumPeers,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    localparam int unsigned NumStreams = 2 * NumPeers,
    localparam int unsigned LineCountW = $clog2(Cfg.NumReplayLines + 1)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       link_en_i,
    // shaper grants
    input  logic                                       grant_valid_i,
    output logic                                       grant_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // kind, partition and qid go on with the descriptor or the local error
    input  grant_t                                     grant_i,
    // verilator lint_on UNUSEDSIGNAL
    // target responses
    input  logic                                       rsp_valid_i,
    output logic                                       rsp_ready_o,
    input  rsp_desc_t                                  rsp_i,
    // state of the peers and streams
    input  logic      [  MaxPeers-1:0]                 sess_ok_i,
    input  logic      [  NumPeers-1:0]                 down_i,
    input  logic      [NumStreams-1:0]                 win_ok_i,
    input  logic      [NumStreams-1:0]                 hold_i,
    input  logic      [           1:0][LineCountW-1:0] avail_i,
    input  logic      [  NumPeers-1:0][StreamGenW-1:0] gen_i,
    input  logic                                       abandon_valid_i,
    input  logic      [     PeerW-1:0]                 abandon_peer_i,
    // fetch
    input  logic                                       fetch_room_i,
    input  logic                                       void_valid_i,
    // link use outside the element queue
    input  logic                                       rp_start_i,
    input  logic                                       rp_read_i,
    input  logic                                       rp_rsp_i,
    input  logic                                       ctrl_start_i,
    // element taken
    output logic                                       take_valid_o,
    output logic                                       take_rsp_o,
    output fclass_e                                    take_class_o,
    output logic                                       take_first_o,
    output logic      [     PeerW-1:0]                 take_peer_o,
    output logic      [           3:0]                 take_slots_o,
    output logic      [           1:0]                 take_rsv_o,
    output logic      [StreamGenW-1:0]                 take_gen_o,
    output logic                                       take_lerr_o,
    output logic                                       rsp_first_o
);

  localparam int unsigned StreamW = PeerIdxW + 1;
  localparam int unsigned MaxRunSlots = MaxFrameSlots - 1;
  // slot 0, FCS, preamble and gap, counted in slots
  localparam int unsigned FrameOverheadSlots = 2;
  localparam int signed DeficitLimit = 64;
  // a side that is ahead by a full frame and its overhead gives way within its run
  localparam int signed RunAhead = int'(MaxFrameSlots) + int'(FrameOverheadSlots);
  localparam int unsigned DeficitW = 8;

  logic running_q;
  logic [3:0] grant_slots;
  logic [3:0] rsp_slots;
  logic [1:0] grant_rsv;
  logic [1:0] rsp_rsv;
  logic req_base;
  logic rsp_base;
  logic req_peer_hit;
  logic rsp_peer_hit;
  logic [3:0] take_req_by;
  logic [3:0] take_rsp_by;
  logic [3:0] take_first_by;
  logic req_seen_q;
  logic rsp_seen_q;
  logic run_gap;
  logic take_req;
  logic take_rsp;
  logic take_first;
  logic take_valid;
  logic take_lerr;

  logic run_active_q;
  fclass_e run_class_q;
  logic [PeerW-1:0] run_peer_q;
  logic [5:0] run_slots_q;
  logic signed [DeficitW-1:0] deficit_q;
  logic signed [DeficitW-1:0] deficit;
  logic charge_take_q;
  logic charge_req_q;
  logic charge_first_q;
  logic [3:0] charge_slots_q;
  logic charge_rp_start_q;
  logic charge_rp_read_q;
  logic charge_rp_rsp_q;
  logic charge_ctrl_q;

  function automatic logic [StreamW-1:0] stream_of(input logic [PeerW-1:0] peer, input logic rsp);
    return {PeerIdxW'(peer), rsp};
  endfunction

  function automatic logic peer_in_range(input logic [PeerW-1:0] peer);
    return int'(peer) < NumPeers;
  endfunction

  // -------------------------------------------------------------------------
  // Candidates
  // -------------------------------------------------------------------------

  assign grant_slots = grant_i.req_slots;
  assign grant_rsv = 2'((grant_slots + 4'd4) >> 2);
  assign rsp_slots = rsp_i.has_data ? 4'd1 + 4'(data_slots(
      rsp_i.first_byte, rsp_i.last_byte
  )) : 4'd1;
  assign rsp_rsv = 2'((rsp_slots + 4'd4) >> 2);

  // Nothing is taken before the first edge after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // The terms of each peer that do not depend on the offer are formed ahead, so that the offer's
  // peer only selects one bit of each side, and its slot count selects the line and run checks.
  // This keeps the readies, which go back to the shaper and the target in the same cycle, short.
  localparam int unsigned PeerRange = 2 ** PeerIdxW;
  logic [PeerRange-1:0] req_peer_ok;
  logic [PeerRange-1:0] rsp_peer_ok;
  logic [3:0] req_lines_ok;
  logic [3:0] rsp_lines_ok;
  logic [15:0] run_fits;

  always_comb begin
    req_peer_ok = '0;
    rsp_peer_ok = '0;
    for (int peer = 0; peer < NumPeers; peer++) begin
      req_peer_ok[peer] = sess_ok_i[peer] && win_ok_i[stream_of(PeerW'(peer), 1'b0)] &&
          !hold_i[stream_of(PeerW'(peer), 1'b0)];
      rsp_peer_ok[peer] = (sess_ok_i[peer] || down_i[peer]) &&
          win_ok_i[stream_of(PeerW'(peer), 1'b1)] && !hold_i[stream_of(PeerW'(peer), 1'b1)] &&
          !(abandon_valid_i && abandon_peer_i == PeerW'(peer));
    end
    for (int lines = 0; lines < 4; lines++) begin
      req_lines_ok[lines] = avail_i[0] >= LineCountW'(lines);
      rsp_lines_ok[lines] = avail_i[1] >= LineCountW'(lines);
    end
    for (int slots = 0; slots < 16; slots++) begin
      run_fits[slots] = 6'(run_slots_q) + 6'(slots) <= 6'(MaxRunSlots);
    end
  end

  assign req_base = running_q && grant_valid_i && link_en_i && fetch_room_i && peer_in_range(
      grant_i.peer
  ) && req_lines_ok[grant_rsv];
  // The hits are formed only for a valid offer, so that an idle offer's unknown peer gives a known
  // hit in a netlist simulated from X. A take without a valid offer is the same for either hit.
  assign req_peer_hit = grant_valid_i && req_peer_ok[PeerIdxW'(grant_i.peer)];

  // A response to a peer that is down is taken and then dropped at the packer, which releases its
  // data unit. A response for the peer named by this cycle's abandonment is never taken, because
  // it would carry the new stream generation. The target drops it from the next cycle on.
  assign rsp_base = running_q && rsp_valid_i && link_en_i && fetch_room_i && peer_in_range(
      rsp_i.peer
  ) && rsp_lines_ok[rsp_rsv];
  assign rsp_peer_hit = rsp_valid_i && rsp_peer_ok[PeerIdxW'(rsp_i.peer)];

  // Grants to a peer that is down complete here. They wait in a cycle in which the fetch reports a
  // grant of an old stream generation, because both use the one local error port.
  assign take_lerr = running_q && grant_valid_i && link_en_i && peer_in_range(
      grant_i.peer
  ) && down_i[PeerIdxW'(grant_i.peer)] && !void_valid_i;

  // -------------------------------------------------------------------------
  // Runs
  // -------------------------------------------------------------------------

  // A run waits out one cycle in which its side offers nothing, when that side offered an element
  // for the run's peer in the cycle before. The shaper can miss a cycle between two grants, and
  // taking a response then would end the request frame after one element.
  assign run_gap = run_active_q &&
      ((run_class_q == ClassReq && !grant_valid_i && req_seen_q) ||
       (run_class_q == ClassRsp && !rsp_valid_i && rsp_seen_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seen_q <= 1'b0;
      rsp_seen_q <= 1'b0;
    end else begin
      req_seen_q <= grant_valid_i && grant_i.peer == run_peer_q;
      rsp_seen_q <= rsp_valid_i && rsp_i.peer == run_peer_q;
    end
  end

  // The take is formed for each value of the two peer selects, which come last, and they pick
  // one of the four at the end. A run also ends when its side is a frame ahead in the deficit and
  // the other side waits, so that a long run of small elements, which the packer may cut into
  // several frames, cannot keep the other side off the link. The response side wins a run boundary
  // unless requests are behind in the deficit.
  always_comb begin
    for (int hits = 0; hits < 4; hits++) begin
      logic req_may;
      logic rsp_may;
      logic cont_req;
      logic cont_rsp;
      logic pick_rsp_side;
      req_may = req_base && hits / 2 == 1;
      rsp_may = rsp_base && hits % 2 == 1;
      cont_req = run_active_q && run_class_q == ClassReq && req_may &&
          grant_i.peer == run_peer_q && run_fits[grant_slots] &&
          !(rsp_may && deficit >= DeficitW'(RunAhead));
      cont_rsp = run_active_q && run_class_q == ClassRsp && rsp_may &&
          rsp_i.peer == run_peer_q && run_fits[rsp_slots] &&
          !(req_may && deficit <= -DeficitW'(RunAhead));
      pick_rsp_side = rsp_may && (!req_may || deficit >= 0);
      take_req_by[hits] = cont_req || (!cont_rsp && !run_gap && !pick_rsp_side && req_may);
      take_rsp_by[hits] = !cont_req && (cont_rsp || (!run_gap && pick_rsp_side));
      take_first_by[hits] = !(cont_req || cont_rsp);
    end
  end

  // The selects are conditions rather than an index, so that the unknown peer of an idle offer
  // leaves the take known in simulation.
  function automatic logic by_hits(input logic [3:0] table_bits, input logic req_hit,
                                   input logic rsp_hit);
    return req_hit ? (rsp_hit ? table_bits[3] : table_bits[2]) :
        (rsp_hit ? table_bits[1] : table_bits[0]);
  endfunction

  assign take_req = by_hits(take_req_by, req_peer_hit, rsp_peer_hit);
  assign take_rsp = by_hits(take_rsp_by, req_peer_hit, rsp_peer_hit);
  assign take_first = by_hits(take_first_by, req_peer_hit, rsp_peer_hit);
  assign take_valid = take_req || take_rsp;

  assign take_valid_o = take_valid;
  assign take_rsp_o = take_rsp;
  assign take_class_o = take_req ? ClassReq : ClassRsp;
  assign take_first_o = take_first;
  assign take_peer_o = take_req ? grant_i.peer : rsp_i.peer;
  assign take_slots_o = take_req ? grant_slots : rsp_slots;
  assign take_rsv_o = take_req ? grant_rsv : rsp_rsv;
  assign take_gen_o = take_req ? gen_i[PeerIdxW'(grant_i.peer)] : gen_i[PeerIdxW'(rsp_i.peer)];
  assign take_lerr_o = take_lerr;

  assign grant_ready_o = take_req || take_lerr;
  assign rsp_ready_o = take_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_active_q <= 1'b0;
      run_class_q  <= ClassReq;
      run_peer_q   <= '0;
      run_slots_q  <= '0;
    end else if (take_valid) begin
      run_active_q <= 1'b1;
      run_class_q  <= take_class_o;
      run_peer_q   <= take_peer_o;
      run_slots_q  <= take_first ? 6'(take_slots_o) : run_slots_q + 6'(take_slots_o);
    end
  end

  // -------------------------------------------------------------------------
  // Class deficit
  // -------------------------------------------------------------------------

  // The charges of a cycle are registered and added at the start of the next, from flops, so the
  // take decision and the packer's frame choice stay off the counter's adder. The sum is the same
  // deficit as with the adder at the end of the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_take_q <= 1'b0;
      charge_req_q <= 1'b0;
      charge_first_q <= 1'b0;
      charge_slots_q <= '0;
      charge_rp_start_q <= 1'b0;
      charge_rp_read_q <= 1'b0;
      charge_rp_rsp_q <= 1'b0;
      charge_ctrl_q <= 1'b0;
    end else begin
      charge_take_q <= take_valid;
      charge_req_q <= take_req;
      charge_first_q <= take_first;
      charge_slots_q <= take_slots_o;
      charge_rp_start_q <= rp_start_i;
      charge_rp_read_q <= rp_read_i;
      charge_rp_rsp_q <= rp_rsp_i;
      charge_ctrl_q <= ctrl_start_i;
    end
  end

  // byte deficit in slots, positive when requests are ahead
  always_comb begin
    int signed cost;
    int signed replay_cost;
    int signed next;
    cost = charge_take_q ?
        int'(charge_slots_q) + (charge_first_q ? int'(FrameOverheadSlots) : 0) : 0;
    next = charge_req_q ? int'(deficit_q) + cost : int'(deficit_q) - cost;
    // replayed frames count for their class, a whole line at a time
    replay_cost = (charge_rp_start_q ? int'(FrameOverheadSlots) : 0) +
        (charge_rp_read_q ? int'(SlotsPerBeat) : 0);
    next = charge_rp_rsp_q ? next - replay_cost : next + replay_cost;
    if (charge_ctrl_q) next = next - 1 - int'(FrameOverheadSlots);
    if (next > DeficitLimit) next = DeficitLimit;
    if (next < -DeficitLimit) next = -DeficitLimit;
    deficit = DeficitW'(next);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit;
    end
  end

  assign rsp_first_o = deficit >= 0;

`ifndef SYNTHESIS
  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_req && take_rsp))
  else $error("hsk_tx_arb: more than one element taken in a cycle");
  // The target withdraws a waiting response of a peer whose streams are abandoned, and every
  // response in an abandonment's own cycle.
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && !rsp_ready_o && !abandon_valid_i |=> abandon_valid_i ||
      (rsp_valid_i && $stable(rsp_i)))
  else $error("hsk_tx_arb: response changed while not accepted");
  a_no_take_link_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_valid |-> link_en_i)
  else $error("hsk_tx_arb: element taken with the link disabled");
  a_lerr_only_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_lerr |-> !take_req)
  else $error("hsk_tx_arb: grant both sent and completed locally");
  a_no_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_req && hold_i[stream_of(
      grant_i.peer, 1'b0
  )]) && !(take_rsp && hold_i[stream_of(
      rsp_i.peer, 1'b1
  )]))
  else $error("hsk_tx_arb: element taken for a stream waiting for its replay");
  a_no_take_abandoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_rsp |-> !(abandon_valid_i && abandon_peer_i == rsp_i.peer))
  else $error("hsk_tx_arb: response taken in the cycle its peer's streams were abandoned");
  a_one_lerr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_lerr && void_valid_i))
  else $error("hsk_tx_arb: two local errors in one cycle");
  a_run_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_active_q |-> int'(run_slots_q) <= int'(MaxRunSlots))
  else $error("hsk_tx_arb: run longer than a frame");
`endif

endmodule
