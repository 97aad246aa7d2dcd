// Read and write tag tables of complete.
// Each tag has one row in flops, written by its allocation record from ingress and cleared when
// the tag goes back. Commits, local errors, expiries and the abandonment sweep can all touch
// different rows in one cycle, and the R burst shape and the B status are read out by tag.
module hsk_complete_tags
  import hsk_pkg::*;
  import hsk_complete_pkg::*;
#(
    parameter int unsigned NumRd = MaxRdTags,
    parameter int unsigned NumWr = MaxWrTags
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // allocations from ingress
    input  logic                     rd_alloc_valid_i,
    input  cpl_alloc_t               rd_alloc_i,
    input  logic                     wr_alloc_valid_i,
    input  cpl_alloc_t               wr_alloc_i,
    // last W beat of each write or atomic
    input  logic                     wdone_valid_i,
    input  logic        [WrTagW-1:0] wdone_wtag_i,
    // commits of matched responses
    input  logic                     commit_rd_i,
    input  logic                     commit_wr_i,
    input  cpl_pend_t                commit_i,
    // local errors
    input  logic                     shaper_lerr_valid_i,
    input  cpl_lerr_t                shaper_lerr_i,
    input  logic                     tx_lerr_valid_i,
    input  cpl_lerr_t                tx_lerr_i,
    // expiries and the abandonment sweep
    input  logic        [ NumRd-1:0] rd_expire_i,
    input  logic        [ NumWr-1:0] wr_expire_i,
    input  logic                     rd_abandon_valid_i,
    input  logic        [RdTagW-1:0] rd_abandon_tag_i,
    input  logic                     wr_abandon_valid_i,
    input  logic        [WrTagW-1:0] wr_abandon_tag_i,
    // last R beat and B handshaken at the fabric
    input  logic                     rd_finish_valid_i,
    input  logic        [RdTagW-1:0] rd_finish_tag_i,
    input  logic                     wr_finish_valid_i,
    input  logic        [WrTagW-1:0] wr_finish_tag_i,
    // tags returned to ingress
    input  logic                     rd_free_valid_i,
    input  logic        [RdTagW-1:0] rd_free_tag_i,
    input  logic                     wr_free_valid_i,
    input  logic        [WrTagW-1:0] wr_free_tag_i,
    // read rows
    output logic        [ NumRd-1:0] rd_await_o,
    output logic        [ NumRd-1:0] rd_done_o,
    output logic        [ NumRd-1:0] rd_atomic_o,
    output logic        [  GenW-1:0] rd_gen_o           [NumRd],
    output logic        [ PeerW-1:0] rd_peer_o          [NumRd],
    output stream_gen_t              rd_stream_o        [NumRd],
    // write rows
    output logic        [ NumWr-1:0] wr_await_o,
    output logic        [ NumWr-1:0] wr_done_o,
    output logic        [ NumWr-1:0] wr_wdone_o,
    output logic        [ NumWr-1:0] wr_atomic_o,
    output logic        [  GenW-1:0] wr_gen_o           [NumWr],
    output logic        [ PeerW-1:0] wr_peer_o          [NumWr],
    output logic        [RdTagW-1:0] wr_rtag_o          [NumWr],
    output stream_gen_t              wr_stream_o        [NumWr],
    // burst shape of the read tag whose R burst starts
    input  logic        [RdTagW-1:0] shape_tag_i,
    output cpl_shape_t               shape_o,
    // status of the write tag whose B is picked
    input  logic        [WrTagW-1:0] bresp_tag_i,
    output logic        [       1:0] bresp_o
);

  localparam int unsigned NumLerr = 2;

  // read tags
  logic [NumRd-1:0] rd_live_q;
  logic [NumRd-1:0] rd_await_q;
  logic [NumRd-1:0] rd_done_q;
  logic [NumRd-1:0] rd_data_q;
  logic [NumRd-1:0] rd_atomic_q;
  logic [GenW-1:0] rd_gen_q[NumRd];
  logic [PeerW-1:0] rd_peer_q[NumRd];
  logic [1:0] rd_resp_q[NumRd];
  logic [SlotIdxW-1:0] rd_rot_q[NumRd];
  logic [7:0] rd_len_q[NumRd];
  logic [2:0] rd_size_q[NumRd];
  logic [1:0] rd_burst_q[NumRd];
  logic [ByteIdxW-1:0] rd_addr_q[NumRd];
  stream_gen_t rd_stream_q[NumRd];

  // write tags
  logic [NumWr-1:0] wr_live_q;
  logic [NumWr-1:0] wr_await_q;
  logic [NumWr-1:0] wr_done_q;
  logic [NumWr-1:0] wr_wdone_q;
  logic [NumWr-1:0] wr_atomic_q;
  logic [GenW-1:0] wr_gen_q[NumWr];
  logic [PeerW-1:0] wr_peer_q[NumWr];
  logic [1:0] wr_resp_q[NumWr];
  logic [RdTagW-1:0] wr_rtag_q[NumWr];
  stream_gen_t wr_stream_q[NumWr];

  logic atomic_alloc;
  logic [NumRd-1:0] read_new;
  logic [NumRd-1:0] atomic_new;
  logic [1:0] alloc_status[NumRd];
  logic [NumLerr-1:0] lerr_valid;
  cpl_lerr_t lerr[NumLerr];
  logic [NumLerr-1:0] lerr_wr;
  logic [NumLerr-1:0] lerr_rd;
  logic [WrTagW-1:0] lerr_wtag[NumLerr];
  logic [RdTagW-1:0] lerr_rtag[NumLerr];

  assign atomic_alloc = wr_alloc_valid_i && (wr_alloc_i.kind == ReqAtomic);

  // Local errors
  // A qid below 128 is a write tag, and a data-returning atomic ends its read tag with it. The
  // shaper comes first, so tx's status wins when both name one tag.
  assign lerr_valid = {tx_lerr_valid_i, shaper_lerr_valid_i};
  assign lerr[0] = shaper_lerr_i;
  assign lerr[1] = tx_lerr_i;

  always_comb begin
    for (int unsigned s = 0; s < NumLerr; s++) begin
      lerr_wtag[s] = WrTagW'(lerr[s].qid);
      lerr_wr[s] = lerr_valid[s] && (lerr[s].qid < QidW'(MaxWrTags));
      lerr_rd[s] = lerr_valid[s] && (lerr_wr[s] ? wr_atomic_q[lerr_wtag[s]] : 1'b1);
      lerr_rtag[s] = lerr_wr[s] ? wr_rtag_q[lerr_wtag[s]] : RdTagW'(lerr[s].qid - QidW'(MaxWrTags));
    end
  end

  // Read rows
  // A data-returning atomic brings its read tag in the write record.
  always_comb begin
    for (int unsigned t = 0; t < NumRd; t++) begin
      read_new[t] = rd_alloc_valid_i && (rd_alloc_i.rtag == RdTagW'(t));
      atomic_new[t] = atomic_alloc && (wr_alloc_i.rtag == RdTagW'(t));
      alloc_status[t] = atomic_new[t] ? wr_alloc_i.status : rd_alloc_i.status;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q   <= '0;
      rd_await_q  <= '0;
      rd_done_q   <= '0;
      rd_data_q   <= '0;
      rd_atomic_q <= '0;
      for (int unsigned t = 0; t < NumRd; t++) begin
        rd_stream_q[t] <= '0;
        rd_gen_q[t] <= '0;
        rd_peer_q[t] <= '0;
        rd_resp_q[t] <= RespOkay;
        rd_rot_q[t] <= '0;
        rd_len_q[t] <= '0;
        rd_size_q[t] <= '0;
        rd_burst_q[t] <= BurstIncr;
        rd_addr_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumRd; t++) begin
        if (rd_finish_valid_i && (rd_finish_tag_i == RdTagW'(t))) begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b0;
          rd_data_q[t]  <= 1'b0;
        end
        if (rd_free_valid_i && (rd_free_tag_i == RdTagW'(t))) rd_live_q[t] <= 1'b0;

        // allocation
        if (read_new[t] || atomic_new[t]) begin
          rd_live_q[t] <= 1'b1;
          rd_await_q[t] <= (alloc_status[t] == RespOkay);
          rd_done_q[t] <= (alloc_status[t] != RespOkay);
          rd_data_q[t] <= 1'b0;
          rd_atomic_q[t] <= atomic_new[t];
          rd_gen_q[t] <= atomic_new[t] ? wr_alloc_i.rgen : rd_alloc_i.rgen;
          rd_peer_q[t] <= atomic_new[t] ? wr_alloc_i.peer : rd_alloc_i.peer;
          rd_resp_q[t] <= alloc_status[t];
          rd_len_q[t] <= atomic_new[t] ? wr_alloc_i.len : rd_alloc_i.len;
          rd_size_q[t] <= atomic_new[t] ? wr_alloc_i.size : rd_alloc_i.size;
          rd_burst_q[t] <= atomic_new[t] ? wr_alloc_i.burst : rd_alloc_i.burst;
          rd_addr_q[t] <= atomic_new[t] ? wr_alloc_i.addr_lo : rd_alloc_i.addr_lo;
          rd_stream_q[t] <= atomic_new[t] ? wr_alloc_i.stream_gen : rd_alloc_i.stream_gen;
        end

        // response
        if (commit_rd_i && (commit_i.rtag == RdTagW'(t))) begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b1;
          rd_data_q[t]  <= (commit_i.status == RespOkay);
          rd_resp_q[t]  <= commit_i.status;
          rd_rot_q[t]   <= commit_i.rot;
        end
        for (int unsigned s = 0; s < NumLerr; s++) begin
          if (lerr_rd[s] && rd_await_q[t] && (lerr_rtag[s] == RdTagW'(t))) begin
            rd_await_q[t] <= 1'b0;
            rd_done_q[t]  <= 1'b1;
            rd_resp_q[t]  <= lerr[s].status;
          end
        end
        if (rd_expire_i[t] || (rd_abandon_valid_i && rd_await_q[t]
            && (rd_abandon_tag_i == RdTagW'(t)))) begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b1;
          rd_data_q[t]  <= 1'b0;
          rd_resp_q[t]  <= RespSlvErr;
        end
      end
    end
  end

  // Write rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_live_q   <= '0;
      wr_await_q  <= '0;
      wr_done_q   <= '0;
      wr_wdone_q  <= '0;
      wr_atomic_q <= '0;
      for (int unsigned t = 0; t < NumWr; t++) begin
        wr_stream_q[t] <= '0;
        wr_gen_q[t] <= '0;
        wr_peer_q[t] <= '0;
        wr_resp_q[t] <= RespOkay;
        wr_rtag_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumWr; t++) begin
        if (wr_finish_valid_i && (wr_finish_tag_i == WrTagW'(t))) begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b0;
          wr_wdone_q[t] <= 1'b0;
        end
        if (wr_free_valid_i && (wr_free_tag_i == WrTagW'(t))) wr_live_q[t] <= 1'b0;

        // The W side may finish before the allocation record arrives, so wdone is kept apart.
        if (wdone_valid_i && (wdone_wtag_i == WrTagW'(t))) wr_wdone_q[t] <= 1'b1;

        // allocation
        if (wr_alloc_valid_i && (wr_alloc_i.wtag == WrTagW'(t))) begin
          wr_live_q[t] <= 1'b1;
          wr_await_q[t] <= (wr_alloc_i.status == RespOkay);
          wr_done_q[t] <= (wr_alloc_i.status != RespOkay);
          wr_atomic_q[t] <= (wr_alloc_i.kind == ReqAtomic);
          wr_gen_q[t] <= wr_alloc_i.wgen;
          wr_peer_q[t] <= wr_alloc_i.peer;
          wr_resp_q[t] <= wr_alloc_i.status;
          wr_rtag_q[t] <= wr_alloc_i.rtag;
          wr_stream_q[t] <= wr_alloc_i.stream_gen;
        end

        // response
        if (commit_wr_i && (commit_i.wtag == WrTagW'(t))) begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b1;
          wr_resp_q[t]  <= commit_i.status;
        end
        for (int unsigned s = 0; s < NumLerr; s++) begin
          if (lerr_wr[s] && wr_await_q[t] && (lerr_wtag[s] == WrTagW'(t))) begin
            wr_await_q[t] <= 1'b0;
            wr_done_q[t]  <= 1'b1;
            wr_resp_q[t]  <= lerr[s].status;
          end
        end
        if (wr_expire_i[t] || (wr_abandon_valid_i && wr_await_q[t]
            && (wr_abandon_tag_i == WrTagW'(t)))) begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b1;
          wr_resp_q[t]  <= RespSlvErr;
        end
      end
    end
  end

  // Outputs
  assign rd_await_o  = rd_await_q;
  assign rd_done_o   = rd_done_q;
  assign rd_atomic_o = rd_atomic_q;
  assign rd_gen_o    = rd_gen_q;
  assign rd_peer_o   = rd_peer_q;
  assign rd_stream_o = rd_stream_q;
  assign wr_await_o  = wr_await_q;
  assign wr_done_o   = wr_done_q;
  assign wr_wdone_o  = wr_wdone_q;
  assign wr_atomic_o = wr_atomic_q;
  assign wr_gen_o    = wr_gen_q;
  assign wr_peer_o   = wr_peer_q;
  assign wr_rtag_o   = wr_rtag_q;
  assign wr_stream_o = wr_stream_q;

  always_comb begin
    shape_o.len = rd_len_q[shape_tag_i];
    shape_o.size = rd_size_q[shape_tag_i];
    shape_o.burst = rd_burst_q[shape_tag_i];
    shape_o.addr_lo = rd_addr_q[shape_tag_i];
    shape_o.resp = rd_resp_q[shape_tag_i];
    shape_o.data_ok = rd_data_q[shape_tag_i];
    shape_o.rot = rd_rot_q[shape_tag_i];
  end

  assign bresp_o = wr_resp_q[bresp_tag_i];

  logic unused_alloc;
  assign unused_alloc = ^{rd_alloc_i.id, rd_alloc_i.kind, rd_alloc_i.wtag, rd_alloc_i.wgen,
                          wr_alloc_i.id, commit_i.kind, commit_i.peer, commit_i.wgen, commit_i.rgen};

`ifndef SYNTHESIS
  a_rd_alloc_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_alloc_valid_i |-> int'(rd_alloc_i.rtag) < NumRd && !rd_live_q[rd_alloc_i.rtag])
  else $error("hsk_complete_tags: read tag %0d allocated while live", rd_alloc_i.rtag);
  a_at_alloc_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      atomic_alloc |-> int'(wr_alloc_i.rtag) < NumRd && !rd_live_q[wr_alloc_i.rtag]
      && !(rd_alloc_valid_i && rd_alloc_i.rtag == wr_alloc_i.rtag))
  else $error("hsk_complete_tags: atomic read tag %0d allocated while live", wr_alloc_i.rtag);
  a_wr_alloc_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_alloc_valid_i |-> int'(wr_alloc_i.wtag) < NumWr && !wr_live_q[wr_alloc_i.wtag])
  else $error("hsk_complete_tags: write tag %0d allocated while live", wr_alloc_i.wtag);
  a_rd_finish_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_finish_valid_i |-> rd_live_q[rd_finish_tag_i] && rd_done_q[rd_finish_tag_i])
  else $error("hsk_complete_tags: last R beat of read tag %0d that is not done", rd_finish_tag_i);
  a_wr_finish_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_finish_valid_i |-> wr_live_q[wr_finish_tag_i] && wr_done_q[wr_finish_tag_i])
  else $error("hsk_complete_tags: B of write tag %0d that is not done", wr_finish_tag_i);
  a_wdone_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdone_valid_i |-> int'(wdone_wtag_i) < NumWr && !wr_wdone_q[wdone_wtag_i])
  else $error("hsk_complete_tags: second wdone for write tag %0d", wdone_wtag_i);
  a_await_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((rd_await_q | rd_done_q) & ~rd_live_q) == '0 && ((wr_await_q | wr_done_q) & ~wr_live_q) == '0);
  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rd_free_valid_i || (rd_live_q[rd_free_tag_i] && !rd_await_q[rd_free_tag_i]))
      && (!wr_free_valid_i || (wr_live_q[wr_free_tag_i] && !wr_await_q[wr_free_tag_i])))
  else $error("hsk_complete_tags: free of a tag that is not allocated or still awaits");

  for (genvar s = 0; s < NumLerr; s++) begin : g_lerr_checks
    a_lerr_awaits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lerr_valid[s] |-> (lerr_wr[s] ? wr_await_q[lerr_wtag[s]] : rd_await_q[lerr_rtag[s]]))
    else $error("hsk_complete_tags: local error for qid %0d that awaits nothing", lerr[s].qid);
  end
`endif

endmodule
