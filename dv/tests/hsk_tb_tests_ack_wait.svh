// Test program for acknowledgements behind long replays held back by a storm of short frames

  localparam int WaitTarget = 2;
  localparam int WaitReadersMost = 8;
  localparam int WaitReplayHold = 64;

  tb_peer wait_readers[$];
  bit wait_readers_on;

  // Wire-paced peer models that send node 0 request frames of one 32-byte read with no wait of
  // their own, as many open as +storm_open allows.
  task automatic start_wait_readers(int count, int open);
    int numbers[WaitReadersMost] = '{5, 10, 20, 21, 25, 29, 51, 60};
    longint unsigned stop_at;
    for (int i = 0; i < count; i++) begin
      tb_peer reader = new(0, numbers[i], 'h3000 + i);
      reader.set_traffic('{44 + i}, 40'h00_0010_0000 * (i + 2));
      reader.wire_paced = 1;
      reader.own_count = 1;
      reader.own_bytes = 32;
      reader.own_reads_only = 1;
      reader.max_open = open;
      reader.traffic_gap = 0;
      reader.ack_wait = 2;
      reader.rtx_cycles = 4096;
      reader.backoff_cycles = 300;
      reader.probe_cycles = 512;
      wait_readers.push_back(reader);
    end
    wait_readers_on = 1;
    fork
      while (wait_readers_on) begin
        @(negedge clk);
        foreach (wait_readers[i]) wait_readers[i].step();
      end
    join_none
    stop_at = env.cycle + 20000;
    foreach (wait_readers[i]) begin
      while (!wait_readers[i].up && env.cycle < stop_at) @(posedge clk);
      if (!wait_readers[i].up) begin
        env.error($sformatf("peer%0d never got into session with node0", wait_readers[i].peer), 1);
      end
    end
  endtask

  // Latency of every acknowledgement that node b sends peer a, by the rules of ack_latency, into
  // a histogram. Each late one is printed in full. The caller compares the totals with
  // ack_latency's tally, so the two walks must agree frame for frame.
  function automatic void ack_histogram(int a, int b, bit taken_only, ref int by_latency[int],
                                        ref int wait_of[int], output int late,
                                        output int refused_count);
    int expected[logic [2*SessW:0]];
    longint unsigned held[$];
    int base = 0;
    late = 0;
    refused_count = 0;
    tx_held_cycles(b, held);
    for (int k = 0; k < env.wire_rx[b].size(); k++) begin
      tb_wire_frame f = env.wire_rx[b][k];
      int c = int'(f.fclass);
      link_hdr_t link;
      logic [2*SessW:0] key;
      bit duplicate;
      bit refused = 0;
      tb_wire_frame answer = null;
      int latency;
      if (f.src != a || c > 1 || f.bad || !slot_crc_good(frame_slot(f.raw, 0))) continue;
      link = raw_link(f.raw);
      key = {link.src_sess, link.echo_sess, 1'(c)};
      if (!expected.exists(key)) expected[key] = f.seq;
      if (serial_older(expected[key], f.seq)) continue;
      duplicate = serial_older(f.seq, expected[key]);
      if (taken_only && duplicate) continue;

      while (base < env.wire_frames[b].size()
             && env.wire_frames[b][base].cycle <= f.end_cycle) begin
        base++;
      end
      for (int m = base; m < env.wire_frames[b].size(); m++) begin
        tb_wire_frame g = env.wire_frames[b][m];
        link_hdr_t back;
        ack_kind_e kind = c ? g.rsp_ack_kind : g.req_ack_kind;
        int number = c ? g.rsp_ack_seq : g.req_ack_seq;
        if (g.dst != a) continue;
        back = raw_link(g.raw);
        if (back.src_sess != link.echo_sess || back.echo_sess != link.src_sess) continue;
        if (kind != AckNone && serial_older(f.seq, number)) begin
          answer = g;
          break;
        end
        if (!duplicate && kind == AckBusy && number == f.seq) begin
          answer = g;
          refused = 1;
          break;
        end
      end
      if (answer != null && !refused && !duplicate) begin
        expected[key] = (f.seq + 1) & ((1 << TbSeqW) - 1);
      end
      if (refused) refused_count++;
      if (answer == null && !taken_only) begin
        late++;
        if (!by_latency.exists(-1)) by_latency[-1] = 0;
        by_latency[-1]++;
        $display("LATE node%0d %s frame %0d%s of peer %0d ended at %0d, never acknowledged", b,
                 c ? "response" : "request", f.seq, duplicate ? " (duplicate)" : "", a,
                 f.end_cycle);
      end
      if (answer == null || (taken_only && refused)) continue;

      latency = unheld_cycles(held, f.end_cycle, answer.cycle);
      if (!by_latency.exists(latency)) by_latency[latency] = 0;
      by_latency[latency]++;
      if (latency > AckWithin) begin
        string behind = "";
        late++;
        for (int m = base; m < env.wire_frames[b].size(); m++) begin
          tb_wire_frame g = env.wire_frames[b][m];
          if (g.cycle >= answer.cycle) break;
          if (g.dst != WaitTarget || g.fclass != ClassReq) continue;
          behind = $sformatf(", behind %s request frame %0d to node%0d of %0d beats from %0d",
                             g.replay ? "replayed" : "new", g.seq, g.dst, g.raw.beat_cycle.size(),
                             g.cycle);
          if (wait_of.exists(m)) behind = {behind, $sformatf(" that waited %0d", wait_of[m])};
        end
        $display("LATE node%0d %s frame %0d%s of peer %0d ended at %0d, acknowledged by a %s frame at %0d: %0d cycles, %0d more held%s",
                 b, c ? "response" : "request", f.seq, duplicate ? " (duplicate)" : "", a,
                 f.end_cycle, answer.fclass.name(), answer.cycle, latency,
                 count_upto(held, answer.cycle) - count_upto(held, f.end_cycle), behind);
      end
    end
  endfunction

  // Waits of the replayed request frames to node 2 whose earliest start the ports show, by their
  // index in node 0's frame log. The next frame of a go-back-N run may start once the frame before
  // it has ended, and the first frame of a run once the NAK that names it has arrived and the
  // frame on MAC TX has ended. A run that the retransmit timer started is left out at its first
  // frame, because the timer's expiry is not seen at the ports.
  function automatic void replay_waits(ref int wait_of[int]);
    longint unsigned nak_end[int];
    tb_wire_frame previous = null;
    int nak = 0;
    int mask = (1 << TbSeqW) - 1;
    for (int m = 0; m < env.wire_frames[0].size(); m++) begin
      tb_wire_frame g = env.wire_frames[0][m];
      bit known = 0;
      longint unsigned ready = 0;
      if (g.dst != WaitTarget || g.fclass != ClassReq) continue;
      while (nak < env.wire_rx[0].size() && env.wire_rx[0][nak].end_cycle < g.cycle) begin
        tb_wire_frame f = env.wire_rx[0][nak];
        if (f.src == WaitTarget && !f.bad && f.req_ack_kind == AckNak) begin
          nak_end[f.req_ack_seq] = f.end_cycle;
        end
        nak++;
      end
      if (nak_end.exists(g.seq)) begin
        known = g.replay;
        ready = nak_end[g.seq];
        nak_end.delete(g.seq);
      end
      if (g.replay && previous != null && previous.replay
          && previous.seq == ((g.seq - 1) & mask)) begin
        known = 1;
      end
      if (known && previous != null && previous.end_cycle > ready) ready = previous.end_cycle;
      if (known) wait_of[m] = int'(g.cycle - ready);
      previous = g;
    end
  endfunction

  // Node 0 writes 256-byte blocks to node 2 as fast as its fabric port takes them, keeping
  // +aw_queue AWs queued, so its request frames carry four writes in 11 beats (+write_bytes=32:
  // fifteen in 12). The switch loses +loss per mille of those frames, so node 2 NAKs the gaps
  // and node 0 replays go-back-N. +readers peer models send node 0 request frames of one 32-byte
  // read as fast as their links take them, up to +storm_open reads open each (32, so 256 in all
  // with eight readers), and MAC TX takes beats at the wire's rate behind +mac_tx_fifo bytes.
  // Every acknowledgement that node 0 sends for the frames it gets from node 2 and the readers,
  // duplicates included, must reach MAC TX within 16 cycles of the frame's end.
  task automatic test_ack_long_wait();
    int load_cycles = 40000;
    int loss = 250;
    int write_bytes = 256;
    int aw_queue = 4;
    int readers = WaitReadersMost;
    int storm_open = 32;
    int fifo_bytes = 3200;
    int fifo_before;
    int parts = 8;
    string label = "ack_long_wait";
    tb_txn writes[$];
    int next_part = 0;
    longint unsigned start;
    longint unsigned stop_at;
    int replays_before;
    int storm_frames = 0;
    int okay = 0;
    int worst_done = 0;
    int worst_nak_wait;
    int naks;
    int longest_gap;
    int beats_11;
    int beats_12;
    int wait_of[int];
    int long_waits = 0;
    int worst_replay_wait = 0;
    int by_latency[int];
    int histogram_late = 0;
    int refused = 0;
    int histogram_total = 0;
    string histogram = "";
    ack_tally_t q_tally = '{default: 0};
    ack_tally_t all = '{default: 0};
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("loss=%d", loss));
    void'($value$plusargs("write_bytes=%d", write_bytes));
    void'($value$plusargs("aw_queue=%d", aw_queue));
    void'($value$plusargs("readers=%d", readers));
    void'($value$plusargs("storm_open=%d", storm_open));
    void'($value$plusargs("mac_tx_fifo=%d", fifo_bytes));
    void'($value$plusargs("label=%s", label));
    if (readers > WaitReadersMost) readers = WaitReadersMost;
    sparse_strobes = 0;

    bring_up(0, WaitTarget);
    start_wait_readers(readers, storm_open);
    fifo_before = g_node[0].u_mac_tx.credit_cap;
    g_node[0].u_mac_tx.credit_cap = fifo_bytes;
    for (int p = 0; p < parts; p++) env.part_wr_cap[0][p] = MaxWrTags;

    // load
    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
      env.wire_req[n].delete();
    end
    env.wire_log_on = 1;
    replays_before = env.count_replayed[0];
    env.sw_drop_req[0][WaitTarget] = loss;
    foreach (wait_readers[i]) wait_readers[i].sending = 1;
    start = env.cycle;
    stop_at = start + longint'(load_cycles);
    while (env.cycle < stop_at) begin
      while (env.aw_q[0].size() < aw_queue) begin
        tb_txn t = sized_txn(0, WaitTarget, KindWrite, write_bytes, next_part, next_part);
        writes.push_back(t);
        issue(t);
        next_part = (next_part + 1) % parts;
      end
      @(posedge clk);
    end
    foreach (wait_readers[i]) wait_readers[i].sending = 0;
    env.sw_drop_req[0][WaitTarget] = 0;
    wait_idle();
    foreach (wait_readers[i]) wait_peer_idle(wait_readers[i], 20000);
    wait_cycles(200);
    env.wire_log_on = 0;
    wait_readers_on = 0;

    // acknowledgements
    ack_latency(WaitTarget, 0, 0, q_tally);
    all = q_tally;
    replay_waits(wait_of);
    ack_histogram(WaitTarget, 0, 0, by_latency, wait_of, histogram_late, refused);
    foreach (wait_readers[i]) begin
      ack_tally_t tally = '{default: 0};
      int late;
      int busy;
      ack_latency(wait_readers[i].peer, 0, 0, tally);
      ack_add(all, tally);
      ack_histogram(wait_readers[i].peer, 0, 0, by_latency, wait_of, late, busy);
      histogram_late += late;
      refused += busy;
    end
    foreach (by_latency[latency]) begin
      histogram_total += by_latency[latency];
      histogram = {histogram, $sformatf(" %0d:%0d", latency, by_latency[latency])};
    end

    // the storm: frames of the readers that ended on MAC RX inside the window
    for (int k = 0; k < env.wire_rx[0].size(); k++) begin
      tb_wire_frame f = env.wire_rx[0][k];
      if (f.src != WaitTarget && int'(f.fclass) <= 1 && f.end_cycle >= start
          && f.end_cycle < stop_at) begin
        storm_frames++;
      end
    end

    // progress of the writes to node 2
    foreach (writes[i]) begin
      tb_txn t = writes[i];
      if (t.done_cycle != 0 && t.seen_resp == RespOkay && t.exec_count == 1) okay++;
      if (t.done_cycle != 0 && int'(t.done_cycle - t.accept_cycle) > worst_done) begin
        worst_done = int'(t.done_cycle - t.accept_cycle);
      end
    end
    replay_progress(worst_nak_wait, naks, longest_gap, beats_11, beats_12, writes);
    foreach (wait_of[m]) begin
      if (wait_of[m] > worst_replay_wait) worst_replay_wait = wait_of[m];
      if (wait_of[m] >= WaitReplayHold) long_waits++;
    end

    $display("MEASURE %s_storm frames=%0d per_100_cycles=%0d window=%0d readers=%0d storm_open=%0d refused_busy=%0d mac_tx_fifo=%0d",
             label, storm_frames, storm_frames * 100 / load_cycles, load_cycles, readers,
             storm_open, refused, fifo_bytes);
    $display("MEASURE %s_replays lost=%0d replayed=%0d replayed_11_beats=%0d replayed_12_beats=%0d naks=%0d nak_to_replay_worst=%0d longest_gap_to_node2=%0d",
             label, env.count_frames_dropped, env.count_replayed[0] - replays_before, beats_11,
             beats_12, naks, worst_nak_wait, longest_gap);
    $display("MEASURE %s_replay_wait replays=%0d worst_cycles=%0d at_least_%0d=%0d", label,
             wait_of.num(), worst_replay_wait, WaitReplayHold, long_waits);
    $display("MEASURE %s_writes issued=%0d okay_once=%0d done_worst=%0d", label, writes.size(),
             okay, worst_done);
    $display("MEASURE %s_latency_histogram%s", label, histogram);
    ack_report({label, "_node2"}, q_tally);
    ack_report({label, "_all"}, all);

    // checks
    if (all.checked < AckCheckedLeast || q_tally.checked == 0) begin
      env.error($sformatf("only %0d frames, %0d of node2, were measured", all.checked,
                          q_tally.checked), 1);
    end
    if (histogram_total != all.checked || histogram_late != all.late) begin
      env.error($sformatf("the histogram holds %0d acknowledgements, %0d late, against %0d and %0d measured",
                          histogram_total, histogram_late, all.checked, all.late), 1);
    end
    if (env.count_frames_dropped == 0 || beats_11 + beats_12 == 0) begin
      env.error($sformatf("the switch lost %0d frames and node0 replayed %0d, %0d of them long",
                          env.count_frames_dropped, env.count_replayed[0] - replays_before,
                          beats_11 + beats_12), 1);
    end
    if (okay != writes.size()) begin
      env.error($sformatf("%0d of %0d writes to node2 completed OKAY with one execution", okay,
                          writes.size()), 1);
    end
    if (all.late != 0) begin
      env.error($sformatf("%0d of %0d acknowledgements later than %0d cycles, the worst %0d", all.late,
                          all.checked, AckWithin, all.worst), 1);
    end
    g_node[0].u_mac_tx.credit_cap = fifo_before;
    for (int p = 0; p < parts; p++) env.part_wr_cap[0][p] = -1;
  endtask
