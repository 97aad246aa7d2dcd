// Test programs for the burst forms of the fabric port

  localparam longint unsigned FormBase = 'h4_0000;
  localparam int FormSlotBytes = 2048;
  localparam int PartForms = 5;
  localparam int PartFormsDenied = 12;

  typedef struct {
    int size;
    int len;
    logic [1:0] burst;
    int start;
  } burst_form_t;

  // a slot that refused requests went to, read back at the end
  typedef struct {
    longint unsigned slot;
    int target;
    int part;
  } used_slot_t;

  typedef struct {
    logic [5:0] atop;
    int size;
    int len;
    logic [1:0] burst;
    int start;
  } atomic_form_t;

  function automatic burst_form_t form(int size, int len, logic [1:0] burst, int start);
    burst_form_t shape;
    shape.size = size;
    shape.len = len;
    shape.burst = burst;
    shape.start = start;
    return shape;
  endfunction

  function automatic atomic_form_t atomic_form(logic [5:0] atop, int size, int len, int start,
                                               logic [1:0] burst = BurstIncr);
    atomic_form_t shape;
    shape.atop = atop;
    shape.size = size;
    shape.len = len;
    shape.burst = burst;
    shape.start = start;
    return shape;
  endfunction

  // Read and write forms the port refuses. Starts are offsets in a 2 KiB slot, and the whole slot
  // is read back, so a refused write that ran anyway shows.
  function automatic void refused_forms(ref burst_form_t forms[$]);
    // WRAP of an illegal length, aligned start, 256 bytes or less
    forms.push_back(form(3, 0, BurstWrap, 'h108));
    forms.push_back(form(4, 2, BurstWrap, 'h130));
    forms.push_back(form(2, 4, BurstWrap, 'h10C));
    forms.push_back(form(5, 5, BurstWrap, 'h120));
    forms.push_back(form(0, 6, BurstWrap, 'h103));
    forms.push_back(form(3, 8, BurstWrap, 'h118));
    forms.push_back(form(1, 9, BurstWrap, 'h102));
    forms.push_back(form(4, 10, BurstWrap, 'h110));
    forms.push_back(form(4, 11, BurstWrap, 'h140));
    forms.push_back(form(2, 12, BurstWrap, 'h104));
    forms.push_back(form(0, 13, BurstWrap, 'h105));
    forms.push_back(form(4, 14, BurstWrap, 'h100));
    forms.push_back(form(3, 16, BurstWrap, 'h108));
    // lengths whose low four bits are those of a legal one
    forms.push_back(form(2, 19, BurstWrap, 'h110));
    forms.push_back(form(0, 23, BurstWrap, 'h101));
    forms.push_back(form(3, 31, BurstWrap, 'h100));
    forms.push_back(form(0, 255, BurstWrap, 'h100));
    forms.push_back(form(1, 17, BurstWrap, 'h102));
    forms.push_back(form(7, 2, BurstWrap, 'h100));

    // WRAP of a legal length that starts unaligned to its size
    forms.push_back(form(1, 1, BurstWrap, 'h101));
    forms.push_back(form(2, 3, BurstWrap, 'h112));
    forms.push_back(form(3, 7, BurstWrap, 'h104));
    forms.push_back(form(4, 15, BurstWrap, 'h108));
    forms.push_back(form(5, 3, BurstWrap, 'h11F));
    forms.push_back(form(7, 1, BurstWrap, 'h140));

    // WRAP of a legal length and aligned start, larger than 256 bytes
    forms.push_back(form(7, 3, BurstWrap, 'h180));
    forms.push_back(form(5, 15, BurstWrap, 'h1E0));
    forms.push_back(form(6, 7, BurstWrap, 'h140));
    forms.push_back(form(6, 15, BurstWrap, 'h0C0));
    forms.push_back(form(7, 7, BurstWrap, 'h300));
    forms.push_back(form(7, 15, BurstWrap, 'h480));

    // INCR across a block, FIXED of more than one beat, the reserved burst type
    forms.push_back(form(5, 1, BurstIncr, 'h1F0));
    forms.push_back(form(7, 2, BurstIncr, 'h100));
    forms.push_back(form(0, 255, BurstIncr, 'h101));
    forms.push_back(form(3, 31, BurstIncr, 'h108));
    forms.push_back(form(3, 1, BurstFixed, 'h108));
    forms.push_back(form(7, 3, BurstFixed, 'h100));
    forms.push_back(form(0, 15, BurstFixed, 'h105));
    forms.push_back(form(3, 0, 2'b11, 'h108));
    forms.push_back(form(2, 3, 2'b11, 'h110));
  endfunction

  // legal WRAPs at the edges, in the same block as the refused forms
  function automatic void edge_wraps(ref burst_form_t forms[$]);
    forms.push_back(form(4, 15, BurstWrap, 'h100));
    forms.push_back(form(4, 15, BurstWrap, 'h190));
    forms.push_back(form(7, 1, BurstWrap, 'h180));
    forms.push_back(form(6, 3, BurstWrap, 'h1C0));
    forms.push_back(form(3, 15, BurstWrap, 'h178));
    forms.push_back(form(0, 15, BurstWrap, 'h10F));
    forms.push_back(form(1, 7, BurstWrap, 'h10E));
    forms.push_back(form(5, 7, BurstWrap, 'h1A0));
  endfunction

  // Atomics too long, too large, unaligned, an AtomicCompare of one byte, AWATOP codes that AXI5
  // reserves and the reserved burst type. The long ones are AtomicStores, which have no R beats.
  function automatic void refused_atomics(ref atomic_form_t forms[$]);
    forms.push_back(atomic_form({AtopStore, 4'h0}, 3, 1, 'h108));
    forms.push_back(atomic_form({AtopStore, 4'h3}, 2, 3, 'h110));
    forms.push_back(atomic_form({AtopLoad, 4'h0}, 6, 0, 'h140));
    forms.push_back(atomic_form(AtopSwap, 7, 0, 'h100));
    forms.push_back(atomic_form(AtopCompare, 6, 0, 'h100));
    forms.push_back(atomic_form({AtopStore, 4'h2}, 3, 0, 'h104));
    forms.push_back(atomic_form({AtopLoad, 4'h6}, 2, 0, 'h102));
    forms.push_back(atomic_form(AtopSwap, 5, 0, 'h110));
    forms.push_back(atomic_form(AtopCompare, 3, 0, 'h102));
    forms.push_back(atomic_form(AtopCompare, 5, 0, 'h108));
    forms.push_back(atomic_form(AtopCompare, 0, 0, 'h108));
    forms.push_back(atomic_form(6'b11_0010, 3, 0, 'h108));
    forms.push_back(atomic_form(6'b11_1111, 2, 0, 'h104));
    forms.push_back(atomic_form({AtopStore, 4'h1}, 3, 0, 'h108, 2'b11));
    forms.push_back(atomic_form(AtopSwap, 2, 0, 'h104, 2'b11));
  endfunction

  function automatic longint unsigned form_slot(int node, int slot);
    return FormBase + longint'(node) * 'h4_0000 + longint'(slot) * FormSlotBytes;
  endfunction

  // every 256-byte block of a slot, read back from the partition that wrote it
  task automatic read_back_slot(int node, int target, int part, longint unsigned slot, int id);
    for (int block = 0; block < FormSlotBytes / BlockBytes; block++) begin
      issue(make_txn(node, KindRead, fab_addr(target, slot + block * BlockBytes), part, id, 7, 1,
                     BurstIncr));
    end
  endtask

  // every node's fault log stays empty: refused forms are not logged, nor checked by the ACL
  task automatic check_no_faults();
    for (int n = 0; n < NumNodes; n++) begin
      check_reg(n, RegFaultStatus, 32'h0, "FAULT_STATUS after refused forms");
      check_reg(n, RegFaultInfo, 32'h0, "FAULT_INFO after refused forms");
      check_reg(n, RegIrqStatus, 32'h0, "IRQ_STATUS after refused forms");
    end
  endtask

  // one refused atomic, with a W beat for every beat it claims
  function automatic tb_txn refused_atomic(int node, int target, longint unsigned slot, int part,
                                           int id, atomic_form_t shape);
    tb_txn t = make_txn(node, KindAtomic, fab_addr(target, slot + shape.start), part, id,
                        shape.size, shape.len, shape.burst, shape.atop);
    for (int b = 1; b <= shape.len; b++) begin
      t.wdata.push_back(t.wdata[0]);
      t.wstrb.push_back(t.wstrb[0]);
    end
    return t;
  endfunction

  task automatic test_bad_bursts();
    burst_form_t refused[$];
    burst_form_t edges[$];
    atomic_form_t atomics[$];
    int slots[NumNodes];
    used_slot_t used[NumNodes][$];

    refused_forms(refused);
    edge_wraps(edges);
    refused_atomics(atomics);

    // a partition whose ACL denies everything: its refused forms must still end as forms
    for (int n = 0; n < NumNodes; n++) begin
      commit_acl(n, PartFormsDenied, '0, '0, '0);
      env.part_rd_cap[n][PartForms] = 8;
      env.part_wr_cap[n][PartForms] = 8;
    end
    wait_cycles(2);

    // reads and writes, each refused burst between legal ones on its IDs
    for (int n = 0; n < NumNodes; n++) slots[n] = 0;
    foreach (refused[k]) begin
      for (int n = 0; n < NumNodes; n++) begin
        int target = (n + 1 + k % 2) % NumNodes;
        longint unsigned slot = form_slot(n, slots[n]++);
        burst_form_t shape = refused[k];
        burst_form_t legal = edges[k%edges.size()];
        burst_form_t other = edges[(k+3)%edges.size()];
        int write_id = k % 4;
        int read_id = 4 + k % 4;
        issue(make_txn(n, KindWrite, fab_addr(target, slot + legal.start), PartForms, write_id,
                       legal.size, legal.len, legal.burst));
        issue(make_txn(n, KindWrite, fab_addr(target, slot + shape.start), PartForms, write_id,
                       shape.size, shape.len, shape.burst));
        issue(make_txn(n, KindRead, fab_addr(target, slot + shape.start), PartForms, read_id,
                       shape.size, shape.len, shape.burst));
        issue(make_txn(n, KindWrite, fab_addr(target, slot + other.start), PartForms, write_id,
                       other.size, other.len, other.burst));
        issue(make_txn(n, KindRead, fab_addr(target, slot + other.start), PartForms, read_id,
                       other.size, other.len, other.burst));
        used[n].push_back('{slot, target, PartForms});
        if (k % 3 == 0) begin
          longint unsigned spare = form_slot(n, slots[n]++);
          issue(make_txn(n, KindWrite, fab_addr(target, spare + shape.start), PartFormsDenied, 8,
                         shape.size, shape.len, shape.burst));
          issue(make_txn(n, KindRead, fab_addr(target, spare + shape.start), PartFormsDenied, 9,
                         shape.size, shape.len, shape.burst));
          used[n].push_back('{spare, target, PartFormsDenied});
        end
      end
      for (int n = 0; n < NumNodes; n++) begin
        while (env.aw_q[n].size() + env.ar_q[n].size() > 48) @(posedge clk);
      end
    end

    // atomics, each refused one with a legal one behind it on its ID
    foreach (atomics[k]) begin
      for (int n = 0; n < NumNodes; n++) begin
        int target = (n + 2 - k % 2) % NumNodes;
        longint unsigned slot = form_slot(n, slots[n]++);
        issue(refused_atomic(n, target, slot, PartForms, 16 + k % 4, atomics[k]));
        issue(make_txn(n, KindAtomic, fab_addr(target, slot + 'h110), PartForms, 16 + k % 4, 3, 0,
                       BurstIncr, {AtopLoad, 4'h0}));
        issue(make_txn(n, KindRead, fab_addr(target, slot + 'h100), PartForms, 4, 4, 15,
                       BurstWrap));
        used[n].push_back('{slot, target, PartForms});
        if (k % 4 == 1) begin
          issue(refused_atomic(n, target, slot, PartFormsDenied, 20, atomics[k]));
          used[n].push_back('{slot, target, PartFormsDenied});
        end
      end
    end
    wait_idle();
    check_no_faults();

    // read back every slot; the denied partition is opened for it first
    for (int n = 0; n < NumNodes; n++) commit_acl(n, PartFormsDenied, '1, '1, '1);
    wait_cycles(2);
    for (int n = 0; n < NumNodes; n++) begin
      foreach (used[n][i]) read_back_slot(n, used[n][i].target, used[n][i].part, used[n][i].slot,
                                          10 + i % 4);
    end
    wait_idle();
    check_no_faults();
  endtask
