// Test programs of the top-level testbench, selected with +test=NAME

  // register offsets
  localparam logic [ApbAddrW-1:0] RegId = 16'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 16'h004;
  localparam logic [ApbAddrW-1:0] RegOwnPeer = 16'h008;
  localparam logic [ApbAddrW-1:0] RegMacLo = 16'h00C;
  localparam logic [ApbAddrW-1:0] RegMacHi = 16'h010;
  localparam logic [ApbAddrW-1:0] RegEtype = 16'h014;
  localparam logic [ApbAddrW-1:0] RegIncarnation = 16'h018;
  localparam logic [ApbAddrW-1:0] RegRtxTimeout = 16'h01C;
  localparam logic [ApbAddrW-1:0] RegRetryLimit = 16'h020;
  localparam logic [ApbAddrW-1:0] RegBusyBackoff = 16'h024;
  localparam logic [ApbAddrW-1:0] RegE2eTimeout = 16'h028;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 16'h040;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 16'h044;
  localparam logic [ApbAddrW-1:0] RegFaultStatus = 16'h050;
  localparam logic [ApbAddrW-1:0] RegFaultInfo = 16'h054;
  localparam logic [ApbAddrW-1:0] RegFaultAddrLo = 16'h058;
  localparam logic [ApbAddrW-1:0] RegFaultAddrHi = 16'h05C;
  localparam logic [ApbAddrW-1:0] RegFaultPop = 16'h060;
  localparam logic [ApbAddrW-1:0] RegWinBaseLo = 16'h080;
  localparam logic [ApbAddrW-1:0] RegWinBaseHi = 16'h084;
  localparam logic [ApbAddrW-1:0] RegWinLimitLo = 16'h088;
  localparam logic [ApbAddrW-1:0] RegWinLimitHi = 16'h08C;
  localparam logic [ApbAddrW-1:0] RegWinRemoteLo = 16'h090;
  localparam logic [ApbAddrW-1:0] RegWinRemoteHi = 16'h094;
  localparam logic [ApbAddrW-1:0] RegWinCommit = 16'h098;
  localparam logic [ApbAddrW-1:0] RegGuardBase = 16'h100;
  localparam logic [ApbAddrW-1:0] RegGuardLimit = 16'h104;
  localparam logic [ApbAddrW-1:0] RegGuardReloc = 16'h108;
  localparam logic [ApbAddrW-1:0] RegGuardCtrl = 16'h10C;
  localparam logic [ApbAddrW-1:0] RegGuardCommit = 16'h180;
  localparam logic [ApbAddrW-1:0] RegSessUpLo = 16'h200;
  localparam logic [ApbAddrW-1:0] RegPeerRestart = 16'h030;
  localparam logic [ApbAddrW-1:0] RegCntPeerSel = 16'h400;
  localparam logic [ApbAddrW-1:0] RegCntClear = 16'h404;
  localparam logic [ApbAddrW-1:0] RegCntRtxExpire = 16'h410;
  localparam logic [ApbAddrW-1:0] RegCntNakRx = 16'h414;
  localparam logic [ApbAddrW-1:0] RegCntBusyRx = 16'h418;
  localparam logic [ApbAddrW-1:0] RegCntReplay = 16'h41C;
  localparam logic [ApbAddrW-1:0] RegCntNakTx = 16'h420;
  localparam logic [ApbAddrW-1:0] RegCntBusyTx = 16'h424;
  localparam logic [ApbAddrW-1:0] RegCntDiscFcs = 16'h440;
  localparam logic [ApbAddrW-1:0] RegHbmStray = 16'h460;
  localparam logic [ApbDataW-1:0] BlockId = 32'h48534B01;
  localparam int FaultCapacity = 16;
  localparam logic [3:0] FaultCodeDecErr = 4'd1;

  localparam int DefaultTimeout = 400000;
  localparam int SettleCycles = 3000;

  string test_name;
  int timeout_cycles;
  logic [15:0] incarnation[NumNodes] = '{16'h1000, 16'h1111, 16'h1222};
  int e2e_timeout = 65536;
  bit node_paused[NumNodes];
  int hot_bytes = 8192;
  bit sparse_strobes = 1;

  // -------------------------------------------------------------------------
  // Reset and configuration
  // -------------------------------------------------------------------------

  task automatic reset_all();
    // From a random start state the reset must fall, or the asynchronous reset waits for a clock.
    // A later reset falls on a falling edge, so that the checks of the ports in reset do not race
    // the rising edge in a simulator that runs them before the design.
    if ($time == 0) begin
      for (int n = 0; n < NumNodes; n++) rst_n[n] = 1'b1;
      #1;
    end else begin
      @(negedge clk);
    end
    for (int n = 0; n < NumNodes; n++) rst_n[n] = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    for (int n = 0; n < NumNodes; n++) rst_n[n] = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic write_fab_window(int node, int index, logic [47:0] base, logic [47:0] last_byte,
                                  int peer, logic [39:0] remote);
    fab_win_t win;
    apb_write(node, RegWinBaseLo, {base[31:12], 12'h0});
    apb_write(node, RegWinBaseHi, {16'h0, base[47:32]});
    apb_write(node, RegWinLimitLo, {last_byte[31:12], 12'h0});
    apb_write(node, RegWinLimitHi, {16'h0, last_byte[47:32]});
    apb_write(node, RegWinRemoteLo, {remote[31:12], 12'h0});
    apb_write(node, RegWinRemoteHi, {24'h0, remote[39:32]});
    apb_write(node, RegWinCommit, {15'h0, 1'b1, 2'b0, 6'(peer), 2'b0, 6'(index)});
    win.valid = 1'b1;
    win.base = base[47:12];
    win.limit = last_byte[47:12];
    win.peer = PeerW'(peer);
    win.remote = remote[39:12];
    env.fab_win[node][index] = win;
  endtask

  // one guard window in slot 0 of the staging row, the other seven invalid
  task automatic write_guard_row(int node, int part, logic [39:0] base, logic [39:0] last_byte,
                                 logic [39:0] reloc, bit read, bit write, bit atomic);
    guard_win_t win;
    apb_write(node, RegGuardBase, {4'h0, base[39:12]});
    apb_write(node, RegGuardLimit, {4'h0, last_byte[39:12]});
    apb_write(node, RegGuardReloc, {4'h0, reloc[39:12]});
    apb_write(node, RegGuardCtrl, {28'h0, atomic, write, read, 1'b1});
    apb_write(node, RegGuardCommit, {26'h0, 6'(part)});
    win.valid = 1'b1;
    win.perm_read = read;
    win.perm_write = write;
    win.perm_atomic = atomic;
    win.base = base[39:12];
    win.limit = last_byte[39:12];
    win.reloc = reloc[39:12];
    env.guard_row[node][part][0] = win;
    for (int w = 1; w < GuardWindows; w++) env.guard_row[node][part][w] = '0;
  endtask

  task automatic configure_node(int node);
    logic [ApbDataW-1:0] data;
    logic [39:0] remote_span;
    apb_read(node, RegId, data);
    if (data !== BlockId) env.error($sformatf("node%0d ID register %08h", node, data));
    apb_write(node, RegOwnPeer, 32'(node));
    apb_write(node, RegMacLo, {MacPrefix[31:6], 6'h0});
    apb_write(node, RegMacHi, {16'h0, MacPrefix[47:32]});
    apb_write(node, RegIncarnation, 32'(incarnation[node]));
    apb_write(node, RegE2eTimeout, 32'(e2e_timeout));

    // window t reaches peer t; each source has its own remote range there
    for (int t = 0; t < NumNodes; t++) begin
      logic [47:0] base = FabPeerBase + 48'(t) * FabPeerStride;
      if (t == node) continue;
      write_fab_window(node, t, base, base + 48'(RemoteSourceStride) - 1, t,
                       40'(node) * RemoteSourceStride);
    end

    // guard rows: every partition relocated to its own HBM range, a few special ones
    remote_span = 40'(NumNodes) * RemoteSourceStride;
    for (int p = 0; p < MaxParts; p++) begin
      logic [39:0] reloc = 40'(p + 1) * HbmPartStride;
      case (p)
        PartNoWindow: ;
        PartReadOnly: write_guard_row(node, p, 40'h0, remote_span - 1, reloc, 1, 0, 0);
        PartSmallWindow:
        write_guard_row(node, p, 40'h0, 40'(SmallWindowPages) * 40'h1000 - 1, reloc, 1, 1, 1);
        default: write_guard_row(node, p, 40'h0, remote_span - 1, reloc, 1, 1, 1);
      endcase
    end

    apb_write(node, RegCtrl, 32'h1);
  endtask

  task automatic configure_all();
    fork
      configure_node(0);
      configure_node(1);
      configure_node(2);
    join
  endtask

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  function automatic logic [47:0] fab_addr(int target, longint unsigned offset);
    return FabPeerBase + 48'(target) * FabPeerStride + 48'(offset);
  endfunction

  function automatic tb_txn make_txn(int node, txn_kind_e kind, logic [47:0] addr, int part,
                                     int id, int size, int len, logic [1:0] burst,
                                     logic [5:0] atop = 6'd0);
    tb_txn t = new();
    t.serial = env.serial++;
    t.node = node;
    t.kind = kind;
    t.addr = addr;
    t.part = FabUserW'(part);
    t.id = FabIdW'(id);
    t.size = size;
    t.len = len;
    t.burst = burst;
    t.atop = atop;
    if (kind == KindWrite) begin
      for (int b = 0; b <= len; b++) begin
        longint unsigned first;
        int count;
        logic [DataW-1:0] data;
        logic [StrbW-1:0] strb;
        beat_span(addr, len, size, burst, b, first, count);
        for (int k = 0; k < DataW / 32; k++) data[k*32+:32] = $urandom();
        strb = lane_mask(first, count);
        if (sparse_strobes && $urandom_range(9, 0) == 0) strb &= {StrbW / 32{$urandom()}};
        t.wdata.push_back(data);
        t.wstrb.push_back(strb);
      end
    end else if (kind == KindAtomic) begin
      logic [DataW-1:0] data;
      longint unsigned container;
      int bytes = 1 << size;
      for (int k = 0; k < DataW / 32; k++) data[k*32+:32] = $urandom();
      container = (atop == AtopCompare) ? (addr & ~longint'(bytes - 1)) : addr;
      t.wdata.push_back(data);
      t.wstrb.push_back(lane_mask(container, bytes));
    end
    return t;
  endfunction

  function automatic void issue(tb_txn t);
    if (t.kind == KindRead) env.ar_q[t.node].push_back(t);
    else env.aw_q[t.node].push_back(t);
  endfunction

  // a legal burst of random form inside one 256-byte block of the hot area
  function automatic void random_shape(longint unsigned hot, output longint unsigned offset,
                                       output int size, output int len, output logic [1:0] burst);
    longint unsigned block = ($urandom_range(int'(hot / BlockBytes) - 1, 0)) * BlockBytes;
    int pick = $urandom_range(99, 0);
    int bytes;
    size = $urandom_range(7, 0);
    bytes = 1 << size;
    if (pick < 15) begin
      burst = BurstFixed;
      len = 0;
      offset = block + $urandom_range(BlockBytes - 1, 0);
    end else if (pick < 35) begin
      int wraps[$];
      for (int l = 1; l <= 15; l = 2 * l + 1) if (bytes * (l + 1) <= BlockBytes) wraps.push_back(l);
      if (wraps.size() == 0) begin
        size = 6;
        bytes = 64;
        wraps.push_back(1);
        wraps.push_back(3);
      end
      burst = BurstWrap;
      len = wraps[$urandom_range(wraps.size() - 1, 0)];
      offset = block + bytes * $urandom_range(BlockBytes / bytes - 1, 0);
    end else begin
      longint unsigned start;
      int max_len;
      burst = BurstIncr;
      start = $urandom_range(BlockBytes - 1, 0);
      if ($urandom_range(2, 0) != 0) start &= ~longint'(bytes - 1);
      max_len = int'((BlockBytes - (start & ~longint'(bytes - 1))) / bytes) - 1;
      if (max_len > 255) max_len = 255;
      len = ($urandom_range(3, 0) == 0) ? max_len : $urandom_range(max_len, 0);
      offset = block + start;
    end
  endfunction

  function automatic tb_txn random_txn(int node, int parts[$], int ids[$], int write_pct = 50);
    longint unsigned offset;
    int size;
    int len;
    logic [1:0] burst;
    int target;
    txn_kind_e kind;
    do target = $urandom_range(NumNodes - 1, 0); while (target == node);
    kind = ($urandom_range(99, 0) < write_pct) ? KindWrite : KindRead;
    random_shape(hot_bytes, offset, size, len, burst);
    return make_txn(node, kind, fab_addr(target, offset), parts[$urandom_range(parts.size() - 1, 0)],
                    ids[$urandom_range(ids.size() - 1, 0)], size, len, burst);
  endfunction

  task automatic wait_idle();
    while (env.outstanding() != 0) @(posedge clk);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------

  // reset values, byte strobes and PSLVERR, before the nodes are configured
  task automatic check_reg(int node, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected,
                           string name);
    logic [ApbDataW-1:0] data;
    apb_read(node, addr, data);
    if (data !== expected) begin
      env.error($sformatf("node%0d %s reads %08h, expected %08h", node, name, data, expected));
    end
  endtask

  task automatic test_csr_reset();
    logic [ApbDataW-1:0] data;
    logic err;
    for (int n = 0; n < NumNodes; n++) begin
      check_reg(n, RegId, BlockId, "ID");
      check_reg(n, RegCtrl, 32'h0, "CTRL");
      check_reg(n, RegMacHi, 32'h200, "MAC_HI");
      check_reg(n, RegEtype, 32'h88B5, "ETYPE");
      check_reg(n, RegRtxTimeout, 32'd2048, "RTX_TIMEOUT");
      check_reg(n, RegRetryLimit, 32'd8, "RETRY_LIMIT");
      check_reg(n, RegBusyBackoff, 32'd256, "BUSY_BACKOFF");
      check_reg(n, RegE2eTimeout, 32'd1048576, "E2E_TIMEOUT");
      check_reg(n, RegFaultStatus, 32'h0, "FAULT_STATUS");
      check_reg(n, RegFaultInfo, 32'h0, "FAULT_INFO");
      check_reg(n, RegSessUpLo, 32'h0, "SESS_UP_LO");
    end

    // read-only and unmapped addresses refuse writes, FAULT_POP refuses reads
    apb_write(0, RegId, 32'h0, 1);
    check_reg(0, RegId, BlockId, "ID after a refused write");
    apb_write(0, RegFaultStatus, 32'hFFFF_FFFF, 1);
    apb_write(0, 16'h3F0, 32'h1, 1);
    apb_read(0, 16'h3F0, data, 1);
    apb_read(0, RegFaultPop, data, 1);

    // byte lanes with PSTRB low keep their value
    apb_write(1, RegBusyBackoff, 32'h0012_3456);
    apb_access(1, 1'b1, RegBusyBackoff, 32'h00AB_CDEF, data, err, 4'b0010);
    if (err !== 1'b0) env.error("node1 BUSY_BACKOFF strobed write refused");
    check_reg(1, RegBusyBackoff, 32'h0012_CD56, "BUSY_BACKOFF after a PSTRB=0010 write");
    apb_write(1, RegBusyBackoff, 32'd256);

    for (int n = 0; n < NumNodes; n++) begin
      check_reg(n, RegIrqStatus, 32'h0, "IRQ_STATUS");
      check_reg(n, RegIrqEnable, 32'h0, "IRQ_ENABLE");
    end
    check_acl_staging(2);
    check_irq(0);
  endtask

  task automatic expect_irq(int node, logic level, string when);
    repeat (2) @(posedge clk);
    if (irq[node] !== level) env.error($sformatf("node%0d irq_o=%b %s", node, irq[node], when));
  endtask

  // irq_o follows IRQ_STATUS.FAULT only while IRQ_ENABLE[0] is set
  task automatic check_irq(int node);
    tb_txn t;
    expect_irq(node, 1'b0, "after reset");
    t = make_txn(node, KindRead, 48'h0000_0000_5000, 1, 2, 6, 0, BurstIncr);
    issue(t);
    wait_idle();
    check_reg(node, RegIrqStatus, 32'h1, "IRQ_STATUS after a DECERR");
    expect_irq(node, 1'b0, "with a fault logged and IRQ_ENABLE 0");
    apb_write(node, RegIrqEnable, 32'h1);
    expect_irq(node, 1'b1, "with a fault logged and IRQ_ENABLE 1");
    apb_write(node, RegFaultPop, 32'h0);
    apb_write(node, RegIrqStatus, 32'h1);
    expect_irq(node, 1'b0, "after the log was drained and FAULT cleared");
    check_reg(node, RegIrqStatus, 32'h0, "IRQ_STATUS after the log was drained and FAULT cleared");
    apb_write(node, RegIrqEnable, 32'h0);
    env.decerr_log[node].delete();
  endtask

  // the fault log holds the oldest DECERRs in order and counts the rest as overflow
  task automatic check_decerr_log(int node);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] info;
    logic [ApbDataW-1:0] addr_lo;
    logic [ApbDataW-1:0] addr_hi;
    int expected = env.decerr_log[node].size();
    int held = (expected > FaultCapacity) ? FaultCapacity : expected;
    apb_read(node, RegFaultStatus, status);
    if (int'(status[7:0]) != held || int'(status[31:16]) != expected - held) begin
      env.error($sformatf("node%0d FAULT_STATUS=%08h after %0d DECERRs", node, status, expected));
    end
    for (int i = 0; i < held; i++) begin
      bit found = 0;
      apb_read(node, RegFaultInfo, info);
      apb_read(node, RegFaultAddrLo, addr_lo);
      apb_read(node, RegFaultAddrHi, addr_hi);
      // entries logged in one cycle may come in either order, so match against the whole set
      for (int k = 0; k < env.decerr_log[node].size(); k++) begin
        tb_txn t = env.decerr_log[node][k];
        if (info[31] && info[27:24] == FaultCodeDecErr && info[13:8] == t.part
            && {addr_hi[15:0], addr_lo} == t.addr) begin
          env.decerr_log[node].delete(k);
          found = 1;
          break;
        end
      end
      if (!found) begin
        env.error($sformatf("node%0d fault entry %0d: INFO=%08h ADDR=%04h%08h matches no DECERR", node,
                            i, info, addr_hi[15:0], addr_lo));
      end
      apb_write(node, RegFaultPop, 32'h0);
    end
    check_reg(node, RegFaultInfo, 32'h0, "FAULT_INFO of an empty log");
  endtask

  // one write, its read-back and a small read from node 0 to node 1
  task automatic test_smoke();
    logic [ApbDataW-1:0] sess;
    issue(make_txn(0, KindWrite, fab_addr(1, 'h100), 1, 3, 7, 0, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'h100), 1, 3, 7, 0, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(1, 'h240), 1, 4, 5, 0, BurstIncr));
    issue(make_txn(1, KindWrite, fab_addr(0, 'h300), 2, 1, 7, 1, BurstIncr));
    issue(make_txn(1, KindRead, fab_addr(0, 'h300), 2, 1, 7, 1, BurstIncr));
    wait_idle();
    wait_cycles(SettleCycles);
    apb_read(0, RegSessUpLo, sess);
    if (sess[1] !== 1'b1) env.error($sformatf("node0 SESS_UP_LO=%08h, session with peer 1 not up", sess));
    apb_read(1, RegSessUpLo, sess);
    if (sess[0] !== 1'b1) env.error($sformatf("node1 SESS_UP_LO=%08h, session with peer 0 not up", sess));
  endtask

  // every size and burst form from node 0 to node 1, each written then read back
  task automatic test_sizes();
    int part = 5;
    longint unsigned offset = 'h1000;
    for (int size = 0; size <= 7; size++) begin
      int bytes = 1 << size;
      int lens[$];
      // INCR: aligned short, aligned to the block end, unaligned start
      lens = '{0, 1, BlockBytes / bytes - 1};
      foreach (lens[i]) begin
        if (lens[i] > 255) lens[i] = 255;
        issue(make_txn(0, KindWrite, fab_addr(1, offset), part, size, size, lens[i], BurstIncr));
        issue(make_txn(0, KindRead, fab_addr(1, offset), part, 8 + size, size, lens[i], BurstIncr));
        offset += BlockBytes;
      end
      if (size < 7) begin
        longint unsigned start = offset + 3 + bytes;
        int len = int'((BlockBytes - ((start % BlockBytes) & ~(bytes - 1))) / bytes) - 1;
        if (len > 255) len = 255;
        issue(make_txn(0, KindWrite, fab_addr(1, start), part, size, size, len, BurstIncr));
        issue(make_txn(0, KindRead, fab_addr(1, start), part, 8 + size, size, len, BurstIncr));
        offset += BlockBytes;
      end
      // WRAP of every legal length, starting in the middle of the container
      for (int len = 1; len <= 15; len = 2 * len + 1) begin
        longint unsigned total = bytes * (len + 1);
        longint unsigned start;
        if (total > BlockBytes) continue;
        start = offset + (total / 2);
        issue(make_txn(0, KindWrite, fab_addr(1, start), part, 16 + size, size, len, BurstWrap));
        issue(make_txn(0, KindRead, fab_addr(1, start), part, 24 + size, size, len, BurstWrap));
        offset += BlockBytes;
      end
      // FIXED single beat, unaligned
      issue(make_txn(0, KindWrite, fab_addr(1, offset + 1), part, 32, size, 0, BurstFixed));
      issue(make_txn(0, KindRead, fab_addr(1, offset), part, 33, size, 0, BurstFixed));
      offset += BlockBytes;
    end
    wait_idle();
  endtask

  // random traffic; nodes and directions chosen by the caller
  task automatic run_random(int nodes[$], int count, int parts[$], int ids[$], int write_pct = 50);
    for (int i = 0; i < count; i++) begin
      int node = nodes[$urandom_range(nodes.size() - 1, 0)];
      if (node_paused[node]) begin
        wait_cycles(1);
        continue;
      end
      issue(random_txn(node, parts, ids, write_pct));
      if ($urandom_range(7, 0) == 0) wait_cycles($urandom_range(20, 1));
      while (env.aw_q[node].size() + env.ar_q[node].size() > 64) @(posedge clk);
    end
    wait_idle();
  endtask

  // unmapped addresses answer DECERR, mixed with mapped traffic on the same IDs
  task automatic test_decerr();
    for (int i = 0; i < 24; i++) begin
      int node = i % NumNodes;
      logic [47:0] addr;
      case (i % 3)
        0: addr = 48'h0000_0000_2000 + 48'($urandom_range(4095, 0));
        1: addr = fab_addr(node, $urandom_range(4095, 0));
        default: addr = FabPeerBase + 48'(NumNodes) * FabPeerStride + 48'($urandom_range(4095, 0));
      endcase
      issue(make_txn(node, (i % 2) ? KindRead : KindWrite, addr, i % 4, i % 3, 2, 3, BurstIncr));
      issue(random_txn(node, '{i % 4}, '{i % 3}));
    end
    wait_idle();
    for (int n = 0; n < NumNodes; n++) check_decerr_log(n);
  endtask

  // partitions the guard refuses: no window, read-only, a window too small
  task automatic test_guard();
    int parts[$] = '{PartNoWindow, PartReadOnly, PartSmallWindow, 7};
    for (int i = 0; i < 80; i++) begin
      int node = $urandom_range(NumNodes - 1, 0);
      tb_txn t = random_txn(node, parts, '{0, 1, 2});
      issue(t);
    end
    // the last block inside the small window and the first one past it
    issue(make_txn(0, KindWrite, fab_addr(1, SmallWindowPages * 'h1000 - 64), PartSmallWindow, 5, 5,
                   1, BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(2, SmallWindowPages * 'h1000), PartSmallWindow, 5, 7, 1,
                   BurstIncr));
    issue(make_txn(0, KindRead, fab_addr(2, SmallWindowPages * 'h1000 - 256), PartSmallWindow, 5, 7,
                   1, BurstIncr));
    // a burst crossing a 256-byte block is refused at the fabric
    issue(make_txn(1, KindWrite, fab_addr(2, 'h1F0), 3, 6, 5, 1, BurstIncr));
    issue(make_txn(1, KindRead, fab_addr(0, 'h1C0), 3, 6, 6, 1, BurstIncr));
    issue(make_txn(2, KindRead, fab_addr(0, 'h100), 3, 6, 2, 3, BurstFixed));
    wait_idle();
  endtask

  // atomics of every opcode and size against a shared set of words
  task automatic test_atomics();
    logic [5:0] ops[$];
    for (int op = 0; op < 8; op++) begin
      ops.push_back({AtopStore, 1'b0, 3'(op)});
      ops.push_back({AtopLoad, 1'b0, 3'(op)});
    end
    ops.push_back(AtopSwap);
    ops.push_back(AtopCompare);
    for (int i = 0; i < 120; i++) begin
      int node = $urandom_range(NumNodes - 1, 0);
      int target;
      logic [5:0] atop = ops[$urandom_range(ops.size() - 1, 0)];
      int size;
      longint unsigned offset;
      int part = $urandom_range(3, 0);
      do target = $urandom_range(NumNodes - 1, 0); while (target == node);
      if (atop == AtopCompare) begin
        size = $urandom_range(5, 1);
        offset = 'h200 + ((1 << size) / 2) * $urandom_range(1, 0);
      end else begin
        size = $urandom_range(3, 0);
        offset = 'h200 + (1 << size) * $urandom_range(1, 0);
      end
      offset += 64 * $urandom_range(3, 0);
      issue(make_txn(node, KindAtomic, fab_addr(target, offset), part, 40 + i % 8, size, 0,
                     BurstIncr, atop));
      if (i % 4 == 0) begin
        issue(make_txn(node, KindRead, fab_addr(target, 'h200), part, 50, 7, 1, BurstIncr));
        issue(make_txn(node, KindWrite, fab_addr(target, 'h240), part, 51, 3, 3, BurstIncr));
      end
    end
    wait_idle();
  endtask

  `include "hsk_tb_tests_link.svh"
  `include "hsk_tb_tests_access.svh"
  `include "hsk_tb_tests_targets.svh"
  `include "hsk_tb_tests_review.svh"
  `include "hsk_tb_tests_sessions.svh"
  `include "hsk_tb_tests_units.svh"
  `include "hsk_tb_tests_churn.svh"
  `include "hsk_tb_tests_ports_rx.svh"
  `include "hsk_tb_tests_acks.svh"
  `include "hsk_tb_tests_ack_shapes.svh"
  `include "hsk_tb_tests_ports_link.svh"
  `include "hsk_tb_tests_bursts.svh"
  `include "hsk_tb_tests_csr.svh"
  `include "hsk_tb_tests_staging.svh"
  `include "hsk_tb_tests_forms.svh"
  `include "hsk_tb_tests_ack_wait.svh"

  // -------------------------------------------------------------------------
  // Main
  // -------------------------------------------------------------------------

  task automatic report_and_finish();
    $display("STATS responses okay=%0d slverr=%0d decerr=%0d allowed_slverr=%0d",
             env.count_resp[RespOkay], env.count_resp[RespSlvErr], env.count_resp[RespDecErr],
             env.count_allowed_fail);
    $display("STATS frames dropped=%0d corrupted=%0d truncated=%0d targeted=%0d",
             env.count_frames_dropped, env.count_frames_corrupted, env.count_frames_truncated,
             env.count_targeted);
    for (int n = 0; n < NumNodes; n++) begin
      $display("STATS node%0d done=%0d frames_tx=%0d hbm_rd=%0d hbm_wr=%0d hbm_exec=%0d", n,
               env.count_done[n], env.count_frames_tx[n], env.count_hbm_rd[n],
               env.count_hbm_wr[n], env.count_exec[n]);
    end
    if (env.errors == 0) begin
      $display("TEST %s PASSED (%0d cycles)", test_name, env.cycle);
      $finish;
    end else begin
      $display("TEST %s FAILED with %0d errors (%0d cycles)", test_name, env.errors, env.cycle);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = DefaultTimeout;
    void'($value$plusargs("hot_bytes=%d", hot_bytes));
    void'($value$plusargs("e2e=%d", e2e_timeout));
    fork
      begin
        wait (env.cycle >= longint'(timeout_cycles));
        env.error($sformatf("watchdog: test still running after %0d cycles, %0d requests open",
                            timeout_cycles, env.outstanding()), 1);
        env.final_check();
        report_and_finish();
      end
    join_none

    reset_all();
    if (test_name == "csr") test_csr_reset();
    if (test_name == "csr_map") test_csr_map();
    if (test_name == "staging_reset") test_staging_reset();
    configure_all();

    case (test_name)
      "smoke", "csr", "csr_map": test_smoke();
      "staging_reset": test_staging_commit();
      "staging_strobes": test_staging_commit();
      "bad_bursts": test_bad_bursts();
      "sizes": test_sizes();
      "decerr": test_decerr();
      "guard": test_guard();
      "atomics": test_atomics();
      "latency": test_latency();
      "two_node": run_random('{0, 1}, 400, '{0, 1, 2, 3}, '{0, 1, 2, 3});
      "three_way": run_random('{0, 1, 2}, 600, '{0, 1, 2, 3, 4, 5}, '{0, 1, 2, 3});
      "multi": run_random('{0, 1, 2}, 800, '{0, 3, 9, 17, 33, 47, 58, 63}, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15});
      "random": begin
        automatic int count = 1000;
        void'($value$plusargs("count=%d", count));
        run_random('{0, 1, 2}, count, '{0, 1, 2, 5, 11, 20, 40, 63}, '{0, 1, 2, 3, 7});
      end
      "link_faults": test_link_faults();
      "early_read_discard": test_early_read_discard();
      "cut_write": test_cut_write();
      "reset_mid": test_reset_mid();
      "reset_edges": test_reset_edges();
      "reset_mid_frame": test_reset_mid_frame();
      "guard_revoke": test_guard_revoke();
      "guard_commit_in_flight": test_guard_commit_in_flight();
      "raw_order": test_raw_order();
      "atomic_order": test_atomic_order();
      "atomic_race": test_atomic_race();
      "acl_deny": test_acl_deny();
      "tag_cap": test_tag_cap();
      "tag_cap_flood": test_tag_cap_flood();
      "slow_partition": test_slow_partition();
      "shaping": test_shaping();
      "loaded_latency": test_loaded_latency();
      "throughput": test_throughput();
      "rx_line_rate": test_rx_line_rate();
      "write_packing": test_write_packing();
      "one_way_reads": test_one_way_reads();
      "class_split": test_class_split();
      "e2e_late_read": test_e2e_late_read();
      "e2e_write_wlast": test_e2e_write_wlast();
      "peer_reset_old_responses": test_peer_reset_old_responses();
      "restart_lost_reads": test_restart_lost_reads();
      "peer_never_up": test_peer_never_up();
      "busy_not_down": test_busy_not_down();
      "lost_session_answer": test_lost_session_answer();
      "restart_count_wrap": test_restart_count_wrap();
      "restart_burst": test_restart_burst();
      "stale_ack": test_stale_ack();
      "busy_behind_gap": test_busy_behind_gap();
      "back_to_back": test_back_to_back();
      "ack_sent_cycle": test_ack_sent_cycle();
      "node_reset_alone": test_node_reset("alone");
      "node_reset_traffic": test_node_reset("traffic");
      "node_reset_first": test_node_reset("first");
      "hbm_stray": test_hbm_stray();
      "peer_restart": test_peer_restart();
      "restart_alias_a": test_restart_alias(0);
      "restart_alias_b": test_restart_alias(1);
      "refused_source": test_refused_source();
      "two_source_reads": test_two_source_reads();
      "line0_reads": test_line0_reads();
      "hbm_id_hold": test_hbm_id_hold();
      "two_line_head": test_two_line_head();
      "unit_churn": test_unit_churn();
      "packed_replay": test_packed_replay();
      "restart_staged": test_restart_staged();
      "short_last_slot", "dense_answers", "guard_commit_queue", "read_behind_writes": run_ports_rx(test_name);
      "abandon_answer", "restart_tag_pool", "link_off_replay", "abandon_open_frame", "ack_six_peers",
          "abandon_queued_reads": run_ports_link(test_name);
      "rsp_error_burst", "rsp_pools_burst", "rsp_single_burst", "rsp_mixed_burst": run_bursts(test_name);
      "ack_two_way", "ack_long_frame", "ack_replay_other", "ack_same_peer_writes",
          "ack_replay_storm":
          run_acks(test_name);
      "ack_long_wait": test_ack_long_wait();
      "ack_shape": test_ack_shape();
      default: env.error($sformatf("unknown test %s", test_name));
    endcase

    wait_idle();
    wait_cycles(SettleCycles);
    env.final_check();
    report_and_finish();
  end
