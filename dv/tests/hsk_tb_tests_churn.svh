// Test programs for response units and the transmit packer under mixed load, with every byte
// checked against the reference model

  localparam int ChurnParts = 8;
  localparam int ChurnReadsPerPart = 32;
  localparam int ChurnWritesPerPart = 16;
  localparam int PackParts = 16;
  localparam int PackReadsPerPart = 16;
  localparam int PackWritesPerPart = 8;
  localparam int RawPart = 15;

  // one request of the churn mix on a block of the hot area: reads of one line at any slot,
  // line 1 with line1_pct percent chance, reads of both lines, writes and atomics
  function automatic tb_txn churn_txn(int node, int part, bit read, int line1_pct,
                                      output string shape);
    longint unsigned block = BlockBytes * $urandom_range(int'(hot_bytes / BlockBytes) - 1, 0);
    int pick = $urandom_range(99, 0);
    if (read) begin
      int line = ($urandom_range(99, 0) < line1_pct) ? 1 : 0;
      longint unsigned half = block + LineBytes * line;
      shape = line ? "line1" : "line0";
      if (pick < 35) begin
        return make_txn(node, KindRead, fab_addr(1, half + 32 * $urandom_range(3, 0)), part, part,
                        5, 0, BurstIncr);
      end
      if (pick < 55) begin
        return make_txn(node, KindRead, fab_addr(1, half + 64 * $urandom_range(1, 0)), part, part,
                        6, 0, BurstIncr);
      end
      if (pick < 65) return make_txn(node, KindRead, fab_addr(1, half), part, part, 7, 0, BurstIncr);
      shape = "both";
      if (pick < 80) return make_txn(node, KindRead, fab_addr(1, block + 96), part, part, 5, 1,
                                     BurstIncr);
      if (pick < 90) return make_txn(node, KindRead, fab_addr(1, block + 32), part, part, 7, 1,
                                     BurstIncr);
      return make_txn(node, KindRead, fab_addr(1, block), part, part, 7, 1, BurstIncr);
    end
    if (pick < 30) begin
      shape = "atomic";
      return atomic_at(node, 1, block + 64 * $urandom_range(3, 0), part,
                       32 + $urandom_range(31, 0), random_atop());
    end
    shape = "write";
    case ($urandom_range(3, 0))
      0: return make_txn(node, KindWrite, fab_addr(1, block + 32 * $urandom_range(7, 0)), part,
                         16 + part, 5, 0, BurstIncr);
      1: return make_txn(node, KindWrite, fab_addr(1, block + 64 * $urandom_range(3, 0)), part,
                         16 + part, 6, 0, BurstIncr);
      2: return make_txn(node, KindWrite, fab_addr(1, block + 96), part, 16 + part, 5, 1,
                         BurstIncr);
      default: return make_txn(node, KindWrite, fab_addr(1, block), part, 16 + part, 7, 1,
                               BurstIncr);
    endcase
  endfunction

  // Nodes 0 and 2 load node 1 with reads of one line in either line of their blocks, reads of
  // both lines, atomics and writes, all in the same 16 blocks per initiator, with every read tag
  // of both sources in use. HBM and the fabric's R and B channels push back (plusargs), so node
  // 1's response units fill and are freed and taken again in the same cycles. Most one-line
  // reads are in line 1, so that they run short of units of their own line. The reference model
  // checks every R beat and every HBM write. The testbench has three nodes, so the target
  // answers two source peers with eight initiators each.
  task automatic test_unit_churn();
    int sources[2] = '{0, 2};
    int load = 1500;
    int line1_pct = 75;
    tb_txn live[NumNodes][ChurnParts][$];
    tb_txn sent[$];
    string shapes[$];
    string kinds[5] = '{"line0", "line1", "both", "write", "atomic"};
    int done[string];
    int slverr = 0;
    int busys = 0;
    int replayed = 0;
    longint unsigned stop_at;
    longint unsigned last_done = 0;
    void'($value$plusargs("load_cycles=%d", load));
    void'($value$plusargs("line1_pct=%d", line1_pct));
    foreach (kinds[i]) done[kinds[i]] = 0;
    hot_bytes = 16 * BlockBytes;
    bring_up(0, 1);
    bring_up(2, 1);
    foreach (sources[i]) begin
      for (int part = 0; part < ChurnParts; part++) begin
        env.part_rd_cap[sources[i]][part] = ChurnReadsPerPart;
        env.part_wr_cap[sources[i]][part] = ChurnWritesPerPart;
      end
    end
    env.wire_log_on = 1;
    env.wire_frames[1].delete();
    env.count_replayed[0] = 0;
    env.count_replayed[2] = 0;

    stop_at = env.cycle + longint'(load);
    while (env.cycle < stop_at) begin
      foreach (sources[i]) begin
        int node = sources[i];
        for (int part = 0; part < ChurnParts; part++) begin
          for (int read = 0; read < 2; read++) begin
            int cap = read ? ChurnReadsPerPart : ChurnWritesPerPart;
            if (count_live(live[node][part], read) < cap) begin
              string shape;
              tb_txn t = churn_txn(node, part, read, line1_pct, shape);
              live[node][part].push_back(t);
              sent.push_back(t);
              shapes.push_back(shape);
              issue(t);
            end
          end
        end
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    while (env.outstanding() != 0 && env.cycle < stop_at + UnitDrainLimit) begin
      env.note($sformatf("unit_churn: %0d accesses open, %0d BUSY frames from node1 so far",
                         env.outstanding(), env.count_busy_sent[1][0] + env.count_busy_sent[1][2]));
      wait_cycles(1000);
    end
    drain_or_stop("unit_churn");

    foreach (sent[k]) begin
      if (sent[k].done_cycle > last_done) last_done = sent[k].done_cycle;
      if (sent[k].seen_resp == RespOkay) begin
        done[shapes[k]]++;
      end else begin
        slverr++;
      end
    end
    for (int k = 0; k < env.wire_frames[1].size(); k++) begin
      busys += int'(env.wire_frames[1][k].req_ack_kind == AckBusy);
    end
    replayed = env.count_replayed[0] + env.count_replayed[2];
    $display("MEASURE unit_churn_okay line0=%0d line1=%0d both=%0d write=%0d atomic=%0d not_okay=%0d busy_frames=%0d replayed_request_frames=%0d drain_cycles=%0d",
             done["line0"], done["line1"], done["both"], done["write"], done["atomic"], slverr,
             busys, replayed, last_done - stop_at);

    // the mix must have reached the target, or the test proved nothing
    foreach (kinds[i]) begin
      if (done[kinds[i]] == 0) env.error($sformatf("unit_churn: no %s access ended OKAY", kinds[i]), 1);
    end
    if (slverr != 0) env.error($sformatf("unit_churn: %0d accesses did not end OKAY", slverr), 1);
    foreach (sources[i]) begin
      for (int part = 0; part < ChurnParts; part++) begin
        env.part_rd_cap[sources[i]][part] = -1;
        env.part_wr_cap[sources[i]][part] = -1;
      end
    end
  endtask

  // Nodes 0 and 1 send each other reads and writes of 32 bytes (64 in one of four) from 16
  // partitions with every tag in use and every handshake ready, so both classes wait at each tx
  // in small elements of one stream. Partition 15 of each node writes and then reads one 32-byte slot over and over under
  // two IDs, so each read must return the write before it. In the middle third of the load the
  // switch drops, corrupts and truncates frames, and the replays that follow must carry exactly
  // the elements of their first copy.
  task automatic test_packed_replay();
    int load = 1800;
    int fault_per_mille = 30;
    tb_txn live[2][PackParts][$];
    tb_txn raw[$];
    longint unsigned start;
    longint unsigned stop_at;
    int raw_okay = 0;
    int not_okay = 0;
    int raw_serial = 0;
    void'($value$plusargs("load_cycles=%d", load));
    void'($value$plusargs("fault_per_mille=%d", fault_per_mille));
    sparse_strobes = 0;
    bring_up(0, 1);
    for (int node = 0; node < 2; node++) begin
      for (int part = 0; part < PackParts; part++) begin
        env.part_rd_cap[node][part] = PackReadsPerPart;
        env.part_wr_cap[node][part] = PackWritesPerPart;
      end
    end
    env.replay_copy_on = 1;

    start = env.cycle;
    stop_at = start + longint'(load);
    while (env.cycle < stop_at) begin
      longint unsigned elapsed = env.cycle - start;
      bit faulty = elapsed >= longint'(load / 3) && elapsed < longint'(2 * load / 3);
      env.sw_drop = faulty ? fault_per_mille : 0;
      env.sw_corrupt = faulty ? fault_per_mille : 0;
      env.sw_truncate = faulty ? fault_per_mille / 2 : 0;
      for (int node = 0; node < 2; node++) begin
        for (int part = 0; part < PackParts; part++) begin
          if (part == RawPart) begin
            // a write and its read of one slot, issued together
            if (count_live(live[node][part], 0) < PackWritesPerPart
                && count_live(live[node][part], 1) < PackReadsPerPart) begin
              longint unsigned slot = 'h800 + 32 * (raw_serial % 8);
              tb_txn w = make_txn(node, KindWrite, fab_addr(1 - node, slot), part, 40, 5, 0,
                                  BurstIncr);
              tb_txn r = make_txn(node, KindRead, fab_addr(1 - node, slot), part, 41, 5, 0,
                                  BurstIncr);
              raw_serial++;
              live[node][part].push_back(w);
              live[node][part].push_back(r);
              raw.push_back(r);
              issue(w);
              issue(r);
            end
            continue;
          end
          for (int read = 0; read < 2; read++) begin
            int cap = read ? PackReadsPerPart : PackWritesPerPart;
            if (count_live(live[node][part], read) < cap) begin
              int bytes = ($urandom_range(3, 0) == 0) ? 64 : 32;
              tb_txn t = sized_txn(node, 1 - node, read ? KindRead : KindWrite, bytes, part, part);
              live[node][part].push_back(t);
              issue(t);
            end
          end
        end
      end
      @(posedge clk);
    end
    env.sw_drop = 0;
    env.sw_corrupt = 0;
    env.sw_truncate = 0;
    wait_idle();

    foreach (raw[k]) begin
      if (raw[k].seen_resp == RespOkay) raw_okay++;
      else not_okay++;
    end
    $display("MEASURE packed_replay_frames dropped=%0d corrupted=%0d truncated=%0d replays_checked req=%0d rsp=%0d with_two_in_a_beat req=%0d rsp=%0d raw_reads_okay=%0d",
             env.count_frames_dropped, env.count_frames_corrupted, env.count_frames_truncated,
             env.count_copy_checked[ClassReq], env.count_copy_checked[ClassRsp],
             env.count_copy_packed[ClassReq], env.count_copy_packed[ClassRsp], raw_okay);

    // the fault must have made replays of packed frames in both classes, or nothing was shown
    if (env.count_copy_packed[ClassReq] == 0 || env.count_copy_packed[ClassRsp] == 0) begin
      env.error($sformatf("packed_replay: %0d request and %0d response replays with two elements in a beat, need one of each",
                          env.count_copy_packed[ClassReq], env.count_copy_packed[ClassRsp]), 1);
    end
    if (raw_okay == 0 || not_okay != 0) begin
      env.error($sformatf("packed_replay: %0d read-after-write reads OKAY, %0d not", raw_okay,
                          not_okay), 1);
    end
    env.replay_copy_on = 0;
    env.first_copy.delete();
    for (int node = 0; node < 2; node++) begin
      for (int part = 0; part < PackParts; part++) begin
        env.part_rd_cap[node][part] = -1;
        env.part_wr_cap[node][part] = -1;
      end
    end
  endtask

  // Nodes 0 and 1 load each other as in packed_replay, without faults, while node 0 restarts
  // its session with node 1 a third of the way in and node 1 restarts node 0 at two thirds.
  // Both classes have small elements staged at each tx when the streams are abandoned, and
  // grants arrive in the cycles around it. The reference model's abandonment checks decide:
  // old requests end within the bound, the writes that execute are a first part of each
  // session's, and requests after the pair settles succeed.
  task automatic test_restart_staged();
    int load = 2400;
    tb_txn live[2][PackParts][$];
    longint unsigned start;
    longint unsigned stop_at;
    longint unsigned settle_by;
    bit restarted[2] = '{0, 0};
    void'($value$plusargs("load_cycles=%d", load));
    sparse_strobes = 0;
    for (int n = 0; n < 2; n++) begin
      apb_write(n, RegRtxTimeout, 32'(RtxSmallest));
      env.advance_spacing[n] = RtxSmallest;
    end
    bring_up(0, 1);
    for (int node = 0; node < 2; node++) begin
      for (int part = 0; part < PackParts; part++) begin
        env.part_rd_cap[node][part] = PackReadsPerPart;
        env.part_wr_cap[node][part] = PackWritesPerPart;
      end
    end

    start = env.cycle;
    stop_at = start + longint'(load);
    while (env.cycle < stop_at) begin
      longint unsigned elapsed = env.cycle - start;
      for (int node = 0; node < 2; node++) begin
        if (!restarted[node] && elapsed >= longint'((node + 1) * load / 3)) begin
          restarted[node] = 1;
          fork
            automatic int restarter = node;
            peer_restart(restarter, 1 - restarter);
          join_none
        end
        for (int part = 0; part < PackParts; part++) begin
          for (int read = 0; read < 2; read++) begin
            int cap = read ? PackReadsPerPart : PackWritesPerPart;
            if (count_live(live[node][part], read) < cap) begin
              int bytes = ($urandom_range(3, 0) == 0) ? 64 : 32;
              tb_txn t = sized_txn(node, 1 - node, read ? KindRead : KindWrite, bytes, part, part);
              live[node][part].push_back(t);
              issue(t);
            end
          end
        end
      end
      @(posedge clk);
    end

    // sessions come back only for a pair with a request waiting, so keep one each way
    settle_by = env.cycle + 8 * RtxSmallest + 4000;
    while ((env.pair_open[0][1] || env.pair_open[1][0]) && env.cycle < settle_by) begin
      issue(make_txn(0, KindRead, fab_addr(1, 'h80), 2, 9, 6, 0, BurstIncr));
      issue(make_txn(1, KindRead, fab_addr(0, 'h80), 2, 9, 6, 0, BurstIncr));
      wait_cycles(500);
    end
    if (env.pair_open[0][1] || env.pair_open[1][0]) begin
      env.error("restart_staged: nodes 0 and 1 not back in session after the restarts", 1);
    end
    wait_idle();
    $display("MEASURE restart_staged_abandoned_end_worst_cycles=%0d bound=%0d advances=%0d,%0d allowed_slverr=%0d",
             env.abandon_worst, AbandonEndCycles, env.count_advances[0][1],
             env.count_advances[1][0], env.count_allowed_fail);
    if (env.count_advances[0][1] == 0 || env.count_advances[1][0] == 0) begin
      env.error("restart_staged: a restart command did not advance its restart count", 1);
    end

    // everything after the settle must succeed
    for (int i = 0; i < 80; i++) issue(sized_txn(i % 2, 1 - i % 2, i % 3 ? KindRead : KindWrite, 32, 3, 3));
    wait_idle();
    for (int node = 0; node < 2; node++) begin
      for (int part = 0; part < PackParts; part++) begin
        env.part_rd_cap[node][part] = -1;
        env.part_wr_cap[node][part] = -1;
      end
    end
  endtask
