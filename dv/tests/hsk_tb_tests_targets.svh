// Test programs for the latency, shaping and throughput targets and the causes of lost rate

  localparam int GrantToWireSlack = 32;
  localparam int LoadedLatencyTarget = 1600;
  localparam real LinkBytesPerCycle = 75.0;
  localparam int FrameOverheadBytes = 24;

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

  // a burst of one form at a random block of the hot area: 32 or 64 bytes in one beat, 224 bytes
  // from block byte 32 and 256 bytes in two beats
  function automatic tb_txn sized_txn(int node, int target, txn_kind_e kind, int bytes, int part,
                                      int id);
    longint unsigned block = BlockBytes * $urandom_range(int'(hot_bytes / BlockBytes) - 1, 0);
    case (bytes)
      32: return make_txn(node, kind, fab_addr(target, block + 32 * $urandom_range(7, 0)), part, id,
                          5, 0, BurstIncr);
      64: return make_txn(node, kind, fab_addr(target, block + 64 * $urandom_range(3, 0)), part, id,
                          6, 0, BurstIncr);
      224: return make_txn(node, kind, fab_addr(target, block + 32), part, id, 7, 1, BurstIncr);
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

  localparam int ShapeBurst = 4096;
  localparam int ShapeQuantum = 640;
  localparam real ShapeTolerancePct = 1.0;

  // Reads of a partition seldom meet its own writes in this area, so they rarely wait for a B
  // and the tags keep every flow backlogged.
  localparam longint unsigned ShapeArea = 65536;

  // a random span of one block in full-width beats, one or two of them, so that the fabric's W
  // and R channels carry far more than any shaped rate
  function automatic void wide_shape(longint unsigned hot, output longint unsigned offset,
                                     output int size, output int len, output logic [1:0] burst);
    longint unsigned block = ($urandom_range(int'(hot / BlockBytes) - 1, 0)) * BlockBytes;
    longint unsigned start = $urandom_range(BlockBytes - 1, 0);
    size = 7;
    burst = BurstIncr;
    len = (start < LineBytes) ? $urandom_range(1, 0) : 0;
    offset = block + start;
  endfunction

  // a shaped partition of one node, sending to one peer or to either other node (peer -1), at tag
  // caps that keep its shaper queue from running dry
  class shape_flow;
    int node;
    int part;
    real rate;
    int peer;
    int rd_cap;
    int wr_cap;
    tb_txn live[$];
    tb_txn all[$];
  endclass

  function automatic shape_flow new_flow(int node, int part, real rate, int peer, int rd_cap,
                                         int wr_cap);
    shape_flow flow = new();
    flow.node = node;
    flow.part = part;
    flow.rate = rate;
    flow.peer = peer;
    flow.rd_cap = rd_cap;
    flow.wr_cap = wr_cap;
    return flow;
  endfunction

  // share of the window in which a flow had a request accepted at the fabric and not yet on the
  // wire, so that its shaper queue was not empty
  function automatic real backlog_share(shape_flow flow, tb_wire_elem elems[$],
                                        longint unsigned from, longint unsigned stop_at);
    longint unsigned accepted[$];
    longint unsigned sent[$];
    int a = 0;
    int w = 0;
    int waiting = 0;
    longint unsigned covered = 0;
    longint unsigned last = from;
    foreach (flow.all[i]) if (flow.all[i].accept_cycle != 0) accepted.push_back(flow.all[i].accept_cycle);
    foreach (elems[i]) sent.push_back(elems[i].cycle);
    accepted.sort();
    sent.sort();
    while (a < accepted.size() || w < sent.size()) begin
      longint unsigned now;
      bit take_accept = (w >= sent.size()) || (a < accepted.size() && accepted[a] <= sent[w]);
      now = take_accept ? accepted[a] : sent[w];
      if (now > stop_at) now = stop_at;
      if (now > last && waiting > 0) covered += now - last;
      if (now > last) last = now;
      if (take_accept) begin
        waiting++;
        a++;
      end else begin
        waiting--;
        w++;
      end
    end
    if (waiting > 0 && stop_at > last) covered += stop_at - last;
    return real'(covered) / real'(stop_at - from);
  endfunction

  // Keeps every flow backlogged with mixed reads and writes, then checks each against its bucket.
  // The rate is measured between the first and last element a flow put on the wire in the window,
  // so that the bucket level at either end does not count. The burst bound is checked over every
  // interval of the whole run.
  task automatic shape_run(shape_flow flows[$], int warmup, int window);
    longint unsigned from;
    longint unsigned stop_at;
    real worst_error = 0.0;
    real worst_excess = -1.0e30;
    sparse_strobes = 0;
    foreach (flows[i]) begin
      commit_bucket(flows[i].node, flows[i].part, flows[i].rate, ShapeBurst, ShapeQuantum, 1);
      env.part_rd_cap[flows[i].node][flows[i].part] = flows[i].rd_cap;
      env.part_wr_cap[flows[i].node][flows[i].part] = flows[i].wr_cap;
    end
    for (int n = 0; n < NumNodes; n++) begin
      env.wire_req[n].delete();
      env.wire_frames[n].delete();
    end
    env.wire_log_on = 1;
    from = env.cycle + longint'(warmup);
    stop_at = from + longint'(window);

    while (env.cycle < stop_at) begin
      foreach (flows[i]) begin
        shape_flow flow = flows[i];
        int reads = count_live(flow.live, 1);
        int writes = count_live(flow.live, 0);
        txn_kind_e kind = ($urandom_range(1, 0) == 0) ? KindRead : KindWrite;
        int target = flow.peer;
        longint unsigned offset;
        int size;
        int len;
        logic [1:0] burst;
        tb_txn t;
        if (kind == KindRead && reads >= flow.rd_cap) kind = KindWrite;
        if (kind == KindWrite && writes >= flow.wr_cap) kind = KindRead;
        if ((kind == KindRead && reads >= flow.rd_cap) || (kind == KindWrite && writes >= flow.wr_cap)) begin
          continue;
        end
        if (target < 0) begin
          do target = $urandom_range(NumNodes - 1, 0); while (target == flow.node);
        end
        wide_shape(ShapeArea, offset, size, len, burst);
        t = make_txn(flow.node, kind, fab_addr(target, offset), flow.part,
                     4 * (i % 64) + $urandom_range(1, 0), size, len, burst);
        flow.live.push_back(t);
        flow.all.push_back(t);
        issue(t);
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    wait_idle();

    foreach (flows[i]) begin
      shape_flow flow = flows[i];
      tb_wire_elem elems[$];
      longint unsigned first = 0;
      longint unsigned last = 0;
      real between = 0.0;
      real moved = 0.0;
      int in_window = 0;
      real measured;
      real error_pct;
      real excess;
      real backlog;
      string label = $sformatf("n%0d_p%0d", flow.node, flow.part);
      for (int k = 0; k < env.wire_req[flow.node].size(); k++) begin
        tb_wire_elem e = env.wire_req[flow.node][k];
        if (e.part != flow.part) continue;
        elems.push_back(e);
        if (e.cycle < from || e.cycle >= stop_at) continue;
        moved += real'(e.charge);
        if (in_window != 0) between += real'(e.charge);
        if (in_window == 0) first = e.cycle;
        last = e.cycle;
        in_window++;
      end
      if (in_window < 2) begin
        env.error($sformatf("shaping %s: %0d elements on the wire in the window", label, in_window), 1);
        continue;
      end
      // a partition that stalled for half the window or more is measured over all of it
      measured = (last - first < longint'(window / 2)) ? moved / real'(window) :
          between / real'(last - first);
      error_pct = 100.0 * (measured - flow.rate) / flow.rate;
      backlog = backlog_share(flow, elems, from, stop_at);
      $display("MEASURE shaping_%s_rate_error_pct=%.3f target=%.0f (%.4f of %.4f bytes a cycle, %0d elements, %.0f bytes in the window, backlogged %.1f%%)",
               label, error_pct, ShapeTolerancePct, measured, flow.rate, in_window, moved,
               100.0 * backlog);
      if (backlog < 0.99) begin
        // a queue that ran dry says nothing about the bucket, but the test did not get its condition
        env.error($sformatf("shaping %s was backlogged in only %.1f%% of the window (tags or the fabric held it), so its rate %.4f is not judged",
                            label, 100.0 * backlog, measured), 1);
      end else if (error_pct > ShapeTolerancePct || error_pct < -ShapeTolerancePct) begin
        env.error($sformatf("shaping %s moved %.4f bytes a cycle against %.4f, %.2f%% off", label,
                            measured, flow.rate, error_pct), 1);
      end
      if (error_pct < 0.0) error_pct = -error_pct;
      if (error_pct > worst_error) worst_error = error_pct;
      excess = worst_bucket_excess(elems, flow.rate, ShapeBurst, GrantToWireSlack);
      if (excess > worst_excess) worst_excess = excess;
      if (excess > 0.0) begin
        env.error($sformatf("shaping %s exceeded burst + rate x interval by %.1f bytes", label,
                            excess), 1);
      end
    end
    $display("MEASURE shaping_worst_rate_error_pct=%.3f target=%.0f flows=%0d window=%0d",
             worst_error, ShapeTolerancePct, flows.size(), window);
    $display("MEASURE shaping_worst_burst_excess_bytes=%.1f target=0", worst_excess);
    foreach (flows[i]) begin
      env.part_rd_cap[flows[i].node][flows[i].part] = -1;
      env.part_wr_cap[flows[i].node][flows[i].part] = -1;
    end
  endtask

  // Rates sum to the link rate in every run (75 charged bytes a cycle):
  //   mixed     eight partitions of node 0 at different rates, to nodes 1 and 2
  //   all       all 64 partitions of node 0, 0.78 to 1.56 bytes a cycle each
  //   two_node  eight partitions each of nodes 0 and 1 sending to each other at half the rates of
  //             mixed, so that each direction carries requests of one and responses of the other
  task automatic test_shaping();
    real rates[8] = '{3.75, 4.5, 5.25, 6.0, 8.0, 10.5, 15.0, 22.0};
    string mode = "mixed";
    int warmup = 10000;
    int window = 40000;
    shape_flow flows[$];
    void'($value$plusargs("shape_mode=%s", mode));
    void'($value$plusargs("shape_warmup=%d", warmup));
    void'($value$plusargs("shape_window=%d", window));
    case (mode)
      "all": begin
        for (int p = 0; p < MaxParts; p++) begin
          flows.push_back(new_flow(0, p, 75.0 * real'(3 + p % 4) / 288.0, -1, 4, 2));
        end
      end
      "two_node": begin
        for (int node = 0; node < 2; node++) begin
          for (int p = 0; p < 8; p++) flows.push_back(new_flow(node, p + 1, rates[p] / 2.0, 1 - node, 32, 16));
        end
      end
      default: for (int p = 0; p < 8; p++) flows.push_back(new_flow(0, p + 1, rates[p], -1, 32, 16));
    endcase
    bring_up(0, 1);
    bring_up(1, 2);
    bring_up(0, 2);
    shape_run(flows, warmup, window);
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
    longint unsigned probe_from = 0;
    longint unsigned probe_to = 0;
    longint unsigned wire_time[3] = '{0, 0, 0};
    real response_share;
    void'($value$plusargs("probes=%d", probes));
    sparse_strobes = 0;
    commit_bucket(0, 0, 1.0, 4096, 640, 1);
    env.wire_log_on = 1;
    fork
      begin
        wait_cycles(3000);
        probe_from = env.cycle;
        for (int i = 0; i < probes; i++) begin
          tb_txn t = sized_txn(0, 1 + i % 2, KindRead, 256, 0, 200);
          probe.push_back(t);
          issue(t);
          wait_cycles(gap);
        end
        probe_to = env.cycle;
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
        // nodes 1 and 2 read from node 0 in 32 partitions each
        for (int node = 1; node < NumNodes; node++) begin
          for (int part = 0; part < 32; part++) begin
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
    // the condition of the target: responses take about half of node 0's link
    for (int k = 0; k < env.wire_frames[0].size(); k++) begin
      tb_wire_frame f = env.wire_frames[0][k];
      int stream = (f.bytes < MinFrameBytes) ? MinFrameBytes : f.bytes;
      if (f.cycle < probe_from || f.cycle >= probe_to || int'(f.fclass) > 2) continue;
      wire_time[int'(f.fclass)] += longint'(stream + FrameOverheadBytes);
    end
    // control frames count with responses, as in the class split
    response_share = real'(wire_time[1] + wire_time[2])
        / (LinkBytesPerCycle * real'(probe_to - probe_from));
    $display("MEASURE loaded_node0_response_share=%.3f responses_alone=%.3f link_busy=%.3f",
             response_share, real'(wire_time[1]) / (LinkBytesPerCycle * real'(probe_to - probe_from)),
             real'(wire_time[0] + wire_time[1] + wire_time[2]) / (LinkBytesPerCycle * real'(probe_to - probe_from)));
    if (response_share < 0.45) begin
      env.error($sformatf("loaded latency: responses and control frames took %.0f%% of node 0's link, not half",
                          100.0 * response_share), 1);
    end
    if (worst > LoadedLatencyTarget) begin
      env.error($sformatf("conforming partition waited %0d cycles to reach the wire", worst), 1);
    end
  endtask

  // -------------------------------------------------------------------------
  // Idle latency
  // -------------------------------------------------------------------------

  localparam int ArToTxTarget = 10;
  localparam int RxHeaderToArTarget = 8;
  localparam int FcsToAwTarget = 4;

  task automatic measure(string name, longint unsigned from, longint unsigned to, int target);
    int cycles = int'(to - from);
    $display("MEASURE %s=%0d target=%0d", name, cycles, target);
    if (cycles > target) begin
      env.error($sformatf("%s is %0d cycles, target %0d", name, cycles, target), 1);
    end
  endtask

  function automatic longint unsigned first_req_frame(int node, longint unsigned after,
                                                      bit rx_side, output int index);
    index = -1;
    if (rx_side) begin
      for (int i = 0; i < env.log_rx_first[node].size(); i++) begin
        if (env.log_rx_first[node][i] >= after && env.log_rx_class[node][i] == ClassReq) begin
          index = i;
          return env.log_rx_first[node][i];
        end
      end
    end else begin
      for (int i = 0; i < env.log_tx_start[node].size(); i++) begin
        if (env.log_tx_start[node][i] >= after && env.log_tx_class[node][i] == ClassReq) begin
          index = i;
          return env.log_tx_start[node][i];
        end
      end
    end
    return 0;
  endfunction

  function automatic longint unsigned first_at_or_after(longint unsigned log[$],
                                                        longint unsigned after);
    foreach (log[i]) if (log[i] >= after) return log[i];
    return 0;
  endfunction

  // one write alone from node 0 to node 1: its frame's last RX beat (good FCS) to AWVALID at
  // HBM. The frame's beat count tells whether the header sat in an earlier beat or the last one.
  task automatic write_fcs_to_aw(string name, tb_txn t, bit header_in_last, output int cycles);
    longint unsigned after = env.cycle;
    longint unsigned last_beat;
    longint unsigned aw_cycle;
    int index;
    cycles = -1;
    issue(t);
    wait_idle();
    void'(first_req_frame(1, after, 1, index));
    if (index < 0) begin
      env.error($sformatf("%s: write frame not found", name), 1);
      return;
    end
    last_beat = env.log_rx_last[1][index];
    if ((last_beat == env.log_rx_first[1][index]) != header_in_last) begin
      env.error($sformatf("%s: frame of %0d beats does not put the header where intended", name,
                          last_beat - env.log_rx_first[1][index] + 1), 1);
    end
    aw_cycle = first_at_or_after(env.log_hbm_aw[1], last_beat);
    if (aw_cycle == 0) begin
      env.error($sformatf("%s: write never reached HBM", name), 1);
      return;
    end
    cycles = int'(aw_cycle - last_beat);
    env.note($sformatf("%s: last RX beat at %0d, AWVALID at %0d", name, last_beat, aw_cycle));
  endtask

  // AR accepted to the first TX beat, RX read-header beat to ARVALID, and good FCS to AWVALID
  // for a write whose header came in an earlier beat (224 bytes, three beats) and for one whose
  // header is in the last beat (32 bytes, one beat); each case is the worst of four
  task automatic test_latency();
    int worst_early = 0;
    int worst_last = 0;
    int worst_ar_tx = 0;
    int worst_rx_ar = 0;
    bring_up(0, 1);
    wait_cycles(SettleCycles);

    for (int i = 0; i < 4; i++) begin
      longint unsigned ar_cycle;
      longint unsigned tx_cycle;
      longint unsigned rx_cycle;
      longint unsigned hbm_cycle;
      int index;
      int cycles;
      issue(make_txn(0, KindRead, fab_addr(1, 'h400 + 'h40 * i), 1, 2, 6, 0, BurstIncr));
      wait_idle();
      ar_cycle = env.log_fab_ar[0][$];
      tx_cycle = first_req_frame(0, ar_cycle, 0, index);
      rx_cycle = first_req_frame(1, tx_cycle, 1, index);
      hbm_cycle = first_at_or_after(env.log_hbm_ar[1], rx_cycle);
      if (index < 0 || tx_cycle == 0 || hbm_cycle == 0) begin
        env.error("latency: read frame not found", 1);
      end else begin
        env.note($sformatf("read: AR at %0d, first TX beat at %0d, RX header beat at %0d, ARVALID at %0d",
                           ar_cycle, tx_cycle, rx_cycle, hbm_cycle));
        if (int'(tx_cycle - ar_cycle) > worst_ar_tx) worst_ar_tx = int'(tx_cycle - ar_cycle);
        if (int'(hbm_cycle - rx_cycle) > worst_rx_ar) worst_rx_ar = int'(hbm_cycle - rx_cycle);
      end
      wait_cycles(SettleCycles);

      write_fcs_to_aw("early header", make_txn(0, KindWrite, fab_addr(1, 'h600 + 'h100 * i + 32), 1,
                                               3, 7, 1, BurstIncr), 0, cycles);
      if (cycles > worst_early) worst_early = cycles;
      wait_cycles(SettleCycles);

      write_fcs_to_aw("last header", make_txn(0, KindWrite, fab_addr(1, 'hA00 + 'h20 * i), 1, 4, 5,
                                              0, BurstIncr), 1, cycles);
      if (cycles > worst_last) worst_last = cycles;
      wait_cycles(SettleCycles);
    end

    measure("ar_to_tx_cycles", 0, worst_ar_tx, ArToTxTarget);
    measure("rx_hdr_to_hbm_ar_cycles", 0, worst_rx_ar, RxHeaderToArTarget);
    measure("fcs_to_hbm_aw_early_header_cycles", 0, worst_early, FcsToAwTarget);
    measure("fcs_to_hbm_aw_last_header_cycles", 0, worst_last, FcsToAwTarget);
  endtask

  // -------------------------------------------------------------------------
  // Link counters
  // -------------------------------------------------------------------------

  function automatic string peer_counter_name(int index);
    case (index)
      0: return "rtx_expire";
      1: return "nak_rx";
      2: return "busy_rx";
      3: return "replay";
      4: return "nak_tx";
      default: return "busy_tx";
    endcase
  endfunction

  function automatic string node_counter_name(int index);
    case (index)
      0: return "disc_fcs";
      1: return "disc_hdr_crc";
      2: return "disc_elem_crc";
      3: return "disc_trunc";
      4: return "disc_seq_gap";
      5: return "disc_dup";
      6: return "disc_refused";
      7: return "disc_session";
      default: return "hbm_stray";
    endcase
  endfunction

  task automatic clear_link_counters(int node);
    apb_write(node, RegCntClear, 32'h1);
  endtask

  // one node's counters for one peer and its own discard counters, printed on one line; the
  // per-peer counts are returned in register order, -1 where the register did not answer
  task automatic read_link_counters(int node, int peer, string label, output int counts[6]);
    logic [ApbDataW-1:0] data;
    logic err;
    string line = "";
    apb_write(node, RegCntPeerSel, 32'(peer));
    for (int k = 0; k < 15; k++) begin
      string name = (k < 6) ? peer_counter_name(k) : node_counter_name(k - 6);
      logic [ApbAddrW-1:0] addr = (k < 6) ? RegCntRtxExpire + ApbAddrW'(4 * k) :
          RegCntDiscFcs + ApbAddrW'(4 * (k - 6));
      apb_access(node, 1'b0, addr, '0, data, err);
      if (err !== 1'b0) begin
        env.error($sformatf("node%0d counter %s at %04h answered PSLVERR", node, name, addr));
        line = {line, $sformatf(" %s=?", name)};
        if (k < 6) counts[k] = -1;
      end else begin
        line = {line, $sformatf(" %s=%0d", name, data)};
        if (k < 6) counts[k] = int'(data[15:0]);
      end
    end
    $display("COUNTERS %s node%0d peer%0d%s", label, node, peer, line);
  endtask

  // -------------------------------------------------------------------------
  // Throughput
  // -------------------------------------------------------------------------

  localparam real ThroughputFloor = 0.9;

  // wire bytes of a full frame of one element size, shared among its elements
  function automatic real frame_share(int element_slots);
    int per_frame = (MaxFrameSlots - 1) / element_slots;
    int stream = SlotBytes * (1 + per_frame * element_slots);
    if (stream < MinFrameBytes) stream = MinFrameBytes;
    return real'(stream + FrameOverheadBytes) / real'(per_frame);
  endfunction

  // bytes a cycle per node that the wire allows when two nodes send each other accesses of one
  // kind and size: request and response frames share each direction
  function automatic real wire_rate(txn_kind_e kind, int bytes);
    int touched = (bytes + SlotBytes - 1) / SlotBytes;
    int request = (kind == KindRead) ? 1 : 2 + touched;
    int response = (kind == KindRead) ? 1 + touched : 1;
    return LinkBytesPerCycle * real'(bytes) / (frame_share(request) + frame_share(response));
  endfunction

  // what the wire showed between two nodes in a window: frames one node sent by class, their mean
  // stream bytes and replays, and the NAK and BUSY fields in the frames the peer sent back
  function automatic string frame_mix(int node, int peer, longint unsigned from,
                                      longint unsigned stop_at, output int replayed,
                                      output int naks_back);
    int count[3] = '{0, 0, 0};
    longint unsigned bytes[3] = '{0, 0, 0};
    int replays[2] = '{0, 0};
    int next[2] = '{-1, -1};
    int naks = 0;
    int busys = 0;
    for (int k = 0; k < env.wire_frames[node].size(); k++) begin
      tb_wire_frame f = env.wire_frames[node][k];
      int c = int'(f.fclass);
      if (f.dst != peer || f.cycle < from || f.cycle >= stop_at || c > 2) continue;
      count[c]++;
      bytes[c] += longint'(f.bytes);
      if (c == 2) continue;
      if (next[c] >= 0 && serial_older(f.seq, next[c])) replays[c]++;
      else next[c] = (f.seq + 1) & ((1 << TbSeqW) - 1);
    end
    for (int k = 0; k < env.wire_frames[peer].size(); k++) begin
      tb_wire_frame f = env.wire_frames[peer][k];
      if (f.dst != node || f.cycle < from || f.cycle >= stop_at) continue;
      naks += int'(f.req_ack_kind == AckNak) + int'(f.rsp_ack_kind == AckNak);
      busys += int'(f.req_ack_kind == AckBusy) + int'(f.rsp_ack_kind == AckBusy);
    end
    replayed = replays[0] + replays[1];
    naks_back = naks;
    return $sformatf(
        "req_frames=%0d mean_bytes=%0d replayed=%0d rsp_frames=%0d mean_bytes=%0d replayed=%0d ctrl_frames=%0d, peer frames with NAK=%0d BUSY=%0d",
        count[0], count[0] ? bytes[0] / count[0] : 0, replays[0], count[1],
        count[1] ? bytes[1] / count[1] : 0, replays[1], count[2], naks, busys);
  endfunction

  // nodes 0 and 1 send each other reads, then writes, of each size with every handshake ready.
  // Sixteen partitions a node hold 16 reads or 8 writes each, which is every tag of the pool.
  task automatic test_throughput();
    localparam int Parts = 16;
    localparam int ReadsPerPart = 16;
    localparam int WritesPerPart = 8;
    int sizes[4] = '{32, 64, 224, 256};
    int warmup = 1000;
    int window = 2500;
    void'($value$plusargs("tput_warmup=%d", warmup));
    void'($value$plusargs("tput_window=%d", window));
    sparse_strobes = 0;
    for (int node = 0; node < 2; node++) begin
      for (int part = 0; part < Parts; part++) begin
        env.part_rd_cap[node][part] = ReadsPerPart;
        env.part_wr_cap[node][part] = WritesPerPart;
      end
    end
    bring_up(0, 1);

    for (int k = 0; k < 2; k++) begin
      txn_kind_e kind = k ? KindWrite : KindRead;
      int cap = k ? WritesPerPart : ReadsPerPart;
      foreach (sizes[s]) begin
        string name = $sformatf("%s_%0d", k ? "wr" : "rd", sizes[s]);
        real expected = wire_rate(kind, sizes[s]);
        tb_txn live[2][Parts][$];
        tb_txn sent[2][$];
        longint unsigned from;
        longint unsigned stop_at;

        for (int node = 0; node < 2; node++) begin
          clear_link_counters(node);
          env.wire_frames[node].delete();
          env.wire_req[node].delete();
        end
        env.wire_log_on = 1;
        from = env.cycle + longint'(warmup);
        stop_at = from + longint'(window);
        env.stages.start(from, stop_at);

        // every partition tops up to its cap each cycle
        while (env.cycle < stop_at) begin
          for (int node = 0; node < 2; node++) begin
            for (int part = 0; part < Parts; part++) begin
              if (count_live(live[node][part], !k) < cap) begin
                tb_txn t = sized_txn(node, 1 - node, kind, sizes[s], part, part);
                live[node][part].push_back(t);
                sent[node].push_back(t);
                issue(t);
              end
            end
          end
          @(posedge clk);
        end
        env.wire_log_on = 0;
        wait_idle();
        env.stages.report(name, '{0, 1});

        for (int node = 0; node < 2; node++) begin
          longint unsigned moved = 0;
          real rate;
          int counts[6];
          int replayed;
          int naks_back;
          for (int i = 0; i < sent[node].size(); i++) begin
            if (sent[node][i].done_cycle >= from && sent[node][i].done_cycle < stop_at) begin
              moved += longint'(sizes[s]);
            end
          end
          rate = real'(moved) / real'(window);
          $display("MEASURE throughput_%s_node%0d_bytes_per_cycle=%.2f spec=%.2f ratio=%.3f floor=%.2f",
                   name, node, rate, expected, rate / expected, ThroughputFloor);
          $display("FRAMES %s node%0d %s", name, node,
                   frame_mix(node, 1 - node, from, stop_at, replayed, naks_back));
          read_link_counters(node, 1 - node, name, counts);

          // the counters cover the whole phase, the wire figures only the window
          if (replayed > 0 && counts[3] == 0) begin
            env.error($sformatf("%s node%0d: CNT_REPLAY reads 0 after %0d frames were replayed on the wire",
                                name, node, replayed), 1);
          end
          if (naks_back > 0 && counts[1] == 0) begin
            env.error($sformatf("%s node%0d: CNT_NAK_RX reads 0 after %0d frames with a NAK came back",
                                name, node, naks_back), 1);
          end
          if (rate < ThroughputFloor * expected) begin
            env.rate_miss($sformatf("throughput_%s_node%0d_bytes_per_cycle", name, node),
                          $sformatf("%s node%0d moved %.2f bytes a cycle, below %.0f%% of %.2f",
                                    name, node, rate, 100.0 * ThroughputFloor, expected));
          end
          if (counts[0] > 0) begin
            env.error($sformatf("%s node%0d: %0d retransmit-timer expiries on a loss-free link", name,
                                node, counts[0]), 1);
          end
        end
      end
    end
    for (int node = 0; node < 2; node++) begin
      for (int part = 0; part < Parts; part++) begin
        env.part_rd_cap[node][part] = -1;
        env.part_wr_cap[node][part] = -1;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Causes of lost rate
  // -------------------------------------------------------------------------

  // Nodes 1 and 2 send node 0 reads as fast as their fabric ports take them while node 0 reads
  // from both, so node 0's rx gets request and response frames from two sources back to back:
  // frames of many small elements with 32-byte reads, long response frames with 256-byte reads.
  // rx must never drop a frame for its own space. On a loss-free switch that means no frame is
  // NAKed, no response frame is replayed and no retransmit timer expires. Request frames may only
  // be refused with BUSY.
  task automatic test_rx_line_rate();
    localparam int Parts = 16;
    int cycles = 6000;
    int bytes = 32;
    tb_txn live[NumNodes][Parts][$];
    longint unsigned from;
    int naks = 0;
    int busys = 0;
    int replays[2] = '{0, 0};
    int expiries = 0;
    string first_nak = "";
    void'($value$plusargs("load_cycles=%d", cycles));
    void'($value$plusargs("load_bytes=%d", bytes));
    sparse_strobes = 0;
    bring_up(0, 1);
    bring_up(0, 2);
    for (int n = 0; n < NumNodes; n++) begin
      clear_link_counters(n);
      env.wire_frames[n].delete();
      for (int part = 0; part < Parts; part++) env.part_rd_cap[n][part] = 16;
    end
    env.wire_log_on = 1;
    from = env.cycle;
    while (env.cycle < from + longint'(cycles)) begin
      for (int n = 0; n < NumNodes; n++) begin
        for (int part = 0; part < Parts; part++) begin
          if (count_live(live[n][part], 1) < 16) begin
            tb_txn t = sized_txn(n, (n == 0) ? 1 + part % 2 : 0, KindRead, bytes, part, part);
            live[n][part].push_back(t);
            issue(t);
          end
        end
      end
      @(posedge clk);
    end
    wait_idle();
    env.wire_log_on = 0;

    for (int n = 0; n < NumNodes; n++) begin
      for (int k = 0; k < env.wire_frames[n].size(); k++) begin
        tb_wire_frame f = env.wire_frames[n][k];
        if (f.req_ack_kind == AckNak || f.rsp_ack_kind == AckNak) begin
          if (naks == 0) begin
            first_nak = $sformatf("node%0d to node%0d at %0d (req %s %0d, rsp %s %0d)", n, f.dst,
                                  f.cycle, f.req_ack_kind.name(), f.req_ack_seq,
                                  f.rsp_ack_kind.name(), f.rsp_ack_seq);
          end
          naks++;
        end
        busys += int'(f.req_ack_kind == AckBusy);
      end
      replays[0] += count_replays(n, from, env.cycle, 0);
      replays[1] += count_replays(n, from, env.cycle, 1);
    end
    for (int n = 1; n < NumNodes; n++) begin
      int counts[6];
      read_link_counters(0, n, $sformatf("rx_line_rate_%0d", bytes), counts);
      if (counts[0] > 0) expiries += counts[0];
      read_link_counters(n, 0, $sformatf("rx_line_rate_%0d", bytes), counts);
      if (counts[0] > 0) expiries += counts[0];
    end
    $display("MEASURE rx_line_rate_frames_with_nak=%0d response_replays=%0d request_replays=%0d busy=%0d rtx_expiries=%0d",
             naks, replays[1], replays[0], busys, expiries);
    if (naks != 0) env.error($sformatf("%0d frames carried a NAK on a loss-free switch, first %s", naks, first_nak), 1);
    if (replays[1] != 0) env.error($sformatf("%0d response frames replayed on a loss-free switch", replays[1]), 1);
    if (replays[0] != 0 && busys == 0) begin
      env.error($sformatf("%0d request frames replayed with no BUSY on a loss-free switch", replays[0]), 1);
    end
    if (expiries != 0) env.error($sformatf("%0d retransmit-timer expiries on a loss-free switch", expiries), 1);
    for (int n = 0; n < NumNodes; n++) begin
      for (int part = 0; part < Parts; part++) env.part_rd_cap[n][part] = -1;
    end
  endtask

  // Node 0 writes 256 bytes to node 1 from 16 partitions at 8 writes each (every write tag) and
  // node 1 sends nothing but write responses, so node 0's link carries only request frames. While
  // writes wait, each frame must be filled to four writes (40 of its 46 element slots), which
  // gives 57.5 bytes a cycle. Fails below 90% of that rate or of four writes a frame.
  task automatic test_write_packing();
    localparam int Parts = 16;
    localparam int WritesPerPart = 8;
    localparam int WritesPerFrame = (MaxFrameSlots - 1) / 10;
    int warmup = 1500;
    int window = 4000;
    tb_txn live[Parts][$];
    tb_txn sent[$];
    longint unsigned from;
    longint unsigned stop_at;
    longint unsigned moved = 0;
    int frames = 0;
    int writes = 0;
    int last_seq = -1;
    real expected = LinkBytesPerCycle * 256.0 / frame_share(10);
    real rate;
    real fill;
    void'($value$plusargs("tput_warmup=%d", warmup));
    void'($value$plusargs("tput_window=%d", window));
    sparse_strobes = 0;
    bring_up(0, 1);
    for (int part = 0; part < Parts; part++) env.part_wr_cap[0][part] = WritesPerPart;
    env.wire_req[0].delete();
    env.wire_log_on = 1;
    from = env.cycle + longint'(warmup);
    stop_at = from + longint'(window);
    while (env.cycle < stop_at) begin
      for (int part = 0; part < Parts; part++) begin
        if (count_live(live[part], 0) < WritesPerPart) begin
          tb_txn t = sized_txn(0, 1, KindWrite, 256, part, part);
          live[part].push_back(t);
          sent.push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    wait_idle();

    foreach (sent[i]) if (sent[i].done_cycle >= from && sent[i].done_cycle < stop_at) moved += 256;
    for (int k = 0; k < env.wire_req[0].size(); k++) begin
      tb_wire_elem e = env.wire_req[0][k];
      if (e.dst != 1 || e.cycle < from || e.cycle >= stop_at) continue;
      if (e.seq != last_seq) frames++;
      last_seq = e.seq;
      writes++;
    end
    rate = real'(moved) / real'(window);
    fill = frames ? real'(writes) / real'(frames) : 0.0;
    $display("MEASURE write_packing_bytes_per_cycle=%.2f spec=%.2f ratio=%.3f writes_per_frame=%.2f of %0d (%0d frames)",
             rate, expected, rate / expected, fill, WritesPerFrame, frames);
    if (rate < ThroughputFloor * expected) begin
      env.error($sformatf("node0 wrote %.2f bytes a cycle, below %.0f%% of %.2f", rate,
                          100.0 * ThroughputFloor, expected), 1);
    end
    if (fill < ThroughputFloor * real'(WritesPerFrame)) begin
      env.error($sformatf("request frames held %.2f writes on average while writes waited, against %0d",
                          fill, WritesPerFrame), 1);
    end
    for (int part = 0; part < Parts; part++) env.part_wr_cap[0][part] = -1;
  endtask

  // Node 0 reads from node 1 with every read tag while node 1 sends nothing else, so node 1's
  // target serves reads at the full rate of one direction: 32-byte reads at one a cycle (the
  // fabric's limit, 32 bytes a cycle) and 256-byte reads at the rate of full response frames
  // (64.2 bytes a cycle). Fails below 90%; refusals are printed, since each one costs a backoff.
  task automatic test_one_way_reads();
    localparam int Parts = 16;
    localparam int ReadsPerPart = 16;
    int bytes = 32;
    int warmup = 1000;
    int window = 2500;
    tb_txn live[Parts][$];
    tb_txn sent[$];
    longint unsigned from;
    longint unsigned stop_at;
    longint unsigned moved = 0;
    int touched;
    real expected;
    real rate;
    int busys = 0;
    int counts[6];
    void'($value$plusargs("load_bytes=%d", bytes));
    void'($value$plusargs("tput_warmup=%d", warmup));
    void'($value$plusargs("tput_window=%d", window));
    touched = (bytes + SlotBytes - 1) / SlotBytes;
    expected = LinkBytesPerCycle * real'(bytes) / frame_share(1 + touched);
    if (expected > real'(bytes)) expected = real'(bytes);
    sparse_strobes = 0;
    bring_up(0, 1);
    for (int part = 0; part < Parts; part++) env.part_rd_cap[0][part] = ReadsPerPart;
    clear_link_counters(1);
    env.wire_frames[0].delete();
    env.wire_frames[1].delete();
    env.wire_log_on = 1;
    from = env.cycle + longint'(warmup);
    stop_at = from + longint'(window);
    env.stages.start(from, stop_at);
    while (env.cycle < stop_at) begin
      for (int part = 0; part < Parts; part++) begin
        if (count_live(live[part], 1) < ReadsPerPart) begin
          tb_txn t = sized_txn(0, 1, KindRead, bytes, part, part);
          live[part].push_back(t);
          sent.push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    wait_idle();
    env.stages.report($sformatf("one_way_reads_%0d", bytes), '{0, 1});

    foreach (sent[i]) begin
      if (sent[i].done_cycle >= from && sent[i].done_cycle < stop_at) moved += longint'(bytes);
    end
    for (int k = 0; k < env.wire_frames[1].size(); k++) begin
      busys += int'(env.wire_frames[1][k].req_ack_kind == AckBusy);
    end
    rate = real'(moved) / real'(window);
    for (int node = 0; node < 2; node++) begin
      int replayed;
      int naks_back;
      $display("FRAMES one_way_reads_%0d node%0d %s", bytes, node,
               frame_mix(node, 1 - node, from, stop_at, replayed, naks_back));
    end
    read_link_counters(1, 0, $sformatf("one_way_reads_%0d", bytes), counts);
    $display("MEASURE one_way_reads_%0d_bytes_per_cycle=%.2f spec=%.2f ratio=%.3f busy_frames=%0d",
             bytes, rate, expected, rate / expected, busys);
    if (rate < ThroughputFloor * expected) begin
      env.rate_miss($sformatf("one_way_reads_%0d_bytes_per_cycle", bytes),
                    $sformatf("node0 read %.2f bytes a cycle from node1, below %.0f%% of %.2f",
                              rate, 100.0 * ThroughputFloor, expected));
    end
    for (int part = 0; part < Parts; part++) env.part_rd_cap[0][part] = -1;
  endtask

  // Node 0 writes 256 bytes to node 1 while node 1 reads 256 bytes from node 0, each with every
  // tag of its pool, so node 0's link has request and response frames waiting at once and more of
  // both than it carries. Each class must get at least 45% of the link in the window.
  task automatic test_class_split();
    localparam int Parts = 16;
    int warmup = 1500;
    int window = 4000;
    tb_txn live[2][Parts][$];
    longint unsigned from;
    longint unsigned stop_at;
    longint unsigned wire_time[3] = '{0, 0, 0};
    real share[3];
    void'($value$plusargs("tput_warmup=%d", warmup));
    void'($value$plusargs("tput_window=%d", window));
    sparse_strobes = 0;
    bring_up(0, 1);
    for (int part = 0; part < Parts; part++) begin
      env.part_wr_cap[0][part] = 8;
      env.part_rd_cap[1][part] = 16;
    end
    env.wire_frames[0].delete();
    env.wire_log_on = 1;
    from = env.cycle + longint'(warmup);
    stop_at = from + longint'(window);
    while (env.cycle < stop_at) begin
      for (int part = 0; part < Parts; part++) begin
        if (count_live(live[0][part], 0) < 8) begin
          tb_txn t = sized_txn(0, 1, KindWrite, 256, part, part);
          live[0][part].push_back(t);
          issue(t);
        end
        if (count_live(live[1][part], 1) < 16) begin
          tb_txn t = sized_txn(1, 0, KindRead, 256, part, part);
          live[1][part].push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    wait_idle();

    for (int k = 0; k < env.wire_frames[0].size(); k++) begin
      tb_wire_frame f = env.wire_frames[0][k];
      int stream = (f.bytes < MinFrameBytes) ? MinFrameBytes : f.bytes;
      if (f.cycle < from || f.cycle >= stop_at || int'(f.fclass) > 2) continue;
      wire_time[int'(f.fclass)] += longint'(stream + FrameOverheadBytes);
    end
    for (int c = 0; c < 3; c++) share[c] = real'(wire_time[c]) / (LinkBytesPerCycle * real'(window));
    $display("MEASURE class_split_request_share=%.3f response_share=%.3f control_share=%.3f",
             share[0], share[1], share[2]);
    if (share[0] < 0.45) env.error($sformatf("requests got %.0f%% of node 0's link", 100.0 * share[0]), 1);
    if (share[1] + share[2] < 0.45) begin
      env.error($sformatf("responses and control frames got %.0f%% of node 0's link",
                          100.0 * (share[1] + share[2])), 1);
    end
    for (int part = 0; part < Parts; part++) begin
      env.part_wr_cap[0][part] = -1;
      env.part_rd_cap[1][part] = -1;
    end
  endtask
