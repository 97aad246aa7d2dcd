// Per-partition guard windows with a two-cycle lookup on each of two ports, and shadow rows.
// Each partition has an active and a shadow copy of its eight windows, and a select flop says which
// copy is active. Each port has its own RAM macro per copy, so both ports look up every cycle. A
// lookup reads both copies of the row in its first cycle, picks the active one and compares all
// eight windows in its second, so the result is out two cycles after the request. A commit writes
// the shadow copy of both ports in a cycle that rx keeps free of lookups, and the partition's select
// flips at the next frame boundary. Every lookup carries an epoch, which moves on after a swap once
// the next epoch has drained, so the target can tell when accesses checked under old rows are done.
module hsk_guard
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter int unsigned NumPorts = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // lookups, result two cycles later
    input  logic          [ NumPorts-1:0] req_valid_i,
    input  guard_req_t    [ NumPorts-1:0] req_i,
    output logic          [ NumPorts-1:0] rsp_valid_o,
    output guard_rsp_t    [ NumPorts-1:0] rsp_o,
    // table swap point
    input  logic                          frame_boundary_i,
    // no lookup in this cycle, a row is being written
    output logic                          hold_o,
    // staged rows from the CSR
    input  guard_commit_t                 commit_i,
    output logic                          busy_o,
    // accesses in flight per epoch, from the target
    input  logic          [2**EpochW-1:0] epoch_busy_i
);

  localparam int unsigned PageW = HbmAddrW - WinShift;
  localparam int unsigned BlockW = HbmAddrW - ByteIdxW;
  localparam int unsigned PageInBlockW = WinShift - ByteIdxW;
  localparam int unsigned NumParts = Cfg.NumParts;
  localparam int unsigned NumEpochs = 2 ** EpochW;
  localparam int unsigned CommitDepth = 2;
  // rx pushes an element to the target a few cycles after its lookup, so the old epoch is held busy
  // at least this long after the epoch moves for such elements to be counted before busy can drop.
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  // Stored window: the relocation is kept as an offset from the base so that the second lookup
  // cycle needs a single add.
  typedef struct packed {
    logic valid;
    logic perm_atomic;
    logic perm_write;
    logic perm_read;
    logic [PageW-1:0] base;
    logic [PageW-1:0] limit;
    logic [PageW-1:0] offset;
  } stored_win_t;

  typedef stored_win_t [GuardWindows-1:0] stored_row_t;
  localparam int unsigned RowW = $bits(stored_row_t);

  // selects, swaps and epochs
  logic [MaxParts-1:0] active_q;
  logic [MaxParts-1:0] swap_ready_q;
  logic [1:0][MaxParts-1:0] row_valid_q;
  logic [EpochW-1:0] epoch_q;
  logic stale_q;
  logic swap_now;
  logic advance_now;
  logic [MaxParts-1:0] active_now;
  logic [EpochW-1:0] epoch_now;
  logic [NumPorts-1:0] lookup_copy;

  // commit queue and shadow write, rows kept as stored
  typedef struct packed {
    logic [PartW-1:0] part;
    stored_row_t row;
  } commit_entry_t;

  guard_commit_t commit_q;
  logic commit_push_ready;
  logic commit_valid;
  logic commit_pop;
  logic hold_q;
  commit_entry_t commit_new;
  commit_entry_t commit_head;
  logic commit_copy;
  logic [$clog2(CommitDepth+1)-1:0] commit_count;

  // epoch drain
  logic [DrainW-1:0] drain_q;
  logic [NumEpochs-1:0] old_epochs_busy;
  logic next_epoch_busy;

  // Swap at a boundary
  // A lookup in the boundary cycle already belongs to the new frame, so it sees the swapped select.
  assign swap_now = frame_boundary_i && (swap_ready_q != '0) && !hold_q;
  assign active_now = swap_now ? (active_q ^ swap_ready_q) : active_q;

  // Epoch advance
  // The epoch moves on with a swap, or later once the epoch it would move to has drained, so that
  // two epochs never share one count. Until then the current epoch also holds accesses checked
  // under the rows swapped out (stale_q), and busy stays up. The swap itself does not wait, so a
  // row is in force at the next boundary however long HBM takes to answer older epochs.
  assign next_epoch_busy = epoch_busy_i[EpochW'(epoch_q+1'b1)] || (drain_q != '0);
  assign advance_now = (swap_now || stale_q) && !next_epoch_busy;
  assign epoch_now = advance_now ? EpochW'(epoch_q + 1'b1) : epoch_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) lookup_copy[p] = active_now[req_i[p].part];
  end

  // Commit register
  // The staged row is registered before the offset subtract. Port budgets leave the subtract too
  // little of the cycle once the flow pads the commit inputs for hold at the ports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else begin
      commit_q.valid <= commit_i.valid;
      if (commit_i.valid) begin
        commit_q.part <= commit_i.part;
        commit_q.row  <= commit_i.row;
      end
    end
  end

  // Commit queue
  hsk_fifo #(
      .data_t(commit_entry_t),
      .Depth (CommitDepth)
  ) u_commit_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(commit_q.valid),
      .push_ready_o(commit_push_ready),
      .push_data_i (commit_new),
      .pop_valid_o (commit_valid),
      .pop_ready_i (commit_pop),
      .pop_data_o  (commit_head),
      .count_o     (commit_count)
  );

  // Shadow write
  // A queued row asks rx for a cycle without lookups and goes into the shadow copy of every port in
  // that cycle. Lookups read both copies, so a write cannot share a cycle with any lookup, and
  // deciding it a cycle ahead keeps it off the path from rx to the RAM pins. No swap happens in
  // that cycle, so the row never lands in a copy that becomes active.
  assign commit_copy = !active_q[commit_head.part];
  assign commit_pop = hold_q && commit_valid;
  assign hold_o = hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= (commit_count - (($clog2(CommitDepth + 1))'(commit_pop))) != '0 || commit_q.valid;
    end
  end

  // the offsets are worked out on the way into the queue, off the path to the RAM
  always_comb begin
    commit_new.part = commit_q.part;
    for (int w = 0; w < GuardWindows; w++) begin
      commit_new.row[w].valid = commit_q.row[w].valid;
      commit_new.row[w].perm_atomic = commit_q.row[w].perm_atomic;
      commit_new.row[w].perm_write = commit_q.row[w].perm_write;
      commit_new.row[w].perm_read = commit_q.row[w].perm_read;
      commit_new.row[w].base = commit_q.row[w].base;
      commit_new.row[w].limit = commit_q.row[w].limit;
      commit_new.row[w].offset = commit_q.row[w].reloc - commit_q.row[w].base;
    end
  end

  // Select, swap and epoch state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      swap_ready_q <= '0;
      row_valid_q <= '0;
      epoch_q <= '0;
      stale_q <= 1'b0;
      drain_q <= '0;
    end else begin
      active_q <= active_now;
      if (swap_now) swap_ready_q <= '0;
      if (commit_pop) begin
        swap_ready_q[commit_head.part] <= 1'b1;
        row_valid_q[commit_copy][commit_head.part] <= 1'b1;
      end
      epoch_q <= epoch_now;
      stale_q <= (stale_q || swap_now) && !advance_now;
      if (advance_now) drain_q <= DrainW'(DrainCycles);
      else if (drain_q != '0) drain_q <= drain_q - 1'b1;
    end
  end

  // Lookup ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [1:0] ram_req;
    logic [1:0] ram_we;
    logic [1:0][PartW-1:0] ram_addr;
    logic [1:0][RowW-1:0] ram_rdata;

    // lookup stage 1
    logic s1_valid_q;
    logic [GuardWindows-1:0] s1_copy_q;
    logic [PartW-1:0] s1_part_q;
    logic s1_row_valid;
    req_kind_e s1_kind_q;
    logic [BlockW-1:0] s1_block_q;
    logic [EpochW-1:0] s1_epoch_q;
    stored_row_t s1_row;
    logic [PageW-1:0] s1_page;
    logic [GuardWindows-1:0] hit;
    logic [GuardWindows-1:0][PageW-1:0] moved_page;

    // result register
    logic [GuardWindows-1:0] s2_hit_q;
    logic [GuardWindows-1:0][PageW-1:0] s2_moved_q;
    logic [BlockW-1:0] s2_block_q;
    logic [EpochW-1:0] s2_epoch_q;
    logic hit_any;
    logic [PageW-1:0] hit_page;

    // table copies of this port
    for (genvar c = 0; c < 2; c++) begin : g_copy
      assign ram_we[c]   = commit_pop && (commit_copy == 1'(c));
      assign ram_req[c]  = ram_we[c] || req_valid_i[p];
      assign ram_addr[c] = hold_q ? commit_head.part : req_i[p].part;

      hsk_ram_1p #(
          .Depth(NumParts),
          .Width(RowW)
      ) u_ram (
          .clk_i,
          .req_i  (ram_req[c]),
          .we_i   (ram_we[c]),
          .addr_i (ram_addr[c][$clog2(NumParts)-1:0]),
          .wdata_i(commit_head.row),
          .rdata_o(ram_rdata[c])
      );
    end

    // A request never leaves its 256-byte block, so its byte offsets cannot cross a page.
    logic unused_req_bytes;
    assign unused_req_bytes = ^{req_i[p].first_byte, req_i[p].last_byte};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q <= 1'b0;
        s1_copy_q  <= '0;
        s1_part_q  <= '0;
        s1_kind_q  <= ReqRead;
        s1_block_q <= '0;
        s1_epoch_q <= '0;
      end else begin
        s1_valid_q <= req_valid_i[p];
        if (req_valid_i[p]) begin
          s1_copy_q  <= {GuardWindows{lookup_copy[p]}};
          s1_part_q  <= req_i[p].part;
          s1_kind_q  <= req_i[p].kind;
          s1_block_q <= req_i[p].block;
          s1_epoch_q <= epoch_now;
        end
      end
    end

    // Lookup stage 2
    // A request lies in one 256-byte block and so in one 4 KiB page, and comparing the page is
    // enough. The copy select flop is repeated per window, because a single one fanning out to the
    // whole row was the worst path after synthesis.
    always_comb begin
      stored_row_t row0;
      stored_row_t row1;
      row0 = stored_row_t'(ram_rdata[0]);
      row1 = stored_row_t'(ram_rdata[1]);
      for (int w = 0; w < GuardWindows; w++) s1_row[w] = s1_copy_q[w] ? row1[w] : row0[w];
    end
    assign s1_page = s1_block_q[BlockW-1:PageInBlockW];

    // Rows are written only in hold cycles, which have no lookup, so the flag reads the same a
    // cycle after the request.
    assign s1_row_valid = row_valid_q[s1_copy_q[0]][s1_part_q];

    always_comb begin
      for (int w = 0; w < GuardWindows; w++) begin
        logic permitted;
        unique case (s1_kind_q)
          ReqRead:   permitted = s1_row[w].perm_read;
          ReqWrite:  permitted = s1_row[w].perm_write;
          ReqAtomic: permitted = s1_row[w].perm_atomic;
          default:   permitted = 1'b0;
        endcase
        hit[w] = s1_row_valid && s1_row[w].valid && permitted &&
            (s1_page >= s1_row[w].base) && (s1_page <= s1_row[w].limit);
        moved_page[w] = s1_page + s1_row[w].offset;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_o[p] <= 1'b0;
        s2_hit_q <= '0;
        s2_moved_q <= '0;
        s2_block_q <= '0;
        s2_epoch_q <= '0;
      end else begin
        rsp_valid_o[p] <= s1_valid_q;
        if (s1_valid_q) begin
          s2_hit_q   <= hit;
          s2_moved_q <= moved_page;
          s2_block_q <= s1_block_q;
          s2_epoch_q <= s1_epoch_q;
        end
      end
    end

    // Result
    // The compares and sums are registered and the lowest window that hits is picked after the
    // register, which takes the pick off the path behind the RAM.
    always_comb begin
      hit_any  = 1'b0;
      hit_page = s2_block_q[BlockW-1:PageInBlockW];
      for (int w = GuardWindows - 1; w >= 0; w--) begin
        if (s2_hit_q[w]) begin
          hit_any  = 1'b1;
          hit_page = s2_moved_q[w];
        end
      end
    end

    assign rsp_o[p].ok = hit_any;
    assign rsp_o[p].block = {hit_page, s2_block_q[PageInBlockW-1:0]};
    assign rsp_o[p].epoch = s2_epoch_q;

`ifndef SYNTHESIS
    a_rsp_two_cycles :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[p] |-> ##2 rsp_valid_o[p]);

    a_no_lookup_on_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !req_valid_i[p]);
`endif
  end

  // Busy
  always_comb begin
    old_epochs_busy = epoch_busy_i;
    old_epochs_busy[epoch_q] = 1'b0;
  end

  assign busy_o = commit_q.valid || (commit_count != '0) || (swap_ready_q != '0) || (drain_q != '0) ||
      stale_q || (old_epochs_busy != '0);

`ifndef SYNTHESIS
  a_commit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_q.valid |-> commit_push_ready)
  else $error("hsk_guard: commit queue overflow");

  a_no_epoch_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_now |-> !epoch_busy_i[EpochW'(epoch_q+1'b1)]);

  a_part_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i.valid |-> int'(commit_i.part) < NumParts);
`endif

endmodule
