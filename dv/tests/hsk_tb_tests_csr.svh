// Test programs for the register map

  typedef enum int {
    MapRw,
    MapRo,
    MapWo,
    MapRw1c
  } map_access_e;

  // one register of the map with its reset value and defined bits
  typedef struct {
    string name;
    logic [ApbAddrW-1:0] offset;
    map_access_e access;
    logic [ApbDataW-1:0] reset;
    logic [ApbDataW-1:0] mask;
    bit command;
  } map_reg_t;

  map_reg_t map_regs[$];
  logic [ApbDataW-1:0] map_value[NumNodes][$];
  bit map_guard_moving[NumNodes];
  bit map_quiet_link;
  bit map_tx_seen[NumNodes];

  localparam int MapPollLimit = 2000;

  // Nothing may leave a node that has no request waiting, whatever its link registers hold. The
  // watch is forked by the test, because a static process would shift the random streams of every
  // other test.
  task automatic map_watch_link();
    forever begin
      @(posedge clk);
      if (map_quiet_link) begin
        for (int n = 0; n < NumNodes; n++) begin
          if (mac_tx_req[n].tvalid !== 1'b0 && !map_tx_seen[n]) begin
            env.error($sformatf("node%0d sends a frame during the register map test", n));
            map_tx_seen[n] = 1;
          end
        end
      end
    end
  endtask

  function automatic void map_add(string name, int offset, map_access_e access,
                                  logic [ApbDataW-1:0] reset, logic [ApbDataW-1:0] mask,
                                  bit command = 0);
    map_reg_t entry;
    entry.name = name;
    entry.offset = ApbAddrW'(offset);
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    entry.command = command;
    map_regs.push_back(entry);
  endfunction

  function automatic void map_build();
    string per_peer[6] = '{"CNT_RTX_EXPIRE", "CNT_NAK_RX", "CNT_BUSY_RX", "CNT_REPLAY",
                           "CNT_NAK_TX", "CNT_BUSY_TX"};
    string per_node[8] = '{"CNT_DISC_FCS", "CNT_DISC_HDR_CRC", "CNT_DISC_ELEM_CRC",
                           "CNT_DISC_TRUNC", "CNT_DISC_SEQ_GAP", "CNT_DISC_DUP",
                           "CNT_DISC_REFUSED", "CNT_DISC_SESSION"};
    if (map_regs.size() != 0) return;

    // link
    map_add("ID", 'h000, MapRo, 32'h48534B01, 32'hFFFF_FFFF);
    map_add("CTRL", 'h004, MapRw, 32'h0, 32'h0000_0001);
    map_add("OWN_PEER", 'h008, MapRw, 32'h0, 32'h0000_003F);
    map_add("MAC_LO", 'h00C, MapRw, 32'h0, 32'hFFFF_FFC0);
    map_add("MAC_HI", 'h010, MapRw, 32'h0000_0200, 32'h0000_FFFF);
    map_add("ETYPE", 'h014, MapRw, 32'h0000_88B5, 32'h0000_FFFF);
    map_add("INCARNATION", 'h018, MapRw, 32'h0, 32'h0000_FFFF);
    map_add("RTX_TIMEOUT", 'h01C, MapRw, 32'd2048, 32'h00FF_FFFF);
    map_add("RETRY_LIMIT", 'h020, MapRw, 32'd8, 32'h0000_000F);
    map_add("BUSY_BACKOFF", 'h024, MapRw, 32'd256, 32'h00FF_FFFF);
    map_add("E2E_TIMEOUT", 'h028, MapRw, 32'd1048576, 32'h00FF_FFFF);
    map_add("PEER_RESTART", 'h030, MapWo, 32'h0, 32'h0000_003F);

    // fault log and interrupt
    map_add("IRQ_STATUS", 'h040, MapRw1c, 32'h0, 32'h0000_0003);
    map_add("IRQ_ENABLE", 'h044, MapRw, 32'h0, 32'h0000_0003);
    map_add("FAULT_STATUS", 'h050, MapRo, 32'h0, 32'hFFFF_00FF);
    map_add("FAULT_INFO", 'h054, MapRo, 32'h0, 32'h8F3F_3F00);
    map_add("FAULT_ADDR_LO", 'h058, MapRo, 32'h0, 32'hFFFF_FFFF);
    map_add("FAULT_ADDR_HI", 'h05C, MapRo, 32'h0, 32'h0000_FFFF);
    map_add("FAULT_POP", 'h060, MapWo, 32'h0, 32'h0);

    // fabric window staging
    map_add("WIN_BASE_LO", 'h080, MapRw, 32'h0, 32'hFFFF_F000);
    map_add("WIN_BASE_HI", 'h084, MapRw, 32'h0, 32'h0000_FFFF);
    map_add("WIN_LIMIT_LO", 'h088, MapRw, 32'h0, 32'hFFFF_F000);
    map_add("WIN_LIMIT_HI", 'h08C, MapRw, 32'h0, 32'h0000_FFFF);
    map_add("WIN_REMOTE_LO", 'h090, MapRw, 32'h0, 32'hFFFF_F000);
    map_add("WIN_REMOTE_HI", 'h094, MapRw, 32'h0, 32'h0000_00FF);
    map_add("WIN_COMMIT", 'h098, MapWo, 32'h0, 32'h0001_3F3F);

    // guard window staging
    for (int w = 0; w < GuardWindows; w++) begin
      map_add($sformatf("GUARD_BASE(%0d)", w), 'h100 + 16 * w, MapRw, 32'h0, 32'h0FFF_FFFF);
      map_add($sformatf("GUARD_LIMIT(%0d)", w), 'h104 + 16 * w, MapRw, 32'h0, 32'h0FFF_FFFF);
      map_add($sformatf("GUARD_RELOC(%0d)", w), 'h108 + 16 * w, MapRw, 32'h0, 32'h0FFF_FFFF);
      map_add($sformatf("GUARD_CTRL(%0d)", w), 'h10C + 16 * w, MapRw, 32'h0, 32'h0000_000F);
    end
    // writes take a partition, reads show BUSY and the last partition written
    map_add("GUARD_COMMIT", 'h180, MapRw, 32'h0, 32'h0000_3F01, 1);

    // sessions
    map_add("SESS_UP_LO", 'h200, MapRo, 32'h0, 32'hFFFF_FFFF);
    map_add("SESS_UP_HI", 'h204, MapRo, 32'h0, 32'hFFFF_FFFF);

    // source ACL staging
    map_add("ACL_READ_LO", 'h300, MapRw, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    map_add("ACL_READ_HI", 'h304, MapRw, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    map_add("ACL_WRITE_LO", 'h308, MapRw, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    map_add("ACL_WRITE_HI", 'h30C, MapRw, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    map_add("ACL_ATOMIC_LO", 'h310, MapRw, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    map_add("ACL_ATOMIC_HI", 'h314, MapRw, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    map_add("ACL_COMMIT", 'h318, MapWo, 32'h0, 32'h0000_003F);

    // shaping staging
    map_add("BUCKET_RATE", 'h340, MapRw, 32'h00FF_FFFF, 32'h00FF_FFFF);
    map_add("BUCKET_BURST", 'h344, MapRw, 32'd65536, 32'h0001_FFFF);
    map_add("DRR_QUANTUM", 'h348, MapRw, 32'd640, 32'h0000_0FFF);
    map_add("BUCKET_COMMIT", 'h34C, MapWo, 32'h0, 32'h0001_003F);
    map_add("TAG_CAP_RD", 'h380, MapRw, 32'd256, 32'h0000_01FF);
    map_add("TAG_CAP_WR", 'h384, MapRw, 32'd128, 32'h0000_00FF);
    map_add("TAG_CAP_COMMIT", 'h388, MapWo, 32'h0, 32'h0000_003F);

    // counters
    map_add("CNT_PEER_SEL", 'h400, MapRw, 32'h0, 32'h0000_003F);
    map_add("CNT_CLEAR", 'h404, MapWo, 32'h0, 32'h0);
    foreach (per_peer[i]) map_add(per_peer[i], 'h410 + 4 * i, MapRo, 32'h0, 32'h0000_FFFF);
    foreach (per_node[i]) map_add(per_node[i], 'h440 + 4 * i, MapRo, 32'h0, 32'hFFFF_FFFF);
    map_add("HBM_STRAY", 'h460, MapRo, 32'h0, 32'hFFFF_FFFF);
  endfunction

  function automatic int map_find(logic [ApbAddrW-1:0] offset);
    foreach (map_regs[i]) if (map_regs[i].offset == {offset[ApbAddrW-1:2], 2'b00}) return i;
    return -1;
  endfunction

  function automatic logic [ApbDataW-1:0] lane_bits(logic [ApbDataW/8-1:0] strb);
    logic [ApbDataW-1:0] bits;
    for (int b = 0; b < ApbDataW / 8; b++) bits[8*b+:8] = {8{strb[b]}};
    return bits;
  endfunction

  function automatic void map_expect_reset(int node);
    map_value[node].delete();
    foreach (map_regs[i]) map_value[node].push_back(map_regs[i].reset);
    map_guard_moving[node] = 0;
  endfunction

  function automatic bit map_readable(int i);
    return map_regs[i].access != MapWo;
  endfunction

  function automatic bit map_plain_rw(int i);
    return map_regs[i].access == MapRw && !map_regs[i].command;
  endfunction

  // -------------------------------------------------------------------------
  // Register access against the model
  // -------------------------------------------------------------------------

  task automatic map_check(int node, int i, string when);
    logic [ApbDataW-1:0] data;
    logic [ApbDataW-1:0] expected = map_value[node][i];
    logic [ApbDataW-1:0] ignore = '0;
    // BUSY of a commit in progress reads either way until it has been seen clear
    if (map_regs[i].offset == RegGuardCommit && map_guard_moving[node]) ignore = 32'h1;
    apb_read(node, map_regs[i].offset, data);
    if ((data & ~ignore) !== (expected & ~ignore)) begin
      env.error($sformatf("node%0d %s reads %08h, expected %08h %s", node, map_regs[i].name, data,
                          expected, when));
    end
  endtask

  task automatic map_check_all(int node, string when);
    foreach (map_regs[i]) if (map_readable(i)) map_check(node, i, when);
  endtask

  task automatic map_write(int node, int i, logic [ApbDataW-1:0] data,
                           logic [ApbDataW/8-1:0] strb = '1);
    logic [ApbDataW-1:0] rdata;
    logic [ApbDataW-1:0] lanes = lane_bits(strb);
    logic err;
    apb_access(node, 1'b1, map_regs[i].offset, data, rdata, err, strb);
    if (err !== 1'b0) begin
      env.error($sformatf("node%0d write %08h to %s with PSTRB %04b: PSLVERR=%b", node, data,
                          map_regs[i].name, strb, err));
    end
    if (map_plain_rw(i)) begin
      map_value[node][i] = ((map_value[node][i] & ~lanes) | (data & lanes)) & map_regs[i].mask;
    end
  endtask

  task automatic map_write_check(int node, int i, logic [ApbDataW-1:0] data,
                                 logic [ApbDataW/8-1:0] strb = '1);
    map_write(node, i, data, strb);
    map_check(node, i, $sformatf("after writing %08h with PSTRB %04b", data, strb));
  endtask

  // A command write takes a lane without its strobe as zero.
  task automatic map_guard_commit(int node, logic [ApbDataW-1:0] data,
                                  logic [ApbDataW/8-1:0] strb = '1);
    int i = map_find(RegGuardCommit);
    logic [ApbDataW-1:0] taken = data & lane_bits(strb);
    map_write(node, i, data, strb);
    map_value[node][i] = {18'h0, taken[5:0], 8'h0};
    map_guard_moving[node] = 1;
    map_check(node, i, $sformatf("after a commit of %08h with PSTRB %04b", data, strb));
  endtask

  // reads a register until the bits of the mask hold the expected value
  task automatic map_poll(int node, logic [ApbAddrW-1:0] offset, logic [ApbDataW-1:0] mask,
                          logic [ApbDataW-1:0] expected, string what);
    logic [ApbDataW-1:0] data;
    longint unsigned start = env.cycle;
    do begin
      apb_read(node, offset, data);
      if (env.cycle - start > MapPollLimit) begin
        env.error($sformatf("node%0d %s reads %08h after %0d cycles, expected %08h", node, what,
                            data, MapPollLimit, expected));
        break;
      end
    end while ((data & mask) !== expected);
  endtask

  task automatic map_wait_guard(int node);
    map_poll(node, RegGuardCommit, 32'h1, 32'h0, "GUARD_COMMIT.BUSY of an idle commit");
    map_guard_moving[node] = 0;
  endtask

  // the log takes its entries a few cycles after the answers
  task automatic map_wait_log(int node, logic [ApbDataW-1:0] status, string when);
    map_poll(node, RegFaultStatus, '1, status, $sformatf("FAULT_STATUS %s", when));
  endtask

  // the oldest entry of the log, a DECERR of a partition at an address
  function automatic void map_expect_entry(int node, logic [ApbDataW-1:0] status, int part,
                                           logic [47:0] addr);
    map_value[node][map_find(RegFaultStatus)] = status;
    map_value[node][map_find(RegFaultInfo)] = {1'b1, 3'h0, FaultCodeDecErr, 2'h0, 6'h0, 2'h0,
                                               6'(part), 8'h0};
    map_value[node][map_find(RegFaultAddrLo)] = addr[31:0];
    map_value[node][map_find(RegFaultAddrHi)] = {16'h0, addr[47:32]};
  endfunction

  // a read that no window may map, answered DECERR
  task automatic map_expect_unmapped(int node, logic [47:0] addr, string when);
    tb_txn t = make_txn(node, KindRead, addr, 7, 5, 6, 0, BurstIncr);
    longint unsigned start = env.cycle;
    issue(t);
    while (t.done_cycle == 0 && env.cycle - start < MapPollLimit) @(posedge clk);
    if (t.done_cycle == 0) begin
      env.error($sformatf("node%0d read of %012h %s unanswered after %0d cycles", node, addr, when,
                          MapPollLimit), 1);
    end
    map_wait_log(node, 32'h1, $sformatf("after a DECERR %s", when));
    map_write(node, map_find(RegFaultPop), 32'h0);
    map_write(node, map_find(RegIrqStatus), 32'h1);
    env.decerr_log[node].delete();
  endtask

  // -------------------------------------------------------------------------
  // Steps
  // -------------------------------------------------------------------------

  // WO reads, RO writes and offsets outside the map answer PSLVERR and change nothing
  task automatic map_refusals(int node);
    logic [ApbDataW-1:0] data;
    logic [ApbDataW-1:0] rdata;
    logic err;
    logic [ApbAddrW-1:0] outside[$];

    foreach (map_regs[i]) begin
      if (map_regs[i].access == MapWo) apb_read(node, map_regs[i].offset, data, 1);
    end

    foreach (map_regs[i]) begin
      if (map_regs[i].access != MapRo) continue;
      apb_write(node, map_regs[i].offset, 32'hFFFF_FFFF, 1);
      map_check(node, i, "after a refused write of all ones");
      apb_write(node, map_regs[i].offset, 32'h0, 1);
      apb_access(node, 1'b1, map_regs[i].offset, $urandom(), rdata, err, 4'($urandom()));
      if (err !== 1'b1) env.error($sformatf("node%0d strobed write to %s accepted", node,
                                            map_regs[i].name));
      map_check(node, i, "after refused writes");
    end

    // every hole of the occupied range and a sample above it
    for (int offset = 0; offset < 'h500; offset += 4) begin
      if (map_find(ApbAddrW'(offset)) < 0) outside.push_back(ApbAddrW'(offset));
    end
    outside.push_back(16'h0500);
    outside.push_back(16'h0804);
    outside.push_back(16'h1000);
    outside.push_back(16'h1004);
    outside.push_back(16'h4300);
    outside.push_back(16'h8000);
    outside.push_back(16'h8180);
    outside.push_back(16'hFFFC);
    for (int k = 0; k < 24; k++) begin
      outside.push_back(ApbAddrW'($urandom_range('hFFFF, 'h500)) & ~16'h3);
    end
    foreach (outside[k]) begin
      apb_read(node, outside[k], data, 1);
      apb_write(node, outside[k], $urandom(), 1);
    end

    // PADDR[1:0] is ignored
    for (int low = 1; low < 4; low++) begin
      apb_read(node, ApbAddrW'(low), data);
      if (data !== BlockId) env.error($sformatf("node%0d ID at offset %0d reads %08h", node,
                                                     low, data));
    end
    apb_write(node, RegBusyBackoff + 16'h3, 32'h0000_1234);
    apb_read(node, RegBusyBackoff + 16'h1, data);
    if (data !== 32'h0000_1234) begin
      env.error($sformatf("node%0d BUSY_BACKOFF written and read at offsets 3 and 1 reads %08h",
                          node, data));
    end
    apb_write(node, RegBusyBackoff, 32'd256);

    map_check_all(node, "after refused accesses");
  endtask

  // one DECERR in the log: POP refuses reads, FAULT holds until the log is empty
  task automatic map_fault_log(int node);
    int info = map_find(RegFaultInfo);
    int status = map_find(RegFaultStatus);
    int addr_lo = map_find(RegFaultAddrLo);
    int addr_hi = map_find(RegFaultAddrHi);
    int irq_status = map_find(RegIrqStatus);
    int irq_enable = map_find(RegIrqEnable);
    int part = 9 + 13 * node;
    logic [47:0] addr = 48'h5A3C_0000_0000 + 48'(node) * 48'h10_0000 + 48'h4C0;
    logic [ApbDataW-1:0] data;

    issue(make_txn(node, KindRead, addr, part, 3, 6, 0, BurstIncr));
    wait_idle();
    map_wait_log(node, 32'h1, "after one DECERR");
    map_expect_entry(node, 32'h1, part, addr);
    map_value[node][irq_status] = 32'h1;
    map_check_all(node, "with one DECERR logged");

    apb_read(node, RegFaultPop, data, 1);
    foreach (map_regs[i]) begin
      if (map_regs[i].access == MapRo && map_regs[i].name.substr(0, 4) == "FAULT") begin
        apb_write(node, map_regs[i].offset, 32'h0, 1);
      end
    end
    map_write(node, irq_status, 32'h3);
    map_check_all(node, "after refused accesses to a full log and a FAULT clear");

    map_write(node, irq_enable, 32'h2);
    expect_irq(node, 1'b0, "with FAULT set and only the OVERFLOW enable");
    map_write(node, irq_enable, 32'h1);
    expect_irq(node, 1'b1, "with FAULT set and enabled");
    map_write(node, irq_enable, 32'h0);
    expect_irq(node, 1'b0, "with FAULT set and no enable");

    // FAULT_POP takes any write, even one without strobes
    map_write(node, map_find(RegFaultPop), 32'h0, 4'b0000);
    wait_cycles(2);
    map_value[node][status] = 32'h0;
    map_value[node][info] = 32'h0;
    map_value[node][addr_lo] = 32'h0;
    map_value[node][addr_hi] = 32'h0;
    map_check_all(node, "after the entry was popped");
    map_write(node, map_find(RegFaultPop), 32'hFFFF_FFFF);
    map_check_all(node, "after a pop of an empty log");

    // IRQ_STATUS lanes without a strobe are taken as zero
    map_write(node, irq_status, 32'h0000_0001, 4'b0000);
    map_write(node, irq_status, 32'hFFFF_FFFE);
    map_check(node, irq_status, "after writes that clear nothing");
    map_write(node, irq_status, 32'h1, 4'b0001);
    map_value[node][irq_status] = 32'h0;
    map_check_all(node, "after FAULT was cleared");
    env.decerr_log[node].delete();
  endtask

  // command registers, written only with values that leave the node as reset left it
  task automatic map_commands(int node);
    // bit 16 clear invalidates the entry
    map_write(node, map_find(RegWinCommit), 32'h0000_3F3F);
    map_write(node, map_find(RegWinCommit), 32'hFFFF_FFFF, 4'b0011);
    // the staged ACL row is all ones, which allows everything as reset does
    map_write(node, map_find(RegAclCommit), 32'h0000_003F);
    map_write(node, map_find(RegAclCommit), 32'h0000_0005, 4'b0001);
    // enable clear: the bucket stays off with the reset quantum
    map_write(node, map_find(RegBucketCommit), 32'hFFFF_FFFF, 4'b1011);
    map_write(node, map_find(RegBucketCommit), 32'h0000_0021);
    // the staged caps are the whole pools
    map_write(node, map_find(RegTagCapCommit), 32'h0000_002A);
    map_write(node, map_find(RegCntClear), 32'hFFFF_FFFF);
    map_write(node, map_find(RegCntClear), 32'h0, 4'b0000);

    // the staged guard row is all invalid, as every row is after reset
    map_guard_commit(node, 32'h0000_002A);
    map_wait_guard(node);
    map_guard_commit(node, 32'hFFFF_FFFF);
    map_guard_commit(node, 32'h0000_0017, 4'b0000);
    map_guard_commit(node, 32'h0000_3F25, 4'b0001);
    map_guard_commit(node, 32'h0000_0031, 4'b1110);
    map_wait_guard(node);
    map_guard_commit(node, 32'h0000_0000);
    map_wait_guard(node);
    map_check_all(node, "after command writes");
    // the WIN_COMMIT writes above took the unstrobed valid lane as zero, so page 0 stays unmapped
    map_expect_unmapped(node, 48'h0000_0000_0040, "after WIN_COMMIT writes without the valid lane");
    map_check_all(node, "after a DECERR to page 0 was popped");
  endtask

  // full-word values, then each strobe pattern over the known value; reset value restored
  task automatic map_read_write(int node, int i);
    logic [ApbDataW/8-1:0] strobes[$] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0000};

    map_write_check(node, i, 32'hFFFF_FFFF);
    map_write_check(node, i, 32'h0);
    map_write_check(node, i, $urandom());

    // every defined bit of a strobed lane flips
    repeat (3) strobes.push_back(4'($urandom()));
    foreach (strobes[s]) map_write_check(node, i, ~map_value[node][i], strobes[s]);
    map_write_check(node, i, $urandom(), 4'($urandom()));

    map_write_check(node, i, map_regs[i].reset);
  endtask

  // A write of every RW register with values away from reset, and log entries past the log's
  // capacity, so that a dropped reset of any RW register or of the fault log shows. LINK_EN is left
  // clear here because the peer number and MAC registers hold values that no frame may carry.
  task automatic map_away_from_reset(int node);
    int irq_status = map_find(RegIrqStatus);
    int irq_enable = map_find(RegIrqEnable);
    logic [47:0] addr = 48'h7E00_5A5A_4000 + 48'(node) * 48'h100_0000;

    for (int k = 0; k <= FaultCapacity; k++) begin
      issue(make_txn(node, KindRead, addr + 48'(256 * k), 33 + k, k % 4, 6, 0, BurstIncr));
    end
    wait_idle();
    map_wait_log(node, {16'h1, 8'h0, 8'(FaultCapacity)}, "after a fault past a full log");
    map_expect_entry(node, {16'h1, 8'h0, 8'(FaultCapacity)}, 33, addr);
    map_value[node][irq_status] = 32'h3;
    env.decerr_log[node].delete();

    // OVERFLOW clears alone when written 1 and sets again with the next fault dropped
    map_write(node, irq_status, 32'h2, 4'b0000);
    map_check(node, irq_status, "after an OVERFLOW clear without strobes");
    map_write(node, irq_status, 32'h2);
    map_value[node][irq_status] = 32'h1;
    map_check(node, irq_status, "after OVERFLOW was cleared");
    issue(make_txn(node, KindRead, addr + 48'(256 * (FaultCapacity + 1)), 50, 0, 6, 0, BurstIncr));
    wait_idle();
    map_wait_log(node, {16'h2, 8'h0, 8'(FaultCapacity)}, "after a second fault past a full log");
    map_value[node][map_find(RegFaultStatus)] = {16'h2, 8'h0, 8'(FaultCapacity)};
    map_value[node][irq_status] = 32'h3;
    env.decerr_log[node].delete();

    foreach (map_regs[i]) begin
      logic [ApbDataW-1:0] value = map_regs[i].reset ^ map_regs[i].mask;
      if (!map_plain_rw(i) || map_regs[i].name == "CTRL") continue;
      // mixed values in the wide staging fields, still away from reset in every field
      if (map_regs[i].mask == 32'h0FFF_FFFF) value = {4'h0, 28'($urandom()) | 28'h100_0001};
      map_write(node, i, value);
    end
    map_guard_commit(node, 32'(45 - node));
    map_write(node, irq_enable, 32'h3);
    expect_irq(node, 1'b1, "with FAULT and OVERFLOW set and enabled");
    map_check_all(node, "before reset");
  endtask

  task automatic map_node(int node);
    map_check_all(node, "after power-up reset");
    map_refusals(node);
    map_fault_log(node);
    map_commands(node);
    foreach (map_regs[i]) if (map_plain_rw(i)) map_read_write(node, i);
    map_check_all(node, "after the read-write checks");
  endtask

  task automatic test_csr_map();
    fork
      map_watch_link();
    join_none
    map_build();
    for (int n = 0; n < NumNodes; n++) map_expect_reset(n);
    map_quiet_link = 1;

    fork
      map_node(0);
      map_node(1);
      map_node(2);
    join

    // reset after writes
    fork
      map_away_from_reset(0);
      map_away_from_reset(1);
      map_away_from_reset(2);
    join
    // A restart command is accepted, and the reset below clears what it starts. Its fault entry
    // would come at a time that the map cannot predict, so it goes after the check above.
    for (int n = 0; n < NumNodes; n++) map_write(n, map_find(RegPeerRestart), 32'(60 + n));
    // The last writes commit the staged window, the top page of the address space, so that its
    // table write is still on its way when reset falls. Reset must drop it with the rest.
    fork
      map_write(0, map_find(RegWinCommit), {15'h0, 1'b1, 2'b0, 6'd1, 2'b0, 6'd63});
      map_write(1, map_find(RegWinCommit), {15'h0, 1'b1, 2'b0, 6'd2, 2'b0, 6'd62});
      map_write(2, map_find(RegWinCommit), {15'h0, 1'b1, 2'b0, 6'd0, 2'b0, 6'd61});
    join
    reset_all();
    for (int n = 0; n < NumNodes; n++) begin
      map_expect_reset(n);
      expect_irq(n, 1'b0, "after reset");
    end
    fork
      map_check_all(0, "after a reset that followed writes");
      map_check_all(1, "after a reset that followed writes");
      map_check_all(2, "after a reset that followed writes");
    join

    // no window maps the top page after reset
    fork
      map_expect_unmapped(0, 48'hFFFF_FFFF_F040, "after a reset that met a window commit");
      map_expect_unmapped(1, 48'hFFFF_FFFF_F040, "after a reset that met a window commit");
      map_expect_unmapped(2, 48'hFFFF_FFFF_F040, "after a reset that met a window commit");
    join

    // LINK_EN alone, with every addressing register at its reset value
    for (int n = 0; n < NumNodes; n++) map_write_check(n, map_find(RegCtrl), 32'h1);
    wait_cycles(64);
    reset_all();
    for (int n = 0; n < NumNodes; n++) begin
      map_expect_reset(n);
      map_check_all(n, "after a reset that followed LINK_EN");
    end
    map_quiet_link = 0;
  endtask
