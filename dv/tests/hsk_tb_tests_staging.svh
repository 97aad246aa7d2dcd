// Test programs for the staging registers and their commits

  localparam int StagedEntry = 10;
  localparam int AclPart = 12;
  localparam int AclStrobePart = 13;
  localparam int RefillPart = 14;
  localparam int BucketPart = 15;
  localparam int CapPart = 16;
  localparam int BucketStrobePart = 17;
  localparam int StoppedPart = 18;
  localparam int CapStrobePart = 19;
  localparam int FlowCycles = 12000;
  localparam int StopCycles = 3000;

  logic [ApbAddrW-1:0] acl_regs[6] = '{RegAclReadLo, RegAclReadHi, RegAclWriteLo, RegAclWriteHi,
                                       RegAclAtomicLo, RegAclAtomicHi};

  task automatic strobe_write(int node, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data,
                              logic [ApbDataW/8-1:0] strobes);
    logic [ApbDataW-1:0] rdata;
    logic err;
    apb_access(node, 1'b1, addr, data, rdata, err, strobes);
    if (err !== 1'b0) begin
      env.error($sformatf("node%0d APB write %04h with PSTRB=%b refused", node, addr, strobes));
    end
  endtask

  function automatic fab_win_t fab_entry(logic [35:0] base, logic [35:0] limit, int peer,
                                         logic [27:0] remote);
    fab_win_t win = '0;
    win.valid = 1'b1;
    win.base = base;
    win.limit = limit;
    win.peer = PeerW'(peer);
    win.remote = remote;
    return win;
  endfunction

  function automatic void set_guard_row(int node, int part, guard_win_t first);
    env.guard_row[node][part][0] = first;
    for (int w = 1; w < GuardWindows; w++) env.guard_row[node][part][w] = '0;
  endfunction

  function automatic void set_acl_row(int node, int part, logic [63:0] read, logic [63:0] write,
                                      logic [63:0] atomic);
    env.acl_set[node][part] = 1;
    env.acl_read[node][part] = read;
    env.acl_write[node][part] = write;
    env.acl_atomic[node][part] = atomic;
  endfunction

  // a read, a write and an atomic from one partition to one peer
  function automatic void issue_kinds(int node, int target, int part, longint unsigned offset,
                                      int id);
    issue(make_txn(node, KindWrite, fab_addr(target, offset), part, id, 6, 1, BurstIncr));
    issue(make_txn(node, KindRead, fab_addr(target, offset), part, id, 6, 1, BurstIncr));
    issue(atomic_at(node, target, offset + 'h80, part, 40 + id, random_atop()));
  endfunction

  task automatic release_bucket(int node, int part);
    apb_write(node, RegBucketRate, 32'h00FF_FFFF);
    apb_write(node, RegBucketBurst, 32'd65536);
    apb_write(node, RegDrrQuantum, 32'd640);
    apb_write(node, RegBucketCommit, 32'(part));
  endtask

  // Every request of the list must be answered in time. A partition that stopped is released
  // afterwards so that the run can drain.
  task automatic expect_flow(int node, int part, tb_txn list[$], string what);
    longint unsigned stop_at = env.cycle + longint'(FlowCycles);
    int open = 0;
    foreach (list[i]) while (list[i].done_cycle == 0 && env.cycle < stop_at) @(posedge clk);
    foreach (list[i]) if (list[i].done_cycle == 0) open++;
    if (open != 0) begin
      env.error($sformatf("node%0d partition %0d, %s: %0d of %0d requests unanswered after %0d cycles",
                          node, part, what, open, list.size(), FlowCycles), 1);
      release_bucket(node, part);
    end
    wait_idle();
  endtask

  // each request accepted only in a cycle after the one before it returned its tag
  function automatic void expect_serial(tb_txn list[$], string what);
    for (int k = 1; k < list.size(); k++) begin
      if (list[k].accept_cycle <= list[k-1].done_cycle) begin
        env.error($sformatf("%s %0d accepted at %0d, before %s %0d returned at %0d", what, k,
                            list[k].accept_cycle, what, k - 1, list[k-1].done_cycle));
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Staging registers across a reset
  // -------------------------------------------------------------------------

  // non-reset values in every staging register of one node
  task automatic fill_staging(int node);
    apb_write(node, RegWinBaseLo, 32'h0003_0000);
    apb_write(node, RegWinBaseHi, 32'h0000_0001);
    apb_write(node, RegWinLimitLo, 32'h0004_0000);
    apb_write(node, RegWinLimitHi, 32'h0000_0002);
    apb_write(node, RegWinRemoteLo, 32'h0000_5000);
    apb_write(node, RegWinRemoteHi, 32'h0000_0003);
    for (int w = 0; w < GuardWindows; w++) begin
      logic [ApbAddrW-1:0] window = ApbAddrW'(16 * w);
      apb_write(node, RegGuardBase + window, 32'h1 + 32'h100 * w);
      apb_write(node, RegGuardLimit + window, 32'h40 + 32'h100 * w);
      apb_write(node, RegGuardReloc + window, 32'h5000 + 32'h100 * w);
      apb_write(node, RegGuardCtrl + window, 32'hF);
    end
    foreach (acl_regs[i]) apb_write(node, acl_regs[i], 32'h0);
    apb_write(node, RegBucketRate, 32'h0);
    apb_write(node, RegBucketBurst, 32'h0);
    apb_write(node, RegDrrQuantum, 32'h0);
    apb_write(node, RegTagCapRd, 32'h1);
    apb_write(node, RegTagCapWr, 32'h1);
  endtask

  // Before configuration: fill the staging registers, reset, then commit rows that take every
  // field not written from its reset value.
  task automatic test_staging_reset();
    guard_win_t win = '0;
    fork
      fill_staging(0);
      fill_staging(1);
      fill_staging(2);
    join
    reset_all();

    // fabric entry from WIN_COMMIT alone: page 0 onto peer 1 at remote 0
    apb_write(0, RegWinCommit, {15'h0, 1'b1, 2'b0, 6'd1, 2'b0, 6'(StagedEntry)});
    env.fab_win[0][StagedEntry] = fab_entry(36'h0, 36'h0, 1, 28'h0);

    // guard row from GUARD_CTRL(0) alone: page 0, read only, not relocated
    apb_write(1, RegGuardCtrl, 32'h3);
    apb_write(1, RegGuardCommit, 32'(PartNoWindow));
    win.valid = 1'b1;
    win.perm_read = 1'b1;
    set_guard_row(1, PartNoWindow, win);
    wait_guard_busy(1, PartNoWindow);

    // ACL rows from one register each
    apb_write(0, RegAclWriteLo, 32'hFFFF_FFFD);
    apb_write(0, RegAclCommit, 32'(AclPart));
    set_acl_row(0, AclPart, '1, 64'hFFFF_FFFF_FFFF_FFFD, '1);
    apb_write(1, RegAclReadLo, 32'hFFFF_FFFE);
    apb_write(1, RegAclCommit, 32'(AclPart));
    set_acl_row(1, AclPart, 64'hFFFF_FFFF_FFFF_FFFE, '1, '1);

    // one bucket from its commit alone, one with only a 2 KiB burst written
    apb_write(0, RegBucketCommit, 32'h1_0000 | 32'(BucketPart));
    apb_write(0, RegBucketBurst, 32'd2048);
    apb_write(0, RegBucketCommit, 32'h1_0000 | 32'(RefillPart));

    // caps from their commit alone
    apb_write(0, RegTagCapCommit, 32'(CapPart));
  endtask

  task automatic check_reset_rows();
    tb_txn shaped[$];
    tb_txn reads[$];
    tb_txn writes[$];

    // page 0 of node 1 read only, through the staged entry and through the configured one
    issue(make_txn(0, KindRead, 48'h100, PartNoWindow, 1, 6, 1, BurstIncr));
    issue(make_txn(0, KindRead, 48'hF80, PartNoWindow, 1, 7, 0, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'h40), PartNoWindow, 2, 6, 0, BurstIncr));
    issue(make_txn(0, KindWrite, 48'h200, PartNoWindow, 3, 6, 0, BurstIncr));
    issue(make_txn(0, KindWrite, fab_addr(1, 'h300), PartNoWindow, 3, 6, 1, BurstIncr));
    issue(atomic_at(0, 1, 'h400, PartNoWindow, 40, random_atop()));
    // page 1 is past the entry's limit and past the guard row's limit
    issue(make_txn(0, KindRead, 48'h1000, PartNoWindow, 4, 6, 0, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'h1000), PartNoWindow, 4, 6, 0, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'h1F00), PartNoWindow, 4, 7, 1, BurstIncr));
    wait_idle();

    // node 0 may not write to peer 1, node 1 may not read from peer 0
    for (int target = 0; target < NumNodes; target++) begin
      for (int node = 0; node <= 1; node++) begin
        if (target != node) issue_kinds(node, target, AclPart, 'h4000 + 'h200 * target, node);
      end
    end
    wait_idle();

    // full rate and burst: the partition is not held
    for (int i = 0; i < 12; i++) begin
      tb_txn t = random_txn(0, '{BucketPart}, '{8, 9});
      shaped.push_back(t);
      issue(t);
    end
    expect_flow(0, BucketPart, shaped, "bucket committed from reset staging");

    // more than the 2 KiB burst: the partition goes on only at the reset rate
    shaped.delete();
    for (int i = 0; i < 16; i++) begin
      tb_txn t = random_txn(0, '{RefillPart}, '{8, 9});
      shaped.push_back(t);
      issue(t);
    end
    expect_flow(0, RefillPart, shaped, "bucket with a 2 KiB burst and the reset rate");

    // whole pools: every request is accepted before the first one returns
    env.part_rd_cap[0][CapPart] = 4;
    env.part_wr_cap[0][CapPart] = 3;
    for (int k = 0; k < 4; k++) begin
      reads.push_back(make_txn(0, KindRead, fab_addr(1, 'h800 + 256 * k), CapPart, k, 7, 1,
                               BurstIncr));
      issue(reads[k]);
    end
    for (int k = 0; k < 3; k++) begin
      writes.push_back(make_txn(0, KindWrite, fab_addr(2, 'h900 + 256 * k), CapPart, 4 + k, 7, 1,
                                BurstIncr));
      issue(writes[k]);
    end
    wait_idle();
    if (reads[3].accept_cycle >= reads[0].done_cycle) begin
      env.error($sformatf("fourth read of partition %0d accepted at %0d, after the first returned at %0d",
                          CapPart, reads[3].accept_cycle, reads[0].done_cycle));
    end
    if (writes[2].accept_cycle >= writes[0].done_cycle) begin
      env.error($sformatf("third write of partition %0d accepted at %0d, after the first returned at %0d",
                          CapPart, writes[2].accept_cycle, writes[0].done_cycle));
    end
    env.part_rd_cap[0][CapPart] = -1;
    env.part_wr_cap[0][CapPart] = -1;
  endtask

  // -------------------------------------------------------------------------
  // Partial strobes over known staging values
  // -------------------------------------------------------------------------

  task automatic check_strobed_rows();
    guard_win_t win = '0;
    tb_txn shaped[$];
    tb_txn stopped;
    tb_txn reads[$];
    tb_txn writes[$];

    // guard row of node 1: pages 0x310 to 0xF12 relocated to 0x2055, all kinds
    apb_write(1, RegGuardBase, 32'h10);
    strobe_write(1, RegGuardBase, 32'h0F00_0320, 4'b0010);
    apb_write(1, RegGuardLimit, 32'hFFF);
    strobe_write(1, RegGuardLimit, 32'h0000_FF12, 4'b0001);
    apb_write(1, RegGuardReloc, 32'h2000);
    strobe_write(1, RegGuardReloc, 32'h0301_0055, 4'b0001);
    apb_write(1, RegGuardCtrl, 32'h1);
    strobe_write(1, RegGuardCtrl, 32'h0000_000F, 4'b0001);
    strobe_write(1, RegGuardCtrl, 32'hFFFF_FF00, 4'b1110);
    begin_guard_change(1, PartNoWindow);
    apb_write(1, RegGuardCommit, 32'(PartNoWindow));
    win.valid = 1'b1;
    win.perm_read = 1'b1;
    win.perm_write = 1'b1;
    win.perm_atomic = 1'b1;
    win.base = 28'h310;
    win.limit = 28'hF12;
    win.reloc = 28'h2055;
    set_guard_row(1, PartNoWindow, win);
    wait_guard_busy(1, PartNoWindow);

    // fabric entry of node 0: pages 7 to 9 onto peer 1 at remote page 0x500
    apb_write(0, RegWinBaseLo, 32'h0000_5000);
    strobe_write(0, RegWinBaseLo, 32'h1234_7FFF, 4'b0010);
    apb_write(0, RegWinBaseHi, 32'h0);
    strobe_write(0, RegWinBaseHi, 32'h0000_0100, 4'b0001);
    apb_write(0, RegWinLimitLo, 32'h0000_8000);
    strobe_write(0, RegWinLimitLo, 32'hFFFF_9000, 4'b0010);
    apb_write(0, RegWinLimitHi, 32'h0);
    strobe_write(0, RegWinLimitHi, 32'h0000_0001, 4'b0010);
    apb_write(0, RegWinRemoteLo, 32'h0010_0000);
    strobe_write(0, RegWinRemoteLo, 32'hFF50_FFFF, 4'b0100);
    apb_write(0, RegWinRemoteHi, 32'h0);
    strobe_write(0, RegWinRemoteHi, 32'h0000_0001, 4'b0010);
    apb_write(0, RegWinCommit, {15'h0, 1'b1, 2'b0, 6'd1, 2'b0, 6'(StagedEntry)});
    env.fab_win[0][StagedEntry] = fab_entry(36'h7, 36'h9, 1, 28'h500);

    // both edges of the guard row and of the entry
    issue(make_txn(0, KindWrite, fab_addr(1, 'h31_0000), PartNoWindow, 1, 7, 1, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'h31_0000), PartNoWindow, 1, 7, 1, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'h30_FF00), PartNoWindow, 2, 7, 1, BurstIncr));
    issue(make_txn(0, KindWrite, fab_addr(1, 'hF12_F00), PartNoWindow, 3, 7, 1, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'hF12_F00), PartNoWindow, 3, 7, 1, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'hF13_000), PartNoWindow, 2, 6, 0, BurstIncr));
    issue(atomic_at(0, 1, 'h80_0200, PartNoWindow, 40, random_atop()));
    issue(make_txn(0, KindRead, 48'h6F00, PartNoWindow, 4, 7, 1, BurstIncr));
    issue(make_txn(0, KindWrite, 48'h7000, PartNoWindow, 5, 7, 1, BurstIncr));
    issue(make_txn(0, KindRead, 48'h7000, PartNoWindow, 5, 7, 1, BurstIncr));
    issue(make_txn(0, KindRead, 48'h9F80, PartNoWindow, 4, 7, 0, BurstIncr));
    issue(make_txn(0, KindRead, 48'hA000, PartNoWindow, 4, 6, 0, BurstIncr));
    wait_idle();

    // ACL row of node 2: reads to peer 0, writes to peer 1, atomics to peer 0 only
    apb_write(2, RegAclReadLo, 32'h0);
    strobe_write(2, RegAclReadLo, 32'hFFFF_FF01, 4'b0001);
    strobe_write(2, RegAclReadLo, 32'h0000_00FE, 4'b1110);
    apb_write(2, RegAclWriteLo, 32'hFFFF_FFFF);
    strobe_write(2, RegAclWriteLo, 32'h0000_0002, 4'b0001);
    strobe_write(2, RegAclWriteLo, 32'h0000_00FD, 4'b1110);
    apb_write(2, RegAclAtomicLo, 32'h0);
    strobe_write(2, RegAclAtomicLo, 32'hFFFF_FF01, 4'b0001);
    strobe_write(2, RegAclAtomicLo, 32'hFFFF_FFFE, 4'b1110);
    foreach (acl_regs[i]) begin
      if (i % 2 == 0) continue;
      apb_write(2, acl_regs[i], 32'hFFFF_FFFF);
      strobe_write(2, acl_regs[i], 32'h0, 4'b0101);
    end
    apb_write(2, RegAclCommit, 32'(AclStrobePart));
    set_acl_row(2, AclStrobePart, 64'hFF00_FF00_0000_0001, 64'hFF00_FF00_0000_0002,
                64'hFF00_FF00_FFFF_FF01);
    for (int target = 0; target <= 1; target++) begin
      issue_kinds(2, target, AclStrobePart, 'h5000, 0);
      issue_kinds(2, target, AclStrobePart, 'h5400, 1);
    end
    wait_idle();

    // bucket lanes kept: a fast rate, a 4 KiB burst that the requests outrun, a 2,560-byte quantum
    apb_write(0, RegBucketRate, 32'h00FF_FFFF);
    strobe_write(0, RegBucketRate, 32'h0, 4'b0011);
    apb_write(0, RegBucketBurst, 32'h0000_10FF);
    strobe_write(0, RegBucketBurst, 32'h0, 4'b0001);
    apb_write(0, RegDrrQuantum, 32'hA80);
    strobe_write(0, RegDrrQuantum, 32'h0, 4'b0001);
    apb_write(0, RegBucketCommit, 32'h1_0000 | 32'(BucketStrobePart));
    for (int i = 0; i < 24; i++) begin
      tb_txn t = random_txn(0, '{BucketStrobePart}, '{8, 9});
      shaped.push_back(t);
      issue(t);
    end
    expect_flow(0, BucketStrobePart, shaped, "bucket staged with partial strobes");

    // burst lane 2 cleared alone: a zero burst stops the partition until it is released
    apb_write(0, RegBucketBurst, 32'd65536);
    strobe_write(0, RegBucketBurst, 32'h0000_FFFF, 4'b0100);
    apb_write(0, RegBucketCommit, 32'h1_0000 | 32'(StoppedPart));
    stopped = make_txn(0, KindRead, fab_addr(2, 'h6000), StoppedPart, 10, 6, 0, BurstIncr);
    issue(stopped);
    wait_cycles(StopCycles);
    if (stopped.done_cycle != 0) begin
      env.error($sformatf("partition %0d with a zero burst was answered at %0d", StoppedPart,
                          stopped.done_cycle));
    end
    release_bucket(0, StoppedPart);
    wait_idle();

    // caps of one read and one write, staged with partial strobes
    apb_write(0, RegTagCapRd, 32'h2);
    strobe_write(0, RegTagCapRd, 32'h0000_0101, 4'b0001);
    apb_write(0, RegTagCapWr, 32'h5);
    strobe_write(0, RegTagCapWr, 32'h0000_7F01, 4'b0001);
    strobe_write(0, RegTagCapWr, 32'h0000_0040, 4'b0010);
    apb_write(0, RegTagCapCommit, 32'(CapStrobePart));
    wait_cycles(4);
    env.part_rd_cap[0][CapStrobePart] = 3;
    env.part_wr_cap[0][CapStrobePart] = 3;
    for (int k = 0; k < 3; k++) begin
      reads.push_back(make_txn(0, KindRead, fab_addr(1, 'h7000 + 256 * k), CapStrobePart, k, 7, 1,
                               BurstIncr));
      issue(reads[k]);
      writes.push_back(make_txn(0, KindWrite, fab_addr(2, 'h7000 + 256 * k), CapStrobePart, 4 + k,
                                7, 1, BurstIncr));
      issue(writes[k]);
    end
    wait_idle();
    expect_serial(reads, "read");
    expect_serial(writes, "write");
    env.part_rd_cap[0][CapStrobePart] = -1;
    env.part_wr_cap[0][CapStrobePart] = -1;
  endtask

  task automatic test_staging_commit();
    if (test_name == "staging_reset") check_reset_rows();
    else check_strobed_rows();
  endtask
