// Test programs for abandonment windows, the tag pools, LINK_EN and acknowledgement timing

  localparam int DeadlineShort = 2000;
  localparam int ReadPool = 256;
  localparam int WritePool = 128;

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  function automatic link_hdr_t raw_link(tb_frame frame);
    return unpack_link(frame_slot(frame, 0));
  endfunction

  // partitions of the elements of a frame, in frame order
  function automatic void frame_parts(tb_frame frame, ref int parts[$]);
    int index = 1;
    parts.delete();
    while (index * SlotBytes < frame.data.size()) begin
      elem_hdr_t hdr = elem_hdr_t'(frame_slot(frame, index));
      if (hdr.kind == ElemEnd) break;
      parts.push_back(int'(hdr.part));
      index += elem_slots(hdr);
    end
  endfunction

  function automatic int read_tags_held(int node);
    int held = 0;
    for (int p = 0; p < MaxParts; p++) held += env.open_rd_part[node][p];
    return held;
  endfunction

  function automatic int write_tags_held(int node);
    int held = 0;
    for (int p = 0; p < MaxParts; p++) held += env.open_wr_part[node][p];
    return held;
  endfunction

  task automatic wait_done(tb_txn list[$], int cycles_max, string what);
    longint unsigned stop_at = env.cycle + longint'(cycles_max);
    foreach (list[i]) begin
      while (list[i].done_cycle == 0 && env.cycle < stop_at) @(posedge clk);
      if (list[i].done_cycle == 0) begin
        env.error($sformatf("%s still open after %0d cycles: %s", what, cycles_max,
                            list[i].describe()), 1);
        return;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Answer taken in the cycle of an abandonment
  // -------------------------------------------------------------------------

  typedef struct {
    int part;
    logic [2*SessW-1:0] pair;
  } old_batch_t;

  // Node 0 sends node 1 two writes and two reads of one partition, which node 1's HBM holds.
  // Then either node 0 restarts its session with node 1 (node 1's rx records the newer session
  // from node 0's next frame) or node 1 restarts its own session with node 0. HBM lets the
  // answers go at an offset from that moment, so that across the sweep one of them reaches the
  // head of node 1's output in the abandonment's cycle. No answer of the batch may then leave
  // node 1 in a response frame of any other session pair than the one it was sent in.
  task automatic abandon_round(bit own, int offset, int part, ref old_batch_t batches[$]);
    tb_txn old[$];
    tb_txn probe;
    longint unsigned trigger;
    longint unsigned release_at;
    logic [SessW-1:0] old_src = env.sess_src[0][1];
    old_batch_t batch;

    batch.part = part;
    batch.pair = {env.sess_src[1][0], env.sess_src[0][1]};
    batches.push_back(batch);
    env.hbm_release[1] = 0;
    env.hbm_hold_wr[1] = 2;
    env.hbm_hold_rd[1] = 2;
    for (int k = 0; k < 2; k++) begin
      old.push_back(doomed(make_txn(0, KindWrite, fab_addr(1, 'h600 + 32 * k), part, 20 + k, 5, 0,
                                    BurstIncr)));
      old.push_back(doomed(make_txn(0, KindRead, fab_addr(1, 'h700 + 32 * k), part, 22 + k, 5, 0,
                                    BurstIncr)));
    end
    foreach (old[i]) issue(old[i]);
    while (env.hbm_hold_wr[1] + env.hbm_hold_rd[1] != 0) @(posedge clk);
    wait_cycles(20);

    // a read of node 0 makes it talk to node 1 after the restart, so both learn the new session
    probe = make_txn(0, KindRead, fab_addr(1, 'h800), 55, 30, 5, 0, BurstIncr);
    if (own) begin
      peer_restart(1, 0);
      trigger = env.cycle;
      release_at = trigger + longint'(offset);
      issue(probe);
    end else begin
      int seen = env.wire_frames[0].size();
      peer_restart(0, 1);
      issue(probe);
      trigger = 0;
      while (trigger == 0) begin
        @(posedge clk);
        for (int i = seen; i < env.wire_frames[0].size(); i++) begin
          tb_wire_frame f = env.wire_frames[0][i];
          if (f.dst == 1 && raw_link(f.raw).src_sess != old_src) begin
            trigger = f.end_cycle;
            break;
          end
        end
        seen = env.wire_frames[0].size();
      end
      release_at = trigger + longint'(env.sw_latency) + 1 + longint'(offset);
    end
    env.hbm_release[1] = release_at;
    wait_done(old, 20000, "request caught by an abandonment");
    wait_idle();

    if (!own) begin
      longint unsigned arrived = 0;
      for (int i = 0; i < env.wire_rx[1].size(); i++) begin
        if (env.wire_rx[1][i].src == 0 && env.wire_rx[1][i].end_cycle >= trigger
            && raw_link(env.wire_rx[1][i].raw).src_sess != old_src) begin
          arrived = env.wire_rx[1][i].end_cycle;
          break;
        end
      end
      $display("MEASURE abandon_answer_peer offset=%0d release_after_rx_end=%0d", offset,
               longint'(release_at) - longint'(arrived));
    end else begin
      $display("MEASURE abandon_answer_own offset=%0d release_after_command=%0d", offset,
               longint'(release_at) - longint'(trigger));
    end
  endtask

  task automatic test_abandon_answer();
    old_batch_t batches[$];
    int part = 10;
    int violations = 0;
    int old_answers = 0;
    int offset_lo = -6;
    int offset_hi = 14;
    void'($value$plusargs("offset_lo=%d", offset_lo));
    void'($value$plusargs("offset_hi=%d", offset_hi));
    for (int n = 0; n < 2; n++) begin
      apb_write(n, RegRtxTimeout, 32'(RtxSmallest));
      env.advance_spacing[n] = RtxSmallest;
    end
    bring_up(0, 1);
    env.wire_log_on = 1;

    for (int own = 0; own < 2; own++) begin
      for (int offset = offset_lo; offset <= offset_hi; offset++) begin
        if (part == 55 || part >= PartNoWindow) begin
          env.error("offset range too wide for one partition a round", 1);
          break;
        end
        abandon_round(own, offset, part, batches);
        part++;
        wait_cycles(RtxSmallest);
        bring_up(0, 1);
      end
    end

    // every answer of a batch leaves in the session pair of its requests or not at all
    for (int i = 0; i < env.wire_frames[1].size(); i++) begin
      tb_wire_frame f = env.wire_frames[1][i];
      link_hdr_t link;
      int parts[$];
      if (f.dst != 0 || f.fclass != ClassRsp) continue;
      link = raw_link(f.raw);
      frame_parts(f.raw, parts);
      foreach (parts[k]) begin
        for (int b = batches.size() - 1; b >= 0; b--) begin
          if (batches[b].part != parts[k]) continue;
          if (batches[b].pair == {link.src_sess, link.echo_sess}) begin
            old_answers++;
          end else begin
            violations++;
            env.error($sformatf("node1 response frame %0d to node0 at %0d (session %07h, echo %07h) carries an answer of partition %0d sent in session %07h, echo %07h",
                                f.seq, f.cycle, link.src_sess, link.echo_sess, parts[k],
                                batches[b].pair[2*SessW-1-:SessW], batches[b].pair[SessW-1:0]));
          end
          break;
        end
      end
    end
    env.wire_log_on = 0;
    $display("MEASURE abandon_answer_rounds=%0d answers_in_their_session=%0d in_a_later_session=%0d",
             batches.size(), old_answers, violations);
  endtask

  // -------------------------------------------------------------------------
  // Tag pools after a restart near the deadlines
  // -------------------------------------------------------------------------

  // Node 0 issues every tag of one pool at once to node 2, whose HBM answers 900 cycles after
  // each access arrives, so the whole pool must be outstanding together.
  task automatic pool_phase(string label, bit writes);
    tb_txn round[$];
    int pool = writes ? WritePool : ReadPool;
    int peak = 0;
    int failed = 0;
    for (int i = 0; i < pool; i++) round.push_back(sized_txn(0, 2, writes ? KindWrite : KindRead, 32, i % 32, i % 32));
    foreach (round[i]) issue(round[i]);
    while (env.open_count[0] + env.presented[0] + env.ar_q[0].size() + env.aw_q[0].size() != 0) begin
      @(posedge clk);
      if ((writes ? write_tags_held(0) : read_tags_held(0)) > peak) begin
        peak = writes ? write_tags_held(0) : read_tags_held(0);
      end
    end
    foreach (round[i]) if (round[i].seen_resp != RespOkay) failed++;
    $display("MEASURE restart_tag_pool_%s %s_outstanding=%0d slverr=%0d", label,
             writes ? "writes" : "reads", peak, failed);
    if (peak != pool) begin
      env.error($sformatf("%s: at most %0d %s outstanding together, expected %0d", label, peak,
                          writes ? "writes" : "reads", pool), 1);
    end
    // late answers of timed-out requests give their tags back
    wait_cycles(3000);
  endtask

  task automatic pool_round(string label);
    pool_phase(label, 0);
    pool_phase(label, 1);
  endtask

  // Node 0 has E2E_TIMEOUT 2,000. Every tag goes to node 1, whose path is cut so it never
  // answers, and PEER_RESTART for node 1 is written at an offset (+restart_offset) from the
  // deadline of the median request. Every request to node 1 must end with SLVERR, and in every
  // later round the whole pool must be outstanding together again.
  task automatic test_restart_tag_pool();
    int offset = -40;
    int rounds = 5;
    tb_txn lost[$];
    longint unsigned start;
    longint unsigned times[$];
    longint unsigned restart_at;
    void'($value$plusargs("restart_offset=%d", offset));
    void'($value$plusargs("rounds=%d", rounds));
    apb_write(0, RegE2eTimeout, 32'(DeadlineShort));
    env.e2e_cycles[0] = DeadlineShort;
    bring_up(0, 1);
    bring_up(0, 2);
    for (int p = 0; p < 32; p++) begin
      env.part_rd_cap[0][p] = ReadPool / 32;
      env.part_wr_cap[0][p] = WritePool / 32;
    end
    env.hbm_slow_cycles[2] = 900;
    env.hbm_slow_rd[2] = 1 << 30;
    env.hbm_slow_wr[2] = 1 << 30;
    env.wire_log_on = 1;
    pool_round("before");

    env.sw_cut[0][1] = 1;
    env.wire_req[0].delete();
    start = env.cycle;
    for (int i = 0; i < ReadPool; i++) lost.push_back(doomed(sized_txn(0, 1, KindRead, 32, i % 32, i % 32)));
    for (int i = 0; i < WritePool; i++) lost.push_back(doomed(sized_txn(0, 1, KindWrite, 32, i % 32, i % 32)));
    foreach (lost[i]) issue(lost[i]);
    while (times.size() < lost.size() && env.cycle < start + 3000) begin
      @(posedge clk);
      times.delete();
      for (int i = 0; i < env.wire_req[0].size(); i++) begin
        if (env.wire_req[0][i].dst == 1) times.push_back(env.wire_req[0][i].cycle);
      end
    end
    if (times.size() == 0) begin
      env.error("no request to node 1 reached the wire", 1);
      return;
    end
    times.sort();
    restart_at = times[times.size() / 2] + longint'(DeadlineShort + offset);
    while (env.cycle < restart_at) @(posedge clk);
    peer_restart(0, 1);
    wait_done(lost, 4 * DeadlineShort, "request to the unanswering peer");
    expect_slverr(lost, "request to node 1 caught by its restart");
    $display("MEASURE restart_tag_pool_offset=%0d first_on_wire=%0d median=%0d last=%0d restart=%0d last_end=%0d",
             offset, times[0] - start, times[times.size() / 2] - start, times[$] - start,
             restart_at - start, env.cycle - start);
    env.sw_cut[0][1] = 0;

    for (int r = 1; r <= rounds; r++) pool_round($sformatf("round%0d", r));
    env.wire_log_on = 0;
    for (int p = 0; p < 32; p++) begin
      env.part_rd_cap[0][p] = -1;
      env.part_wr_cap[0][p] = -1;
    end
    env.hbm_slow_rd[2] = 0;
    env.hbm_slow_wr[2] = 0;
  endtask

  // -------------------------------------------------------------------------
  // LINK_EN cleared with a frame unacknowledged
  // -------------------------------------------------------------------------

  // Node 0 sends a read to node 1 over a cut path and clears LINK_EN 40 cycles after the frame
  // starts. While the link is off for six retransmit intervals no frame may start on MAC TX,
  // and with RETRY_LIMIT 2 node 1 must not be marked down. With LINK_EN set again and the path
  // back, the read completes.
  task automatic test_link_off_replay();
    localparam int Intervals = 6;
    tb_txn read;
    longint unsigned sent;
    longint unsigned cleared;
    int first_frame;
    int started = 0;
    int downs;
    int overflow;
    logic [ApbDataW-1:0] expiries;
    apb_write(0, RegRtxTimeout, 32'(RtxSmallest));
    apb_write(0, RegRetryLimit, 32'd2);
    bring_up(0, 1);
    drain_faults(0, FaultCodePeerDown, 1, downs, overflow);
    apb_write(0, RegCntPeerSel, 32'd1);
    apb_write(0, RegCntClear, 32'd0);

    env.sw_cut[0][1] = 1;
    first_frame = env.log_tx_start[0].size();
    read = make_txn(0, KindRead, fab_addr(1, 'h900), 3, 5, 5, 0, BurstIncr);
    issue(read);
    while (env.log_tx_start[0].size() == first_frame) @(posedge clk);
    sent = env.log_tx_start[0][first_frame];
    while (env.cycle < sent + 40) @(posedge clk);
    apb_write(0, RegCtrl, 32'h0);
    cleared = env.cycle;
    env.note("node0 LINK_EN cleared");

    while (env.cycle < cleared + Intervals * RtxSmallest) @(posedge clk);
    for (int i = first_frame; i < env.log_tx_start[0].size(); i++) begin
      if (env.log_tx_start[0][i] <= cleared) continue;
      started++;
      if (started <= 8) begin
        env.error($sformatf("node0 started a %s frame at %0d with LINK_EN clear since %0d",
                            env.log_tx_class[0][i].name(), env.log_tx_start[0][i], cleared));
      end
    end
    apb_read(0, RegCntRtxExpire, expiries);
    drain_faults(0, FaultCodePeerDown, 1, downs, overflow);
    $display("MEASURE link_off_frames_started=%0d rtx_expiries=%0d peer_down_entries=%0d cycles_off=%0d",
             started, expiries, downs, env.cycle - cleared);
    if (downs != 0) env.error($sformatf("node0 marked node1 down %0d times with LINK_EN clear", downs), 1);
    if (read.done_cycle != 0) env.error("read ended while the link was off", 1);

    env.sw_cut[0][1] = 0;
    apb_write(0, RegCtrl, 32'h1);
    wait_done('{read}, 8 * RtxSmallest, "read sent before LINK_EN was cleared");
    drain_faults(0, FaultCodePeerDown, 1, downs, overflow);
    if (downs != 0) env.error($sformatf("node0 marked node1 down %0d times after LINK_EN was set again", downs), 1);
  endtask

  // -------------------------------------------------------------------------
  // Frames opened as a peer's newer session is recorded
  // -------------------------------------------------------------------------

  int open_frame_epoch;
  bit open_frame_traffic;
  tb_txn open_frame_sent[$];

  // a is older than b: incarnations as 16-bit serial numbers, then restart counts as 12-bit ones
  function automatic bit session_older(logic [SessW-1:0] a, logic [SessW-1:0] b);
    logic [IncW-1:0] inc_step = b[SessW-1-:IncW] - a[SessW-1-:IncW];
    logic [RestartW-1:0] count_step = b[RestartW-1:0] - a[RestartW-1:0];
    if (inc_step != 0) return inc_step < (1 << (IncW - 1));
    return count_step != 0 && count_step < (1 << (RestartW - 1));
  endfunction

  // One small request every few cycles, so that most frames carry one element and a new
  // request frame opens every few cycles.
  task automatic open_frame_load();
    while (open_frame_traffic) begin
      int part = 16 + open_frame_epoch;
      tb_txn t = sized_txn(0, 1, $urandom_range(1, 0) ? KindRead : KindWrite, 32, part, part % 16);
      open_frame_sent.push_back(t);
      issue(t);
      wait_cycles($urandom_range(4, 2));
      while (env.aw_q[0].size() + env.ar_q[0].size() > 16) @(posedge clk);
    end
  endtask

  // Node 0 keeps requests flowing to node 1 while node 1 restarts its session with node 0 many
  // times, and reboots now and then. Every frame sent must carry good CRCs (checked as it leaves
  // MAC TX). Each restart moves the traffic to a new partition, so a partition whose last
  // request was accepted before a newer session of node 1 reached node 0 belongs to the
  // abandoned stream: a request frame echoing that session must not carry it, nor may any frame
  // that starts a while after the session arrived. A new stream begins at sequence 0.
  // Node 1 can restart again before any frame of its latest session has reached node 0, so node 0
  // need not see every session. Each one it sees must be newer than the last, and it must end on
  // node 1's session of the new incarnation with both sides up.
  task automatic test_abandon_open_frame();
    localparam int Slack = 16;
    int events = 16;
    longint unsigned last_accept[int];
    logic [SessW-1:0] sessions[$];
    longint unsigned arrived[$];
    bit pairs[logic [2*SessW-1:0]];
    int frames = 0;
    int late = 0;
    int stale = 0;
    int misnumbered = 0;
    void'($value$plusargs("events=%d", events));
    for (int n = 0; n < 2; n++) begin
      apb_write(n, RegRtxTimeout, 32'(RtxSmallest));
      env.advance_spacing[n] = RtxSmallest;
    end
    if (16 + events >= PartNoWindow) events = PartNoWindow - 17;
    for (int p = 16; p <= 16 + events; p++) begin
      env.part_rd_cap[0][p] = 64;
      env.part_wr_cap[0][p] = 32;
    end
    bring_up(0, 1);
    // Restarts come about once an interval, faster than the model's settling of a pair can
    // follow, so the bound on ending abandoned requests is left to the restart tests.
    env.abandon_slack = 1 << 20;
    env.crc_check_on = 1;
    env.wire_log_on = 1;
    open_frame_epoch = 0;
    open_frame_traffic = 1;

    fork
      open_frame_load();
      begin
        longint unsigned last_restart = 0;
        for (int e = 0; e < events; e++) begin
          int up_cycles;
          time_session(0, 1, env.cycle, 8 * RtxSmallest, up_cycles);
          wait_cycles($urandom_range(600, 100));
          while (env.cycle < last_restart + RtxSmallest + 16) @(posedge clk);
          open_frame_epoch = e + 1;
          last_restart = env.cycle;
          if (e % 16 == 15) restart_node(1);
          else peer_restart(1, 0);
        end
        wait_cycles(2 * RtxSmallest);
        open_frame_traffic = 0;
      end
    join
    wait_idle();
    env.wire_log_on = 0;
    foreach (open_frame_sent[i]) begin
      tb_txn t = open_frame_sent[i];
      if (!last_accept.exists(int'(t.part)) || t.accept_cycle > last_accept[int'(t.part)]) begin
        last_accept[int'(t.part)] = t.accept_cycle;
      end
    end

    // node 1's sessions in the order node 0 received them
    for (int i = 0; i < env.wire_rx[0].size(); i++) begin
      tb_wire_frame f = env.wire_rx[0][i];
      logic [SessW-1:0] src;
      if (f.src != 1 || f.bad || !slot_crc_good(frame_slot(f.raw, 0))) continue;
      src = raw_link(f.raw).src_sess;
      if (sessions.size() == 0 || sessions[$] != src) begin
        sessions.push_back(src);
        arrived.push_back(f.end_cycle);
        env.note($sformatf("node1 session %07h reached node0 at %0d", src, f.end_cycle));
      end
    end

    for (int i = 0; i < env.wire_frames[0].size(); i++) begin
      tb_wire_frame f = env.wire_frames[0][i];
      link_hdr_t link;
      int parts[$];
      int echoed = -1;
      int newer = -1;
      if (f.dst != 1 || f.fclass != ClassReq || !slot_crc_good(frame_slot(f.raw, 0))) continue;
      frames++;
      link = raw_link(f.raw);
      frame_parts(f.raw, parts);
      for (int s = sessions.size() - 1; s >= 0; s--) begin
        if (sessions[s] == link.echo_sess && arrived[s] <= f.cycle) begin
          echoed = s;
          break;
        end
      end
      for (int s = sessions.size() - 1; s > echoed; s--) if (arrived[s] + Slack < f.cycle) newer = s;

      // first frame of a stream that began while we watched
      if (echoed > 0 && !pairs.exists({link.src_sess, link.echo_sess})) begin
        pairs[{link.src_sess, link.echo_sess}] = 1;
        if (f.seq != 0) begin
          misnumbered++;
          env.error($sformatf("node0 request frame at %0d opens the stream of session %07h, echo %07h, with sequence %0d",
                              f.cycle, link.src_sess, link.echo_sess, f.seq));
        end
      end

      if (echoed < 0) continue;
      foreach (parts[k]) begin
        if (!last_accept.exists(parts[k])) continue;
        if (arrived[echoed] > last_accept[parts[k]]) begin
          stale++;
          env.error($sformatf("node0 request frame %0d at %0d echoes node1's session %07h of %0d and carries partition %0d, all accepted by %0d",
                              f.seq, f.cycle, link.echo_sess, arrived[echoed], parts[k],
                              last_accept[parts[k]]));
        end else if (newer >= 0 && arrived[newer] > last_accept[parts[k]]) begin
          late++;
          env.error($sformatf("node0 request frame %0d at %0d carries partition %0d of the stream abandoned when node1's session %07h arrived at %0d",
                              f.seq, f.cycle, parts[k], sessions[newer], arrived[newer]));
        end
      end
    end

    // sessions only move forward and end on node 1's last one
    for (int s = 1; s < sessions.size(); s++) begin
      if (!session_older(sessions[s - 1], sessions[s])) begin
        env.error($sformatf("node1 session %07h reached node0 at %0d after session %07h",
                            sessions[s], arrived[s], sessions[s - 1]));
      end
    end
    if (sessions.size() < 3 || sessions[1][SessW-1-:IncW] != sessions[0][SessW-1-:IncW]) begin
      env.error("no restart of node1 reached node0 before its reset, so no abandonment was checked", 1);
    end
    if (sessions.size() != 0) begin
      logic [SessW-1:0] last_echo = '0;
      bit echo_seen = 0;
      bit up;
      for (int i = env.wire_frames[0].size() - 1; i >= 0; i--) begin
        tb_wire_frame f = env.wire_frames[0][i];
        if (f.dst != 1 || !slot_crc_good(frame_slot(f.raw, 0))) continue;
        echo_seen = raw_link(f.raw).echo_valid;
        last_echo = raw_link(f.raw).echo_sess;
        break;
      end
      if (sessions[$][SessW-1-:IncW] != incarnation[1]) begin
        env.error($sformatf("node1's last session at node0 is %07h, not one of incarnation %04h",
                            sessions[$], incarnation[1]));
      end
      if (!echo_seen || last_echo != sessions[$]) begin
        env.error($sformatf("node0's last frame to node1 echoes %07h%s, not node1's last session %07h",
                            last_echo, echo_seen ? "" : " (none)", sessions[$]));
      end
      session_both(0, 1, up);
      if (!up) env.error("node0 and node1 not in session at the end");
    end

    // every request answered
    foreach (open_frame_sent[i]) begin
      if (open_frame_sent[i].done_cycle == 0) begin
        env.error($sformatf("no response to %s", open_frame_sent[i].describe()));
      end
    end

    $display("MEASURE abandon_open_frame_events=%0d sessions=%0d request_frames=%0d crc_bad=%0d misnumbered=%0d stale_in_new_session=%0d after_abandonment=%0d",
             events, sessions.size(), frames, env.count_crc_bad, misnumbered, stale, late);
    env.crc_check_on = 0;
    for (int p = 16; p <= 16 + events; p++) begin
      env.part_rd_cap[0][p] = -1;
      env.part_wr_cap[0][p] = -1;
    end
  endtask

  // -------------------------------------------------------------------------
  // Acknowledgements with six peers
  // -------------------------------------------------------------------------

  task automatic six_peer_load(int node, int target, int parts[$], longint unsigned stop_at);
    while (env.cycle < stop_at) begin
      int part = parts[$urandom_range(parts.size() - 1, 0)];
      issue(sized_txn(node, target, $urandom_range(1, 0) ? KindRead : KindWrite,
                      $urandom_range(1, 0) ? 32 : 64, part, part));
      while (env.aw_q[node].size() + env.ar_q[node].size() > 8) @(posedge clk);
    end
  endtask

  // Node 0 reads and writes nodes 1 and 2, which read and write it, and four peers played by
  // the peer model read and write it too, up to 24 requests each. Node 0 holds up to 64 fabric
  // requests and its MAC TX takes a beat every cycle.
  task automatic test_ack_six_peers();
    int emulated[4] = '{13, 29, 43, 58};
    int load_cycles = 12000;
    int peer_elems = 2;
    tb_peer peers[$];
    bit ticking = 1;
    int all[$];
    ack_tally_t tally = '{default: 0};
    longint unsigned stop_at;
    void'($value$plusargs("load_cycles=%d", load_cycles));
    void'($value$plusargs("peer_elems=%d", peer_elems));
    env.mac_tx_ready_all[0] = 1;
    bring_up(0, 1);
    bring_up(0, 2);
    foreach (emulated[i]) begin
      tb_peer peer = new(0, emulated[i], 'h2000 + i);
      peer.set_traffic('{40 + i}, 40'h00_0010_0000 * (i + 1));
      peer.wire_paced = 1;
      peer.max_elems = peer_elems;
      peer.ack_wait = 2;
      peer.rtx_cycles = 4096;
      peer.backoff_cycles = 300;
      peer.probe_cycles = 512;
      peers.push_back(peer);
    end
    fork
      while (ticking) begin
        @(negedge clk);
        foreach (peers[i]) peers[i].step();
      end
    join_none

    stop_at = env.cycle + 20000;
    foreach (peers[i]) begin
      while (!peers[i].up && env.cycle < stop_at) @(posedge clk);
      if (!peers[i].up) env.error($sformatf("peer%0d never got into session with node0", peers[i].peer), 1);
    end
    for (int p = 1; p <= 8; p++) begin
      env.part_rd_cap[0][p] = 5;
      env.part_wr_cap[0][p] = 3;
    end
    for (int n = 1; n < NumNodes; n++) begin
      for (int p = 9; p <= 10; p++) begin
        env.part_rd_cap[n][p] = 8;
        env.part_wr_cap[n][p] = 4;
      end
    end
    for (int n = 0; n < NumNodes; n++) begin
      env.wire_rx[n].delete();
      env.wire_frames[n].delete();
    end
    env.wire_log_on = 1;
    foreach (peers[i]) peers[i].sending = 1;

    stop_at = env.cycle + longint'(load_cycles);
    fork
      six_peer_load(0, 1, '{1, 2, 3, 4}, stop_at);
      six_peer_load(0, 2, '{5, 6, 7, 8}, stop_at);
      six_peer_load(1, 0, '{9, 10}, stop_at);
      six_peer_load(2, 0, '{9, 10}, stop_at);
    join
    foreach (peers[i]) peers[i].sending = 0;
    wait_idle();
    stop_at = env.cycle + 20000;
    foreach (peers[i]) begin
      while (!peers[i].idle() && env.cycle < stop_at) @(posedge clk);
      if (!peers[i].idle()) begin
        env.error($sformatf("peer%0d still has %0d requests open and frames %0d to %0d unacknowledged",
                            peers[i].peer, peers[i].open_count(), peers[i].tx_base[0],
                            peers[i].tx_next[0]), 1);
      end
    end
    wait_cycles(200);
    env.wire_log_on = 0;
    ticking = 0;

    all = '{1, 2};
    foreach (peers[i]) all.push_back(peers[i].peer);
    // duplicates are measured too, and a frame never answered is late
    foreach (all[i]) ack_latency(all[i], 0, 0, tally);
    foreach (peers[i]) begin
      $display("MEASURE ack_six_peers_peer%0d reads=%0d writes=%0d answers=%0d frames=%0d control=%0d replays=%0d busy=%0d",
               peers[i].peer, peers[i].count_reads, peers[i].count_writes, peers[i].count_answers,
               peers[i].count_sent.sum(), peers[i].count_sent[ClassCtrl], peers[i].count_replayed[0],
               peers[i].count_busys[0]);
    end
    $display("MEASURE ack_six_peers_frames=%0d late=%0d within_3_of_bound=%0d worst_cycles=%0d bound=%0d",
             tally.checked, tally.late, tally.near, tally.worst, AckWithin);
    if (tally.checked < 1000) env.error($sformatf("only %0d frames to node0 were checked", tally.checked), 1);
    env.mac_tx_ready_all[0] = 0;
  endtask

  // -------------------------------------------------------------------------
  // Reads of an accepted frame still queued in rx at an abandonment
  // -------------------------------------------------------------------------

  // The peer model in place of node 1 sends node 0 one request frame of queued_reads 32-byte
  // reads, and node 0 restarts its session with the peer at an offset after the peer has let the
  // frame go. rx hands the reads to the target one a cycle after the frame is accepted, so
  // across the sweep the abandonment falls before the frame ends, between its acceptance and its
  // last read, and after it. Every read answer that node 0 sends must leave in the session pair of
  // the frame that carried its request. The peer model also fails on an answer to a read that it
  // dropped at the restart. At least one round must see every read of its frame reach node 0's
  // HBM and none answered, which is what an abandonment between acceptance and the last read
  // gives.
  task automatic test_abandon_queued_reads();
    int reads = 24;
    int offset_lo = 0;
    int offset_hi = 40;
    int offset_step = 2;
    int rounds = 0;
    int lost_before;
    int in_session = 0;
    int violations = 0;
    int caught = 0;
    int unanswered = 0;
    logic [2*SessW-1:0] req_pair[int][$];
    longint unsigned req_end[int][$];
    void'($value$plusargs("queued_reads=%d", reads));
    void'($value$plusargs("offset_lo=%d", offset_lo));
    void'($value$plusargs("offset_hi=%d", offset_hi));
    void'($value$plusargs("offset_step=%d", offset_step));
    apb_write(0, RegRtxTimeout, 32'(RtxSmallest));
    env.advance_spacing[0] = RtxSmallest;

    start_peer(0, AckPeer);
    link_peer.own_bytes = 32;
    link_peer.own_reads_only = 1;
    link_peer.own_count = reads;
    link_peer.max_open = reads;
    link_peer.follow_restarts = 1;
    link_peer.set_traffic('{40, 41, 42, 43}, 40'h00_0010_0000);
    issue(make_txn(0, KindRead, fab_addr(AckPeer, 'h40), 1, 1, 5, 0, BurstIncr));
    wait_idle();
    wait_peer_up(0, AckPeer, 2000);
    env.wire_log_on = 1;

    for (int offset = offset_lo; offset <= offset_hi; offset += offset_step) begin
      longint unsigned restart_at;
      int sent = link_peer.count_sent[ClassReq];
      int hbm_before = env.count_hbm_rd[0];
      int answers_before = link_peer.count_answers;
      tb_txn probe;
      lost_before = link_peer.count_lost;
      link_peer.sending = 1;
      while (link_peer.count_sent[ClassReq] == sent) @(posedge clk);
      link_peer.sending = 0;
      wait_cycles(offset);
      apb_write(0, RegPeerRestart, 32'(AckPeer));
      restart_at = env.cycle;
      rounds++;

      // A read of node 0 makes it probe the peer, so that the new session comes up.
      wait_cycles(20);
      probe = make_txn(0, KindRead, fab_addr(AckPeer, 'h80), 1, 2, 5, 0, BurstIncr);
      probe.may_fail = 1;
      issue(probe);
      wait_peer_up(0, AckPeer, 8 * RtxSmallest);
      wait_idle();
      wait_peer_idle(link_peer, 8 * RtxSmallest);
      if (link_peer.count_lost != lost_before) caught++;
      if (env.count_hbm_rd[0] - hbm_before == reads && link_peer.count_answers == answers_before) begin
        unanswered++;
      end
      $display("MEASURE abandon_queued_reads offset=%0d reads_dropped=%0d hbm_reads=%0d answered=%0d",
               offset, link_peer.count_lost - lost_before, env.count_hbm_rd[0] - hbm_before,
               link_peer.count_answers - answers_before);
      while (env.cycle < restart_at + RtxSmallest + RtxSmallest / 8 + 16) @(posedge clk);
    end
    env.wire_log_on = 0;

    // read requests from the peer by tag and generation, with the session pair of their frame
    for (int i = 0; i < env.wire_rx[0].size(); i++) begin
      tb_wire_frame f = env.wire_rx[0][i];
      link_hdr_t link;
      int index = 1;
      if (f.src != AckPeer || f.fclass != ClassReq || f.bad
          || !slot_crc_good(frame_slot(f.raw, 0))) continue;
      link = raw_link(f.raw);
      while (index * SlotBytes < f.raw.data.size()) begin
        elem_hdr_t hdr = elem_hdr_t'(frame_slot(f.raw, index));
        if (hdr.kind == ElemEnd) break;
        if (hdr.kind == ElemRdReq) begin
          req_pair[4 * int'(hdr.rtag) + int'(hdr.rgen)].push_back({link.src_sess, link.echo_sess});
          req_end[4 * int'(hdr.rtag) + int'(hdr.rgen)].push_back(f.end_cycle);
        end
        index += elem_slots(hdr);
      end
    end

    // every read answer leaves in the session pair of its request, seen from the other side
    for (int i = 0; i < env.wire_frames[0].size(); i++) begin
      tb_wire_frame f = env.wire_frames[0][i];
      link_hdr_t link;
      int index = 1;
      if (f.dst != AckPeer || f.fclass != ClassRsp) continue;
      link = raw_link(f.raw);
      while (index * SlotBytes < f.raw.data.size()) begin
        elem_hdr_t hdr = elem_hdr_t'(frame_slot(f.raw, index));
        int key = 4 * int'(hdr.rtag) + int'(hdr.rgen);
        int k;
        if (hdr.kind == ElemEnd) break;
        index += elem_slots(hdr);
        if (hdr.kind != ElemRdRsp) continue;
        if (!req_end.exists(key)) begin
          env.error($sformatf("node0 answered read tag %0d gen %0d of the peer in response frame %0d at %0d, which no request frame carried",
                              hdr.rtag, hdr.rgen, f.seq, f.cycle));
          continue;
        end
        k = req_end[key].size() - 1;
        while (k > 0 && req_end[key][k] >= f.cycle) k--;
        if (req_pair[key][k] == {link.echo_sess, link.src_sess}) begin
          in_session++;
        end else begin
          violations++;
          env.error($sformatf("node0 answered read tag %0d gen %0d in response frame %0d at %0d (session %07h, echo %07h), its request came at %0d in session %07h, echo %07h",
                              hdr.rtag, hdr.rgen, f.seq, f.cycle, link.src_sess, link.echo_sess,
                              req_end[key][k], req_pair[key][k][2*SessW-1-:SessW],
                              req_pair[key][k][SessW-1:0]));
        end
      end
    end
    $display("MEASURE abandon_queued_reads_rounds=%0d with_reads_dropped=%0d all_read_none_answered=%0d answers_in_their_session=%0d in_a_later_session=%0d lost_answered=%0d",
             rounds, caught, unanswered, in_session, violations, link_peer.count_lost_answered);
    if (unanswered == 0) begin
      env.error("no round had every read of its frame reach HBM with none answered", 1);
    end
  endtask

  task automatic run_ports_link(string name);
    case (name)
      "abandon_answer": test_abandon_answer();
      "restart_tag_pool": test_restart_tag_pool();
      "link_off_replay": test_link_off_replay();
      "abandon_open_frame": test_abandon_open_frame();
      "ack_six_peers": test_ack_six_peers();
      "abandon_queued_reads": test_abandon_queued_reads();
      default: env.error($sformatf("unknown test %s", name));
    endcase
  endtask
