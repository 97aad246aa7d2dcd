// Test programs for node resets, restart commands, stray HBM answers and restart aliasing

  localparam int RtxDefault = 2048;
  localparam int RtxSmallest = 1024;
  localparam int FrameLifetime = 1 << 20;

  bit traffic_on;
  int stray_base[NumNodes];

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // IDs follow the target, so that one peer's answers never wait behind another's
  function automatic tb_txn pair_txn(int node, int target, int parts[$], int write_pct = 60);
    longint unsigned offset;
    int size;
    int len;
    logic [1:0] burst;
    txn_kind_e kind = ($urandom_range(99, 0) < write_pct) ? KindWrite : KindRead;
    random_shape(hot_bytes, offset, size, len, burst);
    return make_txn(node, kind, fab_addr(target, offset), parts[$urandom_range(parts.size() - 1, 0)],
                    4 * target + $urandom_range(3, 0), size, len, burst);
  endfunction

  // requests among all nodes until traffic_on drops, an atomic now and then
  task automatic pair_traffic(int nodes[$], int parts[$]);
    while (traffic_on) begin
      int node = nodes[$urandom_range(nodes.size() - 1, 0)];
      int target;
      do target = nodes[$urandom_range(nodes.size() - 1, 0)]; while (target == node);
      if (node_paused[node]) begin
        wait_cycles(1);
        continue;
      end
      if ($urandom_range(19, 0) == 0) begin
        issue(atomic_at(node, target, 'h200 + 64 * $urandom_range(3, 0),
                        parts[$urandom_range(parts.size() - 1, 0)], 48 + target, random_atop()));
      end else begin
        issue(pair_txn(node, target, parts));
      end
      wait_cycles($urandom_range(12, 1));
      while (env.aw_q[node].size() + env.ar_q[node].size() > 24) @(posedge clk);
    end
  endtask

  // cycles until both nodes report their session with the other up
  task automatic time_session(int a, int b, longint unsigned from, int limit, output int cycles);
    bit up;
    forever begin
      session_both(a, b, up);
      if (up) break;
      if (env.cycle - from > longint'(limit)) begin
        cycles = -1;
        return;
      end
      wait_cycles(4);
    end
    cycles = int'(env.cycle - from);
  endtask

  task automatic check_stray_count(int node);
    logic [ApbDataW-1:0] data;
    int taken = env.count_stray_taken[node] - stray_base[node];
    apb_read(node, RegHbmStray, data);
    $display("MEASURE node%0d_hbm_stray=%0d taken=%0d", node, data, taken);
    if (int'(data) != taken) begin
      env.error($sformatf("node%0d HBM_STRAY=%0d after %0d stray answers were taken", node, data,
                          taken), 1);
    end
  endtask

  // Reset one node, optionally with every input forced active and a transfer on every port in
  // the first cycle after reset, then configure it with a new incarnation. link_en is the cycle
  // after the LINK_EN write.
  task automatic reset_rejoin(int node, bit edges, output longint unsigned link_en);
    logic [ApbDataW-1:0] data;
    int other = (node + 1) % NumNodes;
    tb_txn first_rd;
    tb_txn first_wr;

    node_paused[node] = 1;
    @(negedge clk);
    rst_n[node] = 1'b0;
    env.node_in_reset[node] = 1;
    env.abandon_node(node);
    stray_base[node] = env.count_stray_taken[node];
    env.note($sformatf("node%0d reset", node));
    poke[node] = edges;
    repeat (ResetCycles) @(negedge clk);

    // first cycle: a fabric read and write (DECERR, no windows yet), an APB read of ID, the
    // waiting frame on MAC RX (dropped, link off) and stray HBM answers if asked for
    if (edges) begin
      first_rd = make_txn(node, KindRead, fab_addr(other, 'h100), 1, 7, 6, 0, BurstIncr);
      first_wr = make_txn(node, KindWrite, fab_addr(other, 'h180), 1, 7, 6, 0, BurstIncr);
      env.first_ar[node].push_back(first_rd);
      env.first_aw[node].push_back(first_wr);
      env.first_rx[node] = 1;
      env.first_hbm[node] = $test$plusargs("hbm_stray");
      apb_req[node] = '0;
      apb_req[node].psel = 1'b1;
      apb_req[node].paddr = RegId;
    end
    poke[node] = 1'b0;
    rst_n[node] = 1'b1;
    env.node_in_reset[node] = 0;
    if (edges) begin
      @(posedge clk);
      #0.1 apb_req[node].penable = 1'b1;
      @(posedge clk);
      if (apb_rsp[node].pready !== 1'b1 || apb_rsp[node].prdata !== BlockId
          || apb_rsp[node].pslverr !== 1'b0) begin
        env.error($sformatf("node%0d APB read of ID in the first cycle after reset: PREADY=%b PRDATA=%08h",
                            node, apb_rsp[node].pready, apb_rsp[node].prdata));
      end
      #0.1 apb_req[node] = '0;
      env.first_rx[node] = 0;
      env.first_hbm[node] = 0;
      while (env.open_count[node] != 0 || env.presented[node] != 0) @(posedge clk);
      if (first_rd.seen_resp != RespDecErr || first_wr.seen_resp != RespDecErr) begin
        env.error($sformatf("node%0d first-cycle requests ended %0d and %0d, expected DECERR", node,
                            first_rd.seen_resp, first_wr.seen_resp));
      end
      env.decerr_log[node].delete();
      apb_read(node, RegFaultStatus, data);
      if (data[7:0] != 8'd2) begin
        env.error($sformatf("node%0d FAULT_STATUS=%08h after two first-cycle DECERRs", node, data));
      end
      for (int i = 0; i < 2; i++) apb_write(node, RegFaultPop, 32'h0);
    end

    incarnation[node] += 16'd1;
    configure_node(node);
    link_en = env.cycle;
    node_paused[node] = 0;
  endtask

  // After a reset node sets LINK_EN, every peer with a request waiting either way must be in
  // session within 4 x RTX_TIMEOUT cycles.
  task automatic check_rejoin(int node, longint unsigned link_en, int rtx, string label);
    int cycles[NumNodes];
    for (int peer = 0; peer < NumNodes; peer++) begin
      if (peer == node) continue;
      issue(make_txn(node, KindRead, fab_addr(peer, 'h40), 1, 4 * peer + 3, 6, 0, BurstIncr));
      issue(make_txn(peer, KindRead, fab_addr(node, 'h40), 1, 4 * node + 3, 6, 0, BurstIncr));
    end
    for (int peer = 0; peer < NumNodes; peer++) begin
      if (peer == node) continue;
      time_session(node, peer, link_en, 4 * rtx + 4000, cycles[peer]);
      $display("MEASURE %s_node%0d_peer%0d_session_cycles=%0d target=%0d", label, node, peer,
               cycles[peer], 4 * rtx);
      if (cycles[peer] < 0 || cycles[peer] > 4 * rtx) begin
        env.error($sformatf("node%0d and node%0d not in session %0d cycles after LINK_EN (%s)", node,
                            peer, 4 * rtx, cycles[peer] < 0 ? "never" : $sformatf("%0d", cycles[peer])),
                  1);
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Node resets
  // -------------------------------------------------------------------------

  // Each node in turn resets, alone (no traffic), in mid-traffic, or with every input forced
  // and a transfer on every port in the first cycle after reset. Requests caught by a reset end
  // as the abandonment rule says, and the reference model replays the writes that executed.
  task automatic test_node_reset(string mode);
    int parts[$] = '{1, 3, 6};
    int nodes[$] = '{0, 1, 2};
    longint unsigned link_en;
    bit traffic = mode != "alone";
    bit edges = mode == "first";
    e2e_timeout = 20000;
    for (int n = 0; n < NumNodes; n++) begin
      apb_write(n, RegE2eTimeout, 32'(e2e_timeout));
      bring_up(n, (n + 1) % NumNodes);
    end
    for (int node = 0; node < NumNodes; node++) begin
      traffic_on = traffic;
      fork
        pair_traffic(nodes, parts);
        begin
          wait_cycles(traffic ? 1500 : 200);
          reset_rejoin(node, edges, link_en);
          check_rejoin(node, link_en, RtxDefault, mode);
          wait_cycles(traffic ? 3000 : 0);
          traffic_on = 0;
        end
      join
      wait_idle();
      wait_cycles(AbandonEndCycles);
      if (edges) check_stray_count(node);
      $display("MEASURE %s_node%0d_abandoned_end_worst_cycles=%0d bound=%0d", mode, node,
               env.abandon_worst, AbandonEndCycles);
    end

    // everything after the last reset must succeed
    for (int i = 0; i < 120; i++) begin
      int node = i % NumNodes;
      issue(pair_txn(node, (node + 1 + i / NumNodes % 2) % NumNodes, parts));
    end
    wait_idle();
  endtask

  // -------------------------------------------------------------------------
  // Stray HBM answers
  // -------------------------------------------------------------------------

  // R beats with write IDs and Bs with read IDs on idle HBM response channels of every node
  // under traffic: dropped, counted, and nothing else changes
  task automatic test_hbm_stray();
    int parts[$] = '{0, 2, 5};
    int nodes[$] = '{0, 1, 2};
    traffic_on = 1;
    fork
      pair_traffic(nodes, parts);
      begin
        wait_cycles(20000);
        traffic_on = 0;
      end
    join
    wait_idle();
    wait_cycles(200);
    for (int n = 0; n < NumNodes; n++) check_stray_count(n);
    for (int n = 0; n < NumNodes; n++) begin
      if (env.count_stray_taken[n] == 0) env.error($sformatf("node%0d took no stray answer", n), 1);
    end
  endtask

  // -------------------------------------------------------------------------
  // Restart command
  // -------------------------------------------------------------------------

  task automatic peer_restart(int node, int peer);
    apb_write(node, RegPeerRestart, 32'(peer));
    env.pair_trigger(node, peer, 0);
    env.note($sformatf("node%0d restarts its session with node%0d", node, peer));
  endtask

  // wait until the pair has settled at least once more than before
  task automatic wait_settled(int a, int b, int earlier, int limit);
    longint unsigned start = env.cycle;
    while (env.count_settled[a][b] <= earlier && env.cycle - start < longint'(limit)) begin
      wait_cycles(16);
    end
    if (env.count_settled[a][b] <= earlier) begin
      env.error($sformatf("node%0d and node%0d not back in session %0d cycles after a restart", a, b,
                          limit), 1);
    end else begin
      $display("MEASURE restart_settle_cycles=%0d", env.cycle - start);
    end
  endtask

  // Node 0 restarts its session with node 1 under traffic to both peers: requests to node 1
  // end as the abandonment rule says, node 2 is undisturbed, and node 1 is reached again. Then
  // a burst of restart commands from each side must advance the restart count at most once per
  // RTX_TIMEOUT.
  task automatic test_peer_restart();
    int parts[$] = '{1, 2, 4};
    int nodes[$] = '{0, 1, 2};
    int settled;
    for (int n = 0; n < NumNodes; n++) begin
      apb_write(n, RegRtxTimeout, 32'(RtxSmallest));
      env.advance_spacing[n] = RtxSmallest;
    end
    bring_up(0, 1);
    bring_up(0, 2);
    bring_up(1, 2);

    traffic_on = 1;
    fork
      pair_traffic(nodes, parts);
      begin
        wait_cycles(3000);
        settled = env.count_settled[0][1];
        peer_restart(0, 1);
        wait_settled(0, 1, settled, 4 * RtxSmallest + 2000);
        wait_cycles(3000);

        // the peer restarts node 0
        settled = env.count_settled[0][1];
        peer_restart(1, 0);
        wait_settled(0, 1, settled, 4 * RtxSmallest + 2000);
        wait_cycles(3000);

        // four commands within one interval, from both sides
        settled = env.count_settled[0][1];
        for (int k = 0; k < 4; k++) begin
          peer_restart(k % 2, 1 - k % 2);
          wait_cycles(150);
        end
        wait_settled(0, 1, settled, 8 * RtxSmallest + 2000);
        wait_cycles(3000);
        traffic_on = 0;
      end
    join
    wait_idle();
    $display("MEASURE peer_restart_advances_0_to_1=%0d 1_to_0=%0d min_gap=%0d,%0d spacing=%0d",
             env.count_advances[0][1], env.count_advances[1][0], env.advance_min_gap[0][1],
             env.advance_min_gap[1][0], RtxSmallest);
    $display("MEASURE peer_restart_abandoned_end_worst_cycles=%0d bound=%0d", env.abandon_worst,
             AbandonEndCycles);
    if (env.count_advances[0][1] < 3 || env.count_advances[1][0] < 3) begin
      env.error($sformatf("restart commands advanced the restart counts %0d and %0d times, expected at least 3 each",
                          env.count_advances[0][1], env.count_advances[1][0]), 1);
    end

    // traffic to node 1 resumes and must succeed
    for (int i = 0; i < 90; i++) issue(pair_txn(i % 2 == 0 ? 0 : 1, i % 2 == 0 ? 1 : 0, parts));
    wait_idle();
  endtask

  // -------------------------------------------------------------------------
  // Restart aliasing
  // -------------------------------------------------------------------------

  // A request frame with a write from node 0 to node 1 is held in the switch for nearly the
  // hold time (+hold=N, at most the frame lifetime) while restart commands keep coming, on node
  // 0 for node 1 (side a: the held frame's own session grows old) or on node 1 for node 0 (side
  // b: the session it echoes grows old). RTX_TIMEOUT is the smallest allowed, so the restart
  // count advances as often as the specification permits. Released once the session is up
  // again, the frame must be dropped, and traffic must resume.
  task automatic test_restart_alias(int side);
    int hold = 60000;
    int restarter = side == 0 ? 0 : 1;
    int peer = 1 - restarter;
    int commands = 0;
    int settled;
    tb_txn held;
    longint unsigned sent_at;
    longint unsigned stop_at;
    void'($value$plusargs("hold=%d", hold));
    if (hold > FrameLifetime) hold = FrameLifetime;
    for (int n = 0; n < 2; n++) begin
      apb_write(n, RegRtxTimeout, 32'(RtxSmallest));
      apb_write(n, RegE2eTimeout, 32'd20000);
      env.advance_spacing[n] = RtxSmallest;
    end
    bring_up(0, 1);

    env.sw_hold_req[0][1] = 1;
    held = doomed(make_txn(0, KindWrite, fab_addr(1, 'hA00), 3, 4, 7, 1, BurstIncr));
    issue(held);
    while (env.held_frames.size() == 0) @(posedge clk);
    sent_at = env.held_frames[0].beat_cycle[0];
    stop_at = sent_at + longint'(hold) - 4 * RtxSmallest;

    // restart commands faster than the spacing allows, with a read waiting so that node 0
    // keeps asking for its session
    while (env.cycle < stop_at) begin
      peer_restart(restarter, peer);
      commands++;
      if (commands % 4 == 0) issue(doomed(make_txn(0, KindRead, fab_addr(1, 'h80), 2, 9, 6, 0, BurstIncr)));
      if (commands % 256 == 0) env.note($sformatf("%0d restart commands", commands));
      wait_cycles(RtxSmallest / 3);
    end
    settled = env.count_settled[0][1];
    wait_settled(0, 1, settled, 8 * RtxSmallest + 4000);
    $display("MEASURE restart_alias_commands=%0d advances=%0d min_gap=%0d spacing=%0d", commands,
             env.count_advances[restarter][peer], env.advance_min_gap[restarter][peer], RtxSmallest);

    // release the frame before its lifetime ends; its write must never execute
    held.no_exec_after = env.cycle;
    $display("MEASURE restart_alias_hold_cycles=%0d lifetime=%0d", env.cycle - sent_at, FrameLifetime);
    if (env.cycle - sent_at > FrameLifetime) env.error("held frame outlived the frame lifetime", 1);
    foreach (env.held_frames[i]) begin
      env.held_frames[i].ready_cycle = env.cycle;
      env.net_rx[1].push_back(env.held_frames[i]);
    end
    env.held_frames.delete();
    wait_cycles(2000);
    for (int i = 0; i < 60; i++) issue(pair_txn(i % 2, 1 - i % 2, '{3, 5}));
    wait_idle();
  endtask

  // -------------------------------------------------------------------------
  // Refused source
  // -------------------------------------------------------------------------

  // src keeps 256 reads of 32 bytes open at dst, from 32 partitions
  task automatic flood_reads(int src, int dst, int cycles);
    tb_txn live[32][$];
    longint unsigned stop_at = env.cycle + longint'(cycles);
    for (int p = 0; p < 32; p++) env.part_rd_cap[src][p] = 8;
    while (env.cycle < stop_at) begin
      for (int p = 0; p < 32; p++) begin
        if (count_live(live[p], 1) < 8) begin
          tb_txn t = sized_txn(src, dst, KindRead, 32, p, p);
          live[p].push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    for (int p = 0; p < 32; p++) env.part_rd_cap[src][p] = -1;
  endtask

  // the first frame from a to b at or after a cycle whose request acknowledgement shows frame
  // seq accepted
  function automatic longint unsigned accepted_at(int a, int b, int seq, longint unsigned after);
    int mask = (1 << TbSeqW) - 1;
    for (int i = 0; i < env.wire_frames[a].size(); i++) begin
      tb_wire_frame f = env.wire_frames[a][i];
      int ahead = (f.req_ack_seq - seq) & mask;
      if (f.dst != b || f.cycle < after || f.req_ack_kind == AckNone) continue;
      if (ahead >= 1 && ahead < (1 << (TbSeqW - 1))) return f.cycle;
    end
    return 0;
  endfunction

  // Node 1 keeps node 2's response resources nearly full with 32-byte reads that node 2's HBM
  // answers after 1,500 cycles, while node 0 sends rounds of 32 reads of 32 bytes to node 2, a
  // frame each. A refused frame of node 0 must be accepted within 5/4 x BUSY_BACKOFF + 2D + 128
  // cycles of node 2 holding what it needs, which we take as node 2 having sent 32 answers
  // after node 0's claim began (and their acknowledgements having come back). Node 0 must never
  // mark node 2 down.
  task automatic test_refused_source();
    localparam int Backoff = 256;
    localparam int HbmSlow = 1500;
    localparam int AckSlack = 40;
    int delay = env.sw_latency + 48;
    int bound = Backoff * 5 / 4 + 2 * delay + 128;
    int mask = (1 << TbSeqW) - 1;
    bit seen[int];
    int refused = 0;
    int late = 0;
    longint signed worst = -1;
    longint unsigned wait_worst = 0;
    int downs;
    int overflow;
    tb_txn sent[$];
    bring_up(0, 2);
    bring_up(1, 2);
    apb_write(0, RegRtxTimeout, 32'(RtxSmallest));
    apb_write(0, RegRetryLimit, 32'd2);
    env.wire_log_on = 1;
    env.hbm_slow_cycles[2] = HbmSlow;
    env.hbm_slow_rd[2] = 1000000;
    fork
      flood_reads(1, 2, 30000);
      begin
        wait_cycles(3000);
        for (int p = 0; p < 8; p++) env.part_rd_cap[0][p] = 4;
        for (int r = 0; r < 10; r++) begin
          for (int k = 0; k < 32; k++) begin
            tb_txn t = sized_txn(0, 2, KindRead, 32, k % 8, 100 + k % 8);
            sent.push_back(t);
            issue(t);
          end
          while (env.open_count[0] + env.presented[0] + env.ar_q[0].size() != 0) @(posedge clk);
        end
        for (int p = 0; p < 8; p++) env.part_rd_cap[0][p] = -1;
      end
    join
    env.hbm_slow_rd[2] = 0;
    wait_idle();
    env.wire_log_on = 0;

    for (int b = 0; b < env.wire_frames[2].size(); b++) begin
      tb_wire_frame busy = env.wire_frames[2][b];
      longint unsigned claim;
      longint unsigned freed = 0;
      longint unsigned accept;
      int answers = 0;
      if (busy.dst != 0 || busy.req_ack_kind != AckBusy || seen.exists(busy.req_ack_seq)) continue;
      seen[busy.req_ack_seq] = 1;
      refused++;

      // node 1 refused shortly before and not yet accepted holds the claim first
      claim = busy.cycle;
      for (int i = b - 1; i >= 0; i--) begin
        tb_wire_frame f = env.wire_frames[2][i];
        if (f.dst != 1 || f.req_ack_kind == AckNone) continue;
        if (f.req_ack_kind == AckBusy && busy.cycle - f.cycle <= Backoff + RtxDefault) begin
          longint unsigned other = accepted_at(2, 1, f.req_ack_seq, f.cycle);
          if (other > claim) claim = other;
        end
        break;
      end

      for (int i = 0; i < env.wire_rsp_cycle[2].size(); i++) begin
        if (env.wire_rsp_cycle[2][i] < claim) continue;
        answers++;
        if (answers == 32) begin
          freed = env.wire_rsp_cycle[2][i] + longint'(2 * delay);
          break;
        end
      end
      accept = accepted_at(2, 0, busy.req_ack_seq, busy.cycle);
      if (accept == 0 || freed == 0) begin
        env.error($sformatf("node 0 frame %0d refused at %0d: accepted at %0d, 32 answers sent by %0d",
                            busy.req_ack_seq, busy.cycle, accept, freed));
        continue;
      end
      if (longint'(accept) - longint'(freed) > worst) worst = longint'(accept) - longint'(freed);
      if (accept - busy.cycle > wait_worst) wait_worst = accept - busy.cycle;
      if (accept > freed + longint'(bound + AckSlack)) begin
        late++;
        env.error($sformatf("node 0 frame %0d refused at %0d, claim from %0d, resources free by %0d, accepted at %0d",
                            busy.req_ack_seq, busy.cycle, claim, freed, accept));
      end
    end
    $display("MEASURE refused_source_frames=%0d late=%0d worst_after_free=%0d bound=%0d refusal_to_accept_worst=%0d",
             refused, late, worst, bound + AckSlack, wait_worst);
    if (refused == 0) env.error("node 2 never refused a frame of node 0", 1);
    drain_faults(0, FaultCodePeerDown, 2, downs, overflow);
    $display("MEASURE refused_source_peer_down_entries=%0d", downs);
    if (downs != 0) env.error($sformatf("node 0 marked node 2 down %0d times", downs), 1);
  endtask
