// Link event counters: six 16-bit counters per peer and nine 32-bit counters per node, all
// saturating. Event pulses are registered first and each per-peer kind then has one shared
// read-modify-write, since a unit reports at most one event of each kind a cycle.
module hsk_csr_counters
  import hsk_pkg::*;
#(
    parameter  int unsigned PeerCountW   = 16,
    parameter  int unsigned NodeCountW   = 32,
    localparam int unsigned NumPeerKinds = 6,
    localparam int unsigned NumNodeKinds = 9
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  tx_count_t                                     tx_count_i,
    input  rx_count_t                                     rx_count_i,
    input  tgt_count_t                                    tgt_count_i,
    input  logic                                          clear_i,
    input  logic       [       PeerW-1:0]                 peer_sel_i,
    // counters of the selected peer, one cycle behind the select
    output logic       [NumPeerKinds-1:0][PeerCountW-1:0] peer_count_o,
    output logic       [NumNodeKinds-1:0][NodeCountW-1:0] node_count_o
);

  // per-peer kinds, in register order
  localparam int unsigned KindRtxExpire = 0;
  localparam int unsigned KindNakRx = 1;
  localparam int unsigned KindBusyRx = 2;
  localparam int unsigned KindReplay = 3;
  localparam int unsigned KindNakTx = 4;
  localparam int unsigned KindBusyTx = 5;

  // per-node kinds, in register order
  localparam int unsigned KindFcs = 0;
  localparam int unsigned KindHdrCrc = 1;
  localparam int unsigned KindElemCrc = 2;
  localparam int unsigned KindTruncated = 3;
  localparam int unsigned KindSeqGap = 4;
  localparam int unsigned KindDuplicate = 5;
  localparam int unsigned KindRefused = 6;
  localparam int unsigned KindSession = 7;
  localparam int unsigned KindHbmStray = 8;

  localparam logic [PeerCountW-1:0] PeerMax = '1;
  localparam logic [NodeCountW-1:0] NodeMax = '1;

  // registered events
  peer_event_t [NumPeerKinds-1:0] peer_event;
  peer_event_t [NumPeerKinds-1:0] peer_event_q;
  logic [NumNodeKinds-1:0][1:0] node_event;
  logic [NumNodeKinds-1:0][1:0] node_event_q;

  always_comb begin
    peer_event[KindRtxExpire] = tx_count_i.rtx_expire;
    peer_event[KindNakRx] = tx_count_i.nak_rx;
    peer_event[KindBusyRx] = tx_count_i.busy_rx;
    peer_event[KindReplay] = tx_count_i.replay_frame;
    peer_event[KindNakTx] = rx_count_i.nak_tx;
    peer_event[KindBusyTx] = rx_count_i.busy_tx;

    node_event = '0;
    node_event[KindFcs][0] = rx_count_i.fcs;
    node_event[KindHdrCrc][0] = rx_count_i.hdr_crc;
    node_event[KindElemCrc][0] = rx_count_i.elem_crc;
    node_event[KindTruncated][0] = rx_count_i.truncated;
    node_event[KindSeqGap][0] = rx_count_i.seq_gap;
    node_event[KindDuplicate][0] = rx_count_i.duplicate;
    node_event[KindRefused][0] = rx_count_i.refused;
    node_event[KindSession][0] = rx_count_i.session;
    node_event[KindHbmStray] = {tgt_count_i.stray_r, tgt_count_i.stray_b};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_event_q <= '0;
      node_event_q <= '0;
    end else begin
      peer_event_q <= peer_event;
      node_event_q <= node_event;
    end
  end

  // per-peer counters
  logic [PeerCountW-1:0] peer_count_q[NumPeerKinds][MaxPeers];
  logic [NumPeerKinds-1:0][PeerCountW-1:0] peer_old;
  logic [NumPeerKinds-1:0][PeerCountW-1:0] peer_new;

  for (genvar k = 0; k < NumPeerKinds; k++) begin : gen_peer_kind
    assign peer_old[k] = peer_count_q[k][peer_event_q[k].peer];
    assign peer_new[k] = (peer_old[k] == PeerMax) ? PeerMax : peer_old[k] + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int p = 0; p < MaxPeers; p++) peer_count_q[k][p] <= '0;
      end else if (clear_i) begin
        for (int p = 0; p < MaxPeers; p++) peer_count_q[k][p] <= '0;
      end else if (peer_event_q[k].valid) begin
        peer_count_q[k][peer_event_q[k].peer] <= peer_new[k];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) peer_count_o[k] <= '0;
      else peer_count_o[k] <= peer_count_q[k][peer_sel_i];
    end
  end

  // per-node counters
  logic [NumNodeKinds-1:0][NodeCountW-1:0] node_count_q;

  for (genvar k = 0; k < NumNodeKinds; k++) begin : gen_node_kind
    logic [1:0] step;
    logic [NodeCountW:0] sum;

    assign step = 2'(node_event_q[k][0]) + 2'(node_event_q[k][1]);
    assign sum  = {1'b0, node_count_q[k]} + (NodeCountW + 1)'(step);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) node_count_q[k] <= '0;
      else if (clear_i) node_count_q[k] <= '0;
      else if (step != '0) node_count_q[k] <= sum[NodeCountW] ? NodeMax : sum[NodeCountW-1:0];
    end
  end

  assign node_count_o = node_count_q;

`ifndef SYNTHESIS
  for (genvar k = 0; k < NumNodeKinds - 1; k++) begin : gen_single_checks
    a_single_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !node_event_q[k][1]);
  end

  for (genvar k = 0; k < NumPeerKinds; k++) begin : gen_peer_checks
    a_peer_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        peer_event_q[k].valid && !clear_i && (peer_old[k] == PeerMax)
        |=> peer_count_q[k][$past(
        peer_event_q[k].peer
    )] == PeerMax);
  end

  a_clear_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> node_count_q == '0);
`endif

endmodule
