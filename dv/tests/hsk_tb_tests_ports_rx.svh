// Test programs for the receive side at the ports

  localparam logic [ApbAddrW-1:0] RegDiscTrunc = 16'h44C;
  localparam logic [ApbAddrW-1:0] RegDiscSeqGap = 16'h450;
  localparam int PeerIncarnationStep = 16'h0100;

  tb_peer link_peer;

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  task automatic read_counter(int node, logic [ApbAddrW-1:0] addr, output int value);
    logic [ApbDataW-1:0] data;
    apb_read(node, addr, data);
    value = int'(data);
  endtask

  task automatic read_replays(int node, int peer, output int value);
    apb_write(node, RegCntPeerSel, 32'(peer));
    read_counter(node, RegCntReplay, value);
  endtask

  // A testbench peer takes the place of node 'peer' towards 'node'. Frames from the node to it
  // are handed to the model, and the real node of that number is cut off from the node. The
  // model runs between edges, so that a frame it queues can start at the next edge.
  task automatic start_peer(int node, int peer);
    link_peer = new(node, peer, incarnation[peer] + 16'(PeerIncarnationStep));
    env.sw_divert[node][peer] = 1;
    env.sw_cut[peer][node] = 1;
    fork
      forever begin
        @(negedge clk);
        link_peer.step();
      end
    join_none
  endtask

  task automatic wait_peer_up(int node, int peer, int limit);
    longint unsigned start = env.cycle;
    logic [ApbDataW-1:0] sess;
    do begin
      wait_cycles(20);
      apb_read(node, RegSessUpLo, sess);
      if (env.cycle - start > longint'(limit)) begin
        env.error($sformatf("node%0d session with the peer model not up after %0d cycles", node,
                            limit), 1);
        return;
      end
    end while (!(link_peer.up && sess[peer] === 1'b1));
    env.note($sformatf("node%0d and the peer model are up after %0d cycles", node, env.cycle - start));
  endtask

  // -------------------------------------------------------------------------
  // Frame cut inside its last data slot
  // -------------------------------------------------------------------------

  // The frame reaches MAC RX as one beat with TLAST and a good FCS, its last slot holding 8 of
  // its 32 bytes. The receiver must discard it as truncated, and the sender's replay must be taken.
  task automatic short_slot_case(string label, int sender, int receiver, int kind, tb_txn t);
    int trunc_before;
    int trunc_after;
    int replays_before;
    int replays_after;
    int exec_before = env.count_exec[receiver];
    int cut_before = env.count_short;
    longint unsigned start = env.cycle;
    read_counter(receiver, RegDiscTrunc, trunc_before);
    read_replays(sender, receiver, replays_before);
    env.sw_short_kind = kind;
    env.sw_short_keep = 8;
    env.sw_short[sender][receiver] = 1;
    issue(t);
    wait_idle();
    env.sw_short[sender][receiver] = 0;
    wait_cycles(50);
    read_counter(receiver, RegDiscTrunc, trunc_after);
    read_replays(sender, receiver, replays_after);
    env.note($sformatf("%s: done after %0d cycles, CNT_DISC_TRUNC %0d to %0d, replays %0d to %0d",
                       label, env.cycle - start, trunc_before, trunc_after, replays_before,
                       replays_after));

    if (env.count_short != cut_before + 1) begin
      env.error($sformatf("%s: the switch cut %0d frames, expected one", label,
                          env.count_short - cut_before), 1);
      return;
    end
    if (trunc_after != trunc_before + 1) begin
      env.error($sformatf("%s: node%0d CNT_DISC_TRUNC went from %0d to %0d for one cut frame", label,
                          receiver, trunc_before, trunc_after), 1);
    end
    if (replays_after <= replays_before) begin
      env.error($sformatf("%s: node%0d never replayed the cut frame to node%0d", label, sender,
                          receiver), 1);
    end
    if (t.kind != KindRead && env.count_exec[receiver] != exec_before + 1) begin
      env.error($sformatf("%s: node%0d HBM executed %0d writes and atomics, expected exactly one",
                          label, receiver, env.count_exec[receiver] - exec_before), 1);
    end
    if (t.seen_resp != RespOkay) begin
      env.error($sformatf("%s: %s ended with response %0d", label, t.describe(), t.seen_resp), 1);
    end
  endtask

  task automatic test_short_last_slot();
    sparse_strobes = 0;
    bring_up(0, 1);
    wait_cycles(200);

    // one write of block bytes 0x00 to 0x1F: slot 0, header, mask and one data slot
    short_slot_case("write", 1, 0, int'(ElemWrReq),
                    make_txn(1, KindWrite, fab_addr(0, 'h800), 2, 5, 5, 0, BurstIncr));

    // an 8-byte AtomicLoad ADD at block byte 0x10, so its operand lies past the 8 bytes kept
    short_slot_case("atomic", 1, 0, int'(ElemAtReq),
                    make_txn(1, KindAtomic, fab_addr(0, 'h910), 2, 6, 3, 0, BurstIncr,
                             {AtopLoad, 1'b0, 3'd0}));

    // a 32-byte read answered in a frame of slot 0, header and one data slot
    short_slot_case("read response", 1, 0, int'(ElemRdRsp),
                    make_txn(0, KindRead, fab_addr(1, 'hA00), 2, 7, 5, 0, BurstIncr));
  endtask

  // -------------------------------------------------------------------------
  // Dense response frames
  // -------------------------------------------------------------------------

  // bytes a cycle of 32-byte reads when every response frame holds the given number of answers,
  // capped by the fabric's one request a cycle
  function automatic real dense_answer_rate(int answers);
    real stream = real'(SlotBytes * (1 + 2 * answers));
    real per_cycle = LinkBytesPerCycle * real'(answers) / (stream + real'(FrameOverheadBytes));
    if (per_cycle > 1.0) per_cycle = 1.0;
    return 32.0 * per_cycle;
  endfunction

  // Node 0 reads 32-byte blocks from a peer model with every read tag. The model answers each
  // read at once and packs the answers into response frames as full as they come, up to
  // +answers=N a frame, at the wire's pace. With +answer_wait=W a frame waits up to W cycles to
  // fill. Every whole response frame in order must be taken.
  task automatic test_dense_answers();
    localparam int Parts = 16;
    localparam int ReadsPerPart = 16;
    int answers = (MaxFrameSlots - 1) / 2;
    int answer_wait = 0;
    int warmup = 1000;
    int window = 2500;
    tb_txn live[Parts][$];
    tb_txn sent[$];
    longint unsigned from;
    longint unsigned stop_at;
    longint unsigned moved = 0;
    int frames_before;
    int answered_before;
    int counts[6];
    int gaps;
    real expected;
    real rate;
    real fill;
    real wire_share;
    longint unsigned wire_bytes = 0;
    string label;
    void'($value$plusargs("answers=%d", answers));
    void'($value$plusargs("answer_wait=%d", answer_wait));
    void'($value$plusargs("tput_warmup=%d", warmup));
    void'($value$plusargs("tput_window=%d", window));
    label = $sformatf("dense_answers_%0d", answers);
    sparse_strobes = 0;
    start_peer(0, 1);
    link_peer.max_answers = answers;
    link_peer.fill_wait = answer_wait;

    // session, and one read through it
    issue(make_txn(0, KindRead, fab_addr(1, 'h40), 1, 1, 5, 0, BurstIncr));
    wait_idle();
    wait_peer_up(0, 1, 1000);
    clear_link_counters(0);
    link_peer.count_naks = '{0, 0};
    link_peer.count_replayed = '{0, 0};
    link_peer.count_expiries = '{0, 0};
    frames_before = link_peer.count_sent[1];
    answered_before = link_peer.count_answered;

    for (int part = 0; part < Parts; part++) env.part_rd_cap[0][part] = ReadsPerPart;
    env.wire_rx[0].delete();
    env.wire_log_on = 1;
    from = env.cycle + longint'(warmup);
    stop_at = from + longint'(window);
    while (env.cycle < stop_at) begin
      for (int part = 0; part < Parts; part++) begin
        if (count_live(live[part], 1) < ReadsPerPart) begin
          tb_txn t = sized_txn(0, 1, KindRead, 32, part, part);
          live[part].push_back(t);
          sent.push_back(t);
          issue(t);
        end
      end
      @(posedge clk);
    end
    env.wire_log_on = 0;
    wait_idle();
    wait_cycles(200);

    // share of the node's receive wire that response frames took in the window
    for (int i = 0; i < env.wire_rx[0].size(); i++) begin
      tb_wire_frame f = env.wire_rx[0][i];
      if (f.fclass == ClassRsp && f.cycle >= from && f.cycle < stop_at) begin
        wire_bytes += longint'(f.bytes + FrameOverheadBytes);
      end
    end
    wire_share = real'(wire_bytes) / (LinkBytesPerCycle * real'(window));
    foreach (sent[i]) if (sent[i].done_cycle >= from && sent[i].done_cycle < stop_at) moved += 32;
    rate = real'(moved) / real'(window);
    expected = dense_answer_rate(answers);
    fill = real'(link_peer.count_answered - answered_before)
        / real'(link_peer.count_sent[1] - frames_before - link_peer.count_replayed[1]);
    read_link_counters(0, 1, label, counts);
    read_counter(0, RegDiscSeqGap, gaps);
    $display("PEER %s %s", label, link_peer.summary());
    $display("MEASURE %s_bytes_per_cycle=%.2f spec=%.2f ratio=%.3f answers_per_frame=%.2f rx_wire_share=%.3f response_naks=%0d response_replays=%0d",
             label, rate, expected, rate / expected, fill, wire_share, link_peer.count_naks[1],
             link_peer.count_replayed[1]);

    if (link_peer.count_naks[1] != 0 || counts[4] != 0) begin
      env.error($sformatf("%s: node0 NAKed response frames %0d times (CNT_NAK_TX %0d) on a loss-free link",
                          label, link_peer.count_naks[1], counts[4]), 1);
    end
    if (link_peer.count_replayed[1] != 0) begin
      env.error($sformatf("%s: %0d response frames replayed to node0 on a loss-free link", label,
                          link_peer.count_replayed[1]), 1);
    end
    if (link_peer.count_expiries[1] != 0) begin
      env.error($sformatf("%s: %0d response frames went unacknowledged for a retransmit interval",
                          label, link_peer.count_expiries[1]), 1);
    end
    if (gaps != 0) env.error($sformatf("%s: node0 discarded %0d frames for a sequence gap", label, gaps), 1);
    if (rate < ThroughputFloor * expected) begin
      env.error($sformatf("%s: node0 read %.2f bytes a cycle, below %.0f%% of %.2f", label, rate,
                          100.0 * ThroughputFloor, expected), 1);
    end
    for (int part = 0; part < Parts; part++) env.part_rd_cap[0][part] = -1;
  endtask

  // -------------------------------------------------------------------------
  // Guard row committed behind pending commits
  // -------------------------------------------------------------------------

  // Reads of node 1 wait 1,500 cycles at node 0's HBM. Node 0 then commits partition 2 read-only
  // (row A), partitions 0 and 1 unchanged, and partition 2 read-write again (row C). A write of
  // partition 2 sent 100 cycles after C is in the next request frame, so C must allow it.
  task automatic test_guard_commit_queue();
    localparam int GuardPart = 2;
    localparam int SlowReads = 4;
    localparam int HbmHold = 1500;
    localparam int WriteDelay = 100;
    logic [39:0] span = 40'(NumNodes) * RemoteSourceStride;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] info;
    longint unsigned start;
    longint unsigned commit_c;
    int reads_before;
    tb_txn write;
    sparse_strobes = 0;
    bring_up(0, 1);
    wait_cycles(200);

    env.hbm_slow_rd[0] = SlowReads;
    env.hbm_slow_cycles[0] = HbmHold;
    reads_before = env.count_hbm_rd[0];
    for (int i = 0; i < SlowReads; i++) begin
      issue(make_txn(1, KindRead, fab_addr(0, 'h1000 + 128 * i), GuardPart, i, 7, 0, BurstIncr));
    end
    start = env.cycle;
    while (env.count_hbm_rd[0] < reads_before + SlowReads && env.cycle - start < 2000) begin
      @(posedge clk);
    end
    if (env.count_hbm_rd[0] < reads_before + SlowReads) begin
      env.error("guard_commit_queue: the slow reads never reached node0's HBM", 1);
    end

    // rows A, unchanged 0 and 1, and C
    write_guard_row(0, GuardPart, 40'h0, span - 1, 40'(GuardPart + 1) * HbmPartStride, 1, 0, 0);
    write_guard_row(0, 0, 40'h0, span - 1, 40'(1) * HbmPartStride, 1, 1, 1);
    write_guard_row(0, 1, 40'h0, span - 1, 40'(2) * HbmPartStride, 1, 1, 1);
    write_guard_row(0, GuardPart, 40'h0, span - 1, 40'(GuardPart + 1) * HbmPartStride, 1, 1, 1);
    commit_c = env.cycle;

    wait_cycles(WriteDelay);
    write = make_txn(1, KindWrite, fab_addr(0, 'h3000), GuardPart, 9, 6, 0, BurstIncr);
    issue(write);
    while (!write.b_seen && env.cycle - commit_c < 4 * HbmHold) @(posedge clk);
    env.note($sformatf("guard_commit_queue: write of partition %0d answered %0d after %0d cycles from the commit of row C",
                       GuardPart, write.seen_resp, write.done_cycle - commit_c));
    if (!write.b_seen) begin
      env.error("guard_commit_queue: the write was never answered", 1);
    end else if (write.seen_resp != RespOkay) begin
      env.error($sformatf("guard_commit_queue: write of partition %0d refused with %0d %0d cycles after row C was committed",
                          GuardPart, write.seen_resp, write.accept_cycle - commit_c), 1);
    end
    do apb_read(0, RegGuardCommit, status); while (status[0] !== 1'b0 && env.cycle - commit_c < 4 * HbmHold);
    $display("MEASURE guard_commit_queue_busy_after_row_c=%0d write_after_row_c=%0d", env.cycle - commit_c,
             write.accept_cycle - commit_c);
    wait_idle();

    // nothing may have been logged as a guard violation
    apb_read(0, RegFaultStatus, status);
    for (int i = 0; i < int'(status[7:0]); i++) begin
      apb_read(0, RegFaultInfo, info);
      if (info[27:24] == FaultCodeGuard) begin
        env.error($sformatf("guard_commit_queue: node0 logged a guard violation, FAULT_INFO %08h",
                            info), 1);
      end
      apb_write(0, RegFaultPop, 32'h0);
    end
  endtask

  // -------------------------------------------------------------------------
  // Read header behind writes
  // -------------------------------------------------------------------------

  localparam int BehindPart = 3;

  // write element of slots - 2 data slots at the start of a block, registered with the
  // reference model as a write of the peer that must execute once
  function automatic void add_peer_write(ref tb_peer::slot_q body, input int slots,
                                         input longint unsigned remote, input int tag,
                                         ref tb_txn writes[$]);
    logic [SlotW-1:0] hdr = '0;
    logic [SlotW-1:0] mask = '0;
    int last = (slots - 2) * SlotBytes - 1;
    longint unsigned hbm_lo;
    tb_txn t = new();
    int key = link_peer.peer * MaxParts + BehindPart;
    hdr[3:0] = 4'd2;
    hdr[9:4] = 6'(BehindPart);
    hdr[16:10] = 7'(tag);
    hdr[60:29] = 32'(remote >> 8);
    hdr[68:61] = 8'd0;
    hdr[76:69] = 8'(last);
    body.push_back(link_peer.with_crc(hdr));
    for (int b = 0; b <= last; b++) mask[b] = 1'b1;
    body.push_back(mask);
    void'(env.guard_check(0, BehindPart, KindWrite, remote, remote + last, hbm_lo));
    t.serial = env.serial++;
    t.node = link_peer.peer;
    t.target = 0;
    t.kind = KindWrite;
    t.part = FabUserW'(BehindPart);
    t.exp_resp = RespOkay;
    t.exec_addr = hbm_lo;
    for (int s = 0; s < slots - 2; s++) begin
      logic [SlotW-1:0] data;
      for (int k = 0; k < SlotW / 32; k++) data[k*32+:32] = $urandom();
      for (int k = 0; k < SlotBytes; k++) begin
        longint unsigned hbm = hbm_lo + longint'(s * SlotBytes + k);
        t.exec_bytes[hbm] = data[k*8+:8];
        env.ref_mem[0][hbm] = data[k*8+:8];
      end
      body.push_back(data);
    end
    env.push_exec(0, key, t);
    writes.push_back(t);
  endfunction

  // The peer model sends node 0 a request frame of writes to other blocks and then a 32-byte
  // read whose header sits in slot 'read_slot', with beats back to back. Returns the cycles from
  // the RX beat that carries the read header to ARVALID at HBM, or -1.
  task automatic read_behind_writes(int read_slot, bit many_writes, bit trailing_write,
                                    int frame_index, output int cycles);
    tb_peer::slot_q body;
    tb_txn writes[$];
    logic [SlotW-1:0] read_hdr = '0;
    longint unsigned area = RemoteSourceStride * link_peer.peer + 'h10000 + 'h1000 * frame_index;
    longint unsigned read_remote = area + 'hF00;
    longint unsigned read_hbm;
    longint unsigned from;
    longint unsigned header_beat;
    longint unsigned ar_cycle;
    int left = read_slot - 1;
    int tag = 0;
    int expected_rsp;
    int responses_before = link_peer.responses.size();
    int frame = -1;
    int slots;
    cycles = -1;

    // writes filling slots 1 to read_slot - 1, each of 3 to 10 slots, as few or as many as fit
    while (left > 0) begin
      int take = (left > 10) ? 10 : left;
      if (many_writes) take = (left % 3 == 0 || left < 6) ? 3 + left % 3 : 3;
      if (left - take > 0 && left - take < 3) take = left - 3;
      add_peer_write(body, take, area + 'h100 * tag, tag, writes);
      tag++;
      left -= take;
    end
    read_hdr[3:0] = 4'd1;
    read_hdr[9:4] = 6'(BehindPart);
    read_hdr[26:19] = 8'(frame_index);
    read_hdr[60:29] = 32'(read_remote >> 8);
    read_hdr[76:69] = 8'(SlotBytes - 1);
    body.push_back(link_peer.with_crc(read_hdr));
    if (trailing_write) begin
      add_peer_write(body, 3, area + 'h100 * tag, tag, writes);
      tag++;
    end
    void'(env.guard_check(0, BehindPart, KindRead, read_remote, read_remote + SlotBytes - 1,
                          read_hbm));
    slots = 1 + body.size();
    expected_rsp = writes.size() + 1;

    from = env.cycle;
    link_peer.requests.push_back(body);
    while (link_peer.responses.size() < responses_before + expected_rsp && env.cycle - from < 5000) begin
      @(posedge clk);
    end
    if (link_peer.responses.size() < responses_before + expected_rsp) begin
      env.error($sformatf("read in slot %0d: %0d of %0d answers came back", read_slot,
                          link_peer.responses.size() - responses_before, expected_rsp), 1);
      return;
    end

    // answers: a write response for each write and the read's data
    for (int i = responses_before; i < link_peer.responses.size(); i++) begin
      tb_peer::slot_q answer = link_peer.responses[i];
      logic [SlotW-1:0] hdr = answer[0];
      if (hdr[87:86] != 2'd0) begin
        env.error($sformatf("read in slot %0d: answer of kind %0d with status %0d", read_slot,
                            hdr[3:0], hdr[87:86]), 1);
      end else if (hdr[3:0] == 4'(ElemRdRsp)) begin
        for (int k = 0; k < SlotBytes; k++) begin
          if (answer.size() < 2 || answer[1][k*8+:8] != env.ref_read(0, read_hbm + longint'(k))) begin
            env.error($sformatf("read in slot %0d: read data byte %0d wrong", read_slot, k), 1);
            break;
          end
        end
      end else if (hdr[3:0] != 4'(ElemWrRsp)) begin
        env.error($sformatf("read in slot %0d: answer of kind %0d", read_slot, hdr[3:0]), 1);
      end
    end
    foreach (writes[i]) begin
      if (writes[i].exec_count != 1) begin
        env.error($sformatf("read in slot %0d: write %0d executed %0d times", read_slot, i,
                            writes[i].exec_count), 1);
      end
    end

    // the frame's beats as MAC RX gave them
    for (int i = 0; i < env.log_rx_first[0].size(); i++) begin
      if (env.log_rx_first[0][i] >= from && env.log_rx_class[0][i] == ClassReq) begin
        frame = i;
        break;
      end
    end
    if (frame < 0) begin
      env.error($sformatf("read in slot %0d: request frame not seen at MAC RX", read_slot), 1);
      return;
    end
    if (env.log_rx_last[0][frame] - env.log_rx_first[0][frame] != longint'((slots - 1) / SlotsPerBeat)) begin
      env.error($sformatf("read in slot %0d: frame of %0d slots took %0d cycles at MAC RX", read_slot,
                          slots, env.log_rx_last[0][frame] - env.log_rx_first[0][frame] + 1), 1);
    end
    header_beat = env.log_rx_first[0][frame] + longint'(read_slot / SlotsPerBeat);
    ar_cycle = first_at_or_after(env.log_hbm_ar[0], header_beat);
    if (ar_cycle == 0) begin
      env.error($sformatf("read in slot %0d: no ARVALID at node0's HBM", read_slot), 1);
      return;
    end
    cycles = int'(ar_cycle - header_beat);
  endtask

  // Idle node 0, read header in beat 0 alone and then in every slot of beats 1 to 7, behind the
  // fewest and behind the most writes that fill the slots before it. Half of the frames carry
  // one more write after the read.
  task automatic test_read_behind_writes();
    int worst = 0;
    int late = 0;
    int frame_index = 0;
    string late_list = "";
    sparse_strobes = 0;
    start_peer(0, 1);
    link_peer.reply_due = 1;
    wait_peer_up(0, 1, 10000);
    wait_cycles(100);

    for (int crowded = 0; crowded < 2; crowded++) begin
      for (int read_slot = 1; read_slot < 8 * SlotsPerBeat; read_slot++) begin
        int cycles;
        string label = crowded ? "many" : "few";
        if (read_slot > 1 && read_slot < SlotsPerBeat) continue;
        read_behind_writes(read_slot, crowded, read_slot % 2 == 1 && read_slot > 1, frame_index,
                           cycles);
        frame_index++;
        $display("MEASURE read_behind_%s_writes_slot%0d_beat%0d=%0d", label, read_slot,
                 read_slot / SlotsPerBeat, cycles);
        if (cycles > RxHeaderToArTarget) begin
          late++;
          late_list = {late_list, $sformatf(" slot %0d (beat %0d, %s writes) %0d", read_slot,
                                            read_slot / SlotsPerBeat, label, cycles)};
        end
        if (cycles > worst) worst = cycles;
        wait_cycles(150);
      end
    end
    $display("MEASURE read_behind_writes_worst=%0d target=%0d", worst, RxHeaderToArTarget);
    if (late != 0) begin
      env.error($sformatf("RX read header beat to ARVALID above %0d cycles at%s", RxHeaderToArTarget,
                          late_list), 1);
    end
    $display("PEER read_behind_writes %s", link_peer.summary());
  endtask

  task automatic run_ports_rx(string name);
    case (name)
      "short_last_slot": test_short_last_slot();
      "dense_answers": test_dense_answers();
      "guard_commit_queue": test_guard_commit_queue();
      default: test_read_behind_writes();
    endcase
  endtask
