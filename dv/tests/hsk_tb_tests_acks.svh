// Test programs for acknowledgement latency at the ports

  localparam int AckWithin = 16;
  localparam int AckPeer = 1;
  localparam int AckAnswers = 15;
  localparam int AckCheckedLeast = 200;

  typedef struct {
    int checked;
    int late;
    int worst;
    int near;
    int refused;
    int left;
    int dropped;
  } ack_tally_t;

  // -------------------------------------------------------------------------
  // Measurement
  // -------------------------------------------------------------------------

  // Cycles in which a node's MAC TX held a beat (TVALID high, TREADY low), in order. TVALID never
  // drops inside a frame, so these are the cycles from a frame's first TVALID to its first beat
  // and the gaps between its beats. A frame's first TVALID is the last frame start logged at or
  // before its first beat.
  function automatic void tx_held_cycles(int node, ref longint unsigned held[$]);
    int start = 0;
    held.delete();
    for (int m = 0; m < env.wire_frames[node].size(); m++) begin
      tb_frame raw = env.wire_frames[node][m].raw;
      longint unsigned first_valid = raw.beat_cycle[0];
      while (start + 1 < env.log_tx_start[node].size()
             && env.log_tx_start[node][start+1] <= raw.beat_cycle[0]) begin
        start++;
      end
      if (start < env.log_tx_start[node].size()
          && env.log_tx_start[node][start] <= raw.beat_cycle[0]) begin
        first_valid = env.log_tx_start[node][start];
      end
      for (longint unsigned t = first_valid; t < raw.beat_cycle[0]; t++) held.push_back(t);
      for (int k = 1; k < raw.beat_cycle.size(); k++) begin
        for (longint unsigned t = raw.beat_cycle[k-1] + 1; t < raw.beat_cycle[k]; t++) begin
          held.push_back(t);
        end
      end
    end
  endfunction

  // entries of a sorted list up to and including a cycle
  function automatic int count_upto(ref longint unsigned list[$], input longint unsigned upto);
    int lo = 0;
    int hi = list.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (list[mid] <= upto) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // cycles from one cycle to a later one, leaving out the held cycles after the first
  function automatic int unheld_cycles(ref longint unsigned held[$], input longint unsigned from,
                                       input longint unsigned upto);
    return int'(upto - from) - (count_upto(held, upto) - count_upto(held, from));
  endfunction

  // Acknowledgements that node b sends peer a for the request and response frames it got from a.
  // Each is counted from the frame's last beat on MAC RX to the first beat on MAC TX of the first
  // frame to a whose acknowledgement of that class covers it (ACK or NAK of a later number, BUSY
  // of its own), leaving out the cycles in which MAC TX held a beat. Streams are told apart by
  // their session pair, so a stream restarted at 0 is a new one.
  //
  // With taken_only clear, duplicates are measured too and a frame never answered is late. With
  // taken_only set, only frames taken in order are measured. A frame refused BUSY is counted as
  // refused. One never covered is counted as dropped, and reported, when a later frame to a of
  // the same session pair started after its acknowledgement was due, and as left with its session
  // otherwise.
  function automatic void ack_latency(int a, int b, bit taken_only, ref ack_tally_t tally);
    int expected[logic [2*SessW:0]];
    longint unsigned held[$];
    int base = 0;
    tx_held_cycles(b, held);
    for (int k = 0; k < env.wire_rx[b].size(); k++) begin
      tb_wire_frame f = env.wire_rx[b][k];
      int c = int'(f.fclass);
      link_hdr_t link;
      logic [2*SessW:0] key;
      bit duplicate;
      bit refused = 0;
      bit passed = 0;
      tb_wire_frame answer = null;
      int latency = -1;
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
        if (unheld_cycles(held, f.end_cycle, g.cycle) > AckWithin) passed = 1;
      end
      if (answer != null && !refused && !duplicate) begin
        expected[key] = (f.seq + 1) & ((1 << TbSeqW) - 1);
      end

      if (taken_only && refused) begin
        tally.refused++;
        continue;
      end
      if (taken_only && answer == null) begin
        if (passed) begin
          tally.dropped++;
          env.error($sformatf("node%0d never took %s frame %0d of peer %0d, in order and whole, which ended at %0d",
                              b, c ? "response" : "request", f.seq, a, f.end_cycle));
        end else begin
          tally.left++;
        end
        continue;
      end

      tally.checked++;
      if (answer != null) begin
        latency = unheld_cycles(held, f.end_cycle, answer.cycle);
        if (latency > tally.worst) tally.worst = latency;
        if (latency > AckWithin - 3) tally.near++;
      end
      if (answer == null || latency > AckWithin) begin
        string ahead = "";
        tally.late++;
        for (int m = base; m < env.wire_frames[b].size() && tally.late <= 8; m++) begin
          tb_wire_frame g = env.wire_frames[b][m];
          if (answer != null && g.cycle >= answer.cycle) break;
          if (answer == null && g.cycle > f.end_cycle + 4 * AckWithin) break;
          ahead = {ahead, $sformatf(" %s to %0d at %0d (%0d bytes);", g.fclass.name(), g.dst, g.cycle,
                                    g.bytes)};
        end
        env.error($sformatf("node%0d acknowledged %s frame %0d%s of peer %0d, which ended at %0d, at %0d, %0d cycles with %0d held; before it:%s",
                            b, c ? "response" : "request", f.seq, duplicate ? " (duplicate)" : "",
                            a, f.end_cycle, answer == null ? 0 : answer.cycle, latency,
                            answer == null ? 0 :
                            count_upto(held, answer.cycle) - count_upto(held, f.end_cycle), ahead));
      end
    end
  endfunction

  function automatic void ack_report(string label, ack_tally_t tally);
    $display("MEASURE %s_frames=%0d late=%0d worst_cycles=%0d within_3_of_bound=%0d refused=%0d left=%0d not_taken=%0d bound=%0d",
             label, tally.checked, tally.late, tally.worst, tally.near, tally.refused, tally.left,
             tally.dropped, AckWithin);
  endfunction

  function automatic void ack_add(ref ack_tally_t sum, input ack_tally_t part);
    sum.checked += part.checked;
    sum.late += part.late;
    sum.near += part.near;
    sum.refused += part.refused;
    sum.left += part.left;
    sum.dropped += part.dropped;
    if (part.worst > sum.worst) sum.worst = part.worst;
  endfunction

  // -------------------------------------------------------------------------
  // Conditions
  // -------------------------------------------------------------------------

  bit ack_pause_on;
  bit ack_loaders_on;
  tb_peer ack_loaders[$];
  bit ack_error_on;
  bit ack_error_now;
  int ack_hbm_errors;

  // Node 0's MAC TX holds TREADY low for a further 1 to longest cycles, at random, on top of the
  // wire's pace. The pause is taken from the MAC model's wire credit so that its pacing stays
  // consistent.
  task automatic tx_pauses(int pct, int longest);
    while (ack_pause_on) begin
      @(negedge clk);
      if ($urandom_range(99, 0) < pct) begin
        int span = $urandom_range(longest, 1);
        g_node[0].u_mac_tx.credit -= span * int'(LinkBytesPerCycle);
        repeat (span) @(negedge clk);
      end
    end
  endtask

  // Node 0's HBM answers a share of its read bursts with SLVERR. The HBM model always answers
  // OKAY, so the status is changed on the way into the node, chosen per burst after each RLAST.
  task automatic hbm_read_errors(int pct);
    forever begin
      @(posedge clk);
      if (hbm_rsp_dut[0].r_valid === 1'b1 && hbm_req[0].r_ready === 1'b1
          && hbm_rsp_dut[0].r.last === 1'b1) begin
        if (ack_error_now) ack_hbm_errors++;
        ack_error_now = ack_error_on && $urandom_range(99, 0) < pct;
        hbm_read_slverr[0] = ack_error_now;
      end
    end
  endtask

  // Four peers that no node plays load node 0 with reads and writes, as in ack_six_peers.
  task automatic start_loaders();
    int numbers[4] = '{13, 29, 43, 58};
    longint unsigned stop_at;
    foreach (numbers[i]) begin
      tb_peer loader = new(0, numbers[i], 'h2000 + i);
      loader.set_traffic('{44 + i}, 40'h00_0010_0000 * (i + 2));
      loader.wire_paced = 1;
      loader.max_elems = 2;
      loader.ack_wait = 2;
      loader.rtx_cycles = 4096;
      loader.backoff_cycles = 300;
      loader.probe_cycles = 512;
      ack_loaders.push_back(loader);
    end
    ack_loaders_on = 1;
    fork
      while (ack_loaders_on) begin
        @(negedge clk);
        foreach (ack_loaders[i]) ack_loaders[i].step();
      end
    join_none
    stop_at = env.cycle + 20000;
    foreach (ack_loaders[i]) begin
      while (!ack_loaders[i].up && env.cycle < stop_at) @(posedge clk);
      if (!ack_loaders[i].up) begin
        env.error($sformatf("peer%0d never got into session with node0", ack_loaders[i].peer), 1);
      end
    end
  endtask

  // A read of 32 bytes at a 16-byte offset, so that half of them straddle two slots
  function automatic tb_txn read_32(int target, int part);
    longint unsigned block = BlockBytes * $urandom_range(int'(hot_bytes / BlockBytes) - 1, 0);
    int offset = 16 * $urandom_range(14, 0);
    if (offset % 32 == 0) begin
      return make_txn(0, KindRead, fab_addr(target, block + offset), part, part, 5, 0, BurstIncr);
    end
    return make_txn(0, KindRead, fab_addr(target, block + offset), part, part, 4, 1, BurstIncr);
  endfunction

  task automatic wait_peer_idle(tb_peer peer, int limit);
    longint unsigned stop_at = env.cycle + longint'(limit);
    while (!peer.idle() && env.cycle < stop_at) @(posedge clk);
    if (!peer.idle()) begin
      env.error($sformatf("peer%0d still has %0d requests open, %0d answers held and frames %0d..%0d, %0d..%0d unacknowledged",
                          peer.peer, peer.open_count(), peer.answers.size(), peer.tx_base[0],
                          peer.tx_next[0], peer.tx_base[1], peer.tx_next[1]), 1);
    end
  endtask

  // -------------------------------------------------------------------------
  // Both directions loaded
  // -------------------------------------------------------------------------

  // Node 0 and a peer model in place of node 1 read each other with 32-byte reads. Node 0 keeps
  // 32 reads in flight (+parts partitions of +per_part), and the peer up to 64 in request frames
  // of up to 15. The peer answers every read at once, in response frames of up to 15 answers.
  // MAC TX takes a beat at the wire's rate. Every frame that node 0 takes from the peer must be
  // acknowledged on the wire within 16 cycles.
  //
  // Options: +six_peers adds node 2 and four more peers loading node 0 both ways, +pause_pct and
  // +pause_max hold MAC TX back further, +hbm_error_pct makes node 0's HBM answer that share of
  // its reads with SLVERR, and +restarts=N has node 0 restart its session with the peer N times
  // during the load.
  task automatic test_ack_two_way();
    int parts = 8;
    int per_part = 4;
    int load_cycles = 8000;
    int pause_pct = 0;
    int pause_max = 12;
    int error_pct = 0;
    int restarts = 0;
    int peer_elems = AckAnswers;
    int peer_open = 64;
    bit six = $test$plusargs("six_peers");
    string label = "ack_two_way";
    tb_txn live[MaxParts][$];
    int others[$];
    longint unsigned start;
    longint unsigned stop_at;
    ack_tally_t own = '{default: 0};
    ack_tally_t all = '{default: 0};
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("pause_pct=%d", pause_pct));
    void'($value$plusargs("pause_max=%d", pause_max));
    void'($value$plusargs("hbm_error_pct=%d", error_pct));
    void'($value$plusargs("restarts=%d", restarts));
    void'($value$plusargs("label=%s", label));
    void'($value$plusargs("parts=%d", parts));
    void'($value$plusargs("per_part=%d", per_part));
    void'($value$plusargs("peer_elems=%d", peer_elems));
    void'($value$plusargs("peer_open=%d", peer_open));
    sparse_strobes = 0;

    if (six) begin
      parts = 12;
      bring_up(0, 2);
      start_loaders();
      for (int p = 20; p <= 23; p++) begin
        env.part_rd_cap[0][p] = 8;
        env.part_wr_cap[0][p] = 4;
      end
      for (int p = 24; p <= 25; p++) begin
        env.part_rd_cap[2][p] = 8;
        env.part_wr_cap[2][p] = 4;
      end
    end
    start_peer(0, AckPeer);
    link_peer.max_answers = AckAnswers;
    link_peer.max_elems = peer_elems;
    link_peer.max_open = peer_open;
    link_peer.own_bytes = 32;
    link_peer.own_reads_only = 1;
    link_peer.slverr_ok = error_pct != 0;
    link_peer.follow_restarts = restarts != 0;
    link_peer.set_traffic('{40, 41, 42, 43}, 40'h00_0010_0000);
    issue(make_txn(0, KindRead, fab_addr(AckPeer, 'h40), 1, 1, 5, 0, BurstIncr));
    wait_idle();
    wait_peer_up(0, AckPeer, 1000);
    for (int p = 0; p < parts; p++) env.part_rd_cap[0][p] = per_part;

    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
    end
    env.wire_log_on = 1;
    link_peer.sending = 1;
    foreach (ack_loaders[i]) ack_loaders[i].sending = 1;
    ack_pause_on = pause_pct != 0;
    ack_error_on = error_pct != 0;
    if (ack_pause_on) fork tx_pauses(pause_pct, pause_max); join_none
    if (ack_error_on) fork hbm_read_errors(error_pct); join_none

    start = env.cycle;
    stop_at = start + longint'(load_cycles);
    fork
      while (env.cycle < stop_at) begin
        for (int p = 0; p < parts; p++) begin
          if (count_live(live[p], 1) < per_part) begin
            tb_txn t = read_32(AckPeer, p);
            // reads in flight when node 0 abandons its streams end with SLVERR
            t.may_fail = restarts != 0;
            live[p].push_back(t);
            issue(t);
          end
        end
        @(posedge clk);
      end
      if (six) begin
        fork
          six_peer_load(0, 2, '{20, 21, 22, 23}, stop_at);
          six_peer_load(2, 0, '{24, 25}, stop_at);
        join
      end
      for (int r = 1; r <= restarts; r++) begin
        while (env.cycle < start + longint'(r * load_cycles / (restarts + 1))) @(posedge clk);
        apb_write(0, RegPeerRestart, 32'(AckPeer));
        env.note($sformatf("node0 restarts its session with peer%0d", AckPeer));
      end
    join

    link_peer.sending = 0;
    foreach (ack_loaders[i]) ack_loaders[i].sending = 0;
    ack_pause_on = 0;
    ack_error_on = 0;
    wait_idle();
    wait_peer_idle(link_peer, 20000);
    foreach (ack_loaders[i]) wait_peer_idle(ack_loaders[i], 20000);
    wait_cycles(200);
    env.wire_log_on = 0;
    ack_loaders_on = 0;

    ack_latency(AckPeer, 0, 1, own);
    all = own;
    if (six) others.push_back(2);
    foreach (ack_loaders[i]) others.push_back(ack_loaders[i].peer);
    foreach (others[i]) begin
      ack_tally_t tally = '{default: 0};
      ack_latency(others[i], 0, 1, tally);
      ack_add(all, tally);
    end
    $display("PEER %s %s", label, link_peer.summary());
    $display("MEASURE %s_peer reads=%0d answers=%0d served=%0d slverr=%0d hbm_errors=%0d restarts=%0d lost=%0d lost_answered=%0d",
             label, link_peer.count_reads, link_peer.count_answers, link_peer.count_answered,
             link_peer.count_slverr, ack_hbm_errors, link_peer.count_restarts, link_peer.count_lost,
             link_peer.count_lost_answered);
    ack_report({label, "_peer1"}, own);
    if (others.size() != 0) ack_report({label, "_all"}, all);

    if (all.checked < AckCheckedLeast) begin
      env.error($sformatf("only %0d frames were measured", all.checked), 1);
    end
    if (error_pct != 0
        && (link_peer.count_slverr == 0 || link_peer.count_slverr > ack_hbm_errors)) begin
      env.error($sformatf("peer%0d got %0d SLVERR answers for %0d read bursts that HBM answered with SLVERR",
                          AckPeer, link_peer.count_slverr, ack_hbm_errors), 1);
    end
    if (restarts != 0 && link_peer.count_restarts != restarts) begin
      env.error($sformatf("peer%0d saw %0d new sessions of node0 after %0d restarts", AckPeer,
                          link_peer.count_restarts, restarts), 1);
    end
    if (all.late != 0) begin
      env.error($sformatf("%0d of %0d acknowledgements later than %0d cycles, the worst %0d", all.late,
                          all.checked, AckWithin, all.worst), 1);
    end
    for (int p = 0; p < MaxParts; p++) begin
      env.part_rd_cap[0][p] = -1;
      env.part_wr_cap[0][p] = -1;
      env.part_rd_cap[2][p] = -1;
      env.part_wr_cap[2][p] = -1;
    end
  endtask

  // -------------------------------------------------------------------------
  // Long frames to the same peer
  // -------------------------------------------------------------------------

  // Node 0 writes 256-byte blocks to a peer model in place of node 1 as fast as its fabric takes
  // them, so its request frames carry four writes in 11 beats. The peer executes and answers
  // every write at once, one answer a response frame, and now and then sends a request frame of
  // one 32-byte read (+request_gap, the longest wait between two). MAC TX takes a beat at the
  // wire's rate. Every frame that node 0 takes from the peer must be acknowledged on the wire
  // within 16 cycles.
  task automatic test_ack_long_frame();
    int parts = 8;
    int per_part = 16;
    int load_cycles = 8000;
    int request_gap = 40;
    tb_txn live[MaxParts][$];
    longint unsigned stop_at;
    ack_tally_t own = '{default: 0};
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("request_gap=%d", request_gap));

    start_peer(0, AckPeer);
    link_peer.max_answers = 1;
    link_peer.max_elems = 1;
    link_peer.own_bytes = 32;
    link_peer.own_reads_only = 1;
    link_peer.traffic_gap = request_gap;
    link_peer.set_traffic('{40}, 40'h00_0010_0000);
    issue(make_txn(0, KindRead, fab_addr(AckPeer, 'h40), 1, 1, 5, 0, BurstIncr));
    wait_idle();
    wait_peer_up(0, AckPeer, 1000);
    for (int p = 0; p < parts; p++) env.part_wr_cap[0][p] = per_part;

    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
    end
    env.wire_log_on = 1;
    link_peer.sending = 1;
    stop_at = env.cycle + longint'(load_cycles);
    while (env.cycle < stop_at) begin
      for (int p = 0; p < parts; p++) begin
        if (count_live(live[p], 0) < per_part) begin
          tb_txn t = sized_txn(0, AckPeer, KindWrite, 256, p, p);
          live[p].push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    link_peer.sending = 0;
    wait_idle();
    wait_peer_idle(link_peer, 20000);
    wait_cycles(200);
    env.wire_log_on = 0;

    ack_latency(AckPeer, 0, 1, own);
    $display("PEER ack_long_frame %s", link_peer.summary());
    $display("MEASURE ack_long_frame_peer writes_served=%0d reads=%0d answers=%0d", link_peer.count_served_writes,
             link_peer.count_reads, link_peer.count_answers);
    ack_report("ack_long_frame", own);
    if (own.checked < AckCheckedLeast) begin
      env.error($sformatf("only %0d frames of peer%0d were measured", own.checked, AckPeer), 1);
    end
    if (own.late != 0) begin
      env.error($sformatf("%0d of %0d acknowledgements later than %0d cycles, the worst %0d", own.late,
                          own.checked, AckWithin, own.worst), 1);
    end
    for (int p = 0; p < parts; p++) env.part_wr_cap[0][p] = -1;
  endtask

  // -------------------------------------------------------------------------
  // Replays to one peer, acknowledgements to another
  // -------------------------------------------------------------------------

  // Node 0 writes 256-byte blocks to node 2 as fast as its fabric takes them, in request frames
  // of four writes and 11 beats, and the switch loses +loss per mille of those frames, so node 2
  // NAKs the gaps and node 0 replays them. A peer model in place of node 1 sends request frames
  // of one 32-byte read, 5 to 40 cycles apart. MAC TX takes a beat at the wire's rate. Every
  // frame that node 0 takes from the peer model or from node 2 must be acknowledged on the wire
  // within 16 cycles.
  task automatic test_ack_replay_other();
    int parts = 8;
    int per_part = 16;
    int load_cycles = 20000;
    int loss = 125;
    int request_gap = 40;
    int request_gap_least = 5;
    string label = "ack_replay_other";
    tb_txn live[MaxParts][$];
    longint unsigned stop_at;
    int naks_before;
    int replays_before;
    ack_tally_t reader = '{default: 0};
    ack_tally_t target = '{default: 0};
    ack_tally_t all = '{default: 0};
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("loss=%d", loss));
    void'($value$plusargs("label=%s", label));

    bring_up(0, 2);
    start_peer(0, AckPeer);
    link_peer.max_answers = 1;
    link_peer.max_elems = 1;
    link_peer.own_bytes = 32;
    link_peer.own_reads_only = 1;
    link_peer.traffic_gap = request_gap;
    link_peer.traffic_gap_least = request_gap_least;
    link_peer.set_traffic('{40}, 40'h00_0010_0000);
    issue(make_txn(0, KindRead, fab_addr(AckPeer, 'h40), 1, 1, 5, 0, BurstIncr));
    wait_idle();
    wait_peer_up(0, AckPeer, 1000);
    for (int p = 0; p < parts; p++) env.part_wr_cap[0][p] = per_part;

    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
    end
    env.wire_log_on = 1;
    naks_before = env.count_nak_sent[2][0];
    replays_before = env.count_replayed[0];
    env.sw_drop_req[0][2] = loss;
    link_peer.sending = 1;
    stop_at = env.cycle + longint'(load_cycles);
    while (env.cycle < stop_at) begin
      for (int p = 0; p < parts; p++) begin
        if (count_live(live[p], 0) < per_part) begin
          tb_txn t = sized_txn(0, 2, KindWrite, 256, p, p);
          live[p].push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    link_peer.sending = 0;
    env.sw_drop_req[0][2] = 0;
    wait_idle();
    wait_peer_idle(link_peer, 20000);
    wait_cycles(200);
    env.wire_log_on = 0;

    ack_latency(AckPeer, 0, 1, reader);
    ack_latency(2, 0, 1, target);
    all = reader;
    ack_add(all, target);
    $display("PEER %s %s", label, link_peer.summary());
    $display("MEASURE %s_load lost=%0d naks=%0d replayed=%0d reads=%0d answers=%0d", label,
             env.count_frames_dropped, env.count_nak_sent[2][0] - naks_before,
             env.count_replayed[0] - replays_before, link_peer.count_reads,
             link_peer.count_answers);
    ack_report({label, "_peer1"}, reader);
    ack_report({label, "_node2"}, target);
    ack_report({label, "_all"}, all);

    if (all.checked < AckCheckedLeast || reader.checked == 0 || target.checked == 0) begin
      env.error($sformatf("only %0d frames of peer%0d and %0d of node2 were measured",
                          reader.checked, AckPeer, target.checked), 1);
    end
    if (env.count_frames_dropped == 0 || env.count_replayed[0] == replays_before) begin
      env.error($sformatf("the switch lost %0d frames and node0 replayed %0d",
                          env.count_frames_dropped, env.count_replayed[0] - replays_before), 1);
    end
    if (all.late != 0) begin
      env.error($sformatf("%0d of %0d acknowledgements later than %0d cycles, the worst %0d", all.late,
                          all.checked, AckWithin, all.worst), 1);
    end
    for (int p = 0; p < parts; p++) env.part_wr_cap[0][p] = -1;
  endtask

  // -------------------------------------------------------------------------
  // Writes both ways between two nodes
  // -------------------------------------------------------------------------

  // Nodes 0 and 1 write 64-byte blocks to each other as fast as their fabric ports take them,
  // with +per_part writes in flight in each of 8 partitions on each side, so that each link
  // carries one node's request frames and the other's response frames. MAC TX takes a beat at
  // the wire's rate. Every frame that node 0 takes from node 1 must be acknowledged on the wire
  // within 16 cycles.
  task automatic test_ack_same_peer_writes();
    int parts = 8;
    int per_part = 8;
    int load_cycles = 20000;
    string label = "ack_same_peer_writes";
    tb_txn live[2][MaxParts][$];
    longint unsigned stop_at;
    ack_tally_t own = '{default: 0};
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("per_part=%d", per_part));
    void'($value$plusargs("label=%s", label));

    bring_up(0, 1);
    for (int p = 0; p < parts; p++) begin
      env.part_wr_cap[0][p] = per_part;
      env.part_wr_cap[1][p] = per_part;
    end

    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
    end
    env.wire_log_on = 1;
    stop_at = env.cycle + longint'(load_cycles);
    while (env.cycle < stop_at) begin
      for (int n = 0; n < 2; n++) begin
        for (int p = 0; p < parts; p++) begin
          if (count_live(live[n][p], 0) < per_part) begin
            tb_txn t = sized_txn(n, 1 - n, KindWrite, 64, p, p);
            live[n][p].push_back(t);
            issue(t);
          end
        end
      end
      @(posedge clk);
    end
    wait_idle();
    wait_cycles(200);
    env.wire_log_on = 0;

    ack_latency(1, 0, 1, own);
    ack_report(label, own);
    if (own.checked < AckCheckedLeast) begin
      env.error($sformatf("only %0d frames of node1 were measured", own.checked), 1);
    end
    if (own.late != 0) begin
      env.error($sformatf("%0d of %0d acknowledgements later than %0d cycles, the worst %0d", own.late,
                          own.checked, AckWithin, own.worst), 1);
    end
    for (int p = 0; p < parts; p++) begin
      env.part_wr_cap[0][p] = -1;
      env.part_wr_cap[1][p] = -1;
    end
  endtask

  // -------------------------------------------------------------------------
  // Replays to one peer under a storm of short frames from the others
  // -------------------------------------------------------------------------

  localparam int StormPeer = 2;
  localparam int ProbeToQ = 30;
  localparam int ProbeToOther = 31;

  // Worst cycles from acceptance at node 0's fabric port to the beat that carries the request's
  // header on MAC TX, first transmissions only. A partition's requests leave in acceptance order,
  // so the k-th element of partition p on the wire is the k-th request of sent[p].
  function automatic int first_beat_worst(ref tb_txn sent[MaxParts][$], input int parts[$],
                                          output int measured);
    int worst = 0;
    int index[MaxParts];
    measured = 0;
    foreach (index[p]) index[p] = 0;
    for (int k = 0; k < env.wire_req[0].size(); k++) begin
      tb_wire_elem e = env.wire_req[0][k];
      int p = e.part;
      int waited;
      if (!(p inside {parts})) continue;
      if (index[p] >= sent[p].size()) begin
        env.error($sformatf("partition %0d has more elements on the wire than requests accepted", p), 1);
        return worst;
      end
      waited = int'(e.cycle - sent[p][index[p]].accept_cycle);
      if (waited > worst) worst = waited;
      index[p]++;
      measured++;
    end
    foreach (parts[i]) begin
      if (index[parts[i]] != sent[parts[i]].size()) begin
        env.error($sformatf("partition %0d: %0d of %0d requests seen on the wire", parts[i],
                            index[parts[i]], sent[parts[i]].size()), 1);
      end
    end
    return worst;
  endfunction

  // Worst cycles from a NAK from node 2 on node 0's MAC RX to the first beat of the replay of the
  // frame it names, and the longest stretch without a request frame to node 2 on MAC TX while
  // node 0 had writes to it open. A NAK that names a frame not yet sent asks for no replay and is
  // not counted.
  function automatic void replay_progress(output int worst_wait, output int naks,
                                          output int longest_gap, output int beats_11,
                                          output int beats_12, ref tb_txn writes[$]);
    longint unsigned last_start = 0;
    worst_wait = 0;
    naks = 0;
    longest_gap = 0;
    beats_11 = 0;
    beats_12 = 0;
    for (int k = 0; k < env.wire_rx[0].size(); k++) begin
      tb_wire_frame f = env.wire_rx[0][k];
      if (f.src != StormPeer || f.bad || f.req_ack_kind != AckNak) continue;
      for (int m = 0; m < env.wire_frames[0].size(); m++) begin
        tb_wire_frame g = env.wire_frames[0][m];
        if (g.cycle <= f.end_cycle || g.dst != StormPeer || g.fclass != ClassReq) continue;
        if (g.replay && g.seq == f.req_ack_seq) begin
          if (int'(g.cycle - f.end_cycle) > worst_wait) worst_wait = int'(g.cycle - f.end_cycle);
          naks++;
          break;
        end
        if (!g.replay && !serial_older(g.seq, f.req_ack_seq)) break;
      end
    end

    for (int m = 0; m < env.wire_frames[0].size(); m++) begin
      tb_wire_frame g = env.wire_frames[0][m];
      if (g.dst != StormPeer || g.fclass != ClassReq) continue;
      if (g.replay && g.raw.beat_cycle.size() == 11) beats_11++;
      if (g.replay && g.raw.beat_cycle.size() == 12) beats_12++;
      if (last_start != 0) begin
        bit open_between = 0;
        foreach (writes[i]) begin
          if (writes[i].accept_cycle < last_start && writes[i].done_cycle > g.cycle) begin
            open_between = 1;
            break;
          end
        end
        if (open_between && int'(g.cycle - last_start) > longest_gap) begin
          longest_gap = int'(g.cycle - last_start);
        end
      end
      last_start = g.cycle;
    end
  endfunction

  // Node 0 writes +write_bytes blocks (256: request frames of four writes, 11 beats; 32: fifteen,
  // 12 beats) to node 2 as fast as its fabric takes them, and the switch loses +loss per mille of
  // those frames on that path only, so node 0 keeps replaying long frames go-back-N. Meanwhile
  // short frames end on node 0's MAC RX back to back at the wire's rate:
  //   +storm=requests  four wire-paced peer models send request frames of one 32-byte read with
  //                    no gap of their own, and node 1 sends node 0 a 32-byte read every
  //                    +node1_gap cycles;
  //   +storm=responses node 0 also reads 32 bytes from the peer model in place of node 1,
  //                    +read_per_part open in each of 8 partitions, and the model answers each
  //                    read at once in a response frame of its own.
  // Two conforming partitions of node 0 send one 32-byte read every +probe_gap cycles, one to
  // node 2 and one to the other peer. The one to the other peer must reach the wire within the
  // loaded-latency target. The one to node 2 waits behind go-back-N replays on a lossy path,
  // which the target does not cover, so it is only reported, as is the wait of the backlogged
  // writes.
  task automatic test_ack_replay_storm();
    int parts = 8;
    int per_part = 16;
    int load_cycles = 12000;
    int loss = 125;
    int write_bytes = 256;
    int storm_open = 16;
    int node1_gap = 2;
    int node1_open = 32;
    int read_parts = 8;
    int read_per_part = 8;
    int probe_gap = 400;
    string storm = "requests";
    string label = "ack_replay_storm";
    int write_parts[$];
    int own_read_parts[$];
    int node1_parts[4] = '{24, 25, 26, 27};
    int senders[$];
    tb_txn live[MaxParts][$];
    tb_txn sent[MaxParts][$];
    tb_txn node1_live[4][$];
    tb_txn writes[$];
    longint unsigned start;
    longint unsigned stop_at;
    int replays_before;
    int storm_frames = 0;
    int slverr = 0;
    int worst_done = 0;
    int write_first = 0;
    int read_first = 0;
    int write_measured = 0;
    int read_measured = 0;
    int probe_q = 0;
    int probe_other = 0;
    int probe_measured = 0;
    int other_measured = 0;
    int worst_nak_wait;
    int naks;
    int longest_gap;
    int beats_11;
    int beats_12;
    ack_tally_t q_tally = '{default: 0};
    ack_tally_t all = '{default: 0};
    bit responses;
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("loss=%d", loss));
    void'($value$plusargs("write_bytes=%d", write_bytes));
    void'($value$plusargs("storm_open=%d", storm_open));
    void'($value$plusargs("node1_gap=%d", node1_gap));
    void'($value$plusargs("probe_gap=%d", probe_gap));
    void'($value$plusargs("per_part=%d", per_part));
    void'($value$plusargs("read_per_part=%d", read_per_part));
    void'($value$plusargs("storm=%s", storm));
    void'($value$plusargs("label=%s", label));
    responses = storm == "responses";
    sparse_strobes = 0;

    bring_up(0, StormPeer);
    if (responses) begin
      start_peer(0, AckPeer);
      link_peer.max_answers = 1;
      link_peer.fill_wait = 0;
      issue(make_txn(0, KindRead, fab_addr(AckPeer, 'h40), 1, 1, 5, 0, BurstIncr));
      wait_idle();
      wait_peer_up(0, AckPeer, 1000);
      senders.push_back(AckPeer);
      for (int p = 0; p < read_parts; p++) begin
        own_read_parts.push_back(parts + p);
        env.part_rd_cap[0][parts+p] = read_per_part;
      end
    end else begin
      bring_up(0, 1);
      start_loaders();
      foreach (ack_loaders[i]) begin
        ack_loaders[i].own_count = 1;
        ack_loaders[i].own_bytes = 32;
        ack_loaders[i].own_reads_only = 1;
        ack_loaders[i].max_open = storm_open;
        ack_loaders[i].traffic_gap = 0;
        senders.push_back(ack_loaders[i].peer);
      end
      senders.push_back(1);
      foreach (node1_parts[i]) env.part_rd_cap[1][node1_parts[i]] = node1_open / 4;
    end
    for (int p = 0; p < parts; p++) begin
      write_parts.push_back(p);
      env.part_wr_cap[0][p] = per_part;
    end

    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
      env.wire_req[n].delete();
    end
    env.wire_log_on = 1;
    replays_before = env.count_replayed[0];
    env.sw_drop_req[0][StormPeer] = loss;
    foreach (ack_loaders[i]) ack_loaders[i].sending = 1;
    start = env.cycle;
    stop_at = start + longint'(load_cycles);
    while (env.cycle < stop_at) begin
      foreach (write_parts[i]) begin
        int p = write_parts[i];
        if (count_live(live[p], 0) < per_part) begin
          tb_txn t = sized_txn(0, StormPeer, KindWrite, write_bytes, p, p);
          live[p].push_back(t);
          sent[p].push_back(t);
          writes.push_back(t);
          issue(t);
        end
      end
      foreach (own_read_parts[i]) begin
        int p = own_read_parts[i];
        if (count_live(live[p], 1) < read_per_part) begin
          tb_txn t = read_32(AckPeer, p);
          live[p].push_back(t);
          sent[p].push_back(t);
          issue(t);
        end
      end
      if ((env.cycle - start) % longint'(probe_gap) == 0) begin
        tb_txn t = read_32(StormPeer, ProbeToQ);
        sent[ProbeToQ].push_back(t);
        issue(t);
        t = read_32(responses ? AckPeer : 1, ProbeToOther);
        sent[ProbeToOther].push_back(t);
        issue(t);
      end
      if (!responses && (env.cycle - start) % longint'(node1_gap) == 0) begin
        int pick = int'((env.cycle - start) / longint'(node1_gap)) % 4;
        if (count_live(node1_live[pick], 1) < node1_open / 4) begin
          tb_txn t = sized_txn(1, 0, KindRead, 32, node1_parts[pick], node1_parts[pick]);
          node1_live[pick].push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    foreach (ack_loaders[i]) ack_loaders[i].sending = 0;
    env.sw_drop_req[0][StormPeer] = 0;
    wait_idle();
    if (responses) wait_peer_idle(link_peer, 20000);
    foreach (ack_loaders[i]) wait_peer_idle(ack_loaders[i], 20000);
    wait_cycles(200);
    env.wire_log_on = 0;
    ack_loaders_on = 0;

    // acknowledgements
    ack_latency(StormPeer, 0, 1, q_tally);
    all = q_tally;
    foreach (senders[i]) begin
      ack_tally_t tally = '{default: 0};
      ack_latency(senders[i], 0, 1, tally);
      ack_add(all, tally);
    end

    // the storm: frames of the other peers that ended on MAC RX inside the window
    for (int k = 0; k < env.wire_rx[0].size(); k++) begin
      tb_wire_frame f = env.wire_rx[0][k];
      if (f.src != StormPeer && int'(f.fclass) <= 1 && f.end_cycle >= start && f.end_cycle < stop_at) begin
        storm_frames++;
      end
    end

    // progress
    foreach (writes[i]) begin
      if (writes[i].seen_resp == RespSlvErr) slverr++;
      if (int'(writes[i].done_cycle - writes[i].accept_cycle) > worst_done) begin
        worst_done = int'(writes[i].done_cycle - writes[i].accept_cycle);
      end
    end
    write_first = first_beat_worst(sent, write_parts, write_measured);
    if (responses) read_first = first_beat_worst(sent, own_read_parts, read_measured);
    probe_q = first_beat_worst(sent, '{ProbeToQ}, probe_measured);
    probe_other = first_beat_worst(sent, '{ProbeToOther}, other_measured);
    replay_progress(worst_nak_wait, naks, longest_gap, beats_11, beats_12, writes);

    if (responses) $display("PEER %s %s", label, link_peer.summary());
    $display("MEASURE %s_storm frames=%0d per_100_cycles=%0d window=%0d senders=%0d", label,
             storm_frames, storm_frames * 100 / load_cycles, load_cycles, senders.size());
    $display("MEASURE %s_replays lost=%0d replayed=%0d replayed_11_beats=%0d replayed_12_beats=%0d naks=%0d nak_to_replay_worst=%0d longest_gap_to_q=%0d",
             label, env.count_frames_dropped, env.count_replayed[0] - replays_before, beats_11,
             beats_12, naks, worst_nak_wait, longest_gap);
    $display("MEASURE %s_progress writes=%0d slverr=%0d write_done_worst=%0d write_first_beat_worst=%0d read_first_beat_worst=%0d reads=%0d",
             label, writes.size(), slverr, worst_done, write_first, read_first, read_measured);
    $display("MEASURE %s_probes reads=%0d first_beat_worst_to_node2=%0d first_beat_worst_to_peer%0d=%0d target=%0d",
             label, probe_measured + other_measured, probe_q, responses ? AckPeer : 1, probe_other,
             LoadedLatencyTarget);
    ack_report({label, "_node2"}, q_tally);
    ack_report({label, "_all"}, all);

    if (all.checked < AckCheckedLeast || q_tally.checked == 0) begin
      env.error($sformatf("only %0d frames, %0d of node2, were measured", all.checked,
                          q_tally.checked), 1);
    end
    if (env.count_frames_dropped == 0 || env.count_replayed[0] == replays_before) begin
      env.error($sformatf("the switch lost %0d frames and node0 replayed %0d",
                          env.count_frames_dropped, env.count_replayed[0] - replays_before), 1);
    end
    if (write_bytes == 32 && beats_12 == 0) env.error("no replay of a 12-beat frame to node2", 1);
    if (slverr != 0) begin
      env.error($sformatf("%0d of %0d writes to node2 ended with SLVERR", slverr, writes.size()), 1);
    end
    if (probe_other > LoadedLatencyTarget) begin
      env.error($sformatf("a conforming read of node0 to peer%0d waited %0d cycles to reach the wire, against %0d",
                          responses ? AckPeer : 1, probe_other, LoadedLatencyTarget), 1);
    end
    if (all.late != 0) begin
      env.error($sformatf("%0d of %0d acknowledgements later than %0d cycles, the worst %0d", all.late,
                          all.checked, AckWithin, all.worst), 1);
    end
    for (int p = 0; p < MaxParts; p++) begin
      env.part_wr_cap[0][p] = -1;
      env.part_rd_cap[0][p] = -1;
      env.part_rd_cap[1][p] = -1;
    end
  endtask

  task automatic run_acks(string name);
    case (name)
      "ack_two_way": test_ack_two_way();
      "ack_long_frame": test_ack_long_frame();
      "ack_replay_other": test_ack_replay_other();
      "ack_same_peer_writes": test_ack_same_peer_writes();
      "ack_replay_storm": test_ack_replay_storm();
      default: env.error($sformatf("unknown test %s", name));
    endcase
  endtask
