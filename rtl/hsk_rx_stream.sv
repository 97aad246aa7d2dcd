// Receive stream acceptance: one go-back-N stream per source peer and class.
// A frame is checked against the expected sequence number when its slot 0 enters the element
// pipeline, and the stream is updated once the frame has ended, with one end port per class. The
// check sees an update made in the same cycle, because the next frame from the same source can be
// checked while this one ends.
module hsk_rx_stream #(
    parameter int unsigned NumPeers = 64,
    parameter int unsigned SeqW = 16,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // sequence check of a starting frame
    input  logic               [PeerIdxW-1:0]               check_peer_i,
    input  logic                                            check_rsp_i,
    input  logic               [    SeqW-1:0]               check_seq_i,
    output logic                                            check_take_o,
    output logic                                            check_newer_o,
    // frame end, index 0 for requests and 1 for responses
    input  logic               [         1:0]               end_valid_i,
    input  logic               [         1:0][PeerIdxW-1:0] end_peer_i,
    input  logic               [         1:0][    SeqW-1:0] end_seq_i,
    input  logic               [         1:0]               end_intact_i,
    input  logic               [         1:0]               end_refused_i,
    // a whole frame that the response lane had no room for
    input  logic               [         1:0]               end_overrun_i = '0,
    // session restart or peer down
    input  logic               [NumPeers-1:0]               reset_i,
    // acknowledgement state for tx
    input  logic               [PeerIdxW-1:0]               ack_peer_i,
    output hsk_pkg::ack_kind_e                              ack_req_kind_o,
    output logic               [    SeqW-1:0]               ack_req_seq_o,
    output hsk_pkg::ack_kind_e                              ack_rsp_kind_o,
    output logic               [    SeqW-1:0]               ack_rsp_seq_o,
    output logic               [NumPeers-1:0]               pending_o,
    input  logic                                            ack_sent_valid_i,
    input  logic               [PeerIdxW-1:0]               ack_sent_peer_i,
    // a NAK or BUSY went out with what tx has just sampled
    output logic                                            sent_nak_o,
    output logic                                            sent_busy_o
);

  import hsk_pkg::*;

  localparam int unsigned NumClasses = 2;

  typedef struct packed {
    logic [SeqW-1:0] expected;
    ack_kind_e kind;
    logic pending;
    logic nak_sent;
    logic busy_hold;
  } stream_t;

  localparam stream_t StreamReset = '{expected: '0, kind: AckAck, default: '0};

  stream_t [NumPeers-1:0][NumClasses-1:0] stream_q;
  stream_t [NumPeers-1:0][NumClasses-1:0] stream_d;
  stream_t [NumPeers-1:0][NumClasses-1:0] stream_acked;

  // what tx has just sampled is no longer news
  always_comb begin
    stream_acked = stream_q;
    if (ack_sent_valid_i) begin
      for (int c = 0; c < NumClasses; c++) begin
        stream_acked[ack_sent_peer_i][c].pending = 1'b0;
        stream_acked[ack_sent_peer_i][c].kind = AckAck;
      end
    end
  end

  // end-of-frame update of one stream per class
  stream_t [NumClasses-1:0] end_old;
  stream_t [NumClasses-1:0] end_new;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [SeqW-1:0] offset;
      logic take;
      logic gap;
      end_old[c] = stream_acked[end_peer_i[c]][c];
      offset = end_seq_i[c] - end_old[c].expected;
      take = (offset == '0);
      gap = !take && !offset[SeqW-1];
      end_new[c] = end_old[c];
      if (end_intact_i[c]) begin
        if (take) begin
          end_new[c].busy_hold = 1'b0;
          end_new[c].pending   = 1'b1;
          if (end_refused_i[c]) begin
            end_new[c].kind = AckBusy;
            end_new[c].busy_hold = 1'b1;
          end else if (end_overrun_i[c]) begin
            // NAKed at every arrival that overruns, because a NAK sent once for this expected
            // value would leave a replay that overruns again to the retransmit timer
            end_new[c].kind = AckNak;
            end_new[c].nak_sent = 1'b1;
          end else begin
            end_new[c].expected = end_old[c].expected + 1'b1;
            end_new[c].nak_sent = 1'b0;
            end_new[c].kind = AckAck;
          end
        end else if (gap) begin
          if (!end_old[c].nak_sent && !end_old[c].busy_hold) begin
            end_new[c].nak_sent = 1'b1;
            end_new[c].kind = AckNak;
            end_new[c].pending = 1'b1;
          end
        end else begin
          end_new[c].pending = 1'b1;
        end
      end
    end
  end

  // next state: frame ends, then resets
  always_comb begin
    stream_d = stream_acked;
    for (int c = 0; c < NumClasses; c++) begin
      if (end_valid_i[c]) stream_d[end_peer_i[c]][c] = end_new[c];
    end
    for (int p = 0; p < NumPeers; p++) begin
      if (reset_i[p]) begin
        for (int c = 0; c < NumClasses; c++) stream_d[p][c] = StreamReset;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= {(NumPeers * NumClasses) {StreamReset}};
    end else begin
      stream_q <= stream_d;
    end
  end

  // check with bypass of this cycle's update; a reset of the peer is selected last, because it
  // comes from the session compare of the same frame
  logic [SeqW-1:0] check_expected;

  always_comb begin
    check_expected = stream_q[check_peer_i][check_rsp_i].expected;
    if (end_valid_i[check_rsp_i] && (end_peer_i[check_rsp_i] == check_peer_i)) begin
      check_expected = end_new[check_rsp_i].expected;
    end
  end

  logic [SeqW-1:0] check_offset;

  assign check_offset = check_seq_i - (reset_i[check_peer_i] ? '0 : check_expected);
  assign check_take_o = reset_i[check_peer_i] ? (check_seq_i == '0) : (check_seq_i == check_expected);
  assign check_newer_o = !check_take_o && !check_offset[SeqW-1];

  always_comb begin
    sent_nak_o  = 1'b0;
    sent_busy_o = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (stream_q[ack_sent_peer_i][c].kind == AckNak) sent_nak_o = ack_sent_valid_i;
      if (stream_q[ack_sent_peer_i][c].kind == AckBusy) sent_busy_o = ack_sent_valid_i;
    end
  end

  // Acknowledgement fields
  // tx names its peer late in the cycle and reads the fields at once. We pick them in two AND-OR
  // levels, on one-hot halves of the peer number, because one 64-way decode loads each of its
  // lines with every field bit and left the port path too long.
  typedef struct packed {
    ack_kind_e req_kind;
    logic [SeqW-1:0] req_seq;
    ack_kind_e rsp_kind;
    logic [SeqW-1:0] rsp_seq;
  } ack_view_t;

  localparam int unsigned LowW = PeerIdxW / 2;
  localparam int unsigned GroupPeers = 2 ** LowW;
  localparam int unsigned NumGroups = (NumPeers + GroupPeers - 1) / GroupPeers;
  localparam logic [PeerIdxW-1:0] LowMask = PeerIdxW'(GroupPeers - 1);

  logic [GroupPeers-1:0] ack_low;
  logic [NumGroups-1:0] ack_high;
  ack_view_t [NumGroups-1:0] ack_group;
  ack_view_t ack_view;

  always_comb begin
    for (int g = 0; g < GroupPeers; g++) ack_low[g] = ((ack_peer_i & LowMask) == PeerIdxW'(g));
    for (int h = 0; h < NumGroups; h++) ack_high[h] = ((ack_peer_i >> LowW) == PeerIdxW'(h));

    for (int h = 0; h < NumGroups; h++) begin
      ack_group[h] = '0;
      for (int g = 0; g < GroupPeers; g++) begin
        if (h * GroupPeers + g < NumPeers) begin
          ack_group[h] = ack_group[h] |
              ({$bits(ack_view_t) {ack_low[g]}} &
               {stream_q[h*GroupPeers+g][0].kind, stream_q[h*GroupPeers+g][0].expected,
                stream_q[h*GroupPeers+g][1].kind, stream_q[h*GroupPeers+g][1].expected});
        end
      end
    end

    ack_view = '0;
    for (int h = 0; h < NumGroups; h++) begin
      ack_view = ack_view | ({$bits(ack_view_t) {ack_high[h]}} & ack_group[h]);
    end
  end

  assign ack_req_kind_o = ack_view.req_kind;
  assign ack_req_seq_o  = ack_view.req_seq;
  assign ack_rsp_kind_o = ack_view.rsp_kind;
  assign ack_rsp_seq_o  = ack_view.rsp_seq;

  always_comb begin
    for (int p = 0; p < NumPeers; p++) begin
      pending_o[p] = stream_q[p][0].pending || stream_q[p][1].pending;
    end
  end

`ifdef FORMAL
  // flat views of the stream state for the bound proof properties
  logic [NumPeers-1:0][NumClasses-1:0][SeqW-1:0] expected_view;
  logic [NumPeers-1:0][NumClasses-1:0][1:0] kind_view;
  logic [NumPeers-1:0][NumClasses-1:0] pending_view;
  logic [NumPeers-1:0][NumClasses-1:0] nak_sent_view;
  logic [NumPeers-1:0][NumClasses-1:0] busy_hold_view;

  always_comb begin
    for (int p = 0; p < NumPeers; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        expected_view[p][c] = stream_q[p][c].expected;
        kind_view[p][c] = stream_q[p][c].kind;
        pending_view[p][c] = stream_q[p][c].pending;
        nak_sent_view[p][c] = stream_q[p][c].nak_sent;
        busy_hold_view[p][c] = stream_q[p][c].busy_hold;
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // the expected value moves only by one accepted frame or a reset
  for (genvar p = 0; p < NumPeers; p++) begin : g_peer_check
    for (genvar c = 0; c < NumClasses; c++) begin : g_class_check
      a_expected_step :
      assert property (@(posedge clk_i) disable iff (!rst_ni) stream_q[p][c].expected != $past(
          stream_q[p][c].expected
      ) |-> stream_q[p][c].expected == $past(
          stream_q[p][c].expected
      ) + 1'b1 || stream_q[p][c].expected == '0);
      a_busy_kind :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          stream_q[p][c].kind == AckBusy |-> stream_q[p][c].busy_hold);
      a_kind_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni) stream_q[p][c].kind != AckNone);
    end
  end

  a_ack_sent_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_sent_valid_i && (end_valid_i == '0) |=> !pending_o[$past(
      ack_sent_peer_i
  )]);
`endif

endmodule
