// Proof harness for replay control at two peers, 3-bit sequence numbers and eight replay lines
module hsk_tx_replay_formal
  import hsk_pkg::*;
#(
    parameter int unsigned ReplayLines = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    // frame builder
    input logic                        start_valid_i,
    input logic                        start_cancel_i,
    input logic      [       1:0]      start_stream_i,
    input logic                        beat_valid_i,
    input logic                        beat_last_i,
    input logic                        rp_start_i,
    input logic                        rp_read_i,
    // peer
    input logic      [       3:0]      deliver_i,
    input logic                        ack_in_valid_i,
    input logic                        ack_peer_i,
    input ack_kind_e                   ack_req_kind_i,
    input ack_kind_e                   ack_rsp_kind_i,
    input logic      [       1:0][1:0] ack_stale_i,
    input logic      [       1:0][2:0] ack_seq_i,
    input logic                        restart_valid_i,
    input logic                        restart_peer_i,
    // timers
    input logic                        rtx_tick_i,
    input logic                        backoff_tick_i,
    input logic      [RetryW-1:0]      retry_limit_i
);

  function automatic hsk_cfg_t proof_cfg();
    hsk_cfg_t cfg;
    cfg = DefaultCfg;
    cfg.NumPeers = 2;
    cfg.SeqW = 3;
    cfg.NumReplayLines = ReplayLines;
    return cfg;
  endfunction

  localparam hsk_cfg_t Cfg = proof_cfg();
  localparam int unsigned NumStreams = 2 * Cfg.NumPeers;
  localparam int unsigned SeqW = Cfg.SeqW;
  localparam int unsigned NumLines = Cfg.NumReplayLines;
  localparam int unsigned LineW = $clog2(NumLines);
  localparam int unsigned CountW = $clog2(NumLines + 1);
  localparam int unsigned Window = 2 ** (SeqW - 1);
  // frame numbers two bits wider than the sequence number
  localparam int unsigned IdW = SeqW + 2;
  // An acknowledgement arrives at most this many frames behind the peer's receive stream.
  localparam int unsigned AckLife = Window - 1;

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // -------------------------------------------------------------------------
  // Design and replay buffer
  // -------------------------------------------------------------------------

  logic    [           1:0][CountW-1:0] avail;
  logic    [NumStreams-1:0]             win_ok;
  logic    [      SeqW-1:0]             start_seq;
  logic    [NumStreams-1:0]             hold;
  logic    [           1:0]             expired;
  logic                                 rp_active;
  logic    [           1:0]             rp_stream;
  logic                                 rp_valid;
  logic    [      SeqW-1:0]             rp_seq;
  logic    [     LineW-1:0]             rp_line;
  logic    [     LineW-1:0]             rp_next;
  logic                                 rp_eof;
  logic                                 alloc_valid;
  logic    [     LineW-1:0]             alloc_line;
  logic                                 alloc_eof;
  logic                                 link_valid;
  logic    [     LineW-1:0]             link_line;
  logic                                 free_valid;
  logic    [     LineW-1:0]             free_line;
  logic    [    CountW-1:0]             free_count;
  logic    [     LineW-1:0]             look_line;
  logic    [     LineW-1:0]             look_next;
  logic                                 look_eof;
  logic                                 beat_first;
  logic    [           1:0]             build_stream_q;
  ack_in_t                              ack_in;
  logic    [     PeerW-1:0]             restart_peer;

  assign restart_peer = PeerW'(restart_peer_i);

  hsk_tx_replay #(
      .Cfg(Cfg)
  ) u_replay (
      .clk_i,
      .rst_ni,
      .rsv_valid_i    (beat_valid_i),
      .rsv_rsp_i      (build_stream_q[0]),
      .rsv_lines_i    (2'd1),
      .release_valid_i(1'b0),
      .release_rsp_i  (1'b0),
      .release_lines_i('0),
      .avail_o        (avail),
      .inflight_i     ('0),
      .win_ok_o       (win_ok),
      .start_valid_i,
      .start_cancel_i,
      .start_stream_i,
      .start_seq_o    (start_seq),
      .beat_valid_i,
      .beat_first_i   (beat_first),
      .beat_last_i,
      .ack_in_valid_i,
      .ack_in_i       (ack_in),
      .restart_valid_i,
      .restart_peer_i (restart_peer),
      .rtx_tick_i,
      .backoff_tick_i,
      .retry_limit_i,
      .hold_o         (hold),
      .expired_o      (expired),
      .rp_active_o    (rp_active),
      .rp_stream_o    (rp_stream),
      .rp_valid_o     (rp_valid),
      .rp_seq_o       (rp_seq),
      .rp_line_o      (rp_line),
      .rp_start_i,
      .rp_read_i,
      .rp_next_i      (rp_next),
      .rp_eof_i       (rp_eof),
      .alloc_valid_o  (alloc_valid),
      .alloc_line_i   (alloc_line),
      .alloc_eof_o    (alloc_eof),
      .link_valid_o   (link_valid),
      .link_line_o    (link_line),
      .free_valid_o   (free_valid),
      .free_line_o    (free_line),
      .free_count_i   (free_count),
      .look_line_o    (look_line),
      .look_next_i    (look_next),
      .look_eof_i     (look_eof)
  );

  hsk_tx_replay_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i,
      .rst_ni,
      .alloc_valid_i(alloc_valid),
      .alloc_line_o (alloc_line),
      .alloc_eof_i  (alloc_eof),
      .alloc_slots_i('0),
      .alloc_data_i ('0),
      .link_valid_i (link_valid),
      .link_line_i  (link_line),
      .free_valid_i (free_valid),
      .free_line_i  (free_line),
      .free_count_o (free_count),
      .look_line_i  (look_line),
      .look_next_o  (look_next),
      .look_eof_o   (look_eof),
      .rd_valid_i   (rp_read_i),
      .rd_line_i    (rp_line),
      .rd_next_o    (rp_next),
      .rd_eof_o     (rp_eof),
      .rd_slots_o   (),
      .rd_data_o    ()
  );

  // -------------------------------------------------------------------------
  // Frame builder: one frame at a time, new or replayed
  // -------------------------------------------------------------------------

  logic building_q;
  logic first_beat_q;
  logic replaying_q;
  logic idle;
  logic [1:0] start_peer_restart;

  assign idle = !building_q && !replaying_q;
  assign beat_first = first_beat_q;

  always_comb begin
    if (rst_ni) begin
      if (start_valid_i) begin
        assume (idle && win_ok[start_stream_i]);
        assume (!(restart_valid_i && (restart_peer_i == start_stream_i[1])));
      end
      if (beat_valid_i) begin
        assume (building_q);
      end
`ifdef HSK_FORMAL_POINTERS
      // Replays, locks and line counts never touch the sequence state, so the pointer proof
      // leaves them out to keep the replay engine and the free list out of its cone.
      assume (!rp_start_i && !rp_read_i);
`else
      if (start_valid_i) begin
        assume (!(rp_active && (rp_stream == start_stream_i)));
      end
      if (beat_valid_i) begin
        assume (avail[build_stream_q[0]] != '0);
      end
      if (rp_start_i) begin
        assume (idle && !start_valid_i && rp_valid);
      end
      if (rp_read_i) begin
        assume (replaying_q || rp_start_i);
      end
`endif
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q     <= 1'b0;
      first_beat_q   <= 1'b0;
      replaying_q    <= 1'b0;
      build_stream_q <= '0;
    end else begin
      if (start_valid_i) begin
        building_q     <= 1'b1;
        first_beat_q   <= 1'b1;
        build_stream_q <= start_stream_i;
      end else if (start_cancel_i) begin
        building_q <= 1'b0;
      end else if (beat_valid_i) begin
        first_beat_q <= 1'b0;
        if (beat_last_i) building_q <= 1'b0;
      end
      if (rp_start_i) replaying_q <= 1'b1;
      if (rp_read_i && rp_eof) replaying_q <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Peer: frames sent, ended and received in the current session, and its acknowledgements
  // -------------------------------------------------------------------------

  logic [NumStreams-1:0][IdW-1:0] sent_q;
  logic [NumStreams-1:0][IdW-1:0] ended_q;
  logic [NumStreams-1:0][IdW-1:0] delivered_q;
  // the same counts saturated, for compares across the wrap of the frame numbers
  logic [NumStreams-1:0][IdW-1:0] sent_sat_q;
  logic [NumStreams-1:0][IdW-1:0] delivered_sat_q;
  logic                           build_stale_q;
  logic [NumStreams-1:0]          restarting;
  logic [           1:0][IdW-1:0] ack_point;

  for (genvar s = 0; s < NumStreams; s++) begin : gen_restarting
    assign restarting[s] = restart_valid_i && (restart_peer_i == s[1]);
  end

  for (genvar cls = 0; cls < 2; cls++) begin : gen_ack_point
    always_comb begin
      ack_point[cls] = delivered_q[{ack_peer_i, cls[0]}] - IdW'(ack_stale_i[cls]);
`ifndef HSK_FORMAL_POINTERS
      if (rst_ni && ack_in_valid_i) begin
        assume (ack_stale_i[cls] <= AckLife);
        assume (IdW'(ack_stale_i[cls]) <= delivered_sat_q[{ack_peer_i, cls[0]}]);
      end
`endif
    end
  end

  always_comb begin
    ack_in = '0;
    ack_in.peer = PeerW'(ack_peer_i);
    ack_in.req_kind = ack_req_kind_i;
    ack_in.rsp_kind = ack_rsp_kind_i;
`ifdef HSK_FORMAL_POINTERS
    ack_in.req_seq = SeqWireW'(ack_seq_i[0]);
    ack_in.rsp_seq = SeqWireW'(ack_seq_i[1]);
`else
    ack_in.req_seq = SeqWireW'(ack_point[0][SeqW-1:0]);
    ack_in.rsp_seq = SeqWireW'(ack_point[1][SeqW-1:0]);
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q          <= '0;
      ended_q         <= '0;
      delivered_q     <= '0;
      sent_sat_q      <= '0;
      delivered_sat_q <= '0;
      build_stale_q   <= 1'b0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (restarting[s]) begin
          sent_q[s]          <= '0;
          ended_q[s]         <= '0;
          delivered_q[s]     <= '0;
          sent_sat_q[s]      <= '0;
          delivered_sat_q[s] <= '0;
        end else begin
          if (start_valid_i && (start_stream_i == 2'(s))) begin
            sent_q[s] <= sent_q[s] + 1'b1;
            if (sent_sat_q[s] != IdW'(2 * Window)) sent_sat_q[s] <= sent_sat_q[s] + 1'b1;
          end
          if (beat_valid_i && beat_last_i && !build_stale_q && (build_stream_q == 2'(s))) begin
            ended_q[s] <= ended_q[s] + 1'b1;
          end
          if (deliver_i[s] && (delivered_q[s] != ended_q[s])) begin
            delivered_q[s] <= delivered_q[s] + 1'b1;
            if (delivered_sat_q[s] != IdW'(Window)) delivered_sat_q[s] <= delivered_sat_q[s] + 1'b1;
          end
        end
      end
      if (start_valid_i) begin
        build_stale_q <= 1'b0;
      end else if (building_q && restarting[build_stream_q]) begin
        build_stale_q <= 1'b1;
      end
    end
  end

  // A frame of a restarting peer may be dropped before its first line.
  always_comb begin
    if (rst_ni && start_cancel_i) begin
      assume (building_q && first_beat_q && !beat_valid_i && !start_valid_i);
      assume (build_stale_q || restarting[build_stream_q]);
    end
  end

  // -------------------------------------------------------------------------
  // Every replay line: owner, frame number, frame still open, owner restarted
  // -------------------------------------------------------------------------

  logic [NumLines-1:0]          line_used_q;
  logic [NumLines-1:0]          line_open_q;
  logic [NumLines-1:0]          line_stale_q;
  logic [NumLines-1:0][    1:0] line_stream_q;
  logic [NumLines-1:0][IdW-1:0] line_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_used_q   <= '0;
      line_open_q   <= '0;
      line_stale_q  <= '0;
      line_stream_q <= '0;
      line_frame_q  <= '0;
    end else begin
      for (int line = 0; line < NumLines; line++) begin
        if (restarting[line_stream_q[line]]) line_stale_q[line] <= 1'b1;
        if (beat_valid_i && beat_last_i) line_open_q[line] <= 1'b0;
      end
      if (free_valid) begin
        line_used_q[free_line] <= 1'b0;
      end
      if (alloc_valid) begin
        line_used_q[alloc_line]   <= 1'b1;
        line_open_q[alloc_line]   <= !beat_last_i;
        line_stale_q[alloc_line]  <= build_stale_q || restarting[build_stream_q];
        line_stream_q[alloc_line] <= build_stream_q;
        line_frame_q[alloc_line]  <= sent_q[build_stream_q] - 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------

  logic [NumStreams-1:0][IdW-1:0] freed;
  logic [NumStreams-1:0]          stream_empty;
  logic [    CountW-1:0]          used_lines;
  logic [       IdW-1:0]          free_frame_age;

  for (genvar s = 0; s < NumStreams; s++) begin : gen_freed
    // frames of the session that the design no longer counts as unacknowledged
    assign freed[s] = sent_q[s] - IdW'(u_replay.unacked_q[s]);
    assign stream_empty[s] = (u_replay.unacked_q[s] == '0) && (u_replay.returnable_q[s] == '0);
  end

  always_comb begin
    used_lines = '0;
    for (int line = 0; line < NumLines; line++) begin
      used_lines = used_lines + CountW'(line_used_q[line]);
    end
  end

  assign free_frame_age = freed[line_stream_q[free_line]] - line_frame_q[free_line];

  // Without the peer, the pointer proof takes any acknowledgement, and the sequence state is
  // checked by the bound properties alone.
`ifndef HSK_FORMAL_POINTERS

  for (genvar s = 0; s < NumStreams; s++) begin : gen_stream_check
    always_comb begin
      if (rst_ni) begin
        // Next and oldest never cross, and the outstanding frames fit the window.
        assert (u_replay.seq_q[s] == sent_q[s][SeqW-1:0]);
        assert (IdW'(u_replay.unacked_q[s]) <= sent_sat_q[s]);
        assert (u_replay.unacked_q[s] <= Window);

        // An acknowledgement frees only frames the peer has received.
        assert (IdW'(delivered_q[s] - freed[s]) <= IdW'(Window));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // A line is returned once, after its frame ended, and only when that frame was acknowledged
      // or its session restarted.
      if (free_valid) begin
        assert (line_used_q[free_line] && !line_open_q[free_line]);
        assert (line_stale_q[free_line] ||
                (free_frame_age != '0 && free_frame_age <= IdW'(2 * Window)));
      end
      if (alloc_valid) begin
        assert (!line_used_q[alloc_line] || (free_valid && (free_line == alloc_line)));
      end

      // Lines freed equal lines allocated: the free list holds every line not in use, and a
      // stream with nothing outstanding or returnable holds none.
      assert (CountW'(NumLines) - used_lines == free_count);
      for (int line = 0; line < NumLines; line++) begin
        if (line_used_q[line] && stream_empty[line_stream_q[line]] &&
            !(building_q && (build_stream_q == line_stream_q[line]))) begin
          assert (1'b0);
        end
      end
    end
  end

`endif

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (rp_read_i && rp_eof && rp_seq == 3'd1);
      cover (free_valid && line_stale_q[free_line]);
      cover (u_replay.unacked_q[1] == Window);
    end
  end

endmodule
