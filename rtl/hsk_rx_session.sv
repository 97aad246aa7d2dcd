// Per-peer session table: the peer's recorded session, our restart count for it, session up
module hsk_rx_session #(
    parameter  int unsigned NumPeers = 64,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic           [hsk_pkg::IncW-1:0] incarnation_i,
    // slot 0 of a frame
    input  logic                               check_valid_i,
    input  logic           [     PeerIdxW-1:0] check_peer_i,
    input  hsk_pkg::sess_t                     check_src_sess_i,
    input  logic                               check_echo_valid_i,
    input  hsk_pkg::sess_t                     check_echo_sess_i,
    output logic                               check_stale_o,
    output logic                               check_record_o,
    output logic                               check_first_o,
    output logic                               check_echo_ok_o,
    // tx gave up on a peer
    input  logic                               down_valid_i,
    input  logic           [     PeerIdxW-1:0] down_peer_i,
    // state for tx
    input  logic           [     PeerIdxW-1:0] link_peer_i,
    output hsk_pkg::sess_t                     link_own_sess_o,
    output hsk_pkg::sess_t                     link_peer_sess_o,
    output logic                               link_peer_sess_valid_o,
    output logic           [     NumPeers-1:0] up_o
);

  import hsk_pkg::*;

  sess_t [NumPeers-1:0] peer_sess_q;
  logic [NumPeers-1:0] peer_valid_q;
  logic [NumPeers-1:0][RestartW-1:0] restart_q;
  logic [NumPeers-1:0] up_q;

  // checks of one frame
  logic [RestartW-1:0] check_restart;
  sess_t own_sess;

  always_comb begin
    check_restart = restart_q[check_peer_i];
    if (down_valid_i && (down_peer_i == check_peer_i)) begin
      check_restart = check_restart + 1'b1;
    end
  end

  assign own_sess = {incarnation_i, check_restart};
  assign check_first_o = !peer_valid_q[check_peer_i];
  assign check_stale_o = !check_first_o && sess_newer(peer_sess_q[check_peer_i], check_src_sess_i);
  assign check_record_o = check_first_o || sess_newer(check_src_sess_i, peer_sess_q[check_peer_i]);
  assign check_echo_ok_o = check_echo_valid_i && (check_echo_sess_i == own_sess);

  // table update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_sess_q  <= '0;
      peer_valid_q <= '0;
      restart_q    <= '0;
      up_q         <= '0;
    end else begin
      if (check_valid_i && !check_stale_o) begin
        if (check_record_o) begin
          peer_sess_q[check_peer_i]  <= check_src_sess_i;
          peer_valid_q[check_peer_i] <= 1'b1;
        end
        if (check_echo_ok_o) begin
          up_q[check_peer_i] <= 1'b1;
        end
      end
      // Each entry counts up from its own flops, so that the peer number only enables the write
      // and no select of the table follows it.
      for (int p = 0; p < NumPeers; p++) begin
        if (down_valid_i && (down_peer_i == PeerIdxW'(p))) begin
          restart_q[p] <= restart_q[p] + 1'b1;
          up_q[p] <= 1'b0;
        end
      end
    end
  end

  assign link_own_sess_o = {incarnation_i, restart_q[link_peer_i]};
  assign link_peer_sess_o = peer_sess_q[link_peer_i];
  assign link_peer_sess_valid_o = peer_valid_q[link_peer_i];
  assign up_o = up_q;

`ifndef SYNTHESIS
  a_stale_not_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_stale_o |-> !check_record_o);
  a_up_needs_session :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (up_q & ~peer_valid_q) == '0);
`endif

endmodule
