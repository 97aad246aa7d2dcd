// Response header match of complete.
// A header from rx is checked against the rows of the tags it names, and the answer goes back a
// cycle later. A matched header waits in the pending store until its frame ends, and when it is
// walked out of an accepted frame it is checked again against the rows of that cycle, because the
// tag may have been answered or freed in between.
module hsk_complete_match
  import hsk_pkg::*;
  import hsk_complete_pkg::*;
#(
    parameter int unsigned NumRd = MaxRdTags,
    parameter int unsigned NumWr = MaxWrTags
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // response elements from rx
    input  logic                   rsp_hdr_valid_i,
    input  cpl_rsp_t               rsp_hdr_i,
    output logic                   rsp_hdr_ok_o,
    input  logic                   rsp_fend_valid_i,
    input  logic                   rsp_fend_accept_i,
    // tag rows
    input  logic      [ NumRd-1:0] rd_await_i,
    input  logic      [ NumRd-1:0] rd_atomic_i,
    input  logic      [  GenW-1:0] rd_gen_i         [NumRd],
    input  logic      [ PeerW-1:0] rd_peer_i        [NumRd],
    input  logic      [ NumWr-1:0] wr_await_i,
    input  logic      [ NumWr-1:0] wr_atomic_i,
    input  logic      [  GenW-1:0] wr_gen_i         [NumWr],
    input  logic      [ PeerW-1:0] wr_peer_i        [NumWr],
    input  logic      [RdTagW-1:0] wr_rtag_i        [NumWr],
    // commits of accepted frames
    output logic                   commit_rd_o,
    output logic                   commit_wr_o,
    output cpl_pend_t              commit_o,
    output logic                   walk_accept_o
);

  // lookups: the arriving header and the walked one
  localparam int unsigned NumLookups = 2;

  logic [RdTagW-1:0] lookup_rtag[NumLookups];
  logic [WrTagW-1:0] lookup_wtag[NumLookups];
  cpl_tag_view_t view[NumLookups];
  logic hdr_match;
  logic hdr_ok_q;
  cpl_pend_t hdr_q;
  logic walk_valid;
  logic walk_accept;
  cpl_pend_t walk;
  logic commit_match;

  // An atomic recorded without a read tag (AtomicStore) is answered by its B alone.
  function automatic logic rsp_matches(input elem_kind_e kind, input logic [GenW-1:0] wgen,
                                       input logic [RdTagW-1:0] rtag, input logic [GenW-1:0] rgen,
                                       input logic [PeerW-1:0] peer, input cpl_tag_view_t row);
    logic write_ok;
    logic read_ok;
    write_ok = row.wr_valid && row.wr_await && (row.wr_gen == wgen) && (row.wr_peer == peer);
    read_ok = row.rd_valid && row.rd_await && (row.rd_atomic == (kind == ElemAtRsp))
        && (row.rd_gen == rgen) && (row.rd_peer == peer);
    case (kind)
      ElemRdRsp: return read_ok;
      ElemWrRsp: return write_ok && !row.wr_atomic;
      ElemAtRsp: return write_ok && (!row.wr_atomic || ((row.wr_rtag == rtag) && read_ok));
      default:   return 1'b0;
    endcase
  endfunction

  function automatic cpl_pend_kind_e pend_kind(input elem_kind_e kind);
    case (kind)
      ElemRdRsp: return PendRead;
      ElemWrRsp: return PendWrite;
      default:   return PendAtomic;
    endcase
  endfunction

  function automatic elem_kind_e elem_kind(input cpl_pend_kind_e kind);
    case (kind)
      PendRead:  return ElemRdRsp;
      PendWrite: return ElemWrRsp;
      default:   return ElemAtRsp;
    endcase
  endfunction

  // Row lookups
  assign lookup_rtag[0] = rsp_hdr_i.rtag;
  assign lookup_wtag[0] = rsp_hdr_i.wtag;
  assign lookup_rtag[1] = walk.rtag;
  assign lookup_wtag[1] = walk.wtag;

  always_comb begin
    for (int unsigned k = 0; k < NumLookups; k++) begin
      view[k] = '0;
      view[k].rd_valid = int'(lookup_rtag[k]) < NumRd;
      view[k].wr_valid = int'(lookup_wtag[k]) < NumWr;
      if (view[k].rd_valid) begin
        view[k].rd_await = rd_await_i[lookup_rtag[k]];
        view[k].rd_atomic = rd_atomic_i[lookup_rtag[k]];
        view[k].rd_gen = rd_gen_i[lookup_rtag[k]];
        view[k].rd_peer = rd_peer_i[lookup_rtag[k]];
      end
      if (view[k].wr_valid) begin
        view[k].wr_await = wr_await_i[lookup_wtag[k]];
        view[k].wr_atomic = wr_atomic_i[lookup_wtag[k]];
        view[k].wr_gen = wr_gen_i[lookup_wtag[k]];
        view[k].wr_peer = wr_peer_i[lookup_wtag[k]];
        view[k].wr_rtag = wr_rtag_i[lookup_wtag[k]];
      end
    end
  end

  // Arriving header
  assign hdr_match = rsp_hdr_valid_i && rsp_matches(
      rsp_hdr_i.kind, rsp_hdr_i.wgen, rsp_hdr_i.rtag, rsp_hdr_i.rgen, rsp_hdr_i.peer, view[0]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_ok_q <= 1'b0;
      hdr_q <= '0;
    end else begin
      hdr_ok_q <= hdr_match;
      if (rsp_hdr_valid_i) begin
        hdr_q.kind <= pend_kind(rsp_hdr_i.kind);
        hdr_q.peer <= rsp_hdr_i.peer;
        hdr_q.wtag <= rsp_hdr_i.wtag;
        hdr_q.wgen <= rsp_hdr_i.wgen;
        hdr_q.rtag <= rsp_hdr_i.rtag;
        hdr_q.rgen <= rsp_hdr_i.rgen;
        hdr_q.status <= rsp_hdr_i.status;
        hdr_q.rot <= rsp_hdr_i.rot;
      end
    end
  end

  assign rsp_hdr_ok_o = hdr_ok_q;

  hsk_complete_pending u_pending (
      .clk_i,
      .rst_ni,
      .push_valid_i (hdr_ok_q),
      .push_i       (hdr_q),
      .fend_valid_i (rsp_fend_valid_i),
      .fend_accept_i(rsp_fend_accept_i),
      .walk_valid_o (walk_valid),
      .walk_accept_o(walk_accept),
      .walk_o       (walk)
  );

  // Commit
  assign commit_match = walk_valid && walk_accept && rsp_matches(
      elem_kind(walk.kind), walk.wgen, walk.rtag, walk.rgen, walk.peer, view[1]
  );
  assign commit_wr_o = commit_match && (walk.kind != PendRead);
  assign commit_rd_o = commit_match && ((walk.kind == PendRead) || view[1].wr_atomic);
  assign commit_o = walk;
  assign walk_accept_o = walk_valid && walk_accept;

`ifndef SYNTHESIS
  a_ok_after_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_hdr_ok_o |-> $past(rsp_hdr_valid_i));
  a_commit_awaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!commit_rd_o || rd_await_i[commit_o.rtag]) && (!commit_wr_o || wr_await_i[commit_o.wtag]));
`endif

endmodule
