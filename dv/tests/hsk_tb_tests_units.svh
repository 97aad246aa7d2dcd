// Test programs for the limits of the target's response units (design review TR-06 to TR-08)

  localparam int UnitDrainLimit = 20000;

  // wire bytes of one answer in full response frames, 46 element slots a frame
  function automatic real answer_cost(int slots);
    return real'(slots) * (real'(SlotBytes) + real'(SlotBytes + FrameOverheadBytes)
                           / real'(MaxFrameSlots - 1));
  endfunction

  // every open access must complete within the drain limit; a hang ends the test here
  task automatic drain_or_stop(string label);
    longint unsigned deadline = env.cycle + UnitDrainLimit;
    while (env.outstanding() != 0 && env.cycle < deadline) @(posedge clk);
    if (env.outstanding() != 0) begin
      env.error($sformatf("%s: %0d accesses still open %0d cycles after the load stopped", label,
                          env.outstanding(), UnitDrainLimit), 1);
      env.final_check();
      report_and_finish();
    end
  endtask

  // Nodes 0 and 2 read from node 1 with every read tag while node 1 sends nothing else, so node
  // 1's answers queue for its link and its response units fill. A read is a 32-byte read of one
  // slot, of line 0 only when line0 is set. Node 0 instead makes a 64-byte read at block byte 96,
  // which touches both lines in two R beats, with two_line_pct percent chance.
  //
  // The model's figure is node 1's response link in use: the wire time that the answers completed
  // in the window would take in full frames, over the window. The sources offer more than the
  // link carries (one AR and one R beat a cycle each), so it should be near 1.
  task automatic unit_case_reads(string label, bit line0, int two_line_pct);
    localparam int Parts = 16;
    localparam int ReadsPerPart = 16;
    int sources[2] = '{0, 2};
    int warmup = 1000;
    int window = 2500;
    tb_txn live[NumNodes][Parts][$];
    tb_txn sent[NumNodes][$];
    longint unsigned from;
    longint unsigned stop_at;
    longint unsigned moved[NumNodes];
    int done[NumNodes];
    int two_line_done = 0;
    real offered;
    real expected;
    real link_use = 0.0;
    int busys = 0;
    int counts[6];
    void'($value$plusargs("tput_warmup=%d", warmup));
    void'($value$plusargs("tput_window=%d", window));
    void'($value$plusargs("two_line_pct=%d", two_line_pct));

    // what each source can offer: node 0 its mix of one- and two-beat reads, node 2 one a cycle
    offered = answer_cost(2) * (1.0 - real'(two_line_pct) / 100.0)
        + answer_cost(3) * real'(two_line_pct) / 100.0;
    offered = offered / (1.0 + real'(two_line_pct) / 100.0) + answer_cost(2);
    expected = (offered / LinkBytesPerCycle < 1.0) ? offered / LinkBytesPerCycle : 1.0;

    sparse_strobes = 0;
    bring_up(0, 1);
    bring_up(2, 1);
    foreach (sources[i]) begin
      for (int part = 0; part < Parts; part++) env.part_rd_cap[sources[i]][part] = ReadsPerPart;
      env.wire_frames[sources[i]].delete();
      moved[sources[i]] = 0;
      done[sources[i]] = 0;
    end
    clear_link_counters(1);
    env.wire_frames[1].delete();
    env.hbm_id_held[1] = 0;
    env.wire_log_on = 1;
    from = env.cycle + longint'(warmup);
    stop_at = from + longint'(window);
    env.stages.start(from, stop_at);
    while (env.cycle < stop_at) begin
      foreach (sources[i]) begin
        int node = sources[i];
        for (int part = 0; part < Parts; part++) begin
          if (count_live(live[node][part], 1) < ReadsPerPart) begin
            longint unsigned block;
            tb_txn t;
            block = BlockBytes * $urandom_range(int'(hot_bytes / BlockBytes) - 1, 0);
            if (node == 0 && $urandom_range(99, 0) < two_line_pct) begin
              t = make_txn(node, KindRead, fab_addr(1, block + 96), part, part, 5, 1, BurstIncr);
            end else begin
              int slot = line0 ? $urandom_range(3, 0) : $urandom_range(7, 0);
              t = make_txn(node, KindRead, fab_addr(1, block + 32 * slot), part, part, 5, 0,
                           BurstIncr);
            end
            live[node][part].push_back(t);
            sent[node].push_back(t);
            issue(t);
          end
        end
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    drain_or_stop(label);
    env.stages.report(label, '{0, 1, 2});

    foreach (sources[i]) begin
      int node = sources[i];
      for (int k = 0; k < sent[node].size(); k++) begin
        tb_txn t = sent[node][k];
        if (t.done_cycle < from || t.done_cycle >= stop_at) continue;
        moved[node] += longint'(32 * t.beats());
        done[node]++;
        two_line_done += int'(t.len != 0);
        link_use += answer_cost(t.len != 0 ? 3 : 2);
      end
    end
    link_use /= LinkBytesPerCycle * real'(window);
    for (int k = 0; k < env.wire_frames[1].size(); k++) begin
      busys += int'(env.wire_frames[1][k].req_ack_kind == AckBusy);
    end
    foreach (sources[i]) begin
      int replayed;
      int naks_back;
      $display("FRAMES %s node1 to node%0d %s", label, sources[i],
               frame_mix(1, sources[i], from, stop_at, replayed, naks_back));
      read_link_counters(1, sources[i], label, counts);
    end
    $display("MEASURE %s_response_link_use=%.3f spec=%.3f ratio=%.3f node0_bytes_per_cycle=%.2f node2_bytes_per_cycle=%.2f reads=%0d two_line=%0d busy_frames=%0d hbm_id_held_cycles=%0d",
             label, link_use, expected, link_use / expected,
             real'(moved[0]) / real'(window), real'(moved[2]) / real'(window),
             done[0] + done[2], two_line_done, busys, env.hbm_id_held[1]);
    if (link_use < ThroughputFloor * expected) begin
      env.rate_miss({label, "_response_link_use"},
                    $sformatf("node1's answers used %.1f%% of its link in full frames, below %.0f%% of %.1f%%",
                              100.0 * link_use, 100.0 * ThroughputFloor, 100.0 * expected));
    end
    foreach (sources[i]) begin
      for (int part = 0; part < Parts; part++) env.part_rd_cap[sources[i]][part] = -1;
    end
  endtask

  // the same load over both lines, the reference for the three cases below
  task automatic test_two_source_reads();
    unit_case_reads("two_source_reads", 0, 0);
  endtask

  // TR-06: every read touches line 0 of its block, so only the line-0 units serve them
  task automatic test_line0_reads();
    unit_case_reads("line0_reads", 1, 0);
  endtask

  // TR-07: the HBM model holds a read at AR while its ID has a read outstanding (+hbm_id_hold)
  task automatic test_hbm_id_hold();
    if (!$test$plusargs("hbm_id_hold")) env.error("hbm_id_hold runs only with +hbm_id_hold", 1);
    unit_case_reads("hbm_id_hold", 0, 0);
    if (env.hbm_id_held[1] == 0) env.note("node1's HBM never held a read: no read ID was shared");
  endtask

  // TR-08: reads of both lines, which need a whole word, among one-line reads
  task automatic test_two_line_head();
    unit_case_reads("two_line_head", 0, 25);
  endtask
