// Response lane against its mutant copy, from one power-up state through reset
module hsk_rx_elem_miter
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       item_valid_i,
    input rx_rsp_item_t                               item_i,
    input logic         [MaxPeers-1:0][ResetGenW-1:0] reset_gen_i,
    input logic                                       rsp_hdr_ok_i,
    input logic                                       rsp_busy_i
);

  typedef struct packed {
    logic item_ready;
    logic rsp_hdr_valid;
    cpl_rsp_t rsp_hdr;
    logic rsp_fend_valid;
    logic rsp_fend_accept;
    logic rsp_begin;
    logic [RspTagW-1:0] rsp_tag;
    logic resolve_valid;
    logic [ElemIdxW-1:0] resolve_idx;
    logic resolve_ok;
    logic [RdTagW-1:0] resolve_rtag;
    logic resolve_all;
    logic [RingBeatsW-1:0] ring_beats;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  hsk_rx_elem u_gold (
      .clk_i,
      .rst_ni,
      .item_valid_i,
      .item_i,
      .item_ready_o     (gold.item_ready),
      .reset_gen_i,
      .rsp_hdr_valid_o  (gold.rsp_hdr_valid),
      .rsp_hdr_o        (gold.rsp_hdr),
      .rsp_hdr_ok_i,
      .rsp_fend_valid_o (gold.rsp_fend_valid),
      .rsp_fend_accept_o(gold.rsp_fend_accept),
      .rsp_begin_o      (gold.rsp_begin),
      .rsp_tag_o        (gold.rsp_tag),
      .resolve_valid_o  (gold.resolve_valid),
      .resolve_idx_o    (gold.resolve_idx),
      .resolve_ok_o     (gold.resolve_ok),
      .resolve_rtag_o   (gold.resolve_rtag),
      .resolve_all_o    (gold.resolve_all),
      .ring_beats_o     (gold.ring_beats),
      .rsp_busy_i
  );

  hsk_rx_elem_mutant u_mutant (
      .clk_i,
      .rst_ni,
      .item_valid_i,
      .item_i,
      .item_ready_o     (mutant.item_ready),
      .reset_gen_i,
      .rsp_hdr_valid_o  (mutant.rsp_hdr_valid),
      .rsp_hdr_o        (mutant.rsp_hdr),
      .rsp_hdr_ok_i,
      .rsp_fend_valid_o (mutant.rsp_fend_valid),
      .rsp_fend_accept_o(mutant.rsp_fend_accept),
      .rsp_begin_o      (mutant.rsp_begin),
      .rsp_tag_o        (mutant.rsp_tag),
      .resolve_valid_o  (mutant.resolve_valid),
      .resolve_idx_o    (mutant.resolve_idx),
      .resolve_ok_o     (mutant.resolve_ok),
      .resolve_rtag_o   (mutant.resolve_rtag),
      .resolve_all_o    (mutant.resolve_all),
      .ring_beats_o     (mutant.ring_beats),
      .rsp_busy_i
  );

  // Both copies start in reset. Only the registers without a reset in either copy power up
  // alike, so the mutant's register keeps a power-up value of the solver's choice.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  logic same_state;
  logic same_wait_source;

  assign same_state = (u_gold.p1_valid_q == u_mutant.p1_valid_q) &&
      (u_gold.p2_valid_q == u_mutant.p2_valid_q) && (u_gold.p2_sent_q == u_mutant.p2_sent_q) &&
      (u_gold.p1_q == u_mutant.p1_q) && (u_gold.p2_q == u_mutant.p2_q) &&
      (u_gold.rsp_wait_q == u_mutant.rsp_wait_q) && (u_gold.rsp_tag_o == u_mutant.rsp_tag_o) &&
      (u_gold.wait_gen_q == u_mutant.wait_gen_q) &&
      (u_gold.wait_accept_q == u_mutant.wait_accept_q);
  assign same_wait_source = u_gold.wait_src_q == u_mutant.wait_src_q;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume ((u_gold.p1_q == u_mutant.p1_q) && (u_gold.p2_q == u_mutant.p2_q));
    end else begin
      assert (gold == mutant);

      // induction helpers: the copies differ at most in the source of a wait that is not accepted
      assert (same_state);
      if (u_gold.wait_accept_q) assert (same_wait_source);
    end
  end

endmodule
