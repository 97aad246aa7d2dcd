// Test programs for link faults, resets and acknowledgement timing

  localparam logic [ApbAddrW-1:0] RegGuardCommitRd = 16'h180;
  localparam int ResetCycles = 40;
  localparam logic [ApbDataW-1:0] FirstWriteBackoff = 32'd300;
  localparam int SessionWaitCycles = 40000;

  // -------------------------------------------------------------------------
  // Shared stimulus
  // -------------------------------------------------------------------------

  function automatic logic [5:0] random_atop();
    logic [5:0] ops[$];
    for (int op = 0; op < 8; op++) begin
      ops.push_back({AtopStore, 1'b0, 3'(op)});
      ops.push_back({AtopLoad, 1'b0, 3'(op)});
    end
    ops.push_back(AtopSwap);
    ops.push_back(AtopCompare);
    return ops[$urandom_range(ops.size() - 1, 0)];
  endfunction

  // an atomic of the given kind on a word inside the first 64 bytes at offset
  function automatic tb_txn atomic_at(int node, int target, longint unsigned offset, int part,
                                      int id, logic [5:0] atop);
    int size;
    if (atop == AtopCompare) begin
      size = $urandom_range(4, 2);
      offset += ((1 << size) / 2) * $urandom_range(1, 0);
    end else begin
      size = $urandom_range(3, 1);
      offset += (1 << size) * $urandom_range(1, 0);
    end
    return make_txn(node, KindAtomic, fab_addr(target, offset), part, id, size, 0, BurstIncr, atop);
  endfunction

  // random reads and writes among all nodes with an atomic now and then
  task automatic mixed_traffic(int count, int parts[$], int ids[$]);
    int atomic_pct = 8;
    void'($value$plusargs("atomic_pct=%d", atomic_pct));
    for (int i = 0; i < count; i++) begin
      int node = $urandom_range(NumNodes - 1, 0);
      if (node_paused[node]) begin
        wait_cycles(1);
        continue;
      end
      if ($urandom_range(99, 0) < atomic_pct) begin
        int target;
        do target = $urandom_range(NumNodes - 1, 0); while (target == node);
        issue(atomic_at(node, target, 'h200 + 64 * $urandom_range(3, 0),
                        parts[$urandom_range(parts.size() - 1, 0)], 40 + $urandom_range(3, 0),
                        random_atop()));
      end else begin
        issue(random_txn(node, parts, ids));
      end
      if ($urandom_range(7, 0) == 0) wait_cycles($urandom_range(20, 1));
      while (env.aw_q[node].size() + env.ar_q[node].size() > 64) @(posedge clk);
    end
  endtask

  task automatic poll_sessions(int node, int cycles_max);
    longint unsigned start = env.cycle;
    forever begin
      bit all_up = 1;
      for (int n = 0; n < NumNodes; n++) begin
        logic [ApbDataW-1:0] sess;
        if (n == node) continue;
        apb_read(n, RegSessUpLo, sess);
        if (sess[node] !== 1'b1) all_up = 0;
        apb_read(node, RegSessUpLo, sess);
        if (sess[n] !== 1'b1) all_up = 0;
      end
      if (all_up) break;
      if (env.cycle - start > longint'(cycles_max)) begin
        env.error($sformatf("node%0d sessions not up %0d cycles after its reset", node,
                            cycles_max), 1);
        break;
      end
      wait_cycles(100);
    end
    env.note($sformatf("node%0d sessions up again after %0d cycles", node, env.cycle - start));
  endtask

  // -------------------------------------------------------------------------
  // Link faults
  // -------------------------------------------------------------------------

  // random traffic with whatever switch faults the plusargs ask for
  task automatic test_link_faults();
    int count = 500;
    void'($value$plusargs("count=%d", count));
    mixed_traffic(count, '{0, 1, 2, 5}, '{0, 1, 2, 3});
    wait_idle();
    env.note($sformatf("link faults: %0d dropped, %0d corrupted, %0d truncated",
                       env.count_frames_dropped, env.count_frames_corrupted,
                       env.count_frames_truncated));
  endtask

  // request frames with reads end with bad FCS after a stall that lets the reads return from HBM
  task automatic test_early_read_discard();
    int frames = 6;
    int early = 0;
    env.fault_bad_reads = frames;
    env.fault_stall = 300;
    sparse_strobes = 0;
    for (int i = 0; i < 3 * frames; i++) begin
      longint unsigned block = 'h1000 + BlockBytes * $urandom_range(7, 0);
      longint unsigned other = 'h3000 + BlockBytes * $urandom_range(7, 0);
      int part = 2 + i % 2;
      // one frame: reads of lines no write holds (these issue early), a write, reads behind it
      // on its lines (these wait for its B), and a second write
      for (int k = 0; k < 4; k++) begin
        issue(make_txn(0, KindRead, fab_addr(1, other + 64 * k), part, 8 + k, 6, 0, BurstIncr));
      end
      // let the reads lead the frame
      wait_cycles(4);
      issue(make_txn(0, KindWrite, fab_addr(1, block), part, 1, 7, 1, BurstIncr));
      issue(make_txn(0, KindRead, fab_addr(1, block + 64), part, 12, 6, 0, BurstIncr));
      issue(make_txn(0, KindWrite, fab_addr(1, block + 128), part, 2, 5, 1, BurstIncr));
      issue(make_txn(0, KindRead, fab_addr(1, block + 128), part, 13, 5, 1, BurstIncr));
      if (i % 3 == 2) issue(atomic_at(0, 1, block + 192, part, 20, random_atop()));
      wait_idle();
    end
    wait_idle();
    if (env.count_targeted < frames) begin
      env.error($sformatf("only %0d of %0d request frames with reads were faulted",
                          env.count_targeted, frames), 1);
    end
    foreach (env.targeted_last[i]) begin
      int node = env.targeted_node[i];
      for (int k = 0; k < env.log_hbm_ar[node].size(); k++) begin
        if (env.log_hbm_ar[node][k] >= env.targeted_first[i]
            && env.log_hbm_ar[node][k] < env.targeted_last[i]) begin
          early++;
        end
      end
    end
    $display("MEASURE early_reads_before_bad_fcs=%0d frames=%0d", early, env.targeted_last.size());
    if (early == 0) env.error("no read reached HBM before the end of a faulted frame", 1);
  endtask

  // request frames cut inside the data of a write
  task automatic test_cut_write();
    int frames = 8;
    env.fault_cut_writes = frames;
    for (int i = 0; i < 4 * frames; i++) begin
      int node = i % 2;
      int target = 1 - node;
      longint unsigned block = 'h2000 + BlockBytes * $urandom_range(7, 0);
      int part = 4 + i % 3;
      issue(make_txn(node, KindWrite, fab_addr(target, block), part, 1, 7, 1, BurstIncr));
      issue(make_txn(node, KindWrite, fab_addr(target, block + 32 * $urandom_range(3, 0)), part, 1,
                     5, $urandom_range(3, 0), BurstIncr));
      issue(make_txn(node, KindRead, fab_addr(target, block), part, 2, 7, 1, BurstIncr));
      if (i % 4 == 0) issue(atomic_at(node, target, block + 64, part, 30, random_atop()));
      if (i % 2 == 0) wait_idle();
    end
    wait_idle();
    if (env.count_targeted < frames) begin
      env.error($sformatf("only %0d of %0d request frames with writes were cut",
                          env.count_targeted, frames), 1);
    end
  endtask

  // -------------------------------------------------------------------------
  // Resets
  // -------------------------------------------------------------------------

  // reset one node with every input forced active, then offer a transfer on every port in the
  // first cycle after reset; software then configures it with a new incarnation
  task automatic reset_node(int node, bit edges, bit first_write = 0);
    logic [ApbDataW-1:0] data;
    int other = (node + 1) % NumNodes;
    tb_txn first_rd;
    tb_txn first_wr;

    node_paused[node] = 1;
    env.loss_ok[node] = 1;
    env.open_to_failure(node);
    @(negedge clk);
    rst_n[node] = 1'b0;
    env.node_in_reset[node] = 1;
    env.abandon_node(node);
    env.note($sformatf("node%0d reset", node));
    poke[node] = edges;
    repeat (ResetCycles) @(negedge clk);

    // first cycle: fabric read and write (DECERR, no windows yet), APB read of ID, a waiting
    // frame on MAC RX (dropped, link off) and stray HBM responses
    if (edges) begin
      first_rd = make_txn(node, KindRead, fab_addr(other, 'h100), 1, 7, 6, 0, BurstIncr);
      first_wr = make_txn(node, KindWrite, fab_addr(other, 'h180), 1, 7, 6, 0, BurstIncr);
      env.first_ar[node].push_back(first_rd);
      env.first_aw[node].push_back(first_wr);
      env.first_rx[node] = 1;
      env.first_hbm[node] = $test$plusargs("hbm_stray");
      apb_req[node] = '0;
      apb_req[node].psel = 1'b1;
      apb_req[node].paddr = first_write ? RegBusyBackoff : RegId;
      apb_req[node].pwrite = first_write;
      apb_req[node].pwdata = FirstWriteBackoff;
      apb_req[node].pstrb = first_write ? '1 : '0;
    end
    poke[node] = 1'b0;
    rst_n[node] = 1'b1;
    env.node_in_reset[node] = 0;
    if (edges) begin
      @(posedge clk);
      #0.1 apb_req[node].penable = 1'b1;
      @(posedge clk);
      if (first_write && (apb_rsp[node].pready !== 1'b1 || apb_rsp[node].pslverr !== 1'b0)) begin
        env.error($sformatf("node%0d APB write of BUSY_BACKOFF in the first cycle after reset: PREADY=%b PSLVERR=%b",
                            node, apb_rsp[node].pready, apb_rsp[node].pslverr));
      end
      if (!first_write && (apb_rsp[node].pready !== 1'b1 || apb_rsp[node].prdata !== BlockId
          || apb_rsp[node].pslverr !== 1'b0)) begin
        env.error($sformatf("node%0d APB read of ID in the first cycle after reset: PREADY=%b PRDATA=%08h",
                            node, apb_rsp[node].pready, apb_rsp[node].prdata));
      end
      #0.1 apb_req[node] = '0;
      env.first_rx[node] = 0;
      env.first_hbm[node] = 0;
      if (first_write) begin
        apb_read(node, RegBusyBackoff, data);
        if (data !== FirstWriteBackoff) begin
          env.error($sformatf("node%0d BUSY_BACKOFF reads %08h after its write in the first cycle",
                              node, data));
        end
        apb_write(node, RegBusyBackoff, 32'd256);
      end
      while (env.open_count[node] != 0 || env.presented[node] != 0) @(posedge clk);
      if (first_rd.exp_resp != RespDecErr || first_wr.exp_resp != RespDecErr) begin
        env.error($sformatf("node%0d first-cycle requests predicted %0d and %0d", node,
                            first_rd.exp_resp, first_wr.exp_resp));
      end
      env.decerr_log[node].delete();
      apb_read(node, RegFaultStatus, data);
      if (data[7:0] != 8'd2) begin
        env.error($sformatf("node%0d FAULT_STATUS=%08h after two first-cycle DECERRs", node, data));
      end
      for (int i = 0; i < 2; i++) apb_write(node, RegFaultPop, 32'h0);
    end

    incarnation[node] += 16'd1;
    configure_node(node);
    node_paused[node] = 0;

    // Recovery is promised only for a pair with a request waiting, so each pair gets a read each way.
    for (int n = 0; n < NumNodes; n++) begin
      if (n == node) continue;
      issue(make_txn(node, KindRead, fab_addr(n, 'h40), 1, 9, 6, 0, BurstIncr));
      issue(make_txn(n, KindRead, fab_addr(node, 'h40), 1, 9, 6, 0, BurstIncr));
    end
    poll_sessions(node, SessionWaitCycles);
  endtask

  // node 2 resets under traffic among all three nodes
  task automatic test_reset_mid();
    int parts[$] = '{0, 1, 2, 5};
    int ids[$] = '{0, 1, 2, 3};
    e2e_timeout = 20000;
    fork
      mixed_traffic(600, parts, ids);
      begin
        wait_cycles(4000);
        reset_node(2, 0);
        // requests accepted from here on must succeed
        env.loss_ok[2] = 0;
      end
    join
    wait_idle();
    // traffic after the reset, with no software action at the peers
    env.loss_ok[2] = 0;
    mixed_traffic(200, parts, ids);
    wait_idle();
  endtask

  // each node in turn: inputs forced during its reset, a transfer on every port in the first
  // cycle after it, then traffic resumes
  task automatic test_reset_edges();
    int parts[$] = '{1, 3};
    int ids[$] = '{0, 1, 2};
    e2e_timeout = 20000;
    for (int node = 0; node < NumNodes; node++) begin
      fork
        mixed_traffic(120, parts, ids);
        begin
          wait_cycles(800);
          reset_node(node, 1);
        end
      join
      wait_idle();
      env.loss_ok[node] = 0;
      mixed_traffic(60, parts, ids);
      wait_idle();
      $display("MEASURE node%0d_stray_hbm_responses_taken=%0d", node, env.count_stray_taken[node]);
    end
  endtask

  // Each node in turn resets under traffic in a cycle in which it is inside a frame on both MAC
  // streams, so both frames are cut. In the first cycle after reset the APB transfer is a write.
  task automatic test_reset_mid_frame();
    int parts[$] = '{1, 3, 4};
    int ids[$] = '{0, 1, 2, 3};
    e2e_timeout = 20000;
    for (int node = 0; node < NumNodes; node++) begin
      bit hit = 0;

      // a round whose traffic drains before both streams are inside a frame gets another one
      for (int round = 0; round < 4 && !hit; round++) begin
        bit tx_open = 0;
        bit rx_open = 0;
        bit w_open = 0;
        fork
          mixed_traffic(400, parts, ids);
          begin
            longint unsigned start;
            wait_cycles(600);
            start = env.cycle;
            while (!(tx_open && rx_open) && env.outstanding() != 0) begin
              @(posedge clk);
              if (mac_tx_req[node].tvalid && mac_tx_rsp[node].tready) tx_open = !mac_tx_req[node].t.last;
              if (mac_rx_req[node].tvalid && mac_rx_rsp[node].tready) rx_open = !mac_rx_req[node].t.last;
              if (fab_req[node].w_valid && fab_rsp[node].w_ready) w_open = !fab_req[node].w.last;
            end
            $display("MEASURE node%0d_round%0d_reset_inside_frames=%0d after_cycles=%0d w_burst_open=%0d",
                     node, round, tx_open && rx_open, env.cycle - start, w_open);
            if (tx_open && rx_open) begin
              hit = 1;
              reset_node(node, 1, 1);
            end
          end
        join
        wait_idle();
      end
      if (!hit) begin
        env.error($sformatf("node%0d was never inside a frame on both MAC streams at once", node), 1);
      end
      env.loss_ok[node] = 0;
      mixed_traffic(60, parts, ids);
      wait_idle();
    end
  endtask

  // -------------------------------------------------------------------------
  // Acknowledgement timing
  // -------------------------------------------------------------------------

  localparam int AckDueCycles = 16;

  // a comes before b as a sequence number
  function automatic bit serial_older(int a, int b);
    int mask = (1 << TbSeqW) - 1;
    int diff = (b - a) & mask;
    return diff != 0 && diff < (1 << (TbSeqW - 1));
  endfunction

  // sequenced frames of one class (-1: both) that a node started in a cycle range and that go
  // back in their stream
  function automatic int count_replays(int node, longint unsigned from, longint unsigned to,
                                       int only_class = -1);
    int next[NumNodes][2];
    int replays = 0;
    for (int n = 0; n < NumNodes; n++) next[n] = '{-1, -1};
    for (int k = 0; k < env.wire_frames[node].size(); k++) begin
      tb_wire_frame f = env.wire_frames[node][k];
      int c = int'(f.fclass);
      if (c > 1) continue;
      if (next[f.dst][c] >= 0 && serial_older(f.seq, next[f.dst][c])) begin
        if (f.cycle >= from && f.cycle < to && (only_class < 0 || only_class == c)) replays++;
      end else begin
        next[f.dst][c] = (f.seq + 1) & ((1 << TbSeqW) - 1);
      end
    end
    return replays;
  endfunction

  // flags the response frames of a node that go back in their stream as replays too (the wire
  // monitor flags request frames only)
  function automatic void mark_replays(int node);
    int next[NumNodes];
    for (int n = 0; n < NumNodes; n++) next[n] = -1;
    for (int k = 0; k < env.wire_frames[node].size(); k++) begin
      tb_wire_frame f = env.wire_frames[node][k];
      if (f.fclass != ClassRsp) continue;
      if (next[f.dst] >= 0 && serial_older(f.seq, next[f.dst])) f.replay = 1;
      else next[f.dst] = (f.seq + 1) & ((1 << TbSeqW) - 1);
    end
  endfunction

  // requests from one node to one peer of random form, as fast as the fabric takes them
  task automatic ack_load(int node, int peer, int count, int parts[$]);
    for (int i = 0; i < count; i++) begin
      longint unsigned offset;
      int size;
      int len;
      logic [1:0] burst;
      random_shape(hot_bytes, offset, size, len, burst);
      issue(make_txn(node, ($urandom_range(1, 0) == 0) ? KindRead : KindWrite, fab_addr(peer, offset),
                     parts[$urandom_range(parts.size() - 1, 0)], $urandom_range(3, 0), size, len,
                     burst));
      if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(12, 1));
      while (env.aw_q[node].size() + env.ar_q[node].size() > 12) @(posedge clk);
    end
  endtask

  // Every sequenced frame that node b takes from node a, or gets again as a duplicate, must be
  // answered in a frame from b to a that starts after its last beat and no later than the first
  // frame b starts more than AckDueCycles after it. A gap is not checked here because it is NAKed
  // once only. Frames ending before split count as phase 0, the rest as phase 1.
  function automatic void check_acks(int a, int b, longint unsigned split, ref int checked[2],
                                     ref int missed[2], ref int worst[2]);
    int expected[2] = '{-1, -1};
    int base = 0;
    for (int k = 0; k < env.wire_rx[b].size(); k++) begin
      tb_wire_frame f = env.wire_rx[b][k];
      int c = int'(f.fclass);
      int phase = (f.end_cycle < split) ? 0 : 1;
      bit duplicate;
      longint unsigned due = 0;
      longint unsigned answered = 0;
      bit taken = 0;
      tb_wire_frame late;
      if (f.src != a || c > 1 || f.bad) continue;
      if (expected[c] < 0) expected[c] = f.seq;
      if (serial_older(expected[c], f.seq)) continue;
      duplicate = serial_older(f.seq, expected[c]);
      while (base < env.wire_frames[b].size() && env.wire_frames[b][base].cycle <= f.end_cycle) begin
        base++;
      end

      for (int m = base; m < env.wire_frames[b].size(); m++) begin
        if (env.wire_frames[b][m].cycle > f.end_cycle + AckDueCycles) begin
          due = env.wire_frames[b][m].cycle;
          late = env.wire_frames[b][m];
          break;
        end
      end

      // the first answer that covers the frame, in time or not, also tells whether b took it
      for (int m = base; m < env.wire_frames[b].size(); m++) begin
        tb_wire_frame g = env.wire_frames[b][m];
        ack_kind_e kind = c ? g.rsp_ack_kind : g.req_ack_kind;
        int number = c ? g.rsp_ack_seq : g.req_ack_seq;
        if (g.cycle <= f.end_cycle || g.dst != a || kind == AckNone) continue;
        if (serial_older(f.seq, number)) begin
          answered = g.cycle;
          taken = 1;
          break;
        end
        if (!duplicate && kind == AckBusy && number == f.seq) begin
          answered = g.cycle;
          break;
        end
      end
      if (taken && !duplicate) expected[c] = (f.seq + 1) & ((1 << TbSeqW) - 1);

      checked[phase]++;
      if (answered == 0 || (due != 0 && answered > due)) begin
        missed[phase]++;
        env.error($sformatf(
                  "node%0d %s frame %0d%s from node%0d ended at %0d: answered at %0d, but node%0d started a frame to node%0d (%s%s) at %0d without it",
                  b, c ? "response" : "request", f.seq, duplicate ? " (duplicate)" : "", a,
                  f.end_cycle, answered, b, late == null ? -1 : late.dst,
                  late == null ? "none" : late.fclass.name(),
                  (late != null && late.replay) ? ", replay" : "", due));
      end
      if (answered != 0 && int'(answered - f.end_cycle) > worst[phase]) begin
        worst[phase] = int'(answered - f.end_cycle);
      end
    end
  endfunction

  // The acknowledgement that node b sends node a for one class never goes back, in new frames or
  // in replays, which regenerate slot 0. Returns the number of frames that went back.
  function automatic int check_ack_order(int a, int b);
    int last[2] = '{-1, -1};
    int back = 0;
    for (int m = 0; m < env.wire_frames[b].size(); m++) begin
      tb_wire_frame g = env.wire_frames[b][m];
      if (g.dst != a) continue;
      for (int c = 0; c < 2; c++) begin
        ack_kind_e kind = c ? g.rsp_ack_kind : g.req_ack_kind;
        int number = c ? g.rsp_ack_seq : g.req_ack_seq;
        if (kind == AckNone) continue;
        if (last[c] >= 0 && serial_older(number, last[c])) begin
          back++;
          env.error($sformatf("node%0d %s acknowledgement to node%0d went back from %0d to %0d in a %s%s frame at %0d",
                              b, c ? "response" : "request", a, last[c], number, g.fclass.name(),
                              g.replay ? " replayed" : "", g.cycle));
        end else begin
          last[c] = number;
        end
      end
    end
    return back;
  endfunction

  // Node 1 takes frames from nodes 0 and 2 and sends frames to both, so the next frame to start
  // often goes to the other peer. The switch delivers some of node 0's request frames twice. In
  // the second phase it also drops frames, so streams replay while acknowledgements fall due.
  task automatic test_ack_sent_cycle();
    int count = 300;
    int drop = 15;
    longint unsigned split;
    int checked[2] = '{0, 0};
    int missed[2] = '{0, 0};
    int worst[2] = '{0, 0};
    int replays = 0;
    int back = 0;
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("ack_drop=%d", drop));
    bring_up(0, 1);
    bring_up(1, 2);
    env.sw_dup_req[0][1] = 100;
    env.sw_dup_delay = 40;
    for (int n = 0; n < NumNodes; n++) begin
      env.wire_frames[n].delete();
      env.wire_rx[n].delete();
    end
    env.wire_log_on = 1;

    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) begin
        split = env.cycle;
        env.sw_drop = drop;
      end
      fork
        ack_load(0, 1, count, '{1, 2});
        ack_load(1, 0, count / 2, '{3});
        ack_load(1, 2, count / 2, '{4});
        ack_load(2, 1, count / 2, '{5});
      join
      wait_idle();
    end
    env.sw_drop = 0;
    env.sw_dup_req[0][1] = 0;
    wait_cycles(200);
    env.wire_log_on = 0;

    for (int b = 0; b < NumNodes; b++) begin
      mark_replays(b);
      for (int a = 0; a < NumNodes; a++) begin
        if (a == b) continue;
        check_acks(a, b, split, checked, missed, worst);
        back += check_ack_order(a, b);
      end
      replays += count_replays(b, split, env.cycle);
    end
    for (int phase = 0; phase < 2; phase++) begin
      $display("MEASURE ack_%s_worst_cycles=%0d frames=%0d late=%0d", phase ? "replay" : "load",
               worst[phase], checked[phase], missed[phase]);
    end
    $display("MEASURE ack_replayed_frames=%0d duplicates_delivered=%0d dropped=%0d went_back=%0d",
             replays, env.copy_end[1].size(), env.count_frames_dropped, back);
    if (checked[0] == 0 || checked[1] == 0) env.error("no frame was checked in one of the phases", 1);
    if (env.copy_end[1].size() == 0) env.error("no request frame was delivered twice", 1);
    if (replays == 0) env.error("no frame was replayed while acknowledgements were checked", 1);
    if (missed[0] + missed[1] != 0) begin
      env.error($sformatf("%0d acknowledgements left after the first frame due to carry them",
                          missed[0] + missed[1]), 1);
    end
  endtask
