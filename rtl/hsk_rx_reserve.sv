// Reservations of one beat's request elements against the target's free counts. We keep our own
// count of what the frame stage has reserved and the lanes have not pushed yet, because the target
// only counts an element when it arrives. Lane by lane, an element passes when it and the elements
// before it in the beat still fit, and nothing after the first failure or bad CRC of a frame passes.
module hsk_rx_reserve
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // elements of the beat in the frame stage
    input  logic       [SlotsPerBeat-1:0]                    is_req_i,
    input  logic       [SlotsPerBeat-1:0]                    crc_bad_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind, bytes and landing lines count here
    input  rx_elem_t   [SlotsPerBeat-1:0]                    elem_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [       PeerW-1:0]                    src_i,
    input  logic                                             admit_i,
    input  logic                                             bad_before_i,
    // target's counts
    // verilator lint_off UNUSEDSIGNAL
    // frame numbers are checked in the frame stage
    input  tgt_rsv_t                                         rsv_i,
    // verilator lint_on UNUSEDSIGNAL
    input  tgt_claim_t                                       claim_i,
    // pushes to the target
    input  logic                                             rd_push_i,
    input  line_mask_t                                       rd_push_lines_i,
    input  logic                                             wr_push_i,
    input  logic                                             wr_push_atomic_i,
    input  line_mask_t                                       wr_push_lines_i,
    // result
    output logic       [SlotsPerBeat-1:0]                    reserve_o,
    output logic       [SlotsPerBeat-1:0]                    bad_through_o,
    output logic                                             refused_o,
    output logic       [SlotsPerBeat-1:0][LinesPerBlock-1:0] unit_need_o
);

  localparam int unsigned NumRes = 6;
  localparam int unsigned ResW = 10;
  localparam int unsigned BeatCountW = $clog2(SlotsPerBeat + 1);

  // resources, in the order of the needs vector
  localparam int unsigned ResEntry = 0;
  localparam int unsigned ResUnit = 1;
  localparam int unsigned ResHazard = 2;
  localparam int unsigned ResRdQueue = 3;
  localparam int unsigned ResWrQueue = 4;
  localparam int unsigned ResUnitHigh = 5;

  // A read takes a response unit in each 128-byte line it touches, and an atomic one in each line.
  function automatic logic [NumRes-1:0] needs(input elem_kind_e kind, input line_mask_t lines);
    logic [NumRes-1:0] unit_need;
    unit_need = NumRes'(lines[0]) << ResUnit | NumRes'(lines[1]) << ResUnitHigh;
    unique case (kind)
      ElemRdReq: return NumRes'(1 << ResEntry | 1 << ResRdQueue) | unit_need;
      ElemWrReq: return NumRes'(1 << ResEntry | 1 << ResHazard | 1 << ResWrQueue);
      ElemAtReq:
      return NumRes'(1 << ResEntry | 1 << ResUnit | 1 << ResHazard | 1 << ResWrQueue | 1 << ResUnitHigh);
      default: return '0;
    endcase
  endfunction

  // free counts
  logic [NumRes-1:0][ResW-1:0] held_q;
  logic [1:0][NumRes-1:0][ResW-1:0] free_count;
  logic [1:0][NumRes-1:0][2**BeatCountW-1:0] fits_count;
  logic use_claim;

  // the counts of the target and those it leaves to other sources while it holds a claim
  always_comb begin
    free_count[0][ResEntry] = ResW'(rsv_i.rsp_entries);
    free_count[0][ResUnit] = ResW'(rsv_i.rsp_units[0]);
    free_count[0][ResUnitHigh] = ResW'(rsv_i.rsp_units[1]);
    free_count[0][ResHazard] = ResW'(rsv_i.hazards);
    free_count[0][ResRdQueue] = ResW'(rsv_i.rd_queue);
    free_count[0][ResWrQueue] = ResW'(rsv_i.wr_queue);
    free_count[1][ResEntry] = ResW'(claim_i.rsp_entries);
    free_count[1][ResUnit] = ResW'(claim_i.rsp_units[0]);
    free_count[1][ResUnitHigh] = ResW'(claim_i.rsp_units[1]);
    free_count[1][ResHazard] = ResW'(claim_i.hazards);
    free_count[1][ResRdQueue] = ResW'(claim_i.rd_queue);
    free_count[1][ResWrQueue] = ResW'(claim_i.wr_queue);
    // the target's queues are never deeper than the lanes, but the lanes must not overflow if it
    // reports more
    for (int v = 0; v < 2; v++) begin
      if (int'(free_count[v][ResRdQueue]) > Cfg.RdElemDepth) begin
        free_count[v][ResRdQueue] = ResW'(Cfg.RdElemDepth);
      end
      if (int'(free_count[v][ResWrQueue]) > Cfg.WrElemDepth) begin
        free_count[v][ResWrQueue] = ResW'(Cfg.WrElemDepth);
      end
    end
  end

  // Both sets of counts are compared, and the frame's source picks among the lane results, which
  // keeps the source compare and its fan-out off the front of the reservation path. Entry 0 is tied
  // high and the entries past a whole beat low, so the count of a beat indexes the table without a
  // range check.
  always_comb begin
    fits_count = '0;
    for (int v = 0; v < 2; v++) begin
      for (int r = 0; r < NumRes; r++) begin
        fits_count[v][r][0] = 1'b1;
        for (int k = 1; k <= SlotsPerBeat; k++) begin
          fits_count[v][r][k] = ({1'b0, free_count[v][r]} >= {1'b0, held_q[r]} + (ResW + 1)'(k));
        end
      end
    end
  end

  assign use_claim = claim_i.valid && (claim_i.src != src_i);

  // needs of each lane and of the lanes up to it
  logic [SlotsPerBeat-1:0][NumRes-1:0] need;
  logic [SlotsPerBeat-1:0][NumRes-1:0][BeatCountW-1:0] need_through;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      need[j] = is_req_i[j] ?
          needs(elem_i[j].kind, unit_lines(elem_i[j].first_byte, elem_i[j].last_byte)) : '0;
      unit_need_o[j] = {need[j][ResUnitHigh], need[j][ResUnit]};
    end
    for (int j = 0; j < SlotsPerBeat; j++) begin
      for (int r = 0; r < NumRes; r++) begin
        need_through[j][r] = '0;
        for (int i = 0; i <= j; i++) begin
          need_through[j][r] = need_through[j][r] + BeatCountW'(need[i][r]);
        end
      end
    end
  end

  // Each lane is checked against the needs of the lanes up to it, not against the lanes' verdicts.
  // The counts only grow from lane to lane and a free count that fits k elements fits fewer, so a
  // lane fits exactly when it and every lane before it fit, and no lane waits for the one before.
  logic [SlotsPerBeat-1:0] land_through;
  logic [1:0][SlotsPerBeat-1:0] fits_view;
  logic [SlotsPerBeat-1:0] fits_through;
  logic [SlotsPerBeat-1:0] pass;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      land_through[j]  = 1'b1;
      bad_through_o[j] = bad_before_i;
      for (int i = 0; i <= j; i++) begin
        if (is_req_i[i] && (elem_i[i].line_used != '0) && !elem_i[i].land_ok) begin
          land_through[j] = 1'b0;
        end
        if (crc_bad_i[i]) bad_through_o[j] = 1'b1;
      end
      for (int v = 0; v < 2; v++) begin
        fits_view[v][j] = land_through[j];
        for (int r = 0; r < NumRes; r++) begin
          if (!fits_count[v][r][need_through[j][r]]) fits_view[v][j] = 1'b0;
        end
      end
      fits_through[j] = use_claim ? fits_view[1][j] : fits_view[0][j];
      pass[j] = fits_through[j] && !bad_through_o[j];
    end
  end

  assign reserve_o = is_req_i & pass & {SlotsPerBeat{admit_i}};
  assign refused_o = (is_req_i & ~fits_through) != '0;

  // pushes leave the count in the cycle that the target's count takes them
  logic [NumRes-1:0] rd_pushed;
  logic [NumRes-1:0] wr_pushed;

  always_comb begin
    rd_pushed = rd_push_i ? needs(ElemRdReq, rd_push_lines_i) : '0;
    wr_pushed = '0;
    if (wr_push_i) wr_pushed = needs(wr_push_atomic_i ? ElemAtReq : ElemWrReq, wr_push_lines_i);
  end

  // The needs of the lanes that pass are summed as a tree of narrow adds, and the sum selects among
  // the held counts less the pushes plus each possible sum, formed from flops. The frame's admit
  // waits for the session and stream checks, so it selects last, between that count and the held
  // count less the pushes. The sums are kept as nets because synthesis otherwise folds the selects
  // back into one add after the admit.
  logic [NumRes-1:0][ResW-1:0] held_left;
  (* keep *) logic [NumRes-1:0][2**BeatCountW-1:0][ResW-1:0] held_next;
  logic [NumRes-1:0][BeatCountW-1:0] beat_taken;

  always_comb begin
    for (int r = 0; r < NumRes; r++) begin
      logic [SlotsPerBeat-1:0][BeatCountW-1:0] taken;
      held_left[r] = held_q[r] - ResW'(rd_pushed[r]) - ResW'(wr_pushed[r]);
      // entries past a whole beat repeat the last, so that the sum indexes without a range check
      for (int t = 0; t < 2 ** BeatCountW; t++) begin
        held_next[r][t] = held_left[r] + ResW'((t < SlotsPerBeat) ? t : SlotsPerBeat);
      end
      for (int j = 0; j < SlotsPerBeat; j++) begin
        taken[j] = BeatCountW'(pass[j] && need[j][r]);
      end
      for (int width = 1; width < SlotsPerBeat; width *= 2) begin
        for (int j = 0; j + width < SlotsPerBeat; j += 2 * width) begin
          taken[j] = taken[j] + taken[j+width];
        end
      end
      beat_taken[r] = taken[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int r = 0; r < NumRes; r++) begin
        held_q[r] <= admit_i ? held_next[r][beat_taken[r]] : held_left[r];
      end
    end
  end

`ifndef SYNTHESIS
  a_held_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(held_q[ResRdQueue]) <= Cfg.RdElemDepth && int'(held_q[ResWrQueue]) <= Cfg.WrElemDepth);
  a_reserve_is_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reserve_o & ~is_req_i) == '0);
  a_fits_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((fits_through >> 1) & ~fits_through) == '0);
`endif

endmodule
