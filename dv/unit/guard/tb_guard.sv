// Unit testbench of hsk_guard with a reference table and a target model that counts per epoch
`timescale 1ns / 1ps
module tb_guard;
  import hsk_pkg::*;

  localparam time ClkPeriod = 3ns;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned TestParts = 4;
  localparam int unsigned PageW = HbmAddrW - WinShift;
  localparam int unsigned BlockW = HbmAddrW - ByteIdxW;
  localparam int unsigned PageInBlockW = WinShift - ByteIdxW;
  // a commit is in force at the first boundary outside a hold cycle from this many cycles after it
  localparam int unsigned CommitSetup = 3;
  // busy must drop this soon once nothing is left to wait for
  localparam int unsigned BusySettle = 20;
  localparam int unsigned MaxCycles = 3000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(ClkPeriod / 2) clk = ~clk;

  // -------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------

  logic [NumPorts-1:0] req_valid;
  guard_req_t [NumPorts-1:0] req;
  logic [NumPorts-1:0] rsp_valid;
  guard_rsp_t [NumPorts-1:0] rsp;
  logic frame_boundary;
  logic hold;
  guard_commit_t commit;
  logic busy;
  logic [2**EpochW-1:0] epoch_busy;

  hsk_guard #(
      .Cfg(DefaultCfg),
      .NumPorts(NumPorts)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_i(req),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .frame_boundary_i(frame_boundary),
      .hold_o(hold),
      .commit_i(commit),
      .busy_o(busy),
      .epoch_busy_i(epoch_busy)
  );

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned lookups_checked = 0;
  int unsigned swaps_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // -------------------------------------------------------------------------
  // Reference table
  // -------------------------------------------------------------------------

  typedef guard_win_t row_t[GuardWindows];

  typedef struct {
    longint unsigned cycle;
    int unsigned part;
    row_t row;
  } commit_t;

  row_t table_now[MaxParts];
  int unsigned version_now[MaxParts];
  commit_t pending[$];

  function automatic guard_rsp_t reference(input int unsigned part, input req_kind_e kind,
                                           input logic [BlockW-1:0] block);
    guard_rsp_t result;
    logic [PageW-1:0] page;
    page = block[BlockW-1:PageInBlockW];
    result = '0;
    result.block = block;
    for (int w = GuardWindows - 1; w >= 0; w--) begin
      guard_win_t win;
      logic permitted;
      win = table_now[part][w];
      permitted = (kind == ReqRead) ? win.perm_read :
          (kind == ReqWrite) ? win.perm_write : win.perm_atomic;
      if (win.valid && permitted && page >= win.base && page <= win.limit) begin
        result.ok = 1'b1;
        result.block = {PageW'(win.reloc + (page - win.base)), block[PageInBlockW-1:0]};
      end
    end
    return result;
  endfunction

  // -------------------------------------------------------------------------
  // Target model: accesses in flight per epoch, answered after a drawn latency
  // -------------------------------------------------------------------------

  typedef struct {
    int unsigned part;
    int unsigned version;
    logic [EpochW-1:0] epoch;
    longint unsigned done_cycle;
    bit pushed;
  } access_t;

  typedef struct {
    bit valid;
    guard_rsp_t expected;
    int unsigned part;
    int unsigned version;
  } lookup_t;

  access_t in_flight[$];
  lookup_t pipe[NumPorts][2];
  int unsigned epoch_count[2**EpochW];
  int unsigned latency_min = 10;
  int unsigned latency_max = 400;

  // the counts change at the clock edge, so they reach the guard from the falling edge
  always @(negedge clk) begin
    for (int e = 0; e < 2 ** EpochW; e++) epoch_busy[e] = (epoch_count[e] != 0);
  end

  // -------------------------------------------------------------------------
  // Checks, cycle by cycle
  // -------------------------------------------------------------------------

  always @(posedge clk iff rst_n) begin
    // commits seen at the port
    if (commit.valid) begin
      commit_t c;
      c.cycle = cycle;
      c.part  = commit.part;
      foreach (c.row[w]) c.row[w] = commit.row[w];
      pending.push_back(c);
    end

    // swap at a boundary outside a hold cycle
    if (frame_boundary && !hold) begin
      commit_t rest[$];
      rest.delete();
      foreach (pending[i]) begin
        if (pending[i].cycle + CommitSetup <= cycle) begin
          table_now[pending[i].part] = pending[i].row;
          version_now[pending[i].part]++;
          swaps_seen++;
        end else begin
          rest.push_back(pending[i]);
        end
      end
      pending = rest;
    end

    // answers leave the counts
    for (int i = in_flight.size() - 1; i >= 0; i--) begin
      if (in_flight[i].pushed && in_flight[i].done_cycle <= cycle) begin
        epoch_count[in_flight[i].epoch]--;
        in_flight.delete(i);
      end
    end

    // results two cycles after their lookups, pushed to the target in that cycle
    for (int p = 0; p < NumPorts; p++) begin
      if (rsp_valid[p] !== pipe[p][1].valid) begin
        fail($sformatf(
             "port %0d result valid %b, lookup two cycles earlier %0d",
             p,
             rsp_valid[p],
             pipe[p][1].valid
             ));
      end else if (pipe[p][1].valid) begin
        access_t a;
        lookups_checked++;
        if (rsp[p].ok !== pipe[p][1].expected.ok ||
            (rsp[p].ok && rsp[p].block !== pipe[p][1].expected.block) ||
            (!rsp[p].ok && rsp[p].block !== pipe[p][1].expected.block)) begin
          fail($sformatf(
               "port %0d partition %0d: ok %b block %h, expected ok %b block %h",
               p,
               pipe[p][1].part,
               rsp[p].ok,
               rsp[p].block,
               pipe[p][1].expected.ok,
               pipe[p][1].expected.block
               ));
        end
        a.part = pipe[p][1].part;
        a.version = pipe[p][1].version;
        a.epoch = rsp[p].epoch;
        a.done_cycle = cycle + $urandom_range(latency_min, latency_max);
        a.pushed = 1;
        in_flight.push_back(a);
        epoch_count[rsp[p].epoch]++;
      end
      pipe[p][1] = pipe[p][0];
      pipe[p][0].valid = 0;
      if (req_valid[p]) begin
        if (hold) fail($sformatf("port %0d lookup in a hold cycle", p));
        pipe[p][0].valid = 1;
        pipe[p][0].part = req[p].part;
        pipe[p][0].version = version_now[req[p].part];
        pipe[p][0].expected = reference(req[p].part, req[p].kind, req[p].block);
      end
    end

    // Busy rule: from the cycle after a commit until its row is in force and every access checked
    // under an older row of that partition has been answered. Lookups not yet pushed count too.
    if (!busy) begin
      bit stale;
      stale = 0;
      foreach (pending[i]) if (pending[i].cycle < cycle) stale = 1;
      if (stale) fail("busy low while a commit is not in force");
      stale = 0;
      foreach (in_flight[i]) if (in_flight[i].version != version_now[in_flight[i].part]) stale = 1;
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < 2; s++) begin
          if (pipe[p][s].valid && pipe[p][s].version != version_now[pipe[p][s].part]) stale = 1;
        end
      end
      if (stale) fail("busy low while an access checked under an older row is in flight");
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  bit traffic_on = 0;
  bit directed = 0;
  int unsigned boundary_pct = 15;
  int unsigned lookup_pct = 60;
  int unsigned traffic_parts = TestParts;

  function automatic guard_win_t random_window();
    guard_win_t win;
    win = '0;
    win.valid = ($urandom_range(0, 4) != 0);
    win.perm_read = $urandom_range(0, 1);
    win.perm_write = $urandom_range(0, 1);
    win.perm_atomic = $urandom_range(0, 1);
    win.base = PageW'($urandom_range(0, 60));
    win.limit = win.base + PageW'($urandom_range(0, 6));
    win.reloc = PageW'($urandom);
    return win;
  endfunction

  function automatic guard_req_t random_request(input int unsigned parts);
    guard_req_t r;
    r.kind = req_kind_e'($urandom_range(0, 2));
    r.part = PartW'($urandom_range(0, parts - 1));
    r.block = {PageW'($urandom_range(0, 70)), PageInBlockW'($urandom)};
    r.first_byte = '0;
    r.last_byte = '1;
    return r;
  endfunction

  // lookups and boundaries, driven for the next cycle
  always @(negedge clk) begin
    if (!directed) begin
      frame_boundary = rst_n && ($urandom_range(1, 100) <= boundary_pct);
      for (int p = 0; p < NumPorts; p++) begin
        req[p] = random_request(traffic_parts);
        req_valid[p] = rst_n && traffic_on && !hold && ($urandom_range(1, 100) <= lookup_pct);
      end
    end
  end

  task automatic commit_row(input int unsigned part, input row_t row);
    @(negedge clk);
    commit.valid = 1'b1;
    commit.part  = PartW'(part);
    for (int w = 0; w < GuardWindows; w++) commit.row[w] = row[w];
    @(negedge clk);
    commit.valid = 1'b0;
  endtask

  task automatic commit_random(input int unsigned part);
    row_t row;
    foreach (row[w]) row[w] = random_window();
    commit_row(part, row);
  endtask

  // wait until every access has been answered, then busy must drop
  task automatic settle();
    int unsigned waited;
    traffic_on   = 0;
    boundary_pct = 100;
    while (in_flight.size() != 0 || pending.size() != 0) @(posedge clk);
    waited = 0;
    while (busy && waited < BusySettle) begin
      @(posedge clk);
      waited++;
    end
    if (busy) fail("busy still high with nothing in flight");
    boundary_pct = 15;
  endtask

  // A row of partition 2 committed behind three others, with reads of the first row still at HBM.
  // Each row must be in force at the boundary after it, and the last one allows writes.
  task automatic committed_behind_three();
    row_t read_only;
    row_t read_write;
    row_t same;
    guard_req_t write;
    foreach (read_only[w]) read_only[w] = '0;
    read_only[0] = '{
        valid: 1'b1,
        perm_atomic: 1'b0,
        perm_write: 1'b0,
        perm_read: 1'b1,
        base: PageW'(16),
        limit: PageW'(31),
        reloc: PageW'(28'h0100)
    };
    read_write = read_only;
    read_write[0].perm_write = 1'b1;

    latency_min = 1500;
    latency_max = 1500;
    traffic_parts = 3;
    traffic_on = 1;
    repeat (200) @(posedge clk);
    commit_row(2, read_only);
    repeat (20) @(posedge clk);
    same = table_now[0];
    commit_row(0, same);
    repeat (20) @(posedge clk);
    same = table_now[1];
    commit_row(1, same);
    repeat (20) @(posedge clk);
    commit_row(2, read_write);
    traffic_on = 0;
    repeat (100) @(posedge clk);

    // the write arrives in a frame of its own
    write = '{
        kind: ReqWrite,
        part: PartW'(2),
        block: {PageW'(20), PageInBlockW'(3)},
        first_byte: '0,
        last_byte: '1
    };
    @(negedge clk);
    while (hold) @(negedge clk);
    directed = 1;
    frame_boundary = 1'b0;
    req_valid = '0;
    req_valid[1] = 1'b1;
    req[1] = write;
    @(negedge clk);
    req_valid = '0;
    repeat (3) @(negedge clk);
    directed = 0;
    if (table_now[2][0].perm_write !== 1'b1) fail("row committed behind three others not in force");
    latency_min   = 10;
    latency_max   = 400;
    traffic_parts = TestParts;
    settle();
  endtask

  // random rows, boundaries and commits in bursts, with long HBM latencies now and then
  task automatic random_rounds(input int unsigned rounds);
    for (int r = 0; r < rounds; r++) begin
      int unsigned burst;
      latency_max  = ($urandom_range(0, 2) == 0) ? 1500 : 300;
      boundary_pct = $urandom_range(2, 40);
      traffic_on   = 1;
      repeat ($urandom_range(20, 200)) @(posedge clk);
      burst = $urandom_range(1, 6);
      for (int c = 0; c < burst; c++) begin
        commit_random($urandom_range(0, TestParts - 1));
        if ($urandom_range(0, 1)) repeat ($urandom_range(1, 60)) @(posedge clk);
      end
      repeat ($urandom_range(20, 300)) @(posedge clk);
      if ($urandom_range(0, 3) == 0) settle();
    end
    settle();
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    string test;
    int unsigned rounds;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;

    commit = '0;
    req_valid = '0;
    req = '0;
    frame_boundary = 1'b0;
    for (int p = 0; p < MaxParts; p++) begin
      for (int w = 0; w < GuardWindows; w++) table_now[p][w] = '0;
      version_now[p] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      pipe[p][0].valid = 0;
      pipe[p][1].valid = 0;
    end
    foreach (epoch_count[e]) epoch_count[e] = 0;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // first rows of every partition in use
    for (int p = 0; p < TestParts; p++) commit_random(p);
    settle();

    if (test == "all" || test == "behind_three") committed_behind_three();
    if (test == "all" || test == "random") random_rounds(rounds);

    $display("lookups checked %0d, rows swapped in %0d", lookups_checked, swaps_seen);
    if (lookups_checked == 0) fail("no lookup checked");
    if (errors == 0) $display("PASS tb_guard");
    else $fatal(1, "FAIL tb_guard: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "FAIL tb_guard: watchdog");
  end

endmodule
