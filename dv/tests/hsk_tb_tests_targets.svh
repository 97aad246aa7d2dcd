// Test programs for the shaping, loaded latency and throughput targets

  localparam int GrantToWireSlack = 32;
  localparam int LoadedLatencyTarget = 1600;

  // requests of one partition that are issued and not yet answered, by kind
  function automatic int count_live(ref tb_txn list[$], input bit reads);
    int live = 0;
    for (int i = list.size() - 1; i >= 0; i--) begin
      if (list[i].done_cycle != 0 || list[i].abandoned) list.delete(i);
      else if ((list[i].kind == KindRead) == reads) live++;
    end
    return live;
  endfunction

  task automatic commit_bucket(int node, int part, real rate, int burst, int quantum, bit enable);
    apb_write(node, RegBucketRate, 32'($rtoi(rate * 65536.0)));
    apb_write(node, RegBucketBurst, 32'(burst));
    apb_write(node, RegDrrQuantum, 32'(quantum));
    apb_write(node, RegBucketCommit, {15'h0, enable, 10'h0, 6'(part)});
  endtask

  // a burst of one form: 32 or 64 bytes in one beat, 224 bytes as seven 32-byte beats, 256 bytes
  // as two full beats, at a random block of the hot area
  function automatic tb_txn sized_txn(int node, int target, txn_kind_e kind, int bytes, int part,
                                      int id);
    longint unsigned block = BlockBytes * $urandom_range(int'(hot_bytes / BlockBytes) - 1, 0);
    case (bytes)
      32: return make_txn(node, kind, fab_addr(target, block + 32 * $urandom_range(7, 0)), part, id,
                          5, 0, BurstIncr);
      64: return make_txn(node, kind, fab_addr(target, block + 64 * $urandom_range(3, 0)), part, id,
                          6, 0, BurstIncr);
      224: return make_txn(node, kind, fab_addr(target, block + 32 * $urandom_range(1, 0)), part, id,
                           5, 6, BurstIncr);
      default: return make_txn(node, kind, fab_addr(target, block), part, id, 7, 1, BurstIncr);
    endcase
  endfunction

  // worst excess of granted charge over burst + rate x interval, across every interval between
  // two elements of the list (negative when the bound holds with room)
  function automatic real worst_bucket_excess(tb_wire_elem elems[$], real rate, int burst,
                                              int slack);
    real running = 0.0;
    real lowest = 0.0;
    real worst = -1.0e30;
    foreach (elems[k]) begin
      real prior = running - rate * real'(elems[k].cycle);
      real excess;
      if (k == 0 || prior < lowest) lowest = prior;
      running += real'(elems[k].charge);
      excess = (running - rate * real'(elems[k].cycle)) - lowest - real'(burst) - rate * real'(slack);
      if (excess > worst) worst = excess;
    end
    return worst;
  endfunction

  // -------------------------------------------------------------------------
  // Shaping accuracy and burst bound
  // -------------------------------------------------------------------------

  // eight partitions of node 0 with rates summing to 69.75 bytes a cycle, kept backlogged with
  // mixed reads and writes to nodes 1 and 2 at caps that together take both tag pools
  task automatic test_shaping();
    localparam int Parts = 8;
    localparam int Burst = 4096;
    int part_of[Parts] = '{1, 2, 3, 4, 5, 6, 7, 8};
    real rate[Parts] = '{3.5, 4.0, 5.25, 6.0, 8.0, 10.0, 14.0, 19.0};
    tb_txn live[Parts][$];
    tb_txn all[Parts][$];
    int warmup = 10000;
    int window = 40000;
    longint unsigned start;
    longint unsigned from;
    longint unsigned stop_at;
    void'($value$plusargs("shape_warmup=%d", warmup));
    void'($value$plusargs("shape_window=%d", window));
    sparse_strobes = 0;

    for (int p = 0; p < Parts; p++) begin
      commit_bucket(0, part_of[p], rate[p], Burst, 640, 1);
      env.part_rd_cap[0][part_of[p]] = 32;
      env.part_wr_cap[0][part_of[p]] = 16;
    end
    env.wire_log_on = 1;
    start = env.cycle;
    from = start + longint'(warmup);
    stop_at = from + longint'(window);

    // feeder: every partition keeps its caps full, so its shaper queue never runs dry
    while (env.cycle < stop_at) begin
      for (int p = 0; p < Parts; p++) begin
        int reads = count_live(live[p], 1);
        int writes = count_live(live[p], 0);
        txn_kind_e kind = ($urandom_range(1, 0) == 0) ? KindRead : KindWrite;
        tb_txn t;
        longint unsigned offset;
        int size;
        int len;
        logic [1:0] burst;
        if (kind == KindRead && reads >= 32) kind = KindWrite;
        if (kind == KindWrite && writes >= 16) kind = KindRead;
        if ((kind == KindRead && reads >= 32) || (kind == KindWrite && writes >= 16)) continue;
        random_shape(hot_bytes, offset, size, len, burst);
        t = make_txn(0, kind, fab_addr(1 + $urandom_range(1, 0), offset), part_of[p],
                     4 * p + $urandom_range(1, 0), size, len, burst);
        live[p].push_back(t);
        all[p].push_back(t);
        issue(t);
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    wait_idle();

    for (int p = 0; p < Parts; p++) begin
      tb_wire_elem elems[$];
      real moved = 0.0;
      real expected = rate[p] * real'(window);
      real error_pct;
      real excess;
      int reads = 0;
      for (int k = 0; k < env.wire_req[0].size(); k++) begin
        tb_wire_elem e = env.wire_req[0][k];
        if (e.part != part_of[p]) continue;
        elems.push_back(e);
        if (e.cycle >= from && e.cycle < stop_at) moved += real'(e.charge);
        if (e.kind == ElemRdReq) reads++;
      end
      // a partition's elements leave in its acceptance order: queue wait and response time
      begin
        tb_txn accepted[$] = all[p];
        real queue_wait = 0.0;
        real response = 0.0;
        int matched = 0;
        accepted = accepted.find(t) with (t.accept_cycle != 0);
        accepted.sort(t) with (t.accept_cycle);
        foreach (elems[k]) begin
          if (k >= accepted.size()) break;
          queue_wait += real'(elems[k].cycle - accepted[k].accept_cycle);
          response += real'(accepted[k].done_cycle - elems[k].cycle);
          matched++;
        end
        if (matched != 0) begin
          $display("MEASURE shaping_p%0d_mean_queue_cycles=%.0f mean_wire_to_response_cycles=%.0f",
                   part_of[p], queue_wait / matched, response / matched);
        end
      end
      error_pct = 100.0 * (moved - expected) / expected;
      $display("MEASURE shaping_p%0d_rate_error_pct=%.3f target=1 (moved %.0f of %.0f bytes, %0d elements, %0d reads)",
               part_of[p], error_pct, moved, expected, elems.size(), reads);
      if (error_pct > 1.0 || error_pct < -1.0) begin
        env.error($sformatf("partition %0d moved %.0f bytes in %0d cycles at %.4f bytes a cycle, %.2f%% off",
                            part_of[p], moved, window, rate[p], error_pct), 1);
      end
      excess = worst_bucket_excess(elems, rate[p], Burst, GrantToWireSlack);
      $display("MEASURE shaping_p%0d_burst_excess_bytes=%.1f target=0", part_of[p], excess);
      if (excess > 0.0) begin
        env.error($sformatf("partition %0d exceeded burst + rate x interval by %.1f bytes",
                            part_of[p], excess), 1);
      end
    end
    for (int p = 0; p < Parts; p++) begin
      env.part_rd_cap[0][part_of[p]] = -1;
      env.part_wr_cap[0][part_of[p]] = -1;
    end
  endtask

  // -------------------------------------------------------------------------
  // Loaded latency
  // -------------------------------------------------------------------------

  // node 0: partitions 1 to 63 unshaped and backlogged with 256-byte writes and reads, partition
  // 0 sends a 256-byte read every 1,000 cycles under a 1 byte a cycle bucket. Nodes 1 and 2 read
  // 256 bytes at a time from node 0, so responses compete for node 0's link.
  task automatic test_loaded_latency();
    int probes = 40;
    int gap = 1000;
    tb_txn live[NumNodes][MaxParts][$];
    tb_txn probe[$];
    longint unsigned stop_at;
    longint unsigned worst = 0;
    longint unsigned total = 0;
    longint unsigned bytes_req = 0;
    longint unsigned bytes_rsp = 0;
    int index = 0;
    bit stop = 0;
    void'($value$plusargs("probes=%d", probes));
    sparse_strobes = 0;
    commit_bucket(0, 0, 1.0, 4096, 640, 1);
    env.wire_log_on = 1;
    fork
      begin
        wait_cycles(3000);
        for (int i = 0; i < probes; i++) begin
          tb_txn t = sized_txn(0, 1 + i % 2, KindRead, 256, 0, 200);
          probe.push_back(t);
          issue(t);
          wait_cycles(gap);
        end
        stop = 1;
      end
      while (!stop) begin
        // node 0 keeps 63 partitions at their default caps, 2 writes and 2 reads each
        for (int part = 1; part < MaxParts; part++) begin
          if (count_live(live[0][part], 0) < 2) begin
            tb_txn t = sized_txn(0, 1 + part % 2, KindWrite, 256, part, part);
            live[0][part].push_back(t);
            issue(t);
          end else if (count_live(live[0][part], 1) < 2) begin
            tb_txn t = sized_txn(0, 1 + part % 2, KindRead, 256, part, 64 + part);
            live[0][part].push_back(t);
            issue(t);
          end
        end
        // nodes 1 and 2 read from node 0 in 16 partitions each
        for (int node = 1; node < NumNodes; node++) begin
          for (int part = 0; part < 16; part++) begin
            if (count_live(live[node][part], 1) < 4) begin
              tb_txn t = sized_txn(node, 0, KindRead, 256, part, part);
              live[node][part].push_back(t);
              issue(t);
            end
          end
        end
        @(posedge clk);
      end
    join
    wait_idle();
    env.wire_log_on = 0;

    // partition 0's requests leave in acceptance order, so the k-th element is the k-th read
    for (int k = 0; k < env.wire_req[0].size(); k++) begin
      tb_wire_elem e = env.wire_req[0][k];
      longint unsigned latency;
      if (e.part != 0) continue;
      if (index >= probe.size()) begin
        env.error("loaded latency: more partition 0 elements on the wire than reads sent", 1);
        break;
      end
      latency = e.cycle - probe[index].accept_cycle;
      if (latency > worst) worst = latency;
      total += latency;
      index++;
    end
    if (index != probe.size()) begin
      env.error($sformatf("loaded latency: %0d of %0d partition 0 reads seen on the wire", index,
                          probe.size()), 1);
    end
    for (int p = 0; p < MaxParts; p++) begin
      int count = 0;
      for (int k = 0; k < env.wire_req[0].size(); k++) if (env.wire_req[0][k].part == p) count++;
      if (p > 0 && count == 0) env.error($sformatf("loaded latency: partition %0d sent nothing", p));
    end
    $display("MEASURE loaded_conforming_worst_cycles=%0d target=%0d (mean %0d over %0d reads)",
             worst, LoadedLatencyTarget, index ? total / index : 0, index);
    $display("MEASURE loaded_node0_elements=%0d replayed_frames=%0d", env.wire_req[0].size(),
             env.count_replayed[0]);
    if (worst > LoadedLatencyTarget) begin
      env.error($sformatf("conforming partition waited %0d cycles to reach the wire", worst), 1);
    end
  endtask

  // -------------------------------------------------------------------------
  // Throughput
  // -------------------------------------------------------------------------

  // wire-limited fabric rate of one kind and size: frames packed with as many elements of the
  // larger direction as 46 slots hold, 75 bytes a cycle with 24 bytes of overhead per frame, and
  // at most one request a cycle at the fabric
  function automatic real line_rate(txn_kind_e kind, int bytes);
    int touched = (bytes + SlotBytes - 1) / SlotBytes;
    int slots = (kind == KindRead) ? 1 + touched : 2 + touched;
    int per_frame = (MaxFrameSlots - 1) / slots;
    real frame_bytes = real'(SlotBytes * (1 + per_frame * slots) + 24);
    real rate = 75.0 * real'(per_frame * bytes) / frame_bytes;
    if (rate > real'(bytes)) rate = real'(bytes);
    return rate;
  endfunction

  // bytes a cycle between the completions of the 10th and 90th percentile requests
  function automatic real steady_rate(tb_txn list[$], int bytes);
    longint unsigned done[$];
    int lo;
    int hi;
    foreach (list[i]) done.push_back(list[i].done_cycle);
    done.sort();
    lo = done.size() / 10;
    hi = done.size() * 9 / 10;
    if (hi <= lo || done[hi] == done[lo]) return 0.0;
    return real'((hi - lo) * bytes) / real'(done[hi] - done[lo]);
  endfunction

  // nodes 0 and 1 send each other reads, then writes, of 32, 64, 224 and 256 bytes, both ways at
  // once, keeping 16 partitions at 4 reads or 4 writes each (64 open each way, within the
  // target's 128 response units)
  task automatic test_throughput();
    int sizes[4] = '{32, 64, 224, 256};
    int count = 1200;
    void'($value$plusargs("count=%d", count));
    sparse_strobes = 0;
    for (int part = 0; part < 16; part++) begin
      for (int node = 0; node < 2; node++) begin
        env.part_rd_cap[node][part] = 4;
        env.part_wr_cap[node][part] = 4;
      end
    end
    for (int k = 0; k < 2; k++) begin
      txn_kind_e kind = k ? KindWrite : KindRead;
      foreach (sizes[s]) begin
        tb_txn sent[2][$];
        tb_txn live[2][16][$];
        int cap = 4;
        int busy = env.count_busy_sent[0][1] + env.count_busy_sent[1][0];
        int naks = env.count_nak_sent[0][1] + env.count_nak_sent[1][0];
        int issued = 0;
        longint unsigned start = env.cycle;
        while (issued < 2 * count) begin
          for (int node = 0; node < 2; node++) begin
            for (int part = 0; part < 16; part++) begin
              if (sent[node].size() < count && count_live(live[node][part], !k) < cap) begin
                tb_txn t = sized_txn(node, 1 - node, kind, sizes[s], part, part);
                live[node][part].push_back(t);
                sent[node].push_back(t);
                issue(t);
                issued++;
              end
            end
          end
          @(posedge clk);
        end
        wait_idle();
        for (int node = 0; node < 2; node++) begin
          $display("MEASURE throughput_%s_%0d_node%0d_bytes_per_cycle=%.1f line_rate=%.1f (%0d requests in %0d cycles)",
                   k ? "wr" : "rd", sizes[s], node, steady_rate(sent[node], sizes[s]),
                   line_rate(kind, sizes[s]), count, env.cycle - start);
        end
        $display("MEASURE throughput_%s_%0d_busy=%0d naks=%0d", k ? "wr" : "rd", sizes[s],
                 env.count_busy_sent[0][1] + env.count_busy_sent[1][0] - busy,
                 env.count_nak_sent[0][1] + env.count_nak_sent[1][0] - naks);
      end
    end
    for (int part = 0; part < 16; part++) begin
      for (int node = 0; node < 2; node++) begin
        env.part_rd_cap[node][part] = -1;
        env.part_wr_cap[node][part] = -1;
      end
    end
  endtask
