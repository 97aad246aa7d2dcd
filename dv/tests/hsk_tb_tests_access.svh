// Test programs for guard revocation, ordering, atomics and shaping registers

  localparam logic [ApbAddrW-1:0] RegAclReadLo = 16'h300;
  localparam logic [ApbAddrW-1:0] RegAclReadHi = 16'h304;
  localparam logic [ApbAddrW-1:0] RegAclWriteLo = 16'h308;
  localparam logic [ApbAddrW-1:0] RegAclWriteHi = 16'h30C;
  localparam logic [ApbAddrW-1:0] RegAclAtomicLo = 16'h310;
  localparam logic [ApbAddrW-1:0] RegAclAtomicHi = 16'h314;
  localparam logic [ApbAddrW-1:0] RegAclCommit = 16'h318;
  localparam logic [ApbAddrW-1:0] RegBucketRate = 16'h340;
  localparam logic [ApbAddrW-1:0] RegBucketBurst = 16'h344;
  localparam logic [ApbAddrW-1:0] RegDrrQuantum = 16'h348;
  localparam logic [ApbAddrW-1:0] RegBucketCommit = 16'h34C;
  localparam logic [ApbAddrW-1:0] RegTagCapRd = 16'h380;
  localparam logic [ApbAddrW-1:0] RegTagCapWr = 16'h384;
  localparam logic [ApbAddrW-1:0] RegTagCapCommit = 16'h388;
  localparam logic [3:0] FaultCodeAcl = 4'd2;
  localparam logic [3:0] FaultCodeGuard = 4'd3;
  localparam int BusyPollLimit = 40000;

  // -------------------------------------------------------------------------
  // Guard revocation
  // -------------------------------------------------------------------------

  function automatic tb_txn random_txn_to(int node, int target, int parts[$], int ids[$]);
    longint unsigned offset;
    int size;
    int len;
    logic [1:0] burst;
    random_shape(hot_bytes, offset, size, len, burst);
    return make_txn(node, ($urandom_range(1, 0) != 0) ? KindWrite : KindRead, fab_addr(target, offset),
                    parts[$urandom_range(parts.size() - 1, 0)], ids[$urandom_range(ids.size() - 1, 0)],
                    size, len, burst);
  endfunction

  // stage a new row, keep the old one in the model until BUSY clears
  task automatic begin_guard_change(int node, int part);
    env.note($sformatf("node%0d guard row of partition %0d changes", node, part));
    for (int w = 0; w < GuardWindows; w++) env.guard_old[node][part][w] = env.guard_row[node][part][w];
    env.guard_moving[node][part] = 1;
    for (int n = 0; n < NumNodes; n++) begin
      int id;
      if (env.exp_r[n].first(id)) begin
        do for (int i = 0; i < env.exp_r[n][id].size(); i++) begin
          tb_txn t = env.exp_r[n][id][i];
          if (t.target == node && t.part == part) begin
            t.may_fail = 1;
            env.mark_loose(t);
          end
        end while (env.exp_r[n].next(id));
      end
      if (env.exp_b[n].first(id)) begin
        do for (int i = 0; i < env.exp_b[n][id].size(); i++) begin
          tb_txn t = env.exp_b[n][id][i];
          if (t.target == node && t.part == part) begin
            t.may_fail = 1;
            env.mark_loose(t);
          end
        end while (env.exp_b[n].next(id));
      end
    end
  endtask

  task automatic wait_guard_busy(int node, int part);
    logic [ApbDataW-1:0] data;
    longint unsigned start = env.cycle;
    int polls = 0;
    do begin
      apb_read(node, RegGuardCommit, data);
      polls++;
      if (polls == 1 && data[13:8] != 6'(part)) begin
        env.error($sformatf("node%0d GUARD_COMMIT=%08h, last partition should be %0d", node, data,
                            part));
      end
      if (env.cycle - start > BusyPollLimit) begin
        env.error($sformatf("node%0d GUARD_COMMIT.BUSY still set after %0d cycles", node,
                            BusyPollLimit), 1);
        break;
      end
    end while (data[0] !== 1'b0);
    $display("MEASURE guard_commit_busy_cycles_p%0d=%0d polls=%0d", part, env.cycle - start, polls);
    env.guard_moving[node][part] = 0;
  endtask

  task automatic commit_empty_guard_row(int node, int part);
    apb_write(node, RegGuardCtrl, 32'h0);
    apb_write(node, RegGuardCommit, 32'(part));
    for (int w = 0; w < GuardWindows; w++) env.guard_row[node][part][w] = '0;
  endtask

  // guard rows at node 2 change under traffic from nodes 0 and 1: partition 4 becomes read-only,
  // partition 5 loses every window
  task automatic test_guard_revoke();
    int parts[$] = '{4, 5, 6};
    int ids[$] = '{0, 1, 2, 3};
    logic [39:0] span = 40'(NumNodes) * RemoteSourceStride;
    logic [ApbDataW-1:0] status;
    int refused = 0;
    tb_txn sent[$];
    int atomic_pct = 10;
    void'($value$plusargs("atomic_pct=%d", atomic_pct));
    fork
      for (int i = 0; i < 700; i++) begin
        int node = $urandom_range(1, 0);
        tb_txn t;
        if ($urandom_range(99, 0) < atomic_pct) begin
          t = atomic_at(node, 2, 'h200 + 64 * $urandom_range(3, 0), parts[$urandom_range(2, 0)],
                        40 + $urandom_range(3, 0), random_atop());
        end else begin
          t = random_txn_to(node, 2, parts, ids);
        end
        sent.push_back(t);
        issue(t);
        if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(30, 1));
        while (env.aw_q[node].size() + env.ar_q[node].size() > 32) @(posedge clk);
      end
      begin
        wait_cycles(3000);
        begin_guard_change(2, 4);
        write_guard_row(2, 4, 40'h0, span - 1, 40'(4 + 1) * HbmPartStride, 1, 0, 0);
        wait_guard_busy(2, 4);
        wait_cycles(2000);
        begin_guard_change(2, 5);
        commit_empty_guard_row(2, 5);
        wait_guard_busy(2, 5);
      end
    join
    wait_idle();

    // every guard refusal at node 2 left one fault entry there
    foreach (sent[i]) begin
      if (sent[i].target == 2 && sent[i].seen_resp == RespSlvErr) refused++;
    end
    apb_read(2, RegFaultStatus, status);
    $display("MEASURE guard_refusals=%0d fault_entries=%0d overflow=%0d", refused, status[7:0],
             status[31:16]);
    if (int'(status[7:0]) + int'(status[31:16]) != refused) begin
      env.error($sformatf("node2 FAULT_STATUS=%08h after %0d guard refusals", status, refused), 1);
    end
    for (int i = 0; i < int'(status[7:0]); i++) begin
      logic [ApbDataW-1:0] info;
      apb_read(2, RegFaultInfo, info);
      if (info[27:24] != FaultCodeGuard || !(info[13:8] inside {6'd4, 6'd5})
          || !(info[21:16] inside {6'd0, 6'd1})) begin
        env.error($sformatf("node2 fault entry %0d INFO=%08h is not a guard refusal of partition 4 or 5 from node 0 or 1",
                            i, info));
      end
      apb_write(2, RegFaultPop, 32'h0);
    end
  endtask

  // -------------------------------------------------------------------------
  // Guard commits with accesses in flight
  // -------------------------------------------------------------------------

  // HBM accesses of one node as seen at its port, answered when their last R beat or B is taken
  typedef struct {
    int part;
    bit is_write;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned issued;
    longint unsigned answered;
  } hbm_seen_t;

  hbm_seen_t hbm_seen[$];
  int hbm_seen_rd[int][$];
  int hbm_seen_wr[int][$];

  task automatic watch_hbm(int node);
    forever begin
      @(posedge clk);
      if (hbm_req[node].ar_valid && hbm_rsp[node].ar_ready) begin
        hbm_seen_t s;
        s.part = int'(hbm_req[node].ar.user[PartW-1:0]);
        s.is_write = 0;
        s.lo = longint'(hbm_req[node].ar.addr);
        s.hi = s.lo + (longint'(hbm_req[node].ar.len) + 1) * LineBytes - 1;
        s.issued = env.cycle;
        s.answered = 0;
        hbm_seen.push_back(s);
        hbm_seen_rd[int'(hbm_req[node].ar.id)].push_back(hbm_seen.size() - 1);
      end
      if (hbm_req[node].aw_valid && hbm_rsp[node].aw_ready) begin
        hbm_seen_t s;
        s.part = int'(hbm_req[node].aw.user[PartW-1:0]);
        s.is_write = 1;
        s.lo = longint'(hbm_req[node].aw.addr);
        s.hi = s.lo + (longint'(hbm_req[node].aw.len) + 1) * LineBytes - 1;
        s.issued = env.cycle;
        s.answered = 0;
        hbm_seen.push_back(s);
        hbm_seen_wr[int'(hbm_req[node].aw.id)].push_back(hbm_seen.size() - 1);
      end
      if (hbm_rsp[node].r_valid && hbm_req[node].r_ready && hbm_rsp[node].r.last) begin
        int id = int'(hbm_rsp[node].r.id);
        if (hbm_seen_rd.exists(id) && hbm_seen_rd[id].size() != 0) begin
          hbm_seen[hbm_seen_rd[id].pop_front()].answered = env.cycle;
        end
      end
      if (hbm_rsp[node].b_valid && hbm_req[node].b_ready) begin
        int id = int'(hbm_rsp[node].b.id);
        if (hbm_seen_wr.exists(id) && hbm_seen_wr[id].size() != 0) begin
          hbm_seen[hbm_seen_wr[id].pop_front()].answered = env.cycle;
        end
      end
    end
  endtask

  function automatic int hbm_open(int part, bit is_write);
    int count = 0;
    foreach (hbm_seen[i]) begin
      if (hbm_seen[i].part == part && hbm_seen[i].is_write == is_write && hbm_seen[i].answered == 0)
        count++;
    end
    return count;
  endfunction

  // the access lies in a relocated window of the row that permits its kind
  function automatic bit in_guard_row(int node, int part, bit is_write, longint unsigned lo,
                                      longint unsigned hi);
    for (int w = 0; w < GuardWindows; w++) begin
      guard_win_t win = env.guard_row[node][part][w];
      longint unsigned win_lo = longint'(win.reloc) << WinShift;
      longint unsigned win_hi = win_lo + ((longint'(win.limit) - longint'(win.base) + 1) << WinShift) - 1;
      bit permit = is_write ? win.perm_write : win.perm_read;
      if (win.valid && permit && lo >= win_lo && hi <= win_hi) return 1;
    end
    return 0;
  endfunction

  // the current row of the target refuses the request
  function automatic bit guard_refuses(tb_txn t, int target);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned remote;
    longint unsigned hbm_lo;
    int peer;
    burst_range(t.addr, t.len, t.size, t.burst, lo, hi);
    if (!env.fab_lookup(t.node, lo, peer, remote) || peer != target) return 0;
    return !env.guard_check(target, int'(t.part), t.kind, remote, remote + (hi - lo), hbm_lo);
  endfunction

  // requests to the target in a partition that are open and predicted refused
  function automatic int open_refused(int target, int part);
    int count = 0;
    for (int n = 0; n < NumNodes; n++) begin
      int id;
      if (env.exp_r[n].first(id)) begin
        do for (int i = 0; i < env.exp_r[n][id].size(); i++) begin
          tb_txn t = env.exp_r[n][id][i];
          if (t.target == target && t.part == part && t.exp_resp == RespSlvErr) count++;
        end while (env.exp_r[n].next(id));
      end
      if (env.exp_b[n].first(id)) begin
        do for (int i = 0; i < env.exp_b[n][id].size(); i++) begin
          tb_txn t = env.exp_b[n][id][i];
          if (t.target == target && t.part == part && t.exp_resp == RespSlvErr) count++;
        end while (env.exp_b[n].next(id));
      end
    end
    return count;
  endfunction

  int commit_cycle[MaxParts];
  int commit_reads[MaxParts];
  int commit_writes[MaxParts];

  // Stage a row in window 0 (the rest invalid), wait until the partition has a read open at HBM,
  // and a write if its row allows writes, then commit it. An empty row has valid = 0.
  task automatic commit_in_flight(int node, int part, bit valid, logic [39:0] last_byte, bit write);
    logic [39:0] reloc = 40'(part + 1) * HbmPartStride;
    longint unsigned start = env.cycle;
    bit need_write = env.guard_row[node][part][0].perm_write;
    guard_win_t win;
    begin_guard_change(node, part);

    // a request checked before the commit below can still meet the new row at the target
    win = '0;
    win.valid = valid;
    win.perm_read = valid;
    win.perm_write = valid && write;
    win.limit = last_byte[39:12];
    win.reloc = reloc[39:12];
    env.guard_new[node][part][0] = win;
    for (int w = 1; w < GuardWindows; w++) env.guard_new[node][part][w] = '0;
    env.guard_staged[node][part] = 1;
    apb_write(node, RegGuardBase, 32'h0);
    apb_write(node, RegGuardLimit, {4'h0, last_byte[39:12]});
    apb_write(node, RegGuardReloc, {4'h0, reloc[39:12]});
    apb_write(node, RegGuardCtrl, {29'h0, write, 1'b1, valid});
    while (hbm_open(part, 0) == 0 || (need_write && hbm_open(part, 1) == 0)) begin
      @(posedge clk);
      if (env.cycle - start > 4000) begin
        env.error($sformatf("node%0d partition %0d had no access open at HBM to commit under",
                            node, part), 1);
        break;
      end
    end
    apb_write(node, RegGuardCommit, 32'(part));
    commit_cycle[part] = int'(env.cycle);
    commit_reads[part] = hbm_open(part, 0);
    commit_writes[part] = hbm_open(part, 1);
    $display("MEASURE guard_commit_p%0d_open_reads=%0d open_writes=%0d", part, commit_reads[part],
             commit_writes[part]);
    for (int w = 0; w < GuardWindows; w++) begin
      env.guard_row[node][part][w] = env.guard_new[node][part][w];
    end
    env.guard_staged[node][part] = 0;
  endtask

  // Poll GUARD_COMMIT until BUSY reads 0. Then no access at HBM that was open at its commit may
  // still be open, and every access still open must lie in the new row.
  task automatic wait_commits_done(int node, int parts[$]);
    logic [ApbDataW-1:0] data;
    longint unsigned start = env.cycle;
    longint unsigned done;
    do begin
      apb_read(node, RegGuardCommit, data);
      if (env.cycle - start > BusyPollLimit) begin
        env.error($sformatf("node%0d GUARD_COMMIT.BUSY still set after %0d cycles", node,
                            BusyPollLimit), 1);
        break;
      end
    end while (data[0] !== 1'b0);
    done = env.cycle;
    if (int'(data[13:8]) != parts[$]) begin
      env.error($sformatf("node%0d GUARD_COMMIT=%08h, last partition should be %0d", node, data,
                          parts[$]));
    end

    // let the port watcher take the handshakes of the read cycle
    @(posedge clk);
    foreach (parts[k]) begin
      int part = parts[k];
      int early = 0;
      int outside = 0;
      foreach (hbm_seen[i]) begin
        hbm_seen_t s = hbm_seen[i];
        if (s.part != part || (s.answered != 0 && s.answered <= done)) continue;
        if (s.issued <= longint'(commit_cycle[part])) early++;
        else if (!in_guard_row(node, part, s.is_write, s.lo, s.hi)) outside++;
      end
      $display("MEASURE guard_commit_p%0d_busy_cycles=%0d", part, done - commit_cycle[part]);
      if (early != 0 || outside != 0) begin
        env.error($sformatf(
                  "node%0d BUSY read 0 with %0d accesses of partition %0d from before its commit and %0d outside its new row still open at HBM",
                  node, early, part, outside), 1);
      end
      env.guard_moving[node][part] = 0;
    end
  endtask

  bit commit_traffic_on;
  bit commit_gate[MaxParts];
  tb_txn commit_sent[$];

  // Nodes 0 and 1 read and write partitions 4 to 6 of node 2. A gated partition gets no request
  // that its current row refuses, so that a row that grows never meets an open refusal.
  task automatic commit_traffic(int parts[$]);
    int ids[$] = '{0, 1, 2, 3};
    while (commit_traffic_on) begin
      int node = $urandom_range(1, 0);
      tb_txn t = random_txn_to(node, 2, parts, ids);
      if (commit_gate[int'(t.part)] && guard_refuses(t, 2)) begin
        @(posedge clk);
        continue;
      end
      commit_sent.push_back(t);
      issue(t);
      while (env.aw_q[node].size() + env.ar_q[node].size() > 24) @(posedge clk);
      if ($urandom_range(3, 0) == 0) @(posedge clk);
    end
  endtask

  // Guard rows at node 2 change while reads and writes of the partition are open at its HBM
  // port: partition 4 shrinks to node 0's range while partition 5 becomes read-only, both grow
  // back, then partition 6 loses its window. Two commits at a time meet while the first is
  // still busy.
  task automatic test_guard_commit_in_flight();
    int parts[$] = '{4, 5, 6};
    logic [39:0] span = 40'(NumNodes) * RemoteSourceStride;
    logic [ApbDataW-1:0] status;
    int refused = 0;
    tb_txn sent[$];
    fork
      watch_hbm(2);
    join_none
    commit_traffic_on = 1;
    fork
      commit_traffic(parts);
      begin
        wait_cycles(1500);
        commit_in_flight(2, 4, 1, RemoteSourceStride - 1, 1);
        commit_in_flight(2, 5, 1, span - 1, 0);
        wait_commits_done(2, '{4, 5});
        wait_cycles(1000);

        // no refusal of the rows that grow may be open at their commits
        commit_gate[4] = 1;
        commit_gate[5] = 1;
        while (open_refused(2, 4) + open_refused(2, 5) != 0) @(posedge clk);
        commit_in_flight(2, 4, 1, span - 1, 1);
        commit_in_flight(2, 5, 1, span - 1, 1);
        commit_gate[4] = 0;
        commit_gate[5] = 0;
        wait_commits_done(2, '{4, 5});
        wait_cycles(1000);

        commit_in_flight(2, 6, 0, span - 1, 0);
        wait_commits_done(2, '{6});
        wait_cycles(1000);
        commit_traffic_on = 0;
      end
    join
    wait_idle();

    // the final rows alone decide
    for (int i = 0; i < 150; i++) begin
      tb_txn t = random_txn_to(i % 2, 2, parts, '{0, 1, 2, 3});
      commit_sent.push_back(t);
      issue(t);
      sent.push_back(t);
    end
    wait_idle();
    foreach (sent[i]) begin
      if (sent[i].exp_resp != ((sent[i].part == 6) ? RespSlvErr : RespOkay)) begin
        env.error($sformatf("%s predicted %0d after the last commit", sent[i].describe(),
                            sent[i].exp_resp));
      end
    end

    // every guard refusal at node 2 left one fault entry there
    foreach (commit_sent[i]) if (commit_sent[i].seen_resp == RespSlvErr) refused++;
    apb_read(2, RegFaultStatus, status);
    $display("MEASURE guard_commit_requests=%0d refusals=%0d fault_entries=%0d overflow=%0d",
             commit_sent.size(), refused, status[7:0], status[31:16]);
    if (int'(status[7:0]) + int'(status[31:16]) != refused) begin
      env.error($sformatf("node2 FAULT_STATUS=%08h after %0d guard refusals", status, refused), 1);
    end
    for (int i = 0; i < int'(status[7:0]); i++) begin
      logic [ApbDataW-1:0] info;
      apb_read(2, RegFaultInfo, info);
      if (info[27:24] != FaultCodeGuard || !(info[13:8] inside {6'd4, 6'd5, 6'd6})
          || !(info[21:16] inside {6'd0, 6'd1})) begin
        env.error($sformatf("node2 fault entry %0d INFO=%08h is not a guard refusal of partition 4 to 6 from node 0 or 1",
                            i, info));
      end
      apb_write(2, RegFaultPop, 32'h0);
    end
  endtask

  // -------------------------------------------------------------------------
  // Ordering
  // -------------------------------------------------------------------------

  // a write and then an overlapping read from the same initiator, back to back (one frame) or
  // apart (separate frames), with different AXI IDs
  task automatic test_raw_order();
    sparse_strobes = 1;
    for (int i = 0; i < 400; i++) begin
      int node = $urandom_range(NumNodes - 1, 0);
      int target;
      int part = $urandom_range(3, 0);
      longint unsigned block = BlockBytes * $urandom_range(7, 0);
      longint unsigned offset;
      int size;
      int len;
      logic [1:0] burst;
      do target = $urandom_range(NumNodes - 1, 0); while (target == node);
      random_shape(BlockBytes, offset, size, len, burst);
      issue(make_txn(node, KindWrite, fab_addr(target, block + offset), part, $urandom_range(3, 0),
                     size, len, burst));
      if ($urandom_range(1, 0) == 0) wait_cycles($urandom_range(400, 100));
      random_shape(BlockBytes, offset, size, len, burst);
      issue(make_txn(node, KindRead, fab_addr(target, block + offset), part, 4 + $urandom_range(3, 0),
                     size, len, burst));
      if ($urandom_range(3, 0) == 0) begin
        random_shape(BlockBytes, offset, size, len, burst);
        issue(make_txn(node, KindWrite, fab_addr(target, block + offset), part, 8, size, len,
                       burst));
      end
      while (env.aw_q[node].size() + env.ar_q[node].size() > 16) @(posedge clk);
    end
    wait_idle();
  endtask

  // one initiator: writes, atomics of every kind and reads on one line, exact results;
  // AtomicCompare meets a value just written, so about half of them match
  task automatic test_atomic_order();
    logic [5:0] ops[$];
    sparse_strobes = 0;
    for (int op = 0; op < 8; op++) begin
      ops.push_back({AtopStore, 1'b0, 3'(op)});
      ops.push_back({AtopLoad, 1'b0, 3'(op)});
    end
    ops.push_back(AtopSwap);
    ops.push_back(AtopCompare);
    for (int i = 0; i < 240; i++) begin
      int node = i % NumNodes;
      int target = (node + 1 + i / NumNodes % 2) % NumNodes;
      int part = 1 + i % 2;
      longint unsigned line = 'h600 + 128 * (i % 2);
      logic [5:0] atop = ops[i % ops.size()];
      int size = (atop == AtopCompare) ? $urandom_range(4, 1) : $urandom_range(3, 0);
      int bytes = 1 << size;
      longint unsigned offset = line + bytes * $urandom_range(128 / bytes - 1, 0);
      tb_txn setup = make_txn(node, KindWrite, fab_addr(target, offset), part, 1, size, 0,
                               BurstIncr);
      tb_txn atomic = make_txn(node, KindAtomic, fab_addr(target, offset), part, 20 + i % 4, size,
                               0, BurstIncr, atop);
      if (atop == AtopCompare && $urandom_range(1, 0) == 0) begin
        // compare value is the lower half of the word just written
        for (int k = 0; k < bytes / 2; k++) begin
          int lane = int'((offset + k) % LineBytes);
          atomic.wdata[0][lane*8+:8] = setup.wdata[0][lane*8+:8];
        end
      end
      issue(setup);
      issue(atomic);
      issue(make_txn(node, KindRead, fab_addr(target, line), part, 2, 7, 0, BurstIncr));
      if (i % 5 == 0) issue(make_txn(node, KindWrite, fab_addr(target, line), part, 3, 6, 1, BurstIncr));
      if (i % 7 == 0) wait_idle();
    end
    wait_idle();
  endtask

  // two initiators (node 0 partition 8 and node 1 partition 9) share HBM words at node 2; their
  // atomics race, and the old values they return must chain from the first value to the last
  task automatic test_atomic_race();
    localparam longint unsigned RaceOffset = 'h4000;
    localparam int Words = 4;
    logic [5:0] ops[$] = '{{AtopLoad, 4'd0}, {AtopLoad, 4'd2}, {AtopLoad, 4'd6}, {AtopLoad, 4'd4},
                           AtopSwap, AtopCompare};
    logic [63:0] start_value[Words];
    tb_txn racing[Words][$];
    tb_txn reads[$];
    logic [63:0] offered[$];
    sparse_strobes = 0;

    // node 1's remote range starts at 16 MiB; partition 9 relocates it onto partition 8's HBM
    write_guard_row(ShareTarget, PartShareB, 40'(RemoteSourceStride), 40'(2 * RemoteSourceStride) - 1,
                    40'(PartShareA + 1) * HbmPartStride, 1, 1, 1);

    // known start values, written by one initiator
    for (int w = 0; w < Words; w++) begin
      tb_txn t = make_txn(0, KindWrite, fab_addr(ShareTarget, RaceOffset + 8 * w), PartShareA, 1, 3,
                          0, BurstIncr);
      start_value[w] = t.wdata[0][((RaceOffset+8*w)%LineBytes)*8+:64];
      offered.push_back(start_value[w]);
      issue(t);
    end
    wait_idle();

    for (int i = 0; i < 160; i++) begin
      int side = i % 2;
      int node = side;
      int part = side ? PartShareB : PartShareA;
      int word = $urandom_range(Words - 1, 0);
      logic [5:0] atop = ops[$urandom_range(ops.size() - 1, 0)];
      int size = (atop == AtopCompare) ? 4 : 3;
      longint unsigned offset = RaceOffset + 8 * word;
      longint unsigned fab = fab_addr(ShareTarget, offset);
      tb_txn t;
      if (atop == AtopCompare) begin
        // 16-byte compare on an aligned pair: the word holds the compare value
        offset = RaceOffset + 16 * (word / 2);
        fab = fab_addr(ShareTarget, offset);
        word = 2 * (word / 2);
      end
      t = make_txn(node, KindAtomic, fab, part, 40 + i % 6, size, 0, BurstIncr, atop);
      if (atop == AtopCompare && $urandom_range(1, 0) == 0) begin
        logic [63:0] guess = offered[$urandom_range(offered.size() - 1, 0)];
        t.wdata[0][(offset%LineBytes)*8+:64] = guess;
      end
      if (atop == AtopSwap) offered.push_back(t.wdata[0][(offset%LineBytes)*8+:64]);
      t.race = 1;
      racing[word].push_back(t);
      issue(t);
      if (i % 8 == 0) begin
        // the other initiator reads all four words
        tb_txn r = make_txn(1 - node, KindRead, fab_addr(ShareTarget, RaceOffset),
                            node ? PartShareA : PartShareB, 5, 5, 0, BurstIncr);
        r.race = 1;
        reads.push_back(r);
        issue(r);
      end
    end
    wait_idle();

    // each word: the transitions old -> f(old) must chain from the start value to the final one
    for (int w = 0; w < Words; w++) begin
      logic [63:0] from[$];
      logic [63:0] to[$];
      bit used[$];
      logic [63:0] value = start_value[w];
      logic [63:0] final_value;
      longint unsigned hbm = longint'(PartShareA + 1) * HbmPartStride + RaceOffset + 8 * w;
      int left;
      for (int k = 0; k < 8; k++) final_value[k*8+:8] = env.hbm_read(ShareTarget, hbm + k);
      for (int i = 0; i < racing[w].size(); i++) begin
        tb_txn t = racing[w][i];
        byte unsigned old[];
        byte unsigned result[];
        longint unsigned first;
        int count;
        logic [63:0] old_value;
        logic [63:0] new_value;
        if (t.seen_resp != RespOkay) begin
          env.error($sformatf("racing atomic answered %0d: %s", t.seen_resp, t.describe()));
          continue;
        end
        atomic_span(t.atop, t.size, t.addr, first, count);
        old = new[count];
        for (int k = 0; k < count; k++) old[k] = t.r_data[((first+k)%LineBytes)*8+:8];
        atomic_compute(t.atop, t.size, first, t.wdata[0], old, result);
        old_value = '0;
        new_value = '0;
        for (int k = 0; k < count; k++) begin
          old_value[k*8+:8] = old[k];
          new_value[k*8+:8] = result[k];
        end
        from.push_back(old_value);
        to.push_back(new_value);
        used.push_back(0);
      end
      left = from.size();
      while (left != 0) begin
        int pick = -1;
        // no-change steps first, so that a real step is never taken too early
        foreach (from[i]) if (!used[i] && from[i] == value && to[i] == value) pick = i;
        if (pick < 0) foreach (from[i]) if (!used[i] && from[i] == value && pick < 0) pick = i;
        if (pick < 0) break;
        used[pick] = 1;
        value = to[pick];
        left--;
      end
      if (left != 0 || value != final_value) begin
        env.error($sformatf(
                  "word %0d: %0d of %0d racing atomics do not chain from %016h, reached %016h, final %016h",
                  w, left, from.size(), start_value[w], value, final_value), 1);
      end
      // racing reads see one of the values of the chain
      foreach (reads[i]) begin
        logic [63:0] seen = reads[i].r_data[((RaceOffset+8*w)%LineBytes)*8+:64];
        bit ok = (seen == start_value[w]);
        foreach (to[k]) if (seen == to[k]) ok = 1;
        if (reads[i].seen_resp == RespOkay && !ok) begin
          env.error($sformatf("racing read of word %0d returned %016h, no value of its chain", w,
                              seen));
        end
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Shaping registers
  // -------------------------------------------------------------------------

  task automatic commit_acl(int node, int part, logic [63:0] read, logic [63:0] write,
                            logic [63:0] atomic);
    apb_write(node, RegAclReadLo, read[31:0]);
    apb_write(node, RegAclReadHi, read[63:32]);
    apb_write(node, RegAclWriteLo, write[31:0]);
    apb_write(node, RegAclWriteHi, write[63:32]);
    apb_write(node, RegAclAtomicLo, atomic[31:0]);
    apb_write(node, RegAclAtomicHi, atomic[63:32]);
    apb_write(node, RegAclCommit, 32'(part));
    env.acl_set[node][part] = 1;
    env.acl_read[node][part] = read;
    env.acl_write[node][part] = write;
    env.acl_atomic[node][part] = atomic;
  endtask

  // ACL staging registers reset to all ones, keep what is written and leave the rows alone
  task automatic check_acl_staging(int node);
    logic [ApbAddrW-1:0] regs[6] = '{RegAclReadLo, RegAclReadHi, RegAclWriteLo, RegAclWriteHi,
                                     RegAclAtomicLo, RegAclAtomicHi};
    foreach (regs[i]) check_reg(node, regs[i], 32'hFFFF_FFFF, $sformatf("ACL staging %03h", regs[i]));
    foreach (regs[i]) apb_write(node, regs[i], 32'h5A5A_0F0F ^ 32'(i));
    foreach (regs[i]) begin
      check_reg(node, regs[i], 32'h5A5A_0F0F ^ 32'(i), $sformatf("ACL staging %03h after a write",
                                                                  regs[i]));
    end
    foreach (regs[i]) apb_write(node, regs[i], 32'hFFFF_FFFF);
  endtask

  // partition 3 of node 0 may read everywhere, write only to peer 2 and never use atomics
  task automatic test_acl_deny();
    logic [ApbDataW-1:0] status;
    int expected;
    int held;
    commit_acl(0, 3, '1, 64'h4, 64'h0);
    wait_cycles(2);
    for (int i = 0; i < 60; i++) begin
      int target = 1 + i % 2;
      if (i % 6 == 5) issue(atomic_at(0, target, 'h300, 3, 30 + i % 2, random_atop()));
      else issue(random_txn(0, '{3}, '{0, 1, 2}));
      if (i % 10 == 0) issue(random_txn(0, '{4}, '{0, 1}));
    end
    wait_idle();
    expected = env.acl_log[0].size();
    held = (expected > FaultCapacity) ? FaultCapacity : expected;
    apb_read(0, RegFaultStatus, status);
    $display("MEASURE acl_denials=%0d fault_entries=%0d overflow=%0d", expected, status[7:0],
             status[31:16]);
    if (int'(status[7:0]) != held || int'(status[31:16]) != expected - held) begin
      env.error($sformatf("node0 FAULT_STATUS=%08h after %0d ACL denials", status, expected), 1);
    end
    for (int i = 0; i < held; i++) begin
      logic [ApbDataW-1:0] info;
      logic [ApbDataW-1:0] addr_lo;
      logic [ApbDataW-1:0] addr_hi;
      bit found = 0;
      apb_read(0, RegFaultInfo, info);
      apb_read(0, RegFaultAddrLo, addr_lo);
      apb_read(0, RegFaultAddrHi, addr_hi);
      for (int k = 0; k < env.acl_log[0].size(); k++) begin
        tb_txn t = env.acl_log[0][k];
        int peer;
        longint unsigned remote;
        void'(env.fab_lookup(0, t.addr, peer, remote));
        if (info[31] && info[27:24] == FaultCodeAcl && info[13:8] == t.part && info[21:16] == peer
            && {addr_hi[15:0], addr_lo} == 48'(t.exec_addr)) begin
          env.acl_log[0].delete(k);
          found = 1;
          break;
        end
      end
      if (!found) begin
        env.error($sformatf("node0 fault entry %0d: INFO=%08h ADDR=%04h%08h matches no ACL denial",
                            i, info, addr_hi[15:0], addr_lo));
      end
      apb_write(0, RegFaultPop, 32'h0);
    end
  endtask

  task automatic commit_caps(int node, int part, int rd, int wr);
    apb_write(node, RegTagCapRd, 32'(rd));
    apb_write(node, RegTagCapWr, 32'(wr));
    apb_write(node, RegTagCapCommit, 32'(part));
  endtask

  // partition 6 capped at two read tags and one write tag: a third read and a second write wait
  // at the fabric until the partition gets a tag back
  task automatic test_tag_cap();
    tb_txn reads[$];
    tb_txn writes[$];
    commit_caps(0, 6, 2, 1);
    env.part_rd_cap[0][6] = 3;
    env.part_wr_cap[0][6] = 2;
    for (int round = 0; round < 6; round++) begin
      reads.delete();
      writes.delete();
      for (int k = 0; k < 3; k++) begin
        reads.push_back(make_txn(0, KindRead, fab_addr(1, 'h800 + 256 * k), 6, k, 7, 1, BurstIncr));
        issue(reads[k]);
      end
      wait_idle();
      if (reads[2].accept_cycle < reads[0].done_cycle && reads[2].accept_cycle < reads[1].done_cycle) begin
        env.error($sformatf("third read of a partition capped at 2 accepted at %0d, before a tag came back (%0d, %0d)",
                            reads[2].accept_cycle, reads[0].done_cycle, reads[1].done_cycle));
      end
      for (int k = 0; k < 2; k++) begin
        writes.push_back(make_txn(0, KindWrite, fab_addr(2, 'h900 + 256 * k), 6, 4 + k, 7, 1,
                                  BurstIncr));
        issue(writes[k]);
      end
      wait_idle();
      if (writes[1].accept_cycle < writes[0].done_cycle) begin
        env.error($sformatf("second write of a partition capped at 1 accepted at %0d, before the first B at %0d",
                            writes[1].accept_cycle, writes[0].done_cycle));
      end
    end
    env.part_rd_cap[0][6] = -1;
    env.part_wr_cap[0][6] = -1;
  endtask

  // partition 10 of node 0 is slow (1 byte a cycle, 1 KiB burst) and sits at its full tag caps;
  // partition 11 of the same node is unshaped and must not wait behind it
  task automatic test_slow_partition();
    int slow_rate = 32'h01_0000;
    longint unsigned worst = 0;
    longint unsigned start;
    tb_txn fast[$];
    tb_txn slow[$];
    apb_write(0, RegBucketRate, 32'(slow_rate));
    apb_write(0, RegBucketBurst, 32'd1024);
    apb_write(0, RegDrrQuantum, 32'd640);
    apb_write(0, RegBucketCommit, 32'h1_0000 | 32'd10);
    commit_caps(0, 10, 8, 4);
    commit_caps(0, 11, 8, 4);
    env.part_rd_cap[0][10] = 8;
    env.part_wr_cap[0][10] = 4;
    env.part_rd_cap[0][11] = 8;
    env.part_wr_cap[0][11] = 4;
    start = env.cycle;
    fork
      for (int i = 0; i < 24; i++) begin
        tb_txn t = random_txn(0, '{10}, '{0, 1});
        slow.push_back(t);
        issue(t);
      end
      begin
        wait_cycles(500);
        for (int i = 0; i < 300; i++) begin
          tb_txn t = random_txn(0, '{11}, '{2, 3});
          fast.push_back(t);
          issue(t);
          if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(40, 1));
          while (env.aw_q[0].size() + env.ar_q[0].size() > 8) @(posedge clk);
        end
      end
    join
    wait_idle();
    foreach (fast[i]) begin
      if (fast[i].done_cycle - fast[i].accept_cycle > worst) worst = fast[i].done_cycle - fast[i].accept_cycle;
    end
    $display("MEASURE conforming_worst_latency_cycles=%0d target=%0d", worst, 1600);
    $display("MEASURE slow_partition_cycles=%0d requests=%0d", env.cycle - start, slow.size());
    if (worst > 1600) begin
      env.error($sformatf("partition 11 waited %0d cycles behind a slow partition", worst), 1);
    end
    env.part_rd_cap[0][10] = -1;
    env.part_wr_cap[0][10] = -1;
    env.part_rd_cap[0][11] = -1;
    env.part_wr_cap[0][11] = -1;
  endtask

  // Partition 20 of node 0 keeps its 64 read tags busy at node 1, whose HBM answers reads after
  // 4,000 cycles, while partition 21 reads from node 2; partition 21 must still be accepted and
  // answered at once. Then partition 20 offers one read and one write over its caps, which must
  // wait until one of its own tags comes back.
  task automatic test_tag_cap_flood();
    localparam int FloodRd = 64;
    localparam int FloodWr = 16;
    localparam int OtherDoneLimit = 1600;
    tb_txn flood[$];
    tb_txn over_rd;
    tb_txn over_wr;
    longint unsigned worst_wait = 0;
    longint unsigned worst_queue = 0;
    longint unsigned worst_done = 0;
    longint unsigned over_back[2];
    bit flooding = 1;
    bring_up(0, 1);
    bring_up(0, 2);
    commit_caps(0, 20, FloodRd, FloodWr);
    commit_caps(0, 21, 16, 8);
    env.part_rd_cap[0][20] = FloodRd;
    env.part_wr_cap[0][20] = FloodWr;
    env.part_rd_cap[0][21] = 16;
    env.part_wr_cap[0][21] = 8;
    env.hbm_slow_cycles[1] = 4000;
    env.hbm_slow_rd[1] = 1000000;
    fork
      while (flooding) begin
        if (count_live(flood, 1) < FloodRd && env.ar_q[0].size() < 4) begin
          tb_txn t = make_txn(0, KindRead, fab_addr(1, 'h1000 + 64 * $urandom_range(63, 0)), 20,
                              $urandom_range(3, 0), 6, 0, BurstIncr);
          flood.push_back(t);
          issue(t);
        end
        @(posedge clk);
      end
      begin
        wait_cycles(3000);
        for (int i = 0; i < 200; i++) begin
          tb_txn t = make_txn(0, KindRead, fab_addr(2, 'h2000 + 64 * $urandom_range(63, 0)), 21,
                              8 + i % 4, 6, 0, BurstIncr);
          longint unsigned issued = env.cycle;
          issue(t);
          while (t.accept_cycle == 0) @(posedge clk);
          // the design's wait only: from ARVALID, not from joining the master's queue
          if (t.accept_cycle - t.present_cycle > 200) begin
            env.note($sformatf("partition 21 read #%0d queued at %0d, ARVALID at %0d, accepted at %0d",
                               t.serial, issued, t.present_cycle, t.accept_cycle));
          end
          if (t.accept_cycle - t.present_cycle > worst_wait) worst_wait = t.accept_cycle - t.present_cycle;
          if (t.accept_cycle - issued > worst_queue) worst_queue = t.accept_cycle - issued;
          fork
            begin
              while (t.done_cycle == 0) @(posedge clk);
              if (t.done_cycle - t.accept_cycle > OtherDoneLimit) begin
                env.note($sformatf("partition 21 read #%0d accepted at %0d, answered at %0d",
                                   t.serial, t.accept_cycle, t.done_cycle));
              end
              if (t.done_cycle - t.accept_cycle > worst_done) worst_done = t.done_cycle - t.accept_cycle;
            end
          join_none
          wait_cycles($urandom_range(20, 1));
        end
        flooding = 0;
      end
    join
    wait_idle();
    env.hbm_slow_rd[1] = 0;
    $display("MEASURE tag_cap_flood_other_arvalid_to_accept_worst=%0d queue_to_accept_worst=%0d done_worst=%0d response_naks_node0_to_node2=%0d",
             worst_wait, worst_queue, worst_done, env.count_rsp_nak_sent[0][2]);
    if (worst_wait > 200 || worst_done > OtherDoneLimit) begin
      env.error($sformatf("partition 21 waited %0d cycles for acceptance and %0d for its answer beside a flooding partition",
                          worst_wait, worst_done), 1);
    end

    // one read and one write over the caps, offered while the partition holds all its tags
    env.hbm_slow_rd[1] = FloodRd + 1;
    env.hbm_slow_wr[1] = FloodWr + 1;
    env.part_rd_cap[0][20] = FloodRd + 1;
    env.part_wr_cap[0][20] = FloodWr + 1;
    flood.delete();
    for (int i = 0; i < FloodRd; i++) begin
      tb_txn t = make_txn(0, KindRead, fab_addr(1, 'h1000 + 64 * (i % 64)), 20, i % 4, 6, 0,
                          BurstIncr);
      flood.push_back(t);
      issue(t);
    end
    for (int i = 0; i < FloodWr; i++) begin
      tb_txn t = make_txn(0, KindWrite, fab_addr(1, 'h3000 + 64 * i), 20, 4 + i % 4, 6, 0,
                          BurstIncr);
      flood.push_back(t);
      issue(t);
    end
    over_rd = make_txn(0, KindRead, fab_addr(1, 'h1040), 20, 0, 6, 0, BurstIncr);
    over_wr = make_txn(0, KindWrite, fab_addr(1, 'h3400), 20, 4, 6, 0, BurstIncr);
    issue(over_wr);
    issue(over_rd);
    wait_idle();
    foreach (over_back[k]) over_back[k] = 0;
    foreach (flood[i]) begin
      int k = flood[i].kind == KindRead ? 0 : 1;
      if (over_back[k] == 0 || flood[i].done_cycle < over_back[k]) over_back[k] = flood[i].done_cycle;
    end
    $display("MEASURE tag_cap_over_read_accept=%0d first_read_back=%0d over_write_accept=%0d first_write_back=%0d",
             over_rd.accept_cycle, over_back[0], over_wr.accept_cycle, over_back[1]);
    if (over_rd.accept_cycle < over_back[0] || over_wr.accept_cycle < over_back[1]) begin
      env.error($sformatf("a request over its partition's cap was accepted before a tag of its pool came back (read %0d < %0d or write %0d < %0d)",
                          over_rd.accept_cycle, over_back[0], over_wr.accept_cycle, over_back[1]),
                1);
    end
    env.hbm_slow_rd[1] = 0;
    env.hbm_slow_wr[1] = 0;
    for (int p = 20; p <= 21; p++) begin
      env.part_rd_cap[0][p] = -1;
      env.part_wr_cap[0][p] = -1;
    end
  endtask
