// Partition queues and the grant scheduler.
// Every partition keeps its requests in acceptance order as a linked list of queue ids, with the
// first two entries and the id of the third held in flops, so a grant never waits for a table
// read. Deficit round-robin picks among partitions whose head is eligible (write data complete,
// peer not blocked, bucket holding the charge), a cycle ahead, so the grant leaves from flops.
// The winner is charged only at the handshake.
module hsk_shaper
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // ingress
    input  logic                          enq_valid_i,
    output logic                          enq_ready_o,
    input  shp_enq_t                      enq_i,
    input  logic                          wdone_valid_i,
    input  logic           [  WrTagW-1:0] wdone_wtag_i,
    // tx
    output logic                          grant_valid_o,
    input  logic                          grant_ready_i,
    output grant_t                        grant_o,
    input  logic           [MaxPeers-1:0] peer_blocked_i,
    output logic           [MaxPeers-1:0] peer_wanted_o,
    // complete
    output logic                          lerr_valid_o,
    output cpl_lerr_t                     lerr_o,
    // fault log
    output logic                          fault_valid_o,
    output fault_t                        fault_o,
    // bucket and quantum settings from the CSR
    input  bucket_commit_t                bucket_commit_i
);

  localparam int unsigned NumParts = Cfg.NumParts;
  localparam int unsigned NumWrTags = Cfg.NumWrTags;
  localparam int unsigned NumRdTags = Cfg.NumRdTags;

  // costs and deficits in bytes
  localparam int unsigned CostW = 11;
  localparam int unsigned DeficitW = QuantumW + 1;
  localparam int unsigned CountW = QidW + 1;
  localparam int unsigned LevelW = BurstW + RateFracW;

  typedef struct packed {
    logic [QidW-1:0] qid;
    req_kind_e kind;
    logic [PeerW-1:0] peer;
    logic [3:0] req_slots;
    logic [CostW-1:0] cost;
  } entry_t;

  // per-tag tables (reads always have one request slot)
  typedef struct packed {
    logic atomic;
    logic [PeerW-1:0] peer;
    logic [3:0] req_slots;
    logic [3:0] rsp_slots;
  } wr_info_t;

  typedef struct packed {
    logic [PeerW-1:0] peer;
    logic [3:0] rsp_slots;
  } rd_info_t;

  function automatic logic [CostW-1:0] charge(input logic [3:0] req_slots,
                                              input logic [3:0] rsp_slots);
    return CostW'(SlotBytes) * (CostW'(req_slots) + CostW'(rsp_slots)) + CostW'(2 * ChargeAllowance);
  endfunction

  function automatic logic is_read_qid(input logic [QidW-1:0] qid);
    return qid >= QidW'(MaxWrTags);
  endfunction

  function automatic logic [RdTagW-1:0] rtag_of(input logic [QidW-1:0] qid);
    return RdTagW'(qid - QidW'(MaxWrTags));
  endfunction

  // Charges are whole bytes, so only the integer part of a level is compared with them.
  function automatic logic bucket_holds(input logic enable,
                                        input logic [LevelW-RateFracW-1:0] whole_bytes,
                                        input logic [CostW:0] cost);
    return !enable || (whole_bytes >= (LevelW - RateFracW)'(cost));
  endfunction

  function automatic logic wdone_now(input logic [QidW-1:0] qid, input logic valid,
                                     input logic [WrTagW-1:0] wtag);
    return valid && !is_read_qid(qid) && (qid[WrTagW-1:0] == wtag);
  endfunction

  // -------------------------------------------------------------------------
  // Tables indexed by tag
  // -------------------------------------------------------------------------

  // These stay in flops because every cycle can need an enqueue write and a refill read.
  logic [QidW-1:0] wr_next_q[NumWrTags];
  logic [QidW-1:0] rd_next_q[NumRdTags];
  wr_info_t wr_info_q[NumWrTags];
  rd_info_t rd_info_q[NumRdTags];
  logic [NumWrTags-1:0] wdone_q;

  logic enq_fire;
  entry_t enq_entry;
  logic enq_done;

  assign enq_ready_o = 1'b1;
  assign enq_fire = enq_valid_i && enq_ready_o;

  // incoming entry
  always_comb begin
    enq_entry.qid = enq_i.qid;
    enq_entry.kind = enq_i.kind;
    enq_entry.peer = enq_i.peer;
    enq_entry.req_slots = enq_i.req_slots;
    enq_entry.cost = charge(enq_i.req_slots, enq_i.rsp_slots);
  end

  assign enq_done = (enq_i.kind == ReqRead) ? 1'b1 : wdone_q[enq_i.qid[WrTagW-1:0]] || wdone_now(
      enq_i.qid, wdone_valid_i, wdone_wtag_i
  );

  // -------------------------------------------------------------------------
  // Per-partition list state
  // -------------------------------------------------------------------------

  logic [CountW-1:0] count_q[NumParts];
  logic [CountW-1:0] count_d[NumParts];
  logic [QidW-1:0] tail_q[NumParts];
  logic [QidW-1:0] tail_d[NumParts];
  entry_t head_q[NumParts];
  entry_t head_d[NumParts];
  entry_t second_q[NumParts];
  entry_t second_d[NumParts];
  logic [QidW-1:0] third_q[NumParts];
  logic [QidW-1:0] third_d[NumParts];
  logic [NumParts-1:0] head_done_q;
  logic [NumParts-1:0] head_done_d;
  logic [NumParts-1:0] second_done_q;
  logic [NumParts-1:0] second_done_d;

  logic [DeficitW-1:0] deficit_q[NumParts];
  logic [DeficitW-1:0] deficit_d[NumParts];
  logic [PartW-1:0] turn_q;
  logic [PartW-1:0] turn_d;

  // -------------------------------------------------------------------------
  // Per-partition settings
  // -------------------------------------------------------------------------

  logic [NumParts-1:0] bucket_enable_q;
  logic [RateW-1:0] rate_q[NumParts];
  logic [BurstW-1:0] burst_q[NumParts];
  logic [QuantumW-1:0] quantum_q[NumParts];
  logic [BurstW-1:0] burst_next[NumParts];
  logic commit_enable_q;
  logic [RateW-1:0] commit_rate_q;
  logic [BurstW-1:0] commit_burst_q;
  logic [QuantumW-1:0] commit_quantum_q;
  logic [NumParts-1:0] commit_hit_q;

  // A commit is registered with its partition decoded before it is applied, because the decode sat
  // at the head of the grant pick's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_enable_q <= 1'b0;
      commit_rate_q <= '0;
      commit_burst_q <= '0;
      commit_quantum_q <= '0;
      commit_hit_q <= '0;
    end else begin
      commit_enable_q <= bucket_commit_i.enable;
      commit_rate_q <= bucket_commit_i.rate;
      commit_burst_q <= bucket_commit_i.burst;
      commit_quantum_q <= bucket_commit_i.quantum;
      for (int p = 0; p < NumParts; p++) begin
        commit_hit_q[p] <= bucket_commit_i.valid && (bucket_commit_i.part == PartW'(p));
      end
    end
  end

  // A bucket limits nothing until its partition's first commit with the enable set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_enable_q <= '0;
      for (int p = 0; p < NumParts; p++) begin
        rate_q[p] <= ResetRate;
        burst_q[p] <= ResetBurst;
        quantum_q[p] <= ResetQuantum;
      end
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        if (commit_hit_q[p]) begin
          bucket_enable_q[p] <= commit_enable_q;
          rate_q[p] <= commit_rate_q;
          burst_q[p] <= commit_burst_q;
          quantum_q[p] <= commit_quantum_q;
        end
      end
    end
  end

  // A bucket clamps to a new burst at the edge that applies the commit, so its level never exceeds
  // the burst in force when it is compared with a charge.
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      burst_next[p] = commit_hit_q[p] ? commit_burst_q : burst_q[p];
    end
  end

  // -------------------------------------------------------------------------
  // Eligibility
  // -------------------------------------------------------------------------

  logic [NumParts-1:0] head_valid;
  logic [NumParts-1:0] head_ready;
  logic [NumParts-1:0] bucket_ok;
  logic [NumParts-1:0] committing;
  logic [NumParts-1:0] eligible;
  logic [NumParts-1:0] keep_ok;
  logic [NumParts-1:0] visit_ok;
  logic [NumParts-1:0][DeficitW-1:0] visit_deficit;
  logic [NumParts-1:0][LevelW-1:0] level;

  // registered grant
  logic grant_valid_q;
  logic grant_keep_q;
  logic [PartW-1:0] grant_part_q;
  entry_t grant_entry_q;
  logic grant_fire;

  for (genvar p = 0; p < NumParts; p++) begin : gen_part
    // A partition whose settings change this cycle sits out one pick, because its bucket may be
    // clamped or enabled at the edge that presents the grant.
    assign committing[p] = commit_hit_q[p];

    assign head_valid[p] = count_q[p] != '0;
    assign head_ready[p] = head_valid[p] && head_done_q[p];
    assign eligible[p] = head_ready[p] && !peer_blocked_i[head_q[p].peer] && bucket_ok[p] &&
        !committing[p];

    // DRR compares, one per partition ahead of the pick
    assign visit_deficit[p] = deficit_q[p] + DeficitW'(quantum_q[p]);
    assign keep_ok[p] = deficit_q[p] >= DeficitW'(head_q[p].cost);
    assign visit_ok[p] = visit_deficit[p] >= DeficitW'(head_q[p].cost);

    hsk_token_bucket #(
        .CostW (CostW),
        .FracW (RateFracW),
        .RateW (RateW),
        .BurstW(BurstW)
    ) u_bucket (
        .clk_i,
        .rst_ni,
        .enable_i(bucket_enable_q[p]),
        .rate_i  (rate_q[p]),
        .burst_i (burst_next[p]),
        .cost_i  (head_q[p].cost),
        .take_i  (grant_fire && (grant_part_q == PartW'(p))),
        .ok_o    (bucket_ok[p]),
        .level_o (level[p])
    );
  end

  // -------------------------------------------------------------------------
  // Deficit round-robin pick
  // -------------------------------------------------------------------------

  // The grant leaves from flops, so the pick for the next cycle is made now, once for the case
  // that tx takes the present grant and once for the case that it does not. Only the handshake
  // selects between them at the end of the cycle.

  // Round-robin choice: the lowest set bit after a position, wrapping to the lowest of all. Both
  // halves go through one prefix OR tree, so no wide select waits for a test of the upper half,
  // and a priority loop would be a chain of 64 muxes. The one-hot result selects the head flops
  // directly, and its index is encoded alongside.
  function automatic logic [NumParts-1:0] after_onehot(input logic [NumParts-1:0] bits,
                                                       input logic [NumParts-1:0] after);
    logic [2*NumParts-1:0] both;
    logic [2*NumParts-1:0] below;
    logic [2*NumParts-1:0] first;
    both  = {bits, bits & after};
    below = both << 1;
    for (int shift = 1; shift < 2 * NumParts; shift *= 2) below |= below << shift;
    first = both & ~below;
    return first[NumParts-1:0] | first[2*NumParts-1:NumParts];
  endfunction

  function automatic logic [PartW-1:0] index_of(input logic [NumParts-1:0] onehot);
    logic [PartW-1:0] index;
    index = '0;
    for (int i = 0; i < NumParts; i++) begin
      if (onehot[i]) index |= PartW'(i);
    end
    return index;
  endfunction

  // The select is written as a balanced OR tree. Written as a running OR it was built as a chain
  // of about a dozen AND-OR cells at the end of the pick.
  function automatic entry_t select_head(input logic [NumParts-1:0] onehot,
                                         input entry_t heads[NumParts]);
    entry_t tree[2*NumParts];
    tree[0] = '0;
    for (int i = 0; i < NumParts; i++) tree[NumParts+i] = onehot[i] ? heads[i] : '0;
    for (int i = NumParts - 1; i >= 1; i--) tree[i] = tree[2*i] | tree[2*i+1];
    return tree[1];
  endfunction

  logic [NumParts-1:0] after_turn;
  logic keep;
  logic found;
  logic [NumParts-1:0] next_onehot;
  logic [PartW-1:0] next;
  logic [NumParts-1:0] pick_onehot;
  logic move;
  logic pass;
  logic [PartW-1:0] pick;
  logic pick_valid;

  assign after_turn = ({NumParts{1'b1}} << turn_q) << 1;

  // Without a handshake: the search runs over the partitions after the turn first and wraps to
  // the turn itself last, so a lone partition short of deficit gets its next quantum.
  assign found = |eligible;
  assign next_onehot = after_onehot(eligible, after_turn);
  assign next = index_of(next_onehot);

  assign keep = eligible[turn_q] && keep_ok[turn_q];
  assign move = !keep && found;
  assign pick = keep ? turn_q : next;
  assign pick_onehot = keep ? NumParts'(1) << turn_q : next_onehot;
  assign pick_valid = keep || (move && |(visit_ok & next_onehot));

  // A move that cannot afford its head passes the turn on and grants nothing. The pass is
  // registered and takes effect in the next cycle, which offers nothing either, so the deficits
  // stay off the end of the search.
  logic pass_pending_q;
  logic pass_zero_q;
  logic [PartW-1:0] pass_from_q;
  logic [PartW-1:0] pass_to_q;

  assign pass = move && !(|(visit_ok & next_onehot)) && !pass_pending_q;

  // With a handshake: the granted partition holds the turn and may go on with its second entry,
  // judged against its bucket and deficit after this charge. Otherwise the search runs from the
  // granted partition as above, but without it. When no other partition is eligible, the round
  // comes straight back, so the granted partition is offered its second entry with its next
  // quantum, as a move to itself. Without that, a lone partition would miss a cycle whenever it
  // ran out of deficit.
  logic [CostW:0] pair_cost;
  logic [DeficitW-1:0] grant_deficit;
  logic [DeficitW:0] grant_wrap_deficit;
  logic [NumParts-1:0][DeficitW:0] wrap_deficit;
  logic cont_wrap;
  logic cont_done;
  logic cont_bucket_ok;
  logic cont_ready;
  logic cont_valid;
  logic [NumParts-1:0] grant_onehot;
  logic [NumParts-1:0] after_grant;
  logic [NumParts-1:0] other_eligible;
  logic [NumParts-1:0] other_onehot;
  logic [PartW-1:0] other_next;
  logic other_move;
  logic cont_pick_valid;
  logic cont_pass;

  assign pair_cost = (CostW + 1)'(head_q[grant_part_q].cost) +
      (CostW + 1)'(second_q[grant_part_q].cost);
  assign grant_deficit = grant_keep_q ? deficit_q[grant_part_q] : visit_deficit[grant_part_q];

  // one quantum on top of the grant's deficit, added per partition ahead of the select
  for (genvar p = 0; p < NumParts; p++) begin : gen_wrap
    assign wrap_deficit[p] = (DeficitW + 1)'(visit_deficit[p]) + (DeficitW + 1)'(quantum_q[p]);
  end

  assign grant_wrap_deficit = grant_keep_q ? (DeficitW + 1)'(visit_deficit[grant_part_q]) :
      wrap_deficit[grant_part_q];
  assign cont_done = second_done_q[grant_part_q] || wdone_now(
      second_q[grant_part_q].qid, wdone_valid_i, wdone_wtag_i
  );

  // The level is compared before this cycle's refill, which can only leave it short.
  assign cont_bucket_ok = bucket_holds(
      bucket_enable_q[grant_part_q], level[grant_part_q][LevelW-1:RateFracW], pair_cost
  );

  assign cont_ready = count_q[grant_part_q] >= CountW'(2) && cont_done &&
      !peer_blocked_i[second_q[grant_part_q].peer] && cont_bucket_ok && !committing[grant_part_q];
  assign cont_valid = cont_ready && (grant_deficit >= DeficitW'(pair_cost));

  assign grant_onehot = NumParts'(1) << grant_part_q;
  assign after_grant = ({NumParts{1'b1}} << grant_part_q) << 1;
  assign other_eligible = eligible & ~grant_onehot;
  assign other_onehot = after_onehot(other_eligible, after_grant);
  assign other_next = index_of(other_onehot);

  assign other_move = !cont_valid && (other_eligible != '0);
  assign cont_wrap = cont_ready && !cont_valid && (other_eligible == '0) &&
      (grant_wrap_deficit >= (DeficitW + 1)'(pair_cost));
  assign cont_pick_valid = cont_valid || cont_wrap || (other_move && |(visit_ok & other_onehot));
  assign cont_pass = other_move && !(|(visit_ok & other_onehot));

  assign grant_fire = grant_valid_q && grant_ready_i;

  // Into an idle shaper, a request is offered in the cycle after its enqueue rather than a cycle
  // later from the head flops. Idle means no grant offered, no pass and no eligible partition,
  // and the request's own queue empty, so the pick would have found it alone. Its checks (bucket,
  // deficit, peer) are made on the incoming entry, against the same state the pick would use.
  logic enq_alone;
  logic enq_bucket_ok;
  logic enq_keep;
  logic enq_affordable;
  logic enq_bypass;

  assign enq_alone = !grant_valid_q && !pass_pending_q && (eligible == '0) &&
      (count_q[enq_i.part] == '0) && !committing[enq_i.part];
  assign enq_bucket_ok = bucket_holds(
      bucket_enable_q[enq_i.part],
      level[enq_i.part][LevelW-1:RateFracW],
      (CostW + 1)'(enq_entry.cost)
  );
  assign enq_keep = (enq_i.part == turn_q) && (deficit_q[enq_i.part] >= DeficitW'(enq_entry.cost));
  assign enq_affordable = enq_keep || (visit_deficit[enq_i.part] >= DeficitW'(enq_entry.cost));
  assign enq_bypass = enq_fire && enq_alone && enq_done && !peer_blocked_i[enq_i.peer] &&
      enq_bucket_ok && enq_affordable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_keep_q  <= 1'b0;
      grant_part_q  <= '0;
      grant_entry_q <= '0;
    end else if (grant_fire) begin
      grant_valid_q <= cont_pick_valid;
      grant_keep_q <= cont_valid;
      grant_part_q <= (cont_valid || cont_wrap) ? grant_part_q : other_next;
      grant_entry_q <= (cont_valid || cont_wrap) ? second_q[grant_part_q] : select_head(
          other_onehot, head_q
      );
    end else if (enq_bypass) begin
      grant_valid_q <= 1'b1;
      grant_keep_q  <= enq_keep;
      grant_part_q  <= enq_i.part;
      grant_entry_q <= enq_entry;
    end else begin
      grant_valid_q <= pick_valid && !pass_pending_q;
      grant_keep_q  <= keep;
      grant_part_q  <= pick;
      grant_entry_q <= select_head(pick_onehot, head_q);
    end
  end

  assign grant_valid_o = grant_valid_q;

  always_comb begin
    grant_o = '0;
    grant_o.qid = grant_entry_q.qid;
    grant_o.kind = grant_entry_q.kind;
    grant_o.part = grant_part_q;
    grant_o.peer = grant_entry_q.peer;
    grant_o.req_slots = grant_entry_q.req_slots;
  end

  // deficit and turn
  always_comb begin
    for (int p = 0; p < NumParts; p++) deficit_d[p] = deficit_q[p];
    turn_d = turn_q;

    if (grant_fire) begin
      if (grant_keep_q) begin
        deficit_d[grant_part_q] = deficit_q[grant_part_q] - DeficitW'(grant_entry_q.cost);
      end else begin
        if (!eligible[turn_q]) deficit_d[turn_q] = '0;
        deficit_d[grant_part_q] = visit_deficit[grant_part_q] - DeficitW'(grant_entry_q.cost);
        turn_d = grant_part_q;
      end

    end

    if (pass_pending_q) begin
      if (pass_zero_q) deficit_d[pass_from_q] = '0;
      deficit_d[pass_to_q] = visit_deficit[pass_to_q];
      turn_d = pass_to_q;
    end
  end

  // After a handshake the turn passes on from the granted partition, which keeps what is left of
  // its deficit only while its next entry could go.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_pending_q <= 1'b0;
      pass_zero_q <= 1'b0;
      pass_from_q <= '0;
      pass_to_q <= '0;
    end else if (grant_fire) begin
      pass_pending_q <= cont_pass;
      pass_zero_q <= !cont_ready;
      pass_from_q <= grant_part_q;
      pass_to_q <= other_next;
    end else begin
      pass_pending_q <= pass;
      pass_zero_q <= !eligible[turn_q];
      pass_from_q <= turn_q;
      pass_to_q <= next;
    end
  end

  // -------------------------------------------------------------------------
  // List update
  // -------------------------------------------------------------------------

  // refill of the granted partition from its third entry
  logic [QidW-1:0] refill_qid;
  entry_t refill_entry;
  logic refill_done;
  logic [QidW-1:0] refill_next;

  always_comb begin
    wr_info_t wr_info;
    rd_info_t rd_info;
    wr_info = '0;
    rd_info = '0;
    refill_qid = third_q[grant_part_q];
    refill_entry.qid = refill_qid;
    if (is_read_qid(refill_qid)) begin
      rd_info = rd_info_q[rtag_of(refill_qid)];
      refill_entry.kind = ReqRead;
      refill_entry.peer = rd_info.peer;
      refill_entry.req_slots = 4'd1;
      refill_entry.cost = charge(4'd1, rd_info.rsp_slots);
      refill_next = rd_next_q[rtag_of(refill_qid)];
      refill_done = 1'b1;
    end else begin
      wr_info = wr_info_q[refill_qid[WrTagW-1:0]];
      refill_entry.kind = wr_info.atomic ? ReqAtomic : ReqWrite;
      refill_entry.peer = wr_info.peer;
      refill_entry.req_slots = wr_info.req_slots;
      refill_entry.cost = charge(wr_info.req_slots, wr_info.rsp_slots);
      refill_next = wr_next_q[refill_qid[WrTagW-1:0]];
      refill_done = wdone_q[refill_qid[WrTagW-1:0]] ||
          wdone_now(refill_qid, wdone_valid_i, wdone_wtag_i);
    end
  end

  // Each list first shifts by the grant, then takes the new entry at the first free position.
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic granted;
      logic enqueued;
      logic [CountW-1:0] remaining;

      granted  = grant_fire && (grant_part_q == PartW'(p));
      enqueued = enq_fire && (enq_i.part == PartW'(p));

      // shift
      if (granted) begin
        head_d[p] = second_q[p];
        head_done_d[p] = second_done_q[p] ||
            wdone_now(second_q[p].qid, wdone_valid_i, wdone_wtag_i);
        second_d[p] = refill_entry;
        second_done_d[p] = refill_done;
        third_d[p] = refill_next;
      end else begin
        head_d[p] = head_q[p];
        head_done_d[p] = head_done_q[p] || wdone_now(head_q[p].qid, wdone_valid_i, wdone_wtag_i);
        second_d[p] = second_q[p];
        second_done_d[p] = second_done_q[p] ||
            wdone_now(second_q[p].qid, wdone_valid_i, wdone_wtag_i);
        third_d[p] = third_q[p];
      end
      remaining = count_q[p] - CountW'(granted);

      // insert
      tail_d[p] = tail_q[p];
      if (enqueued) begin
        tail_d[p] = enq_i.qid;
        case (remaining)
          CountW'(0): begin
            head_d[p] = enq_entry;
            head_done_d[p] = enq_done;
          end
          CountW'(1): begin
            second_d[p] = enq_entry;
            second_done_d[p] = enq_done;
          end
          CountW'(2): third_d[p] = enq_i.qid;
          default: ;
        endcase
      end

      count_d[p] = remaining + CountW'(enqueued);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        count_q[p] <= '0;
        tail_q[p] <= '0;
        head_q[p] <= '0;
        second_q[p] <= '0;
        third_q[p] <= '0;
        deficit_q[p] <= '0;
      end
      head_done_q <= '0;
      second_done_q <= '0;
      turn_q <= PartW'(NumParts - 1);
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        count_q[p] <= count_d[p];
        tail_q[p] <= tail_d[p];
        head_q[p] <= head_d[p];
        second_q[p] <= second_d[p];
        third_q[p] <= third_d[p];
        deficit_q[p] <= deficit_d[p];
      end
      head_done_q <= head_done_d;
      second_done_q <= second_done_d;
      turn_q <= turn_d;
    end
  end

  // links and per-tag info
  logic link_write;
  logic [QidW-1:0] link_from;

  // Only entries from the fourth on are reached through a link, so only they are linked.
  assign link_from  = tail_q[enq_i.part];
  assign link_write = enq_fire && (count_q[enq_i.part] >= CountW'(3));

  always_ff @(posedge clk_i) begin
    if (link_write) begin
      if (is_read_qid(link_from)) rd_next_q[rtag_of(link_from)] <= enq_i.qid;
      else wr_next_q[link_from[WrTagW-1:0]] <= enq_i.qid;
    end
    if (enq_fire) begin
      if (is_read_qid(enq_i.qid)) begin
        rd_info_q[rtag_of(enq_i.qid)] <= '{peer: enq_i.peer, rsp_slots: enq_i.rsp_slots};
      end else begin
        wr_info_q[enq_i.qid[WrTagW-1:0]] <= '{
            atomic: enq_i.kind == ReqAtomic,
            peer: enq_i.peer,
            req_slots: enq_i.req_slots,
            rsp_slots: enq_i.rsp_slots
        };
      end
    end
  end

  // write data complete, per write tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdone_q <= '0;
    end else begin
      if (wdone_valid_i) wdone_q[wdone_wtag_i] <= 1'b1;
      if (grant_fire && (grant_o.kind != ReqRead)) wdone_q[grant_o.qid[WrTagW-1:0]] <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Peers that tx should bring into session
  // -------------------------------------------------------------------------

  logic [MaxPeers-1:0] wanted_d;

  always_comb begin
    wanted_d = '0;
    for (int p = 0; p < NumParts; p++) begin
      if (head_ready[p]) wanted_d[head_q[p].peer] = 1'b1;
    end
    wanted_d &= peer_blocked_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_wanted_o <= '0;
    end else begin
      peer_wanted_o <= wanted_d;
    end
  end

  // The source ACL is checked in ingress, where the peer is known a cycle before the enqueue, and a
  // denied request never reaches us. Tx reports its own local errors.
  assign lerr_valid_o  = 1'b0;
  assign lerr_o        = '0;
  assign fault_valid_o = 1'b0;
  assign fault_o       = '0;

`ifndef SYNTHESIS
  // queue membership shadow
  logic [NumQids-1:0] queued_q;
  int unsigned queued_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      queued_total_q <= 0;
    end else begin
      if (enq_fire) queued_q[enq_i.qid] <= 1'b1;
      if (grant_fire) queued_q[grant_o.qid] <= 1'b0;
      queued_total_q <= queued_total_q + 32'(enq_fire) - 32'(grant_fire);
    end
  end

  int unsigned count_sum;

  always_comb begin
    count_sum = 0;
    for (int p = 0; p < NumParts; p++) count_sum += int'(count_q[p]);
  end

  a_enq_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_fire |-> !queued_q[enq_i.qid]);
  a_enq_part_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> int'(enq_i.part) < NumParts);
  a_enq_kind_matches_qid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> is_read_qid(
      enq_i.qid
  ) == (enq_i.kind == ReqRead));
  a_wdone_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wdone_valid_i |-> !wdone_q[wdone_wtag_i]);

  a_grant_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> queued_q[grant_o.qid]);
  a_grant_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o |-> head_valid[grant_part_q] && grant_entry_q == head_q[grant_part_q]);
  a_grant_write_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && grant_o.kind != ReqRead |-> wdone_q[grant_o.qid[WrTagW-1:0]]);
  a_grant_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> bucket_ok[grant_part_q]);
  a_grant_deficit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o |-> (grant_keep_q ? deficit_q[grant_part_q] : visit_deficit[grant_part_q]) >=
          DeficitW'(grant_entry_q.cost));
  a_pass_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_pending_q |-> !grant_valid_o);
  a_grant_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && grant_keep_q |-> grant_part_q == turn_q);

  // The pick sees the blocked peers of the cycle before it is presented. tx checks them again.
  logic [MaxPeers-1:0] blocked_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) blocked_seen_q <= '1;
    else blocked_seen_q <= peer_blocked_i;
  end

  a_grant_peer_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o |-> !blocked_seen_q[grant_o.peer]);

  a_counts_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_sum == queued_total_q);
  a_membership_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(queued_q) == queued_total_q);

  for (genvar p = 0; p < NumParts; p++) begin : gen_list_checks
    a_head_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[p] != '0 |-> queued_q[head_q[p].qid]);
    a_second_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[p] >= CountW'(2) |-> queued_q[second_q[p].qid] && second_q[p].qid != head_q[p].qid);
    a_third_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[p] >= CountW'(3) |-> queued_q[third_q[p]] && third_q[p] != second_q[p].qid);
    a_tail_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[p] != '0 |-> queued_q[tail_q[p]]);
  end
`endif

endmodule
