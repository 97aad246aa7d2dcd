// Test programs for end-to-end deadlines, the review cases and the protocol model's cases

  localparam int E2eShort = 2000;
  localparam int AckTarget = 16;
  localparam logic [3:0] FaultCodeTimeout = 4'd4;
  localparam logic [3:0] FaultCodePeerDown = 4'd5;

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // a write and a read each way between two nodes, so that both sessions are up
  task automatic bring_up(int a, int b);
    issue(make_txn(a, KindWrite, fab_addr(b, 'h40), 1, 1, 6, 0, BurstIncr));
    issue(make_txn(b, KindWrite, fab_addr(a, 'h40), 1, 1, 6, 0, BurstIncr));
    wait_idle();
    issue(make_txn(a, KindRead, fab_addr(b, 'h40), 1, 1, 6, 0, BurstIncr));
    issue(make_txn(b, KindRead, fab_addr(a, 'h40), 1, 1, 6, 0, BurstIncr));
    wait_idle();
  endtask

  // first request element of a partition on the wire at or after a cycle
  function automatic longint unsigned elem_cycle(int node, int part, longint unsigned after);
    for (int k = 0; k < env.wire_req[node].size(); k++) begin
      if (env.wire_req[node][k].part == part && env.wire_req[node][k].cycle >= after) begin
        return env.wire_req[node][k].cycle;
      end
    end
    return 0;
  endfunction

  task automatic read_session(int node, int peer, output bit up);
    logic [ApbDataW-1:0] sess;
    apb_read(node, RegSessUpLo, sess);
    up = sess[peer] === 1'b1;
  endtask

  task automatic session_both(int a, int b, output bit up);
    bit up_a;
    bit up_b;
    read_session(a, b, up_a);
    read_session(b, a, up_b);
    up = up_a && up_b;
  endtask

  // drain the fault log; count entries of one code and peer, and the overflow
  task automatic drain_faults(int node, logic [3:0] code, int peer, output int matched,
                              output int overflow);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] info;
    matched = 0;
    apb_read(node, RegFaultStatus, status);
    overflow = int'(status[31:16]);
    for (int i = 0; i < int'(status[7:0]); i++) begin
      apb_read(node, RegFaultInfo, info);
      if (info[31] && info[27:24] == code && int'(info[21:16]) == peer) matched++;
      apb_write(node, RegFaultPop, 32'h0);
    end
  endtask

  // a request whose SLVERR is required: the model predicts OKAY, so allow the failure and check
  // the outcome at the end
  function automatic tb_txn doomed(tb_txn t);
    t.may_fail = 1;
    return t;
  endfunction

  task automatic expect_slverr(tb_txn list[$], string what);
    foreach (list[i]) begin
      if (list[i].seen_resp != RespSlvErr) begin
        env.error($sformatf("%s ended with %0d, expected SLVERR: %s", what, list[i].seen_resp,
                            list[i].describe()));
      end
    end
  endtask

  // reads among nodes with the given partitions for a number of cycles
  task automatic reads_for(int node, int target, int cycles, int parts[$], int ids[$],
                           longint unsigned base, bit may_fail = 0);
    longint unsigned stop_at = env.cycle + longint'(cycles);
    while (env.cycle < stop_at) begin
      tb_txn t = make_txn(node, KindRead, fab_addr(target, base + 64 * $urandom_range(63, 0)),
                          parts[$urandom_range(parts.size() - 1, 0)],
                          ids[$urandom_range(ids.size() - 1, 0)], 6, 0, BurstIncr);
      t.may_fail = may_fail;
      issue(t);
      wait_cycles($urandom_range(30, 5));
    end
  endtask

  // reset a node and bring it back with a new incarnation, without waiting for its sessions
  task automatic restart_node(int node);
    node_paused[node] = 1;
    env.loss_ok[node] = 1;
    env.open_to_failure(node);
    @(negedge clk);
    rst_n[node] = 1'b0;
    env.node_in_reset[node] = 1;
    env.abandon_node(node);
    env.note($sformatf("node%0d reset", node));
    repeat (ResetCycles) @(negedge clk);
    rst_n[node] = 1'b1;
    env.node_in_reset[node] = 0;
    incarnation[node] += 16'd1;
    configure_node(node);
    node_paused[node] = 0;
    env.loss_ok[node] = 0;
  endtask

  // node 2 keeps node 1's response units full with 32-byte reads that HBM answers slowly
  task automatic busy_flood(int cycles);
    tb_txn live[32][$];
    longint unsigned stop_at = env.cycle + longint'(cycles);
    for (int p = 0; p < 32; p++) env.part_rd_cap[2][p] = 8;
    while (env.cycle < stop_at) begin
      for (int p = 0; p < 32; p++) begin
        if (count_live(live[p], 1) < 8) begin
          tb_txn t = sized_txn(2, 1, KindRead, 32, p, p);
          live[p].push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    for (int p = 0; p < 32; p++) env.part_rd_cap[2][p] = -1;
  endtask

  // node 0 sends rounds of 32 reads of 32 bytes to node 1, enough to fill one frame each
  task automatic large_read_frames(int rounds, output tb_txn sent[$]);
    for (int p = 0; p < 8; p++) env.part_rd_cap[0][p] = 4;
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < 32; k++) begin
        tb_txn t = sized_txn(0, 1, KindRead, 32, k % 8, 100 + k % 8);
        sent.push_back(t);
        issue(t);
      end
      while (env.open_count[0] + env.presented[0] + env.ar_q[0].size() != 0) @(posedge clk);
    end
    for (int p = 0; p < 8; p++) env.part_rd_cap[0][p] = -1;
  endtask

  // -------------------------------------------------------------------------
  // End-to-end deadline
  // -------------------------------------------------------------------------

  // a read whose HBM access at node 1 answers after node 0's deadline: SLVERR between the
  // deadline and 9/8 of it after the grant, the late response dropped, and 600 reads and writes
  // after it, enough to reuse every read tag, get their own data
  task automatic test_e2e_late_read();
    tb_txn late;
    longint unsigned grant;
    longint unsigned stop_at;
    int timeouts;
    int found;
    int overflow;
    longint unsigned next_drain;
    int count = 600;
    void'($value$plusargs("count=%d", count));
    apb_write(0, RegE2eTimeout, 32'(E2eShort));
    env.e2e_cycles[0] = E2eShort;
    bring_up(0, 1);
    env.wire_log_on = 1;

    env.hbm_slow_cycles[1] = 4 * E2eShort;
    env.hbm_slow_rd[1] = 1;
    late = doomed(make_txn(0, KindRead, fab_addr(1, 'h500), 9, 1, 7, 0, BurstIncr));
    issue(late);
    wait_idle();
    expect_slverr('{late}, "read answered late at HBM");
    grant = elem_cycle(0, 9, late.accept_cycle);
    if (grant == 0) env.error("late read never seen on the wire", 1);
    else begin
      int cycles = int'(late.done_cycle - grant);
      $display("MEASURE e2e_read_timeout_cycles=%0d range=%0d..%0d", cycles, E2eShort,
               E2eShort * 9 / 8);
      if (cycles < E2eShort - GrantToWireSlack || cycles > E2eShort * 9 / 8 + 64) begin
        env.error($sformatf("read timed out %0d cycles after its grant, deadline %0d", cycles,
                            E2eShort), 1);
      end
    end

    // The requests queued behind the late read at node 1 time out too, often more than the 16
    // entries of the log, so we drain it while the traffic runs and require that none overflowed.
    drain_faults(0, FaultCodeTimeout, 1, timeouts, overflow);
    next_drain = env.cycle + 128;

    // the late response comes back while these run, on the same ID and partition
    stop_at = late.accept_cycle + 6 * E2eShort;
    while (env.cycle < stop_at) begin
      issue(random_txn(0, '{9, 1}, '{1, 2}));
      wait_cycles($urandom_range(12, 1));
      while (env.aw_q[0].size() + env.ar_q[0].size() > 16) @(posedge clk);
      if (env.cycle >= next_drain) begin
        drain_faults(0, FaultCodeTimeout, 1, found, overflow);
        timeouts += found;
        next_drain = env.cycle + 128;
      end
    end
    for (int i = 0; i < count; i++) begin
      issue(random_txn(0, '{9, 1, 2, 3}, '{1, 2, 3}));
      while (env.aw_q[0].size() + env.ar_q[0].size() > 32) @(posedge clk);
      if (env.cycle >= next_drain) begin
        drain_faults(0, FaultCodeTimeout, 1, found, overflow);
        timeouts += found;
        next_drain = env.cycle + 128;
      end
    end
    wait_idle();
    drain_faults(0, FaultCodeTimeout, 1, found, overflow);
    timeouts += found;
    $display("MEASURE e2e_timeout_fault_entries=%0d other_requests_timed_out=%0d", timeouts,
             env.count_timed_out);
    if (overflow != 0) env.error($sformatf("fault log overflowed %0d times between drains", overflow));
    if (timeouts != 1 + env.count_timed_out) begin
      env.error($sformatf("%0d timeout fault entries for %0d timeouts", timeouts,
                          1 + env.count_timed_out));
    end
  endtask

  // a write whose W beats arrive long after its AW is granted only after WLAST and succeeds; a
  // write that then waits too long for its B times out counted from its grant, not its AW
  task automatic test_e2e_write_wlast();
    tb_txn held;
    tb_txn late;
    longint unsigned grant;
    apb_write(0, RegE2eTimeout, 32'(E2eShort));
    env.e2e_cycles[0] = E2eShort;
    bring_up(0, 1);
    env.wire_log_on = 1;

    held = make_txn(0, KindWrite, fab_addr(1, 'h700), 10, 2, 7, 1, BurstIncr);
    held.w_hold = 3 * E2eShort;
    issue(held);
    for (int i = 0; i < 40; i++) begin
      issue(make_txn(0, KindRead, fab_addr(1, 'h800 + 64 * (i % 8)), 11, 3, 6, 0, BurstIncr));
      wait_cycles(50);
    end
    wait_idle();
    grant = elem_cycle(0, 10, held.accept_cycle);
    $display("MEASURE e2e_held_write_wlast_to_wire_cycles=%0d aw_to_wlast=%0d", grant - held.w_last_cycle,
             held.w_last_cycle - held.accept_cycle);
    if (grant == 0 || grant < held.w_last_cycle) begin
      env.error($sformatf("write with WLAST at %0d seen on the wire at %0d", held.w_last_cycle,
                          grant), 1);
    end
    if (held.seen_resp != RespOkay) env.error("write held before WLAST did not end OKAY", 1);

    // W held for a deadline, then HBM answers the B after two more: SLVERR a deadline after grant
    env.hbm_slow_cycles[1] = 3 * E2eShort;
    env.hbm_slow_wr[1] = 1;
    late = doomed(make_txn(0, KindWrite, fab_addr(1, 'h700), 12, 2, 7, 1, BurstIncr));
    late.w_hold = E2eShort;
    issue(late);
    wait_idle();
    expect_slverr('{late}, "write answered late at HBM");
    grant = elem_cycle(0, 12, late.accept_cycle);
    if (grant != 0) begin
      int cycles = int'(late.done_cycle - grant);
      $display("MEASURE e2e_write_timeout_cycles=%0d range=%0d..%0d wlast_to_done=%0d", cycles,
               E2eShort, E2eShort * 9 / 8, late.done_cycle - late.w_last_cycle);
      if (cycles < E2eShort - GrantToWireSlack || cycles > E2eShort * 9 / 8 + 64) begin
        env.error($sformatf("write timed out %0d cycles after its grant, deadline %0d", cycles,
                            E2eShort), 1);
      end
    end else env.error("late write never seen on the wire", 1);

    // after its late B, writes of the same source and bytes go on
    wait_cycles(3 * E2eShort);
    for (int i = 0; i < 200; i++) begin
      issue(random_txn(0, '{10, 12}, '{2, 4}));
      while (env.aw_q[0].size() + env.ar_q[0].size() > 16) @(posedge clk);
    end
    wait_idle();
  endtask

  // -------------------------------------------------------------------------
  // Review cases
  // -------------------------------------------------------------------------

  // SR-01: node 0 resets while node 1's HBM still holds its reads. Node 0 comes back at once
  // and reads other bytes with the same tags; the old responses must never complete them.
  task automatic test_peer_reset_old_responses();
    bring_up(0, 1);
    env.hbm_slow_cycles[1] = 6000;
    env.hbm_slow_rd[1] = 8;
    for (int i = 0; i < 8; i++) begin
      issue(make_txn(0, KindRead, fab_addr(1, 'h1000 + 128 * i), 1, i % 4, 7, 0, BurstIncr));
    end
    while (env.hbm_slow_rd[1] != 0) @(posedge clk);
    restart_node(0);
    fork
      reads_for(0, 1, 8000, '{1}, '{0, 1, 2, 3}, 'h3000);
      for (int i = 0; i < 100; i++) begin
        issue(random_txn(0, '{1, 2}, '{4, 5}));
        wait_cycles($urandom_range(80, 20));
      end
    join
    wait_idle();
  endtask

  // SR-02: node 0 holds all 256 read tags in reads to node 1 when node 1 resets; the reads time
  // out, and 600 more reads and writes afterwards need every tag back
  task automatic test_restart_lost_reads();
    tb_txn first[$];
    int timeouts;
    int overflow;
    apb_write(0, RegE2eTimeout, 32'(3000));
    env.e2e_cycles[0] = 3000;
    bring_up(0, 1);
    for (int p = 0; p < 32; p++) env.part_rd_cap[0][p] = 8;
    env.hbm_slow_cycles[1] = 20000;
    env.hbm_slow_rd[1] = 1000;
    for (int i = 0; i < 256; i++) begin
      tb_txn t = make_txn(0, KindRead, fab_addr(1, 'h2000 + 64 * (i % 64)), i % 32, i % 32, 6, 0,
                          BurstIncr);
      first.push_back(t);
      issue(t);
    end
    while (env.ar_q[0].size() + env.presented[0] != 0) @(posedge clk);
    wait_cycles(500);
    restart_node(1);
    env.hbm_slow_rd[1] = 0;
    wait_idle();
    foreach (first[i]) begin
      if (first[i].seen_resp != RespOkay && first[i].seen_resp != RespSlvErr) begin
        env.error($sformatf("read lost with its session ended with %0d", first[i].seen_resp));
      end
    end
    for (int i = 0; i < 600; i++) begin
      issue(random_txn(0, '{0, 5, 9, 17, 31}, '{0, 1, 2, 3}));
      while (env.aw_q[0].size() + env.ar_q[0].size() > 32) @(posedge clk);
    end
    wait_idle();
    for (int p = 0; p < 32; p++) env.part_rd_cap[0][p] = -1;
    drain_faults(0, FaultCodeTimeout, 1, timeouts, overflow);
    $display("MEASURE restart_lost_reads_timeouts=%0d overflow=%0d", timeouts, overflow);
  endtask

  // SR-03: node 2 is cut off from the start. Node 0's requests to it end with SLVERR after the
  // retry limit and a peer-down entry is logged; once the path is back the session comes up.
  task automatic test_peer_never_up();
    tb_txn lost[$];
    int downs;
    int overflow;
    longint unsigned start;
    longint unsigned up_at = 0;
    bit up;
    apb_write(0, RegRtxTimeout, 32'd1024);
    apb_write(0, RegRetryLimit, 32'd3);
    env.sw_cut[0][2] = 1;
    env.sw_cut[2][0] = 1;
    env.pair_trigger(0, 2, 0);
    start = env.cycle;
    for (int i = 0; i < 10; i++) begin
      tb_txn rd = doomed(make_txn(0, KindRead, fab_addr(2, 'h100 + 64 * i), 3, 1, 6, 0, BurstIncr));
      tb_txn wr = doomed(make_txn(0, KindWrite, fab_addr(2, 'h900 + 64 * i), 3, 2, 6, 0, BurstIncr));
      lost.push_back(rd);
      lost.push_back(wr);
      issue(rd);
      issue(wr);
    end
    fork
      wait_idle();
      begin
        for (int i = 0; i < 100; i++) begin
          issue(random_txn_to(0, 1, '{4}, '{5}));
          issue(random_txn_to(1, 0, '{4}, '{5}));
          wait_cycles(20);
        end
      end
    join
    wait_idle();
    expect_slverr(lost, "request to a peer that never came up");
    $display("MEASURE never_up_slverr_cycles=%0d rtx=1024 retry_limit=3", env.cycle - start);
    drain_faults(0, FaultCodePeerDown, 2, downs, overflow);
    $display("MEASURE never_up_peer_down_entries=%0d", downs);
    if (downs == 0) env.error("no peer-down entry for node 2 in node 0's fault log", 1);

    // the path comes back: requests may fail stop_at the session is up, none after
    env.sw_cut[0][2] = 0;
    env.sw_cut[2][0] = 0;
    start = env.cycle;
    while (env.cycle - start < 40000) begin
      issue(doomed(make_txn(0, KindRead, fab_addr(2, 'h100), 3, 1, 6, 0, BurstIncr)));
      wait_cycles(200);
      session_both(0, 2, up);
      if (up) begin
        up_at = env.cycle;
        break;
      end
    end
    wait_idle();
    if (up_at == 0) env.error("session with node 2 not up 40,000 cycles after its path returned", 1);
    else begin
      $display("MEASURE never_up_session_return_cycles=%0d", up_at - start);
      for (int i = 0; i < 100; i++) issue(random_txn_to(0, 2, '{3, 4}, '{1, 2}));
      wait_idle();
    end
  endtask

  // SR-04: node 1's response units stay nearly full with node 2's slow reads, so node 0's frames
  // of 32 reads are refused BUSY over and over. Node 0 must not mark node 1 down.
  task automatic test_busy_not_down();
    tb_txn sent[$];
    int downs;
    int overflow;
    int flood_cycles = 30000;
    void'($value$plusargs("flood_cycles=%d", flood_cycles));
    bring_up(0, 1);
    bring_up(1, 2);
    apb_write(0, RegRtxTimeout, 32'd1024);
    apb_write(0, RegRetryLimit, 32'd2);
    env.hbm_slow_cycles[1] = 1500;
    env.hbm_slow_rd[1] = 100000;
    fork
      busy_flood(flood_cycles);
      begin
        wait_cycles(2000);
        large_read_frames(12, sent);
      end
    join
    env.hbm_slow_rd[1] = 0;
    wait_idle();
    $display("MEASURE busy_sent_node1_to_node0=%0d node1_to_node2=%0d", env.count_busy_sent[1][0],
             env.count_busy_sent[1][2]);
    if (env.count_busy_sent[1][0] == 0) env.error("node 1 never refused node 0 with BUSY", 1);
    drain_faults(0, FaultCodePeerDown, 1, downs, overflow);
    $display("MEASURE busy_peer_down_entries=%0d", downs);
    if (downs != 0) env.error($sformatf("node 0 marked busy node 1 down %0d times", downs), 1);
  endtask

  // -------------------------------------------------------------------------
  // Protocol model cases
  // -------------------------------------------------------------------------

  // node 0 restarts while node 1 has nothing to send, and node 1's first control frame to it
  // is lost; node 0 must ask again and send its requests
  task automatic test_lost_session_answer();
    bring_up(0, 1);
    wait_cycles(SettleCycles);
    env.sw_ctrl_drop_next[1][0] = 1;
    restart_node(0);
    for (int i = 0; i < 60; i++) issue(random_txn(0, '{1, 2}, '{0, 1, 2}));
    wait_idle();
    if (env.sw_ctrl_drop_next[1][0] != 0) env.error("node 1 sent no control frame to drop", 1);
  endtask

  // wait for a number of peer-down entries in a node's log, popping them as they come
  task automatic wait_downs(int node, int peer, int wanted, int cycles_max, output int seen);
    longint unsigned start = env.cycle;
    int matched;
    int overflow;
    seen = 0;
    while (seen < wanted && env.cycle - start < cycles_max) begin
      drain_faults(node, FaultCodePeerDown, peer, matched, overflow);
      seen += matched;
      if (seen < wanted) wait_cycles(50);
    end
  endtask

  // bring a session back after a cut: requests may fail stop_at it is up both ways
  task automatic wait_session(int a, int b, int cycles_max);
    longint unsigned start = env.cycle;
    bit up;
    forever begin
      session_both(a, b, up);
      if (up) break;
      if (env.cycle - start > cycles_max) begin
        env.error($sformatf("session node%0d-node%0d not up after %0d cycles", a, b, cycles_max), 1);
        return;
      end
      issue(doomed(make_txn(a, KindRead, fab_addr(b, 'h80), 2, 9, 6, 0, BurstIncr)));
      wait_cycles(100);
    end
    wait_idle();
  endtask

  // node 0 marks node 1 down 17 times, each time with the session up again in between, so its
  // restart count for node 1 wraps; traffic must resume every time
  task automatic test_restart_count_wrap();
    int rounds = 17;
    void'($value$plusargs("rounds=%d", rounds));
    bring_up(0, 1);
    apb_write(0, RegRtxTimeout, 32'd1024);
    apb_write(0, RegRetryLimit, 32'd2);
    apb_write(0, RegE2eTimeout, 32'd6000);
    apb_write(1, RegE2eTimeout, 32'd6000);
    for (int r = 0; r < rounds; r++) begin
      int seen;
      env.sw_cut[1][0] = 1;
      env.pair_trigger(0, 1, 0);
      issue(doomed(make_txn(0, KindRead, fab_addr(1, 'h80), 2, 9, 6, 0, BurstIncr)));
      wait_downs(0, 1, 1, 20000, seen);
      if (seen == 0) begin
        env.error($sformatf("round %0d: node 0 never marked node 1 down", r), 1);
        env.sw_cut[1][0] = 0;
        break;
      end
      env.sw_cut[1][0] = 0;
      wait_session(0, 1, 20000);
      for (int i = 0; i < 8; i++) begin
        issue(random_txn(0, '{3}, '{1, 2}));
        issue(random_txn(1, '{3}, '{1, 2}));
      end
      wait_idle();
      env.note($sformatf("restart round %0d done", r));
    end
  endtask

  // a request frame from node 0 is held in the switch while node 0 gets seven restart commands
  // for node 1, one an interval; released after the session is back, it is stale and must be
  // dropped
  task automatic test_restart_burst();
    tb_txn held;
    int settled;
    int advances;
    bring_up(0, 1);
    apb_write(0, RegRtxTimeout, 32'd1024);
    apb_write(0, RegE2eTimeout, 32'd4000);
    env.advance_spacing[0] = 1024;
    env.sw_hold_req[0][1] = 1;
    held = doomed(make_txn(0, KindWrite, fab_addr(1, 'hA00), 3, 4, 7, 1, BurstIncr));
    issue(held);
    while (env.held_frames.size() == 0) @(posedge clk);
    advances = env.count_advances[0][1];
    for (int k = 0; k < 7; k++) begin
      settled = env.count_settled[0][1];
      peer_restart(0, 1);
      issue(doomed(make_txn(0, KindRead, fab_addr(1, 'h80), 2, 9, 6, 0, BurstIncr)));
      wait_cycles(1100);
    end
    wait_settled(0, 1, settled, 8 * 1024 + 4000);
    advances = env.count_advances[0][1] - advances;
    $display("MEASURE restart_burst_advances=%0d", advances);
    if (advances != 7) env.error($sformatf("seven restart commands advanced the restart count %0d times", advances), 1);

    // release the stale frame; its write must never execute
    held.no_exec_after = env.cycle;
    foreach (env.held_frames[i]) begin
      env.held_frames[i].ready_cycle = env.cycle;
      env.net_rx[1].push_back(env.held_frames[i]);
    end
    env.held_frames.delete();
    wait_cycles(2000);
    for (int i = 0; i < 60; i++) issue(random_txn(0, '{3}, '{4, 5}));
    wait_idle();
  endtask

  // copies of node 1's control frames arrive 300 cycles late while node 0 has later frames
  // outstanding; a stale ACK must not free them, so every B is for a write executed once
  task automatic test_stale_ack();
    int count = 400;
    void'($value$plusargs("count=%d", count));
    bring_up(0, 1);
    env.sw_dup_delay = 300;
    fork
      for (int i = 0; i < count; i++) begin
        issue(random_txn(0, '{1, 2, 3}, '{0, 1, 2}, 70));
        if (i % 40 == 0) env.sw_dup_ctrl[1][0] = 4;
        if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(60, 1));
        while (env.aw_q[0].size() + env.ar_q[0].size() > 24) @(posedge clk);
      end
      for (int i = 0; i < count / 4; i++) begin
        issue(random_txn(1, '{1}, '{0}, 50));
        wait_cycles($urandom_range(200, 50));
      end
    join
    wait_idle();
    $display("MEASURE stale_ack_control_frames_node1=%0d", env.count_ctrl_sent[1][0]);
  endtask

  // node 1 refuses node 0's frames with BUSY while later frames are in flight: node 0 replays
  // frame n no earlier than the backoff after BUSY(n) left node 1, and node 1 sends no gap NAK
  // on that stream stop_at frame n arrives again
  task automatic test_busy_behind_gap();
    localparam int Backoff = 600;
    tb_txn sent[$];
    int checked = 0;
    int flood_cycles = 20000;
    void'($value$plusargs("flood_cycles=%d", flood_cycles));
    apb_write(0, RegBusyBackoff, 32'(Backoff));
    bring_up(0, 1);
    bring_up(1, 2);
    env.wire_log_on = 1;
    env.hbm_slow_cycles[1] = 1500;
    env.hbm_slow_rd[1] = 100000;
    fork
      busy_flood(flood_cycles);
      begin
        wait_cycles(2000);
        large_read_frames(8, sent);
      end
    join
    env.hbm_slow_rd[1] = 0;
    wait_idle();
    env.wire_log_on = 0;

    for (int b = 0; b < env.wire_frames[1].size(); b++) begin
      tb_wire_frame busy = env.wire_frames[1][b];
      longint unsigned replay = 0;
      if (busy.dst != 0 || busy.req_ack_kind != AckBusy) continue;
      for (int k = 0; k < env.wire_frames[0].size(); k++) begin
        tb_wire_frame f = env.wire_frames[0][k];
        if (f.dst == 1 && f.fclass == ClassReq && f.seq == busy.req_ack_seq && f.cycle > busy.cycle) begin
          replay = f.cycle;
          break;
        end
      end
      if (replay == 0) continue;
      checked++;
      if (replay < busy.cycle + Backoff) begin
        env.error($sformatf("frame %0d replayed %0d cycles after BUSY left node 1, backoff %0d",
                            busy.req_ack_seq, replay - busy.cycle, Backoff));
      end
      for (int k = 0; k < env.wire_frames[1].size(); k++) begin
        tb_wire_frame f = env.wire_frames[1][k];
        if (f.dst == 0 && f.req_ack_kind == AckNak && f.cycle > busy.cycle
            && f.cycle < replay + longint'(env.sw_latency)) begin
          env.error($sformatf("NAK(%0d) at %0d between BUSY(%0d) at %0d and its replay", f.req_ack_seq,
                              f.cycle, busy.req_ack_seq, busy.cycle));
        end
      end
    end
    $display("MEASURE busy_replays_checked=%0d busy_sent=%0d", checked, env.count_busy_sent[1][0]);
    if (checked == 0) env.error("no BUSY refusal of node 0 was followed by its replay", 1);
  endtask

  // nodes 0 and 2 send node 1 single small reads as fast as the fabric takes them, so one-beat
  // frames from both arrive back to back; none may be NAKed or replayed
  task automatic test_back_to_back();
    int close = 0;
    int count = 1500;
    void'($value$plusargs("count=%d", count));
    fork
      for (int i = 0; i < count; i++) begin
        issue(sized_txn(0, 1, KindRead, 32, i % 4, i % 4));
        if ($urandom_range(1, 0) == 0) wait_cycles(1);
        while (env.ar_q[0].size() > 8) @(posedge clk);
      end
      for (int i = 0; i < count; i++) begin
        issue(sized_txn(2, 1, KindRead, 32, i % 4, i % 4));
        if ($urandom_range(1, 0) == 0) wait_cycles(1);
        while (env.ar_q[2].size() > 8) @(posedge clk);
      end
    join
    wait_idle();
    for (int i = 1; i < env.log_rx_first[1].size(); i++) begin
      if (env.log_rx_first[1][i] - env.log_rx_first[1][i-1] <= 2) close++;
    end
    $display("MEASURE back_to_back_frames=%0d naks=%0d replays=%0d", close,
             env.count_nak_sent[1][0] + env.count_nak_sent[1][2],
             env.count_replayed[0] + env.count_replayed[2]);
    if (close == 0) env.error("no request frames arrived back to back at node 1", 1);
    if (env.count_nak_sent[1][0] + env.count_nak_sent[1][2] != 0
        || env.count_replayed[0] + env.count_replayed[2] != 0) begin
      env.error("good in-order request frames were NAKed or replayed", 1);
    end
  endtask
