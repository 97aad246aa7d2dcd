// Request lanes: each lane looks up one element a cycle in its own guard port and pushes it to the
// target with the result two cycles later. The write lane takes the oldest write that still needs a
// lookup, from its queue, from the frame stage or straight from the parser, and the read lane takes
// a read from the frame stage when its queue is empty. A read is looked up no earlier than the last
// older write, so the target sees that write first or in the same cycle. Frame ends follow the last
// push of each frame.
module hsk_rx_req
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // parser, cycle 1
    input  logic                            req_open_i,
    input  logic                            wr_look_valid_i,
    input  logic         [    LaneIdxW-1:0] wr_look_lane_i,
    input  guard_req_t                      wr_look_i,
    // frame stage, cycle 2
    input  logic         [SlotsPerBeat-1:0] req_elem_i,
    input  logic         [SlotsPerBeat-1:0] reserve_i,
    input  rx_elem_t     [SlotsPerBeat-1:0] elem_i,
    input  logic         [       PeerW-1:0] elem_src_i,
    input  logic         [       FnumW-1:0] elem_fnum_i,
    input  logic                            fnum_alloc_i,
    output logic         [    NumFnums-1:0] fnum_open_o,
    input  logic                            fdec_valid_i,
    input  tgt_fend_t                       fdec_i,
    // guard, port 0 for reads and port 1 for writes
    output logic         [             1:0] guard_req_valid_o,
    output guard_req_t   [             1:0] guard_req_o,
    input  logic         [             1:0] guard_rsp_valid_i,
    input  guard_rsp_t   [             1:0] guard_rsp_i,
    input  logic                            guard_hold_i,
    output logic                            frame_boundary_o,
    // target
    output logic                            rd_elem_valid_o,
    output tgt_rd_elem_t                    rd_elem_o,
    output logic                            wr_elem_valid_o,
    output tgt_wr_elem_t                    wr_elem_o,
    output logic                            fend_valid_o,
    output tgt_fend_t                       fend_o
);

  localparam int unsigned RdDepth = Cfg.RdElemDepth;
  localparam int unsigned WrDepth = Cfg.WrElemDepth;
  localparam int unsigned PendW = 7;

  // verilator lint_off UNUSEDSIGNAL
  // each lane keeps only the header fields it needs, and the guard fills in the rest at the push
  function automatic rx_rd_t make_rd(input rx_elem_t e, input logic [PeerW-1:0] src,
                                     input logic [FnumW-1:0] fnum,
                                     input logic [WriteCountW-1:0] after_writes);
    return
    '{
        elem: '{
            fnum: fnum,
            src: src,
            part: e.part,
            rtag: e.rtag,
            rgen: e.rgen,
            block: e.block,
            first_byte: e.first_byte,
            last_byte: e.last_byte,
            guard_ok: 1'b0,
            epoch: '0
        },
        after_writes: after_writes
    }
    ;
  endfunction

  function automatic tgt_wr_elem_t make_wr(input rx_elem_t e, input logic [PeerW-1:0] src,
                                           input logic [FnumW-1:0] fnum);
    return
    '{
        fnum: fnum,
        src: src,
        part: e.part,
        is_atomic: (e.kind == ElemAtReq),
        wtag: e.wtag,
        wgen: e.wgen,
        rtag: e.rtag,
        rgen: e.rgen,
        block: e.block,
        first_byte: e.first_byte,
        last_byte: e.last_byte,
        atop: e.atop,
        asize: e.asize,
        guard_ok: 1'b0,
        epoch: '0,
        line_used: e.line_used,
        line: e.line
    }
    ;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // -------------------------------------------------------------------------
  // Elements of the frame stage
  // -------------------------------------------------------------------------

  logic [SlotsPerBeat-1:0] is_read;
  logic [SlotsPerBeat-1:0] is_write;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      is_read[j]  = req_elem_i[j] && (elem_i[j].kind == ElemRdReq);
      is_write[j] = req_elem_i[j] && (elem_i[j].kind != ElemRdReq);
    end
  end

  // Writes are counted when reserved and when looked up. A read remembers how many writes were
  // reserved before it and is looked up only once all of them have been, or with the last of them.
  logic [WriteCountW-1:0] writes_reserved_q;
  logic [WriteCountW-1:0] writes_looked_q;
  logic [SlotsPerBeat-1:0][WriteCountW-1:0] writes_before;

  logic [SlotsPerBeat:0][WriteCountW-1:0] writes_plus;
  logic [WriteCountW-1:0] writes_reserved_next;

  // The reservations come late, so the sums for every number of reserved writes are formed from
  // the flops first, and the reservations only count and select.
  always_comb begin
    logic [2:0] count;
    for (int k = 0; k <= SlotsPerBeat; k++) writes_plus[k] = writes_reserved_q + WriteCountW'(k);
    count = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      writes_before[j] = writes_plus[count];
      count = count + 3'(is_write[j] && reserve_i[j]);
    end
    writes_reserved_next = writes_plus[count];
  end

  // -------------------------------------------------------------------------
  // Write lane
  // -------------------------------------------------------------------------

  logic direct_wr_q;
  logic [LaneIdxW-1:0] direct_wr_lane_q;
  logic [SlotsPerBeat-1:0] wr_rest;
  logic wr_pending;

  // writes of the frame stage that did not get their lookup in the parser
  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      wr_rest[j] = is_write[j] && !(direct_wr_q && (direct_wr_lane_q == LaneIdxW'(j)));
    end
  end

  assign wr_pending = (wr_rest != '0);

  logic [LaneIdxW-1:0] wr_stage_lane;

  always_comb begin
    wr_stage_lane = '0;
    for (int j = SlotsPerBeat - 1; j >= 0; j--) begin
      if (wr_rest[j]) wr_stage_lane = LaneIdxW'(j);
    end
  end

  logic [SlotsPerBeat-1:0] wr_push;
  tgt_wr_elem_t [SlotsPerBeat-1:0] wr_push_item;
  logic [SlotsPerBeat-1:0] wr_push_q;
  tgt_wr_elem_t [SlotsPerBeat-1:0] wr_push_item_q;
  logic wr_pop;
  logic wr_head_valid;
  tgt_wr_elem_t wr_head;
  logic [7:0] wr_free;
  logic wr_empty;
  logic wr_stage_next;
  logic wr_from_queue;
  logic wr_from_stage;
  logic wr_direct;

  // Oldest first: the queue, then the frame stage, then the parser. The queue falls through from
  // its input register, so a write held there is looked up in the next cycle.
  assign wr_empty = !wr_head_valid;
  assign wr_stage_next = wr_empty && wr_pending;

  // No lookup while the guard writes a row. The hold gates only the valid, so that it stays off
  // the request select and the lookup fields, which have little of the cycle left at the port.
  assign wr_from_queue = wr_head_valid && !guard_hold_i;
  assign wr_from_stage = wr_stage_next && !guard_hold_i;
  assign wr_direct = wr_empty && !wr_pending && wr_look_valid_i && !guard_hold_i;
  assign wr_pop = wr_from_queue;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      wr_push[j] = wr_rest[j] && reserve_i[j] &&
          !(wr_from_stage && (wr_stage_lane == LaneIdxW'(j)));
      wr_push_item[j] = make_wr(elem_i[j], elem_src_i, elem_fnum_i);
    end
  end

  // Queue writes are registered, which takes the queue's write decode off the reservation path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_push_q <= '0;
    end else begin
      wr_push_q <= wr_push;
    end
  end

  // The items load for every write of the beat, reserved or not, because the reservations come
  // too late for the enable of this wide register. Only wr_push_q makes them count.
  always_ff @(posedge clk_i) begin
    if (wr_rest != '0) wr_push_item_q <= wr_push_item;
  end

  hsk_rx_items #(
      .item_t(tgt_wr_elem_t),
      .Depth (WrDepth)
  ) u_wr_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(wr_push_q),
      .push_item_i (wr_push_item_q),
      .pop_ready_i (wr_pop),
      .pop_valid_o (wr_head_valid),
      .pop_item_o  (wr_head),
      .free_o      (wr_free)
  );

  assign guard_req_valid_o[1] = wr_from_queue || wr_from_stage || wr_direct;

  always_comb begin
    guard_req_o[1] = wr_look_i;
    if (wr_head_valid) begin
      guard_req_o[1] = '{
          kind: wr_head.is_atomic ? ReqAtomic : ReqWrite,
          part: wr_head.part,
          block: wr_head.block,
          first_byte: wr_head.first_byte,
          last_byte: wr_head.last_byte
      };
    end else if (wr_pending) begin
      guard_req_o[1] = '{
          kind: (elem_i[wr_stage_lane].kind == ElemAtReq) ? ReqAtomic : ReqWrite,
          part: elem_i[wr_stage_lane].part,
          block: elem_i[wr_stage_lane].block,
          first_byte: elem_i[wr_stage_lane].first_byte,
          last_byte: elem_i[wr_stage_lane].last_byte
      };
    end
  end

  // second and third lookup cycles
  logic wr_s1_valid_q;
  tgt_wr_elem_t wr_s1_q;
  logic wr_s1_valid;
  tgt_wr_elem_t wr_s1;
  logic wr_s2_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the block is replaced by the guard's
  tgt_wr_elem_t wr_s2_q;
  // verilator lint_on UNUSEDSIGNAL

  // a direct lookup learns in its second cycle whether the frame stage reserved it
  always_comb begin
    wr_s1_valid = wr_s1_valid_q;
    wr_s1 = wr_s1_q;
    if (direct_wr_q) begin
      wr_s1_valid = reserve_i[direct_wr_lane_q];
      wr_s1 = make_wr(elem_i[direct_wr_lane_q], elem_src_i, elem_fnum_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_wr_q <= 1'b0;
      direct_wr_lane_q <= '0;
      wr_s1_valid_q <= 1'b0;
      wr_s2_valid_q <= 1'b0;
    end else begin
      direct_wr_q <= wr_direct;
      direct_wr_lane_q <= wr_look_lane_i;
      wr_s1_valid_q <= wr_from_queue || (wr_from_stage && reserve_i[wr_stage_lane]);
      wr_s2_valid_q <= wr_s1_valid;
    end
  end

  // Lookups from the frame stage and the parser load their items whether or not they were
  // reserved, to keep the reservation off the enable.
  always_ff @(posedge clk_i) begin
    if (wr_from_queue || wr_from_stage) begin
      wr_s1_q <= wr_head_valid ? wr_head : wr_push_item[wr_stage_lane];
    end
    if (wr_s1_valid_q || direct_wr_q) wr_s2_q <= wr_s1;
  end

  assign wr_elem_valid_o = wr_s2_valid_q;
  always_comb begin
    wr_elem_o = wr_s2_q;
    wr_elem_o.block = guard_rsp_i[1].block;
    wr_elem_o.guard_ok = guard_rsp_i[1].ok;
    wr_elem_o.epoch = guard_rsp_i[1].epoch;
  end

  // Lookups of the frame stage and the parser count only if reserved. The reservations come late,
  // so they select among sums formed from the flops.
  logic [3:0][WriteCountW-1:0] writes_looked_plus;
  logic [1:0] writes_looked_late;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      writes_looked_plus[k] = writes_looked_q + WriteCountW'(wr_from_queue) + WriteCountW'(k);
    end
  end

  assign writes_looked_late = 2'(wr_from_stage && reserve_i[wr_stage_lane]) +
      2'(direct_wr_q && reserve_i[direct_wr_lane_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_reserved_q <= '0;
      writes_looked_q   <= '0;
    end else begin
      writes_reserved_q <= writes_reserved_next;
      writes_looked_q   <= writes_looked_plus[writes_looked_late];
    end
  end

  // -------------------------------------------------------------------------
  // Read lane
  // -------------------------------------------------------------------------

  logic rd_first_valid;
  logic [LaneIdxW-1:0] rd_first_lane;

  always_comb begin
    rd_first_valid = 1'b0;
    rd_first_lane  = '0;
    for (int j = SlotsPerBeat - 1; j >= 0; j--) begin
      if (is_read[j]) begin
        rd_first_valid = 1'b1;
        rd_first_lane  = LaneIdxW'(j);
      end
    end
  end

  logic rd_pop;
  logic rd_head_valid;
  rx_rd_t rd_head;
  logic [7:0] rd_free;
  logic rd_empty;
  logic rd_head_ready;
  logic rd_queued;
  logic rd_from_queue;
  logic rd_direct;
  logic [SlotsPerBeat-1:0] rd_push;
  rx_rd_t [SlotsPerBeat-1:0] rd_push_item;
  logic [SlotsPerBeat-1:0] rd_push_q;
  rx_rd_t [SlotsPerBeat-1:0] rd_push_item_q;
  logic [WriteCountW-1:0] rd_head_wait;

  // A read may go with the last older write when that write is looked up from the write queue or
  // the frame stage in the same cycle, because the target counts a write pushed with a read as older.
  logic writes_done;
  logic [SlotsPerBeat-1:0] writes_ahead_done;

  assign writes_done = (writes_looked_q == writes_reserved_q) ||
      (wr_head_valid && (writes_looked_q + 1'b1 == writes_reserved_q));

  always_comb begin
    for (int r = 0; r < SlotsPerBeat; r++) begin
      writes_ahead_done[r] = 1'b1;
      for (int j = 0; j < r; j++) begin
        if (wr_rest[j] && !(wr_stage_next && (wr_stage_lane == LaneIdxW'(j)))) begin
          writes_ahead_done[r] = 1'b0;
        end
      end
    end
  end

  // The queue falls through from its input register as well.
  assign rd_empty = !rd_head_valid;
  assign rd_head_wait = rd_head.after_writes - writes_looked_q;
  assign rd_head_ready = (rd_head_wait == '0) || rd_head_wait[WriteCountW-1] ||
      (wr_head_valid && (rd_head_wait == WriteCountW'(1)));
  assign rd_queued = rd_head_valid && rd_head_ready;
  assign rd_from_queue = rd_queued && !guard_hold_i;
  assign rd_direct = rd_empty && rd_first_valid && writes_ahead_done[rd_first_lane] &&
      writes_done && !guard_hold_i;
  assign rd_pop = rd_from_queue;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      rd_push[j] = is_read[j] && reserve_i[j] && !(rd_direct && (rd_first_lane == LaneIdxW'(j)));
      rd_push_item[j] = make_rd(elem_i[j], elem_src_i, elem_fnum_i, writes_before[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_push_q <= '0;
    end else begin
      rd_push_q <= rd_push;
    end
  end

  // loaded for every read of the beat, as in the write lane
  always_ff @(posedge clk_i) begin
    if (is_read != '0) rd_push_item_q <= rd_push_item;
  end

  hsk_rx_items #(
      .item_t(rx_rd_t),
      .Depth (RdDepth)
  ) u_rd_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(rd_push_q),
      .push_item_i (rd_push_item_q),
      .pop_ready_i (rd_pop),
      .pop_valid_o (rd_head_valid),
      .pop_item_o  (rd_head),
      .free_o      (rd_free)
  );

  rx_rd_t rd_look;

  // selected without the hold, as in the write lane
  assign rd_look = rd_head_valid ? rd_head : rd_push_item[rd_first_lane];
  assign guard_req_valid_o[0] = rd_from_queue || rd_direct;
  assign guard_req_o[0] = '{
          kind: ReqRead,
          part: rd_look.elem.part,
          block: rd_look.elem.block,
          first_byte: rd_look.elem.first_byte,
          last_byte: rd_look.elem.last_byte
      };

  logic   rd_s1_valid_q;
  rx_rd_t rd_s1_q;
  logic   rd_s2_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the block is replaced by the guard's, and the write count has done its job
  rx_rd_t rd_s2_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_s1_valid_q <= 1'b0;
      rd_s2_valid_q <= 1'b0;
    end else begin
      rd_s1_valid_q <= rd_from_queue || (rd_direct && reserve_i[rd_first_lane]);
      rd_s2_valid_q <= rd_s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_from_queue || rd_direct) rd_s1_q <= rd_look;
    if (rd_s1_valid_q) rd_s2_q <= rd_s1_q;
  end

  assign rd_elem_valid_o = rd_s2_valid_q;
  always_comb begin
    rd_elem_o = rd_s2_q.elem;
    rd_elem_o.block = guard_rsp_i[0].block;
    rd_elem_o.guard_ok = guard_rsp_i[0].ok;
    rd_elem_o.epoch = guard_rsp_i[0].epoch;
  end

  // -------------------------------------------------------------------------
  // Guard table swaps
  // -------------------------------------------------------------------------

  // No request frame is open in the parser and nothing of an earlier frame waits for a lookup.
  assign frame_boundary_o = !req_open_i && rd_empty && wr_empty && (is_read == '0) && !wr_pending;

  // -------------------------------------------------------------------------
  // Frame numbers and frame ends
  // -------------------------------------------------------------------------

  logic [NumFnums-1:0][PendW-1:0] pending_q;
  logic [NumFnums-1:0] open_q;
  logic [2:0] reserved_now;
  logic [2:0] reserved_q;
  logic [FnumW-1:0] reserved_fnum_q;

  always_comb begin
    reserved_now = '0;
    for (int j = 0; j < SlotsPerBeat; j++) reserved_now = reserved_now + 3'(reserve_i[j]);
  end

  // The reservations arrive late in the cycle, so their count is added to the frame's pending
  // count one cycle later. The decision below adds the registered count itself, which keeps the
  // frame end exactly where it was. The first push of these elements comes a cycle later still.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      reserved_fnum_q <= '0;
    end else begin
      reserved_q <= reserved_now;
      reserved_fnum_q <= elem_fnum_i;
    end
  end

  logic dec_valid;
  tgt_fend_t dec_head;
  logic dec_pop;
  logic [PendW-1:0] dec_left;
  logic dec_push_ready;
  logic [$clog2(NumFnums+1)-1:0] dec_count;

  hsk_fifo #(
      .data_t(tgt_fend_t),
      .Depth (NumFnums)
  ) u_decisions (
      .clk_i,
      .rst_ni,
      .push_valid_i(fdec_valid_i),
      .push_ready_o(dec_push_ready),
      .push_data_i (fdec_i),
      .pop_valid_o (dec_valid),
      .pop_ready_i (dec_pop),
      .pop_data_o  (dec_head),
      .count_o     (dec_count)
  );

  assign dec_left = pending_q[dec_head.fnum] +
      ((reserved_fnum_q == dec_head.fnum) ? PendW'(reserved_q) : '0) -
      PendW'(rd_elem_valid_o && (rd_elem_o.fnum == dec_head.fnum)) -
      PendW'(wr_elem_valid_o && (wr_elem_o.fnum == dec_head.fnum));
  assign dec_pop = dec_valid && (dec_left == '0);

  // registered, so that the target's frame state does not follow the count compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fend_valid_o <= 1'b0;
      fend_o <= '0;
    end else begin
      fend_valid_o <= dec_pop;
      fend_o <= dec_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      open_q <= '0;
    end else begin
      for (int f = 0; f < NumFnums; f++) begin
        logic [PendW-1:0] count;
        count = pending_q[f];
        if (reserved_fnum_q == FnumW'(f)) count = count + PendW'(reserved_q);
        if (rd_elem_valid_o && (rd_elem_o.fnum == FnumW'(f))) count = count - 1'b1;
        if (wr_elem_valid_o && (wr_elem_o.fnum == FnumW'(f))) count = count - 1'b1;
        pending_q[f] <= count;
      end
      if (fend_valid_o) open_q[fend_o.fnum] <= 1'b0;
      if (fnum_alloc_i) open_q[elem_fnum_i] <= 1'b1;
    end
  end

  assign fnum_open_o = open_q;

  // the queues never fill, because the frame stage reserves their slots with the target's
  logic unused;
  assign unused = ^{wr_head_valid, rd_head_valid, guard_rsp_valid_i, dec_count};

`ifndef SYNTHESIS
  a_decision_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdec_valid_i |-> dec_push_ready);
  a_wr_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'($countones(
      wr_push_q
  )) <= int'(wr_free));
  a_rd_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'($countones(
      rd_push_q
  )) <= int'(rd_free));
  a_rd_guard_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_elem_valid_o |-> guard_rsp_valid_i[0]);
  a_wr_guard_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_elem_valid_o |-> guard_rsp_valid_i[1]);
  a_no_lookup_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_hold_i |-> guard_req_valid_o == '0);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fnum_alloc_i |-> !open_q[elem_fnum_i]);
  // every write reserved before a read reaches the target before it or with it
  logic [WriteCountW-1:0] writes_pushed_q;
  logic [WriteCountW-1:0] writes_pushed_now;
  logic [WriteCountW-1:0] rd_writes_missing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) writes_pushed_q <= '0;
    else writes_pushed_q <= writes_pushed_now;
  end

  assign writes_pushed_now = writes_pushed_q + WriteCountW'(wr_elem_valid_o);
  assign rd_writes_missing = rd_s2_q.after_writes - writes_pushed_now;

  a_read_after_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_elem_valid_o |-> rd_writes_missing == '0 || rd_writes_missing[WriteCountW-1]);
  a_wr_lookup_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wr_from_queue, wr_from_stage, wr_direct}
  ));
  a_fend_after_pushes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fend_valid_o |-> open_q[fend_o.fnum]);
`endif

endmodule
