// Free pools of the target's response entries: write-class entries and read-class units.
// Each class allocates from the descriptor bank that the pop does not read in this cycle. Write
// entries come from the next free entry of each bank, and read units from two candidate words per
// kind and bank, both found a cycle ahead from the flops so that frees are seen a cycle late and
// an allocation never waits on them.
module hsk_target_rsp_pool
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned WrEntries = Cfg.NumRspEntries - Cfg.NumRspUnits,
    localparam int unsigned NumEntries = 2 ** RspEntryW
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // write class
    input  logic                                          walloc_valid_i,
    output logic                                          walloc_ready_o,
    output logic       [    ClassIdxW-1:0]                walloc_idx_o,
    // read class: data-returning atomics take a whole word, reads the lines they touch
    input  logic                                          atomic_alloc_valid_i,
    output logic                                          atomic_alloc_ready_o,
    input  logic                                          atomic_alloc_wait_i,
    output logic       [     RspUnitW-1:0]                atomic_unit_o,
    input  logic                                          read_alloc_valid_i,
    output logic                                          read_alloc_ready_o,
    input  line_mask_t                                    read_lines_i,
    output logic       [     RspUnitW-1:0]                read_unit_o,
    // descriptor bank read by the pop in this cycle
    input  logic                                          desc_rd_valid_i,
    input  entry_t                                        desc_rd_entry_i,
    // descriptor writes, one per class
    output logic       [              1:0]                desc_we_o,
    output logic       [              1:0]                desc_bank_o,
    output logic       [              1:0][ClassIdxW-1:0] desc_idx_o,
    // frees: an entry popped as dropped, an answer leaving the output, a released unit
    input  logic                                          pop_free_i,
    input  entry_t                                        pop_free_entry_i,
    input  logic                                          out_free_i,
    input  entry_t                                        out_free_entry_i,
    input  logic                                          release_valid_i,
    input  logic       [     RspUnitW-1:0]                release_unit_i,
    output logic       [   NumEntries-1:0]                free_vec_o,
    output logic       [              1:0]                entries_freed_o,
    output logic       [LinesPerBlock-1:0][          1:0] units_freed_o
);

  localparam int unsigned WrIdxW = $clog2(WrEntries);
  localparam int unsigned WrBankDepth = WrEntries / 2;
  localparam int unsigned WordBankDepth = RspWords / 2;
  localparam int unsigned NumTiers = 2;

  // Kinds of unit: one line of a word, or the whole word. The kind arrays have an entry for each
  // value of the 2-bit type, and the one that no kind uses is never ready.
  typedef enum logic [1:0] {
    UnitLine0,
    UnitLine1,
    UnitWhole
  } unit_kind_e;
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindSlots = 4;

  function automatic unit_kind_e kind_of(input line_mask_t lines);
    return lines[0] ? (lines[1] ? UnitWhole : UnitLine0) : UnitLine1;
  endfunction

  function automatic line_mask_t kind_lines(input int unsigned kind);
    return (kind == int'(UnitLine0)) ? 2'b01 : ((kind == int'(UnitLine1)) ? 2'b10 : 2'b11);
  endfunction

  // write class: the next free entry of each descriptor bank
  logic [WrEntries-1:0] wfree_q;
  logic [WrEntries-1:0] wfree_d;
  logic [1:0] wnf_valid_q;
  logic [1:0][WrIdxW-1:0] wnf_q;
  logic [1:0] wother_valid;
  logic [1:0][WrIdxW-1:0] wother;
  logic walloc_fire;

  // read class: free lines of the response data words, and words taken whole
  logic [LinesPerBlock-1:0][RspWords-1:0] line_free_q;
  logic [LinesPerBlock-1:0][RspWords-1:0] line_free_d;
  logic [LinesPerBlock-1:0][RspWords-1:0] line_avail;
  logic [RspWords-1:0] whole_q;
  logic [KindSlots-1:0][1:0] cand_lo_valid_q;
  logic [KindSlots-1:0][1:0][RspWordW-1:0] cand_lo_q;
  logic [KindSlots-1:0][1:0] cand_hi_valid_q;
  logic [KindSlots-1:0][1:0][RspWordW-1:0] cand_hi_q;
  logic atomic_taken_q;
  logic [RspWordW-1:0] atomic_taken_word_q;
  logic last_alloc_q;
  logic [RspWordW-1:0] last_alloc_word_q;
  line_mask_t last_alloc_lines_q;
  logic [KindSlots-1:0] kind_ready;
  logic [KindSlots-1:0] kind_bank;
  logic [KindSlots-1:0][ClassIdxW-1:0] kind_unit;
  unit_kind_e read_kind;
  unit_kind_e ralloc_kind;
  line_mask_t ralloc_lines;
  logic read_fire;
  logic ralloc_fire;

  // Write class
  // The entry comes from the bank that the pop is not reading, or from the bank that has one.
  always_comb begin
    if (desc_rd_valid_i && !desc_rd_entry_i[RspEntryW-1]) desc_bank_o[0] = !desc_rd_entry_i[0];
    else desc_bank_o[0] = !wnf_valid_q[0];
    walloc_ready_o = wnf_valid_q[desc_bank_o[0]];
    desc_idx_o[0]  = ClassIdxW'(wnf_q[desc_bank_o[0]]);
  end

  assign walloc_idx_o = desc_idx_o[0];
  assign walloc_fire  = walloc_valid_i && walloc_ready_o;

  // Read class
  // A candidate word is stale when last cycle's allocation took one of its lines. Of the lowest
  // and the highest candidate at most one can be stale.
  always_comb begin
    kind_ready = '0;
    kind_bank  = '0;
    kind_unit  = '0;
    for (int k = 0; k < KindSlots; k++) begin
      logic [1:0] valid;
      logic [1:0][RspWordW-1:0] word;
      for (int b = 0; b < 2; b++) begin
        logic lo_ok;
        logic hi_ok;
        lo_ok = cand_lo_valid_q[k][b] && !(last_alloc_q && (last_alloc_word_q == cand_lo_q[k][b]) &&
            ((last_alloc_lines_q & kind_lines(k)) != '0));
        hi_ok = cand_hi_valid_q[k][b] && !(last_alloc_q && (last_alloc_word_q == cand_hi_q[k][b]) &&
            ((last_alloc_lines_q & kind_lines(k)) != '0));
        valid[b] = lo_ok || hi_ok;
        word[b] = lo_ok ? cand_lo_q[k][b] : cand_hi_q[k][b];
      end
      if (desc_rd_valid_i && desc_rd_entry_i[RspEntryW-1]) kind_bank[k] = !desc_rd_entry_i[0];
      else kind_bank[k] = !valid[0];
      kind_ready[k] = valid[kind_bank[k]] && (k < NumKinds);
      kind_unit[k]  = {k == int'(UnitLine1), word[kind_bank[k]]};
    end
  end

  assign read_kind = kind_of(read_lines_i);

  // Reads go first unless an atomic lost the last round, so that neither side waits on the other's
  // release decision in the same cycle.
  assign atomic_alloc_ready_o = kind_ready[UnitWhole] && (atomic_alloc_wait_i || !read_alloc_valid_i);
  assign read_alloc_ready_o = kind_ready[read_kind] && !atomic_alloc_wait_i;
  assign read_unit_o = RspUnitW'(kind_unit[read_kind]);
  assign atomic_unit_o = RspUnitW'(kind_unit[UnitWhole]);
  assign read_fire = read_alloc_valid_i && read_alloc_ready_o;
  assign ralloc_fire = atomic_alloc_valid_i || read_fire;
  assign ralloc_kind = atomic_alloc_valid_i ? UnitWhole : read_kind;
  assign ralloc_lines = kind_lines(int'(ralloc_kind));

  assign desc_bank_o[1] = kind_bank[ralloc_kind];
  assign desc_idx_o[1] = kind_unit[ralloc_kind];
  assign desc_we_o = {ralloc_fire, walloc_fire};

  // Frees
  // A unit taken whole frees both lines of its word.
  function automatic logic freed_line(input entry_t entry, input logic line);
    logic [RspWordW-1:0] word;
    word = entry[RspWordW-1:0];
    return (entry[ClassIdxW-1] == line) || (!entry[ClassIdxW-1] && whole_q[word]);
  endfunction

  always_comb begin
    free_vec_o = '0;
    if (pop_free_i) free_vec_o[pop_free_entry_i] = 1'b1;
    if (out_free_i) free_vec_o[out_free_entry_i] = 1'b1;
    if (release_valid_i) free_vec_o[{1'b1, ClassIdxW'(release_unit_i)}] = 1'b1;
  end

  always_comb begin
    entries_freed_o = 2'(pop_free_i && !pop_free_entry_i[RspEntryW-1]) +
        2'(out_free_i && !out_free_entry_i[RspEntryW-1]);
    units_freed_o = '0;
    for (int h = 0; h < LinesPerBlock; h++) begin
      units_freed_o[h] =
          2'(pop_free_i && pop_free_entry_i[RspEntryW-1] && freed_line(pop_free_entry_i, 1'(h))) +
          2'(out_free_i && out_free_entry_i[RspEntryW-1] && freed_line(out_free_entry_i, 1'(h))) +
          2'(release_valid_i && freed_line({1'b1, ClassIdxW'(release_unit_i)}, 1'(h)));
    end
  end

  // Write pool
  always_comb begin
    wfree_d = wfree_q | free_vec_o[WrEntries-1:0];
    if (walloc_fire) wfree_d[WrIdxW'(desc_idx_o[0])] = 1'b0;
    for (int b = 0; b < 2; b++) begin
      wother_valid[b] = 1'b0;
      wother[b] = '0;
      for (int i = WrBankDepth - 1; i >= 0; i--) begin
        logic [WrIdxW-1:0] idx;
        idx = WrIdxW'(2 * i + b);
        if (wfree_q[idx] && !(wnf_valid_q[b] && (wnf_q[b] == idx))) begin
          wother_valid[b] = 1'b1;
          wother[b] = idx;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wfree_q <= '1;
      wnf_valid_q <= '0;
      wnf_q <= '0;
    end else begin
      wfree_q <= wfree_d;
      for (int b = 0; b < 2; b++) begin
        if ((walloc_fire && (desc_bank_o[0] == 1'(b))) || !wnf_valid_q[b]) begin
          wnf_valid_q[b] <= wother_valid[b];
          wnf_q[b] <= wother[b];
        end
      end
    end
  end

  // Unit pool
  // Read units are candidates a cycle ahead: for each kind and bank the best and the worst word with
  // the lines free, found from the flops, so that last cycle's allocation can take at most one of
  // them. A one-line unit goes first into a word whose other unit is taken, and only then into a
  // free word, which keeps whole words for reads of both lines.
  function automatic logic [1:0] word_tier(input line_mask_t lines,
                                           input logic [RspWordW-1:0] word);
    logic mine;
    logic other;
    if (lines == 2'b11) return (line_avail[0][word] && line_avail[1][word]) ? 2'd0 : 2'd3;
    mine  = lines[0] ? line_avail[0][word] : line_avail[1][word];
    other = lines[0] ? line_avail[1][word] : line_avail[0][word];
    if (!mine) return 2'd3;
    return other ? 2'd1 : 2'd0;
  endfunction

  // An atomic's unit leaves the free flags a cycle late, which keeps the write side's release out
  // of them. The candidates see it at once through the register.
  always_comb begin
    line_avail = line_free_q;
    if (atomic_taken_q) begin
      for (int h = 0; h < LinesPerBlock; h++) line_avail[h][atomic_taken_word_q] = 1'b0;
    end
  end

  always_comb begin
    line_free_d = line_avail;
    for (int w = 0; w < RspWords; w++) begin
      for (int h = 0; h < LinesPerBlock; h++) begin
        if (free_vec_o[(1<<ClassIdxW)+h*RspWords+w]) line_free_d[h][w] = 1'b1;
      end
      if (free_vec_o[(1<<ClassIdxW)+w] && whole_q[w]) line_free_d[1][w] = 1'b1;
    end
    for (int h = 0; h < LinesPerBlock; h++) begin
      if (read_fire && read_lines_i[h]) begin
        line_free_d[h][kind_unit[read_kind][RspWordW-1:0]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_free_q <= '1;
      whole_q <= '0;
      cand_lo_valid_q <= '0;
      cand_lo_q <= '0;
      cand_hi_valid_q <= '0;
      cand_hi_q <= '0;
      last_alloc_q <= 1'b0;
      last_alloc_word_q <= '0;
      last_alloc_lines_q <= '0;
      atomic_taken_q <= 1'b0;
      atomic_taken_word_q <= '0;
    end else begin
      atomic_taken_q <= atomic_alloc_valid_i;
      atomic_taken_word_q <= kind_unit[UnitWhole][RspWordW-1:0];
      line_free_q <= line_free_d;
      for (int w = 0; w < RspWords; w++) begin
        if (free_vec_o[(1<<ClassIdxW)+w]) whole_q[w] <= 1'b0;
      end
      if (read_fire && (read_kind == UnitWhole))
        whole_q[kind_unit[read_kind][RspWordW-1:0]] <= 1'b1;
      if (atomic_taken_q) whole_q[atomic_taken_word_q] <= 1'b1;
      last_alloc_q <= ralloc_fire;
      last_alloc_word_q <= desc_idx_o[1][RspWordW-1:0];
      last_alloc_lines_q <= ralloc_lines;
      for (int k = 0; k < NumKinds; k++) begin
        for (int b = 0; b < 2; b++) begin
          logic lo_valid;
          logic hi_valid;
          logic [RspWordW-1:0] lo;
          logic [RspWordW-1:0] hi;
          line_mask_t lines;
          lines = kind_lines(k);
          lo_valid = 1'b0;
          hi_valid = 1'b0;
          lo = '0;
          hi = '0;
          // the lowest and highest word of each tier, then the best two words
          for (int t = NumTiers - 1; t >= 0; t--) begin
            logic t_valid;
            logic [RspWordW-1:0] t_lo;
            logic [RspWordW-1:0] t_hi;
            t_valid = 1'b0;
            t_lo = '0;
            t_hi = '0;
            for (int i = WordBankDepth - 1; i >= 0; i--) begin
              if (word_tier(lines, RspWordW'(2 * i + b)) == 2'(t)) begin
                t_valid = 1'b1;
                t_lo = RspWordW'(2 * i + b);
              end
            end
            for (int i = 0; i < WordBankDepth; i++) begin
              if (word_tier(lines, RspWordW'(2 * i + b)) == 2'(t)) t_hi = RspWordW'(2 * i + b);
            end
            if (t_valid) begin
              hi_valid = lo_valid || (t_hi != t_lo);
              hi = lo_valid ? lo : t_hi;
              if (lo_valid && (t_hi != t_lo)) hi = t_hi;
              lo_valid = 1'b1;
              lo = t_lo;
            end
          end
          cand_lo_valid_q[k][b] <= lo_valid;
          cand_lo_q[k][b] <= lo;
          cand_hi_valid_q[k][b] <= hi_valid && (hi != lo);
          cand_hi_q[k][b] <= hi;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_unit_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(atomic_alloc_valid_i && read_fire));

  a_alloc_lines_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ralloc_fire |-> (!ralloc_lines[0] || line_avail[0][desc_idx_o[1][RspWordW-1:0]]) &&
                      (!ralloc_lines[1] || line_avail[1][desc_idx_o[1][RspWordW-1:0]]))
  else $error("hsk_target_rsp_pool: response unit allocated over a line in use");

  a_read_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_alloc_valid_i |-> read_lines_i != '0);
`endif

endmodule
