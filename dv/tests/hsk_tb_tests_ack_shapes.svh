// Test programs for acknowledgements around long replays, in other shapes of load

  localparam int ShapeQ = 2;
  localparam int ShapeProbeQ = 30;
  localparam int ShapeProbeOther = 31;
  // The specification bounds no wait from a NAK to its replay. We fail a wait longer than the
  // loaded-latency target, far above what holding back a long replay needs and far below the
  // end-to-end deadline, so that a replay held back without end fails within the test.
  localparam int ShapeReplayWaitBound = LoadedLatencyTarget;

  // MAC TX takes a beat about every five cycles while a frame of reads is built
  localparam int ShapeSlowSteal = 50;

  tb_peer shape_peers[$];
  bit shape_peers_on;
  // the storm and node 0's other reads hold while shape_quiet is set
  bit shape_quiet;
  bit shape_slow;

  // -------------------------------------------------------------------------
  // Senders
  // -------------------------------------------------------------------------

  // Wire-paced peer models that send node 0 request frames of one 32-byte read or write each,
  // waiting gap_least to gap_most cycles after each (0: none), with up to open requests each.
  task automatic start_shape_peers(int numbers[$], int open, int gap_least, int gap_most);
    longint unsigned stop_at;
    foreach (numbers[i]) begin
      tb_peer sender = new(0, numbers[i], 'h3000 + i);
      sender.set_traffic('{44 + i}, 40'h00_0010_0000 * (i + 2));
      sender.wire_paced = 1;
      sender.own_count = 1;
      sender.own_bytes = 32;
      sender.own_reads_only = 0;
      sender.max_open = open;
      sender.traffic_gap_least = gap_least;
      sender.traffic_gap = gap_most;
      sender.ack_wait = 2;
      sender.rtx_cycles = 4096;
      sender.backoff_cycles = 300;
      sender.probe_cycles = 512;
      shape_peers.push_back(sender);
    end
    shape_peers_on = 1;
    fork
      while (shape_peers_on) begin
        @(negedge clk);
        foreach (shape_peers[i]) shape_peers[i].step();
      end
    join_none
    stop_at = env.cycle + 20000;
    foreach (shape_peers[i]) begin
      while (!shape_peers[i].up && env.cycle < stop_at) @(posedge clk);
      if (!shape_peers[i].up) begin
        env.error($sformatf("peer%0d never got into session with node0", shape_peers[i].peer), 1);
      end
    end
  endtask

  // One node's share of the storm: a 32-byte read or write to node 0 every gap_least to gap_most
  // cycles, the partitions taken in turn, each with up to open reads and open writes.
  task automatic node_storm(int node, int parts[$], int open, int gap_least, int gap_most,
                            longint unsigned stop_at, output int issued);
    tb_txn live[MaxParts][$];
    int turn = 0;
    issued = 0;
    while (env.cycle < stop_at) begin
      int p = parts[turn % parts.size()];
      bit read = 1'($urandom_range(1, 0));
      if (shape_quiet) begin
        @(posedge clk);
        continue;
      end
      turn++;
      if (count_live(live[p], read) < open) begin
        tb_txn t = sized_txn(node, 0, read ? KindRead : KindWrite, 32, p, p);
        live[p].push_back(t);
        issue(t);
        issued++;
      end
      wait_cycles($urandom_range(gap_most, gap_least));
    end
  endtask

  // Node 0's MAC TX loses wire credit every cycle and saves none, so that it takes a beat about
  // every five cycles and tx, which packs one element a cycle, can fill a frame with reads.
  task automatic mac_slow();
    while (shape_slow) begin
      @(negedge clk);
      if (g_node[0].u_mac_tx.credit > 0) g_node[0].u_mac_tx.credit = 0;
      g_node[0].u_mac_tx.credit -= ShapeSlowSteal;
    end
  endtask

  // Wait until no request or response frame has ended on node 0's MAC RX for a while and none is
  // on its way, so that no acknowledgement is due.
  task automatic wait_quiet(int limit, output bit quiet);
    longint unsigned stop_at = env.cycle + longint'(limit);
    quiet = 0;
    while (env.cycle < stop_at) begin
      longint unsigned last = 0;
      for (int k = env.wire_rx[0].size() - 1; k >= 0; k--) begin
        if (int'(env.wire_rx[0][k].fclass) <= 1) begin
          last = env.wire_rx[0][k].end_cycle;
          break;
        end
      end
      if (env.net_rx[0].size() == 0 && env.cycle > last + 2 * AckWithin) begin
        quiet = 1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // -------------------------------------------------------------------------
  // Measurement
  // -------------------------------------------------------------------------

  // Node 0's frames of one class to a peer, in order, with those that go back in their stream
  // marked as replays.
  function automatic void shape_stream(int peer, int c, ref tb_wire_frame frames[$],
                                       ref bit replay[$]);
    bit seen = 0;
    int next = 0;
    frames.delete();
    replay.delete();
    for (int m = 0; m < env.wire_frames[0].size(); m++) begin
      tb_wire_frame g = env.wire_frames[0][m];
      if (g.dst != peer || int'(g.fclass) != c) continue;
      frames.push_back(g);
      if (seen && serial_older(g.seq, next)) begin
        replay.push_back(1);
      end else begin
        replay.push_back(0);
        next = (g.seq + 1) & ((1 << TbSeqW) - 1);
        seen = 1;
      end
    end
  endfunction

  // Cycles from each NAK of class c that node 0 takes from a peer to the first beat of the next
  // frame of that stream with the named number. A NAK that names a frame not yet sent asks for no
  // replay, and one after which the peer acknowledges that frame before it goes again was answered
  // by an earlier copy. A NAK with neither is counted as never answered.
  function automatic void shape_replay_waits(int peer, int c, output int worst, output int naks,
                                       output int never, output longint unsigned worst_at);
    tb_wire_frame frames[$];
    bit replay[$];
    worst = 0;
    naks = 0;
    never = 0;
    worst_at = 0;
    shape_stream(peer, c, frames, replay);
    for (int k = 0; k < env.wire_rx[0].size(); k++) begin
      tb_wire_frame f = env.wire_rx[0][k];
      int n;
      bit sent_before = 0;
      int found = -1;
      longint unsigned covered = 0;
      if (f.src != peer || f.bad || !slot_crc_good(frame_slot(f.raw, 0))) continue;
      if ((c ? f.rsp_ack_kind : f.req_ack_kind) != AckNak) continue;
      n = c ? f.rsp_ack_seq : f.req_ack_seq;
      foreach (frames[m]) begin
        if (frames[m].cycle < f.end_cycle && frames[m].seq == n) sent_before = 1;
        if (frames[m].cycle > f.end_cycle && frames[m].seq == n) begin
          found = m;
          break;
        end
      end
      if (!sent_before) continue;

      // an acknowledgement beyond n from the peer after the NAK
      for (int j = k + 1; j < env.wire_rx[0].size(); j++) begin
        tb_wire_frame h = env.wire_rx[0][j];
        ack_kind_e kind = c ? h.rsp_ack_kind : h.req_ack_kind;
        int number = c ? h.rsp_ack_seq : h.req_ack_seq;
        if (h.src != peer || h.bad) continue;
        if (found >= 0 && h.end_cycle >= frames[found].cycle) break;
        if (kind != AckNone && serial_older(n, number)) begin
          covered = h.end_cycle;
          break;
        end
      end
      if (covered != 0) continue;
      if (found < 0) begin
        never++;
        env.error($sformatf("node0 never replayed %s frame %0d to node%0d after the NAK that ended at %0d",
                            c ? "response" : "request", n, peer, f.end_cycle));
        continue;
      end
      naks++;
      if (int'(frames[found].cycle - f.end_cycle) > worst) begin
        worst = int'(frames[found].cycle - f.end_cycle);
        worst_at = f.end_cycle;
      end
    end
  endfunction

  // frames of node 0's class c stream to a peer: replays in all and of 11 and 12 beats, and first
  // transmissions of 11 and 12 beats
  function automatic void replay_counts(int peer, int c, output int replays, output int beats_11,
                                        output int beats_12, output int new_11, output int new_12);
    tb_wire_frame frames[$];
    bit replay[$];
    replays = 0;
    beats_11 = 0;
    beats_12 = 0;
    new_11 = 0;
    new_12 = 0;
    shape_stream(peer, c, frames, replay);
    foreach (frames[m]) begin
      int beats = frames[m].raw.beat_cycle.size();
      if (!replay[m]) begin
        if (beats == 11) new_11++;
        if (beats == 12) new_12++;
        continue;
      end
      replays++;
      if (beats == 11) beats_11++;
      if (beats == 12) beats_12++;
    end
  endfunction

  // Longest stretch between the first beats of two new request frames of node 0 while a request
  // of one of parts had been accepted and had not yet left. A partition's requests leave in
  // acceptance order, so the k-th element of partition p on the wire is the k-th of sent[p].
  function automatic int stall_longest(ref tb_txn sent[MaxParts][$], input int parts[$],
                                       output longint unsigned at);
    longint unsigned left_by[longint unsigned];
    int index[MaxParts];
    longint unsigned starts[$];
    longint unsigned accepted;
    longint unsigned reach = 0;
    bit more;
    int longest = 0;
    at = 0;
    foreach (index[p]) index[p] = 0;
    for (int k = 0; k < env.wire_req[0].size(); k++) begin
      tb_wire_elem e = env.wire_req[0][k];
      int p = e.part;
      if (!(p inside {parts}) || index[p] >= sent[p].size()) continue;
      accepted = sent[p][index[p]].accept_cycle;
      if (!left_by.exists(accepted) || left_by[accepted] < e.cycle) left_by[accepted] = e.cycle;
      index[p]++;
    end
    for (int k = 0; k < env.wire_frames[0].size(); k++) begin
      tb_wire_frame g = env.wire_frames[0][k];
      if (g.fclass == ClassReq && !g.replay) starts.push_back(g.cycle);
    end

    // reach: the latest first beat of a request accepted by the start of the stretch
    more = left_by.first(accepted);
    for (int s = 0; s + 1 < starts.size(); s++) begin
      while (more && accepted <= starts[s]) begin
        if (left_by[accepted] > reach) reach = left_by[accepted];
        more = left_by.next(accepted);
      end
      if (reach >= starts[s+1] && int'(starts[s+1] - starts[s]) > longest) begin
        longest = int'(starts[s+1] - starts[s]);
        at = starts[s];
      end
    end
    return longest;
  endfunction

  // -------------------------------------------------------------------------
  // Long replays to node 2 under short frames from other shapes of storm
  // -------------------------------------------------------------------------

  // Node 2 is the lossy peer Q. Node 0 replays long frames to it go-back-N while short frames end
  // on node 0's MAC RX.
  //
  // +lossy=requests: rounds, each ending in +round cycles of storm. In each, the storm and node
  // 0's other reads first pause until no acknowledgement is due, and MAC TX is slowed to a beat
  // about every five cycles. Node 0 then reads 32 bytes from node 2 in a batch of 46 (+batch)
  // over 8 partitions, which tx packs into a request frame of 47 slots and 12 beats, and the
  // switch loses node 0's request frames to node 2 until that frame has gone. Then MAC TX returns to the wire's rate, the storm
  // resumes, and 40 cycles later one more read to node 2 shows the gap, so the 12-beat frame is
  // replayed in the storm. At the wire's rate tx ends a frame of reads after a few beats, because
  // it packs one element a cycle, so a long frame of reads needs the slow MAC.
  //
  // +lossy=responses: node 2 reads 256 bytes, or 224 bytes one time in four, from node 0 all along
  // (+q_reads open in each of 6 partitions), so node 0's response frames hold five answers in 12
  // or 11 beats, and the switch loses +loss per mille of them.
  //
  // The storm:
  //   +storm=many  eight wire-paced peer models send request frames of one 32-byte read or
  //                write with no wait of their own, up to +storm_open each, and node 1 sends a
  //                32-byte read or write every 2 cycles;
  //   +storm=one   one peer model sends such a frame every 2 to 4 cycles;
  //   +storm=none  neither;
  //   +q_sends     node 2 also sends node 0 a 32-byte read or write every 2 to 4 cycles, so the
  //                news falls due for the replay's own peer.
  // Node 0 also keeps one 32-byte read to node 1 open, and two partitions send one 32-byte read
  // every +probe_gap cycles, one to each node. +mac_tx_fifo lets node 0's MAC TX take that many
  // bytes ahead of the wire, and +pause_pct with +pause_max holds its TREADY low further at random.
  task automatic test_ack_shape();
    int load_cycles = 12000;
    int round_cycles = 400;
    int loss = 125;
    int per_part = 15;
    int batch = MaxFrameSlots - 1;
    int q_reads = 8;
    int storm_open = 8;
    int probe_gap = 400;
    int mac_tx_fifo = 0;
    int fifo_before;
    int pause_pct = 0;
    int pause_max = 12;
    string lossy = "requests";
    string storm = "many";
    string label = "ack_shape";
    bit answers;
    bit q_sends = $test$plusargs("q_sends");
    int c;
    int turn = 0;
    int lossy_parts[$];
    int q_parts[$];
    int side_parts[$] = '{16};
    int node1_parts[$] = '{24, 25, 26, 27};
    int node2_parts[$] = '{34, 35, 36, 37};
    int senders[$];
    int peer_numbers[$];
    tb_txn live[NumNodes][MaxParts][$];
    tb_txn sent[MaxParts][$];
    tb_txn lossy_txns[$];
    longint unsigned start;
    longint unsigned stop_at;
    int slverr_before = env.count_resp[RespSlvErr];
    int storm_issued[NumNodes];
    int storm_frames = 0;
    int rounds = 0;
    int rounds_loud = 0;
    int rounds_short = 0;
    int slverr = 0;
    int replays;
    int beats_11;
    int beats_12;
    int new_11;
    int new_12;
    int wait_worst;
    int naks;
    int never;
    longint unsigned wait_at;
    int stall;
    longint unsigned stall_at;
    int side_first;
    int side_measured;
    int probe_q;
    int probe_other;
    int probe_q_measured;
    int probe_other_measured;
    ack_tally_t own = '{default: 0};
    ack_tally_t q_tally = '{default: 0};
    ack_tally_t back = '{default: 0};
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("round=%d", round_cycles));
    void'($value$plusargs("loss=%d", loss));
    void'($value$plusargs("per_part=%d", per_part));
    void'($value$plusargs("batch=%d", batch));
    void'($value$plusargs("q_reads=%d", q_reads));
    void'($value$plusargs("storm_open=%d", storm_open));
    void'($value$plusargs("probe_gap=%d", probe_gap));
    void'($value$plusargs("mac_tx_fifo=%d", mac_tx_fifo));
    void'($value$plusargs("pause_pct=%d", pause_pct));
    void'($value$plusargs("pause_max=%d", pause_max));
    void'($value$plusargs("lossy=%s", lossy));
    void'($value$plusargs("storm=%s", storm));
    void'($value$plusargs("label=%s", label));
    answers = lossy == "responses";
    c = answers ? 1 : 0;
    sparse_strobes = 0;
    foreach (storm_issued[n]) storm_issued[n] = 0;

    bring_up(0, ShapeQ);
    bring_up(0, 1);
    if (storm == "many") begin
      peer_numbers = '{13, 19, 23, 37, 41, 47, 53, 59};
      start_shape_peers(peer_numbers, storm_open, 0, 0);
    end else if (storm == "one") begin
      peer_numbers = '{13};
      start_shape_peers(peer_numbers, 64, 2, 4);
    end else if (storm != "none") begin
      env.error($sformatf("unknown storm %s", storm), 1);
    end
    foreach (shape_peers[i]) senders.push_back(shape_peers[i].peer);
    senders.push_back(1);
    senders.push_back(ShapeQ);

    if (answers) begin
      for (int p = 10; p < 16; p++) begin
        q_parts.push_back(p);
        env.part_rd_cap[ShapeQ][p] = q_reads;
      end
    end else begin
      for (int p = 0; p < 8; p++) begin
        lossy_parts.push_back(p);
        env.part_rd_cap[0][p] = per_part;
      end
    end
    foreach (side_parts[i]) env.part_rd_cap[0][side_parts[i]] = 1;
    foreach (node1_parts[i]) begin
      env.part_rd_cap[1][node1_parts[i]] = 8;
      env.part_wr_cap[1][node1_parts[i]] = 8;
    end
    foreach (node2_parts[i]) begin
      env.part_rd_cap[ShapeQ][node2_parts[i]] = 16;
      env.part_wr_cap[ShapeQ][node2_parts[i]] = 16;
    end
    fifo_before = g_node[0].u_mac_tx.credit_cap;
    if (mac_tx_fifo != 0) g_node[0].u_mac_tx.credit_cap = mac_tx_fifo;

    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
      env.wire_req[n].delete();
    end
    env.wire_log_on = 1;

    // The acknowledgement check takes the first frame of a stream in the log as in order, so a
    // read each way with nodes 1 and 2 comes before any loss.
    for (int n = 1; n < NumNodes; n++) begin
      issue(make_txn(0, KindRead, fab_addr(n, 'h40), 1, 1, 5, 0, BurstIncr));
      issue(make_txn(n, KindRead, fab_addr(0, 'h40), 1, 1, 5, 0, BurstIncr));
    end
    wait_idle();

    if (answers) env.sw_drop_rsp[0][ShapeQ] = loss;
    foreach (shape_peers[i]) shape_peers[i].sending = 1;
    shape_quiet = 0;
    ack_pause_on = pause_pct != 0;
    if (ack_pause_on) fork tx_pauses(pause_pct, pause_max); join_none
    start = env.cycle;
    stop_at = start + longint'(load_cycles);

    fork
      if (storm == "many") node_storm(1, node1_parts, 8, 2, 2, stop_at, storm_issued[1]);
      if (q_sends) node_storm(ShapeQ, node2_parts, 16, 2, 4, stop_at, storm_issued[ShapeQ]);

      // node 0's read to node 1, the probes and node 2's long reads
      while (env.cycle < stop_at) begin
        if (!shape_quiet) begin
          foreach (side_parts[i]) begin
            int p = side_parts[i];
            if (count_live(live[0][p], 1) < 1) begin
              tb_txn t = sized_txn(0, 1, KindRead, 32, p, p);
              live[0][p].push_back(t);
              sent[p].push_back(t);
              issue(t);
            end
          end
          if ((env.cycle - start) % longint'(probe_gap) == 0) begin
            tb_txn t = sized_txn(0, ShapeQ, KindRead, 32, ShapeProbeQ, ShapeProbeQ);
            sent[ShapeProbeQ].push_back(t);
            issue(t);
            t = sized_txn(0, 1, KindRead, 32, ShapeProbeOther, ShapeProbeOther);
            sent[ShapeProbeOther].push_back(t);
            issue(t);
          end
        end
        foreach (q_parts[i]) begin
          int p = q_parts[i];
          if (count_live(live[ShapeQ][p], 1) < q_reads) begin
            tb_txn t = sized_txn(ShapeQ, 0, KindRead, $urandom_range(3, 0) ? 256 : 224, p, p);
            live[ShapeQ][p].push_back(t);
            lossy_txns.push_back(t);
            issue(t);
          end
        end
        @(posedge clk);
      end

      // rounds of one 12-beat frame of reads, lost and replayed in the storm
      while (!answers && env.cycle < stop_at) begin
        longint unsigned built = env.cycle;
        longint unsigned gone = 0;
        bit quiet;
        int issued = 0;
        int room = 0;
        rounds++;
        shape_quiet = 1;
        foreach (shape_peers[i]) shape_peers[i].sending = 0;
        wait_quiet(round_cycles, quiet);
        if (!quiet) rounds_loud++;

        shape_slow = 1;
        fork mac_slow(); join_none
        env.sw_drop_req[0][ShapeQ] = 1000;
        wait_cycles(8);
        built = env.cycle;
        foreach (lossy_parts[i]) room += per_part - count_live(live[0][lossy_parts[i]], 1);
        while (issued < batch && issued < room) begin
          int p = lossy_parts[turn % lossy_parts.size()];
          turn++;
          if (count_live(live[0][p], 1) < per_part) begin
            tb_txn t = sized_txn(0, ShapeQ, KindRead, 32, p, p);
            live[0][p].push_back(t);
            sent[p].push_back(t);
            lossy_txns.push_back(t);
            issue(t);
            issued++;
          end
        end
        while (gone == 0 && env.cycle < built + longint'(round_cycles)) begin
          for (int m = env.wire_frames[0].size() - 1; m >= 0; m--) begin
            tb_wire_frame g = env.wire_frames[0][m];
            if (g.cycle < built) break;
            if (g.dst == ShapeQ && g.fclass == ClassReq && g.raw.beat_cycle.size() >= 11) begin
              gone = g.end_cycle;
            end
          end
          @(posedge clk);
        end
        if (gone == 0) rounds_short++;
        wait_cycles(2);
        env.sw_drop_req[0][ShapeQ] = 0;
        shape_slow = 0;

        shape_quiet = 0;
        foreach (shape_peers[i]) shape_peers[i].sending = 1;
        wait_cycles(40);
        begin
          int p = lossy_parts[turn % lossy_parts.size()];
          tb_txn t = sized_txn(0, ShapeQ, KindRead, 32, p, p);
          turn++;
          live[0][p].push_back(t);
          sent[p].push_back(t);
          lossy_txns.push_back(t);
          issue(t);
        end
        wait_cycles(round_cycles);
      end
    join
    foreach (shape_peers[i]) shape_peers[i].sending = 0;
    env.sw_drop_rsp[0][ShapeQ] = 0;
    ack_pause_on = 0;
    wait_idle();
    foreach (shape_peers[i]) wait_peer_idle(shape_peers[i], 20000);
    wait_cycles(200);
    env.wire_log_on = 0;
    shape_peers_on = 0;
    g_node[0].u_mac_tx.credit_cap = fifo_before;

    // acknowledgements by node 0, and by nodes 1 and 2 of node 0's frames
    foreach (senders[i]) begin
      ack_tally_t tally = '{default: 0};
      ack_latency(senders[i], 0, 1, tally);
      if (senders[i] == ShapeQ) q_tally = tally;
      ack_add(own, tally);
    end
    ack_latency(0, 1, 1, back);
    begin
      ack_tally_t tally = '{default: 0};
      ack_latency(0, ShapeQ, 1, tally);
      ack_add(back, tally);
    end

    // the storm: frames of other senders than node 2 that ended on MAC RX in the window
    for (int k = 0; k < env.wire_rx[0].size(); k++) begin
      tb_wire_frame f = env.wire_rx[0][k];
      if (f.end_cycle >= start && f.end_cycle < stop_at && f.src != ShapeQ) storm_frames++;
    end

    // progress
    foreach (lossy_txns[i]) if (lossy_txns[i].seen_resp == RespSlvErr) slverr++;
    replay_counts(ShapeQ, c, replays, beats_11, beats_12, new_11, new_12);
    shape_replay_waits(ShapeQ, c, wait_worst, naks, never, wait_at);
    stall = stall_longest(sent, side_parts, stall_at);
    side_first = first_beat_worst(sent, side_parts, side_measured);
    probe_q = first_beat_worst(sent, '{ShapeProbeQ}, probe_q_measured);
    probe_other = first_beat_worst(sent, '{ShapeProbeOther}, probe_other_measured);

    $display("MEASURE %s_storm frames=%0d per_100_cycles=%0d window=%0d peers=%0d node1=%0d node2=%0d rounds=%0d loud=%0d short=%0d",
             label, storm_frames, storm_frames * 100 / load_cycles, load_cycles,
             shape_peers.size(), storm_issued[1], storm_issued[ShapeQ], rounds, rounds_loud,
             rounds_short);
    $display("MEASURE %s_replays class=%s lost=%0d replayed=%0d replayed_11_beats=%0d replayed_12_beats=%0d first_11_beats=%0d first_12_beats=%0d busy=%0d naks=%0d nak_to_replay_worst=%0d at=%0d bound=%0d",
             label, answers ? "response" : "request", env.count_frames_dropped, replays, beats_11,
             beats_12, new_11, new_12, env.count_busy_sent[ShapeQ][0], naks, wait_worst, wait_at,
             ShapeReplayWaitBound);
    $display("MEASURE %s_progress lossy_accesses=%0d slverr=%0d new_request_gap_worst=%0d at=%0d side_first_beat_worst=%0d side_reads=%0d",
             label, lossy_txns.size(), slverr, stall, stall_at, side_first, side_measured);
    $display("MEASURE %s_probes first_beat_worst_to_node2=%0d first_beat_worst_to_node1=%0d reads=%0d target=%0d",
             label, probe_q, probe_other, probe_q_measured + probe_other_measured,
             LoadedLatencyTarget);
    ack_report({label, "_node2"}, q_tally);
    ack_report({label, "_all"}, own);
    ack_report({label, "_back"}, back);

    if (own.checked < AckCheckedLeast || q_tally.checked == 0) begin
      env.error($sformatf("only %0d frames, %0d of node2, were measured", own.checked,
                          q_tally.checked), 1);
    end
    if (env.count_frames_dropped == 0 || replays == 0) begin
      env.error($sformatf("the switch lost %0d frames and node0 replayed %0d",
                          env.count_frames_dropped, replays), 1);
    end
    if (answers ? beats_11 + beats_12 == 0 : beats_12 == 0) begin
      env.error($sformatf("node0 replayed %0d %s frames of 11 beats and %0d of 12 to node2",
                          beats_11, answers ? "response" : "request", beats_12), 1);
    end
    if (slverr != 0 || env.count_resp[RespSlvErr] != slverr_before) begin
      env.error($sformatf("%0d of %0d lossy accesses and %0d in all ended with SLVERR", slverr,
                          lossy_txns.size(), env.count_resp[RespSlvErr] - slverr_before), 1);
    end
    if (wait_worst > ShapeReplayWaitBound) begin
      env.error($sformatf("a replay to node2 waited %0d cycles after its NAK, which ended at %0d, against %0d",
                          wait_worst, wait_at, ShapeReplayWaitBound), 1);
    end
    if (stall > LoadedLatencyTarget) begin
      env.error($sformatf("no new request frame left node0 for %0d cycles from %0d while a read to node1 waited, against %0d",
                          stall, stall_at, LoadedLatencyTarget), 1);
    end
    if (probe_other > LoadedLatencyTarget) begin
      env.error($sformatf("a conforming read of node0 to node1 waited %0d cycles to reach the wire, against %0d",
                          probe_other, LoadedLatencyTarget), 1);
    end
    if (own.late != 0 || back.late != 0) begin
      env.error($sformatf("%0d of %0d acknowledgements of node0 later than %0d cycles, the worst %0d; nodes 1 and 2: %0d of %0d, the worst %0d",
                          own.late, own.checked, AckWithin, own.worst, back.late, back.checked,
                          back.worst), 1);
    end
    for (int p = 0; p < MaxParts; p++) begin
      for (int n = 0; n < NumNodes; n++) begin
        env.part_rd_cap[n][p] = -1;
        env.part_wr_cap[n][p] = -1;
      end
    end
  endtask
