// Response lane: takes one item of a response frame a cycle, sends taken headers to complete and
// hands complete's answers to the data writer. A frame's end waits until its data has been written,
// and items of the next response frame wait behind it, so complete sees the headers of one frame
// followed by that frame's end. The frame was already decided in the frame stage. If its peer's
// streams were reset since, its remaining headers are not sent and it ends refused.
module hsk_rx_elem
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // items
    input  logic                                         item_valid_i,
    input  rx_rsp_item_t                                 item_i,
    output logic                                         item_ready_o,
    input  logic         [  MaxPeers-1:0][ResetGenW-1:0] reset_gen_i,
    // response headers to complete
    output logic                                         rsp_hdr_valid_o,
    output cpl_rsp_t                                     rsp_hdr_o,
    input  logic                                         rsp_hdr_ok_i,
    output logic                                         rsp_fend_valid_o,
    output logic                                         rsp_fend_accept_o,
    // response data writer
    output logic                                         rsp_begin_o,
    output logic         [   RspTagW-1:0]                rsp_tag_o,
    output logic                                         resolve_valid_o,
    output logic         [  ElemIdxW-1:0]                resolve_idx_o,
    output logic                                         resolve_ok_o,
    output logic         [    RdTagW-1:0]                resolve_rtag_o,
    output logic                                         resolve_all_o,
    output logic         [RingBeatsW-1:0]                ring_beats_o,
    input  logic                                         rsp_busy_i
);

  logic p1_valid_q;
  rx_rsp_item_t p1_q;
  logic p2_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the second stage reads only the end and the data writer's fields
  rx_rsp_item_t p2_q;
  // verilator lint_on UNUSEDSIGNAL
  logic p2_sent_q;
  logic rsp_wait_q;
  logic p2_end;
  logic end_now;
  logic rsp_done;
  logic p1_block;
  logic p1_hold;
  logic p1_go;
  logic issue;

  // A frame ends straight from the second stage once its data has left the ring, and otherwise
  // waits. The next frame's first item is held in the first stage until then, so that complete
  // sees its header in or after the cycle of the previous frame's end.
  assign p2_end = p2_valid_q && p2_q.is_end;
  assign end_now = p2_end && !rsp_busy_i;
  assign rsp_done = rsp_wait_q && !rsp_busy_i;
  assign p1_block = (p2_end && !end_now) || (rsp_wait_q && !rsp_done);
  assign p1_hold = p1_valid_q && p1_block;
  assign p1_go = p1_valid_q && !p1_block;
  assign issue = item_valid_i && !p1_hold;
  assign item_ready_o = !p1_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_sent_q  <= 1'b0;
    end else begin
      p1_valid_q <= p1_hold || issue;
      p2_valid_q <= p1_go;
      p2_sent_q  <= rsp_hdr_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) p1_q <= item_i;
    if (p1_go) p2_q <= p1_q;
  end

  // Headers
  logic p1_live;

  assign p1_live = (reset_gen_i[p1_q.src] == p1_q.gen);
  assign rsp_hdr_valid_o = p1_go && p1_q.is_elem && p1_q.send && p1_live;
  assign rsp_hdr_o = '{
          kind: p1_q.kind,
          peer: p1_q.src,
          wtag: p1_q.wtag,
          wgen: p1_q.wgen,
          rtag: p1_q.rtag,
          rgen: p1_q.rgen,
          status: p1_q.status,
          rot: p1_q.rot
      };

  assign rsp_begin_o = p1_go && p1_q.is_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_tag_o <= '0;
    end else if (rsp_begin_o) begin
      rsp_tag_o <= p1_q.rsp_tag;
    end
  end

  // Answers for the data writer
  assign resolve_valid_o = p2_valid_q && p2_q.is_elem;
  assign resolve_idx_o = p2_q.elem_idx;
  assign resolve_ok_o = p2_sent_q && rsp_hdr_ok_i && p2_q.has_data;
  assign resolve_rtag_o = p2_q.rtag;
  assign resolve_all_o = rsp_wait_q;

  // Frame end, once its data has left the ring
  logic [PeerW-1:0] wait_src_q;
  logic [ResetGenW-1:0] wait_gen_q;
  logic wait_accept_q;
  logic [RingBeatsW-1:0] wait_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q <= 1'b0;
      wait_src_q <= '0;
      wait_gen_q <= '0;
      wait_accept_q <= 1'b0;
      wait_beats_q <= '0;
    end else begin
      if (rsp_done) rsp_wait_q <= 1'b0;
      if (p2_end && !end_now) begin
        rsp_wait_q <= 1'b1;
        wait_src_q <= p2_q.src;
        wait_gen_q <= p2_q.gen;
        wait_accept_q <= p2_q.accept;
        wait_beats_q <= p2_q.ring_beats;
      end
    end
  end

  // beats in the ring of the frame that is ending
  assign ring_beats_o = rsp_wait_q ? wait_beats_q : p2_q.ring_beats;

  assign rsp_fend_valid_o = end_now || rsp_done;
  assign rsp_fend_accept_o = end_now ? (p2_q.accept && (reset_gen_i[p2_q.src] == p2_q.gen)) :
      (wait_accept_q && (reset_gen_i[wait_src_q] == wait_gen_q));

`ifndef SYNTHESIS
  a_one_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_end |-> !rsp_wait_q);
  a_header_not_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_hdr_valid_o && p1_q.is_start |-> !(p2_end && !end_now) && !(rsp_wait_q && !rsp_done));
`endif

endmodule
