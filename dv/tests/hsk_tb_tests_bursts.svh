// Test programs for bursts of answers from a peer

  localparam int BurstDeadline = 30000;
  localparam int BurstRtx = 2048;
  localparam int BurstHoldLimit = 20000;
  localparam int RefusedFirstPart = 16;
  localparam int DataFirstPart = 24;
  localparam int WriteFirstPart = 32;
  localparam int BurstReadParts = 8;
  localparam int BurstWriteParts = 4;
  localparam int DiscCounters = 8;

  // The last request of a burst must end within the burst's wire time, plus one cycle per
  // answer, plus this allowance, counted from the first beat of the burst at MAC RX. The wire
  // brings the frames at 75 bytes a cycle with 24 bytes of framing each, and the fabric returns
  // at most one R beat and one B a cycle, so a node that takes every frame at its first arrival
  // needs no more than the sum of the two. The allowance covers the way from MAC RX to R and B.
  localparam int BurstPipeline = 64;

  task automatic read_disc_counters(output int counts[DiscCounters]);
    for (int k = 0; k < DiscCounters; k++) begin
      read_counter(0, RegCntDiscFcs + ApbAddrW'(4 * k), counts[k]);
    end
  endtask

  function automatic void trace_ack(tb_wire_frame g);
    if (g.dst != 1) return;
    $display("TRACE %0d node0 sends %s frame %0d, response %s %0d", g.cycle, g.fclass.name(), g.seq,
             g.rsp_ack_kind.name(), g.rsp_ack_seq);
  endfunction

  // response frames of the peer at MAC RX and node 0's frames to it, in time order
  function automatic void burst_trace(longint unsigned from);
    int tx = 0;
    for (int i = 0; i < env.wire_rx[0].size(); i++) begin
      tb_wire_frame f = env.wire_rx[0][i];
      if (f.src != 1 || f.fclass != ClassRsp || f.cycle < from) continue;
      while (tx < env.wire_frames[0].size() && env.wire_frames[0][tx].cycle <= f.end_cycle) begin
        trace_ack(env.wire_frames[0][tx]);
        tx++;
      end
      $display("TRACE %0d..%0d peer response frame %0d of %0d bytes at MAC RX", f.cycle, f.end_cycle,
               f.seq, f.bytes);
    end
    for (; tx < env.wire_frames[0].size(); tx++) trace_ack(env.wire_frames[0][tx]);
  endfunction

  // Node 0 sends the peer model, which stands in for node 1, the given numbers of reads that
  // the peer refuses (one-slot answers, SLVERR, or DECERR for half of them with decerr set),
  // 32-byte reads it answers with data, and 32-byte writes, all outstanding together. The peer
  // holds every answer until the last request has reached it, then sends them back to back at the
  // wire's rate, at most per_frame answers to a frame, in the order they came or shuffled. Every
  // whole, good, in-order response frame must be taken at its first arrival, and the last
  // request must end within the bound above.
  task automatic answer_burst(string label, int refused, int data_reads, int writes, bit decerr,
                              int per_frame, bit shuffle);
    tb_txn sent[$];
    int total = refused + data_reads + writes;
    int disc_before[DiscCounters];
    int disc_after[DiscCounters];
    int counts[6];
    int answered_before;
    int frames_before;
    int naks_before;
    int rsp_naks_before;
    int seen[int];
    int first_arrivals = 0;
    int repeats = 0;
    string repeated = "";
    real wire_time = 0.0;
    longint unsigned released;
    longint unsigned start = 0;
    longint unsigned last_end = 0;
    longint unsigned bound;
    longint unsigned stop_at;
    int worst = 0;
    int late = 0;

    apb_write(0, RegE2eTimeout, 32'(BurstDeadline));
    start_peer(0, 1);
    link_peer.rtx_cycles = BurstRtx;
    link_peer.max_answers = per_frame;

    // session, and one read through it
    issue(make_txn(0, KindRead, fab_addr(1, 'h40), 1, 1, 5, 0, BurstIncr));
    wait_idle();
    wait_peer_up(0, 1, 1000);

    for (int p = 0; p < BurstReadParts; p++) begin
      env.hbm_err_status[1][RefusedFirstPart+p] =
          (decerr && p >= BurstReadParts / 2) ? int'(RespDecErr) : int'(RespSlvErr);
      env.part_rd_cap[0][RefusedFirstPart+p] = ReadPool / BurstReadParts;
      env.part_rd_cap[0][DataFirstPart+p] = ReadPool / BurstReadParts;
    end
    for (int p = 0; p < BurstWriteParts; p++) begin
      env.part_wr_cap[0][WriteFirstPart+p] = WritePool / BurstWriteParts;
    end

    // requests in a random mix of the seed, all held at the peer
    for (int i = 0; i < refused; i++) begin
      int part = RefusedFirstPart + i % BurstReadParts;
      sent.push_back(sized_txn(0, 1, KindRead, 32, part, part));
    end
    for (int i = 0; i < data_reads; i++) begin
      int part = DataFirstPart + i % BurstReadParts;
      sent.push_back(sized_txn(0, 1, KindRead, 32, part, part));
    end
    for (int i = 0; i < writes; i++) begin
      int part = WriteFirstPart + i % BurstWriteParts;
      sent.push_back(sized_txn(0, 1, KindWrite, 32, part, part));
    end
    sent.shuffle();
    link_peer.hold_answers = 1;
    answered_before = link_peer.count_answered;
    foreach (sent[i]) issue(sent[i]);
    stop_at = env.cycle + longint'(BurstHoldLimit);
    while (link_peer.count_answered - answered_before < total && env.cycle < stop_at) begin
      @(posedge clk);
    end
    if (link_peer.count_answered - answered_before < total) begin
      env.error($sformatf("%s: %0d of %0d requests reached the peer in %0d cycles", label,
                          link_peer.count_answered - answered_before, total, BurstHoldLimit), 1);
    end
    wait_cycles(100);

    // counts before the burst
    clear_link_counters(0);
    read_disc_counters(disc_before);
    link_peer.count_naks = '{0, 0};
    link_peer.count_replayed = '{0, 0};
    link_peer.count_expiries = '{0, 0};
    naks_before = env.count_nak_sent[0][1];
    rsp_naks_before = env.count_rsp_nak_sent[0][1];
    frames_before = link_peer.count_sent[ClassRsp];
    env.wire_rx[0].delete();
    env.wire_frames[0].delete();
    env.wire_log_on = 1;

    if (shuffle) link_peer.shuffle_answers();
    released = env.cycle;
    link_peer.hold_answers = 0;
    wait_done(sent, BurstDeadline, $sformatf("%s request", label));
    stop_at = env.cycle + longint'(4 * BurstRtx);
    while (link_peer.in_flight(ClassRsp) != 0 && env.cycle < stop_at) @(posedge clk);
    wait_cycles(100);
    env.wire_log_on = 0;

    // response frames from the peer at MAC RX, first arrivals and repeats
    for (int i = 0; i < env.wire_rx[0].size(); i++) begin
      tb_wire_frame f = env.wire_rx[0][i];
      if (f.src != 1 || f.fclass != ClassRsp || f.cycle < released) continue;
      if (start == 0) start = f.cycle;
      if (seen.exists(f.seq)) begin
        repeats++;
        if (seen[f.seq] == 1) repeated = {repeated, $sformatf(" %0d", f.seq)};
        seen[f.seq]++;
        continue;
      end
      seen[f.seq] = 1;
      first_arrivals++;
      wire_time += real'(f.bytes + FrameOverheadBytes) / LinkBytesPerCycle;
    end

    // bound from the first beat of the burst
    bound = start + longint'($ceil(wire_time)) + longint'(total) + longint'(BurstPipeline);
    foreach (sent[i]) begin
      tb_txn t = sent[i];
      if (t.done_cycle > last_end) last_end = t.done_cycle;
      if (t.kind == KindRead && t.done_cycle != 0 && int'(t.done_cycle - t.accept_cycle) > worst) begin
        worst = int'(t.done_cycle - t.accept_cycle);
      end
      if (t.done_cycle == 0 || t.done_cycle >= t.accept_cycle + longint'(BurstDeadline)) late++;
    end

    if ($test$plusargs("burst_trace")) burst_trace(released);
    read_link_counters(0, 1, label, counts);
    read_disc_counters(disc_after);
    $display("PEER %s %s", label, link_peer.summary());
    $display("MEASURE %s answers=%0d frames=%0d first_arrivals=%0d repeats=%0d repeated_seqs=[%s ] peer_replays=%0d peer_timer=%0d naks=%0d wire_cycles=%0d last_end_after_start=%0d bound_after_start=%0d worst_read_latency=%0d",
             label, total, link_peer.count_sent[ClassRsp] - frames_before, first_arrivals, repeats,
             repeated, link_peer.count_replayed[ClassRsp], link_peer.count_expiries[ClassRsp],
             link_peer.count_naks[ClassRsp], int'($ceil(wire_time)), int'(last_end - start),
             int'(bound - start), worst);

    // every frame taken at its first arrival
    for (int k = 0; k < DiscCounters; k++) begin
      if (disc_after[k] != disc_before[k]) begin
        env.error($sformatf("%s: node0 %s went from %0d to %0d", label, node_counter_name(k),
                            disc_before[k], disc_after[k]), 1);
      end
    end
    if (env.count_nak_sent[0][1] != naks_before || env.count_rsp_nak_sent[0][1] != rsp_naks_before
        || counts[4] != 0) begin
      env.error($sformatf("%s: node0 sent the peer %0d frames with a request NAK and %0d with a response NAK, CNT_NAK_TX %0d",
                          label, env.count_nak_sent[0][1] - naks_before,
                          env.count_rsp_nak_sent[0][1] - rsp_naks_before, counts[4]), 1);
    end
    if (link_peer.count_replayed[ClassRsp] != 0 || repeats != 0) begin
      env.error($sformatf("%s: the peer replayed %0d response frames (timer %0d times), and frames%s came again",
                          label, link_peer.count_replayed[ClassRsp],
                          link_peer.count_expiries[ClassRsp], repeated), 1);
    end
    if (link_peer.in_flight(ClassRsp) != 0) begin
      env.error($sformatf("%s: %0d response frames still unacknowledged", label,
                          link_peer.in_flight(ClassRsp)), 1);
    end

    // every request ended with its answer, well before its deadline
    if (late != 0) begin
      env.error($sformatf("%s: %0d requests did not end within E2E_TIMEOUT (%0d) of acceptance",
                          label, late, BurstDeadline), 1);
    end
    if (start == 0) begin
      env.error($sformatf("%s: no response frame reached node0", label), 1);
    end else if (last_end > bound) begin
      env.error($sformatf("%s: the last request ended %0d cycles after the first beat of the burst, bound %0d",
                          label, last_end - start, bound - start), 1);
    end

    for (int p = 0; p < BurstReadParts; p++) begin
      env.hbm_err_status[1][RefusedFirstPart+p] = 0;
      env.part_rd_cap[0][RefusedFirstPart+p] = -1;
      env.part_rd_cap[0][DataFirstPart+p] = -1;
    end
    for (int p = 0; p < BurstWriteParts; p++) env.part_wr_cap[0][WriteFirstPart+p] = -1;
  endtask

  task automatic run_bursts(string name);
    case (name)
      "rsp_error_burst": answer_burst(name, ReadPool, 0, 0, 0, MaxFrameSlots - 1, 0);
      "rsp_pools_burst": answer_burst(name, ReadPool, 0, WritePool, 1, MaxFrameSlots - 1, 1);
      "rsp_single_burst": answer_burst(name, ReadPool, 0, WritePool, 1, 1, 1);
      "rsp_mixed_burst": answer_burst(name, ReadPool / 2, ReadPool / 2, WritePool, 1, MaxFrameSlots - 1, 1);
      default: env.error($sformatf("unknown test %s", name));
    endcase
  endtask
