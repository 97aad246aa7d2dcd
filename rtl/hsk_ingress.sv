// Fabric AXI4 slave. A partition at its tag cap is held at the AW or AR handshake. AW and AR
// accepted in one cycle travel together as one bundle through a window lookup stage and an issue
// stage, which checks the source ACL, hands out tags, stamps the peer's stream generation, writes
// the request table and reports the allocation to complete, one request a cycle and the write
// first. Mapped requests then wait in a short queue for the shaper. W beats are assembled per
// write tag and written into the write-data buffer.
module hsk_ingress
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = hsk_pkg::fab_req_t,
    parameter type fab_rsp_t = hsk_pkg::fab_rsp_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // fabric AR, AW and W (only the ready fields of fab_rsp_o are used)
    // verilator lint_off UNUSEDSIGNAL
    // B and R ready and the AXI attribute fields (lock, cache, prot, qos, region) are not used
    input  fab_req_t                                  fab_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output fab_rsp_t                                  fab_rsp_o,
    // window table writes
    input  fab_win_wr_t                               win_wr_i,
    // shaper
    output logic                                      enq_valid_o,
    input  logic                                      enq_ready_i,
    output shp_enq_t                                  enq_o,
    output logic                                      wdone_valid_o,
    output logic        [     WrTagW-1:0]             wdone_wtag_o,
    output logic                                      wdone_mapped_o,
    // complete
    output logic                                      cpl_rd_alloc_valid_o,
    output cpl_alloc_t                                cpl_rd_alloc_o,
    output logic                                      cpl_wr_alloc_valid_o,
    output cpl_alloc_t                                cpl_wr_alloc_o,
    input  logic                                      tag_free_rd_valid_i,
    input  logic        [     RdTagW-1:0]             tag_free_rd_tag_i,
    input  logic                                      tag_free_wr_valid_i,
    input  logic        [     WrTagW-1:0]             tag_free_wr_tag_i,
    // tx reads of the request table and write-data buffer (data on the next cycle)
    input  logic                                      desc_rd_valid_i,
    input  logic        [       QidW-1:0]             desc_rd_qid_i,
    output req_desc_t                                 desc_rd_o,
    input  logic        [SlotsPerBlock:0]             wdb_rd_valid_i,
    input  logic        [SlotsPerBlock:0][WrTagW-1:0] wdb_rd_wtag_i,
    output logic        [SlotsPerBlock:0][ SlotW-1:0] wdb_rd_data_o,
    // fault log
    output logic                                      fault_valid_o,
    output fault_t                                    fault_o,
    // source ACL rows and tag caps from the CSR
    input  acl_commit_t                               acl_commit_i,
    input  cap_commit_t                               cap_commit_i,
    // send-stream generations and abandonments from tx
    input  stream_gen_t [   MaxPeers-1:0]             stream_gen_i,
    input  peer_event_t                               abandon_i
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned WriteLane = 0;
  localparam int unsigned ReadLane = 1;
  localparam int unsigned PageW = FabAddrW - WinShift;
  localparam int unsigned RemotePageW = HbmAddrW - WinShift;

  // one AXI address beat as accepted
  typedef struct packed {
    logic valid;
    logic [FabIdW-1:0] id;
    logic [FabAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [5:0] atop;
    logic [PartW-1:0] part;
  } addr_beat_t;

  // one request after the window lookup
  typedef struct packed {
    logic [FabIdW-1:0] id;
    logic [FabAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [5:0] atop;
    logic [PartW-1:0] part;
    logic returns_data;
    logic [1:0] status;
    logic [PeerW-1:0] peer;
    logic [RemotePageW-1:0] delta;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
  } lookup_t;

  logic active_q;
  logic w_ready;

  localparam int unsigned AcceptDepth = 2;
  localparam int unsigned AcceptCountW = $clog2(AcceptDepth + 1);

  addr_beat_t [NumLanes-1:0] accept_in;
  logic [AcceptCountW-1:0] accept_count;
  addr_beat_t [NumLanes-1:0] accept_head;
  logic accept_push_ready;
  logic accept_valid;
  logic accept_pop;
  logic aw_fire;
  logic ar_fire;

  logic [NumLanes-1:0][PageW-1:0] page;
  logic [NumLanes-1:0] hit;
  logic [NumLanes-1:0][PeerW-1:0] peer;
  logic [NumLanes-1:0][RemotePageW-1:0] delta;
  logic [NumLanes-1:0] supported;
  logic [NumLanes-1:0] returns_data;
  logic [NumLanes-1:0][ByteIdxW-1:0] first_byte;
  logic [NumLanes-1:0][ByteIdxW-1:0] last_byte;
  lookup_t [NumLanes-1:0] lookup_d;
  lookup_t [NumLanes-1:0] lookup_q;
  logic [NumLanes-1:0] pending_q;
  logic [MaxPeers-1:0] issue_abandoned_q;

  lookup_t cur;
  logic cur_write;
  logic cur_mapped;
  logic cur_allowed;
  logic cur_sent;
  logic cur_stale;
  stream_gen_t cur_gen;
  stream_gen_t cur_stamp;
  logic [1:0] cur_status;
  logic [SlotIdxW:0] cur_slots;
  logic [HbmAddrW-ByteIdxW-1:0] cur_block;
  logic issue;
  logic [NumLanes-1:0] pending_next;
  logic wtag_avail;
  logic [WrTagW-1:0] wtag;
  logic [GenW-1:0] wgen;
  logic rtag_avail;
  logic [RdTagW-1:0] rtag;
  logic [GenW-1:0] rgen;
  logic need_wtag;
  logic need_rtag;
  logic acl_busy;
  logic [NumLanes-1:0] allow;
  logic aw_room;
  logic ar_room;
  logic enq_push_ready;
  logic info_ready;
  req_desc_t desc;
  shp_enq_t enq_entry;
  cpl_alloc_t alloc;

  logic cpl_rd_alloc_valid_q;
  logic cpl_wr_alloc_valid_q;
  cpl_alloc_t cpl_alloc_q;
  logic fault_valid_q;
  fault_t fault_q;

  // No channel takes a transfer until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // AW and AR acceptance
  // READY depends on AxUSER through the partition's room bit, a short path from flops.
  assign fab_rsp_o = '{
          aw_ready: active_q && accept_push_ready && aw_room,
          ar_ready: active_q && accept_push_ready && ar_room,
          w_ready: w_ready,
          default: '0
      };

  assign aw_fire = fab_req_i.aw_valid && fab_rsp_o.aw_ready;
  assign ar_fire = fab_req_i.ar_valid && fab_rsp_o.ar_ready;

  assign accept_in[WriteLane] = '{
          valid: aw_fire,
          id: fab_req_i.aw.id,
          addr: fab_req_i.aw.addr,
          len: fab_req_i.aw.len,
          size: fab_req_i.aw.size,
          burst: fab_req_i.aw.burst,
          atop: fab_req_i.aw.atop,
          part: fab_req_i.aw.user[PartW-1:0]
      };
  assign accept_in[ReadLane] = '{
          valid: ar_fire,
          id: fab_req_i.ar.id,
          addr: fab_req_i.ar.addr,
          len: fab_req_i.ar.len,
          size: fab_req_i.ar.size,
          burst: fab_req_i.ar.burst,
          atop: '0,
          part: fab_req_i.ar.user[PartW-1:0]
      };

  hsk_fifo #(
      .data_t(addr_beat_t[NumLanes-1:0]),
      .Depth (AcceptDepth)
  ) u_accept (
      .clk_i,
      .rst_ni,
      .push_valid_i(aw_fire || ar_fire),
      .push_ready_o(accept_push_ready),
      .push_data_i (accept_in),
      .pop_valid_o (accept_valid),
      .pop_ready_i (accept_pop),
      .pop_data_o  (accept_head),
      .count_o     (accept_count)
  );

  // Abandonments while a request waits
  // A request accepted before its peer's streams were abandoned belongs to the old streams, even
  // when it reaches the issue stage later. Each accept queue entry, and the bundle in the issue
  // stage, collects the peers abandoned since its handshake. The mask moves on whole rather than
  // as one bit per lane, which would put a select by the looked-up peer behind the window lookup.
  logic [MaxPeers-1:0] abandon_mask;
  logic [AcceptDepth-1:0][MaxPeers-1:0] abandoned_q;
  logic [AcceptDepth-1:0][MaxPeers-1:0] abandoned_d;
  logic [MaxPeers-1:0] head_abandoned;

  assign abandon_mask   = abandon_i.valid ? (MaxPeers'(1) << abandon_i.peer) : '0;
  assign head_abandoned = abandoned_q[0] | abandon_mask;

  // Free slots may collect bits too, because a push clears its slot.
  always_comb begin
    abandoned_d[0] = (accept_pop ? abandoned_q[1] : abandoned_q[0]) | abandon_mask;
    abandoned_d[1] = (accept_pop ? '0 : abandoned_q[1]) | abandon_mask;
    if (aw_fire || ar_fire) abandoned_d[accept_count-AcceptCountW'(accept_pop)] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abandoned_q <= '0;
    else abandoned_q <= abandoned_d;
  end

  // window lookup and burst check
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lookup
    assign page[lane] = accept_head[lane].addr[FabAddrW-1:WinShift];

    hsk_ingress_burst u_burst (
        .addr_i        (accept_head[lane].addr[ByteIdxW-1:0]),
        .len_i         (accept_head[lane].len),
        .size_i        (accept_head[lane].size),
        .burst_i       (accept_head[lane].burst),
        .atop_i        (accept_head[lane].atop),
        .supported_o   (supported[lane]),
        .returns_data_o(returns_data[lane]),
        .first_byte_o  (first_byte[lane]),
        .last_byte_o   (last_byte[lane])
    );

    // An unmapped address is DECERR even when the burst form is unsupported.
    always_comb begin
      lookup_d[lane] = '{
          id: accept_head[lane].id,
          addr: accept_head[lane].addr,
          len: accept_head[lane].len,
          size: accept_head[lane].size,
          burst: accept_head[lane].burst,
          atop: accept_head[lane].atop,
          part: accept_head[lane].part,
          returns_data: (lane == ReadLane) || returns_data[lane],
          status: !hit[lane] ? RespDecErr : !supported[lane] ? RespSlvErr : RespOkay,
          peer: peer[lane],
          delta: delta[lane],
          first_byte: first_byte[lane],
          last_byte: last_byte[lane]
      };
    end
  end

  hsk_ingress_windows #(
      .Cfg(Cfg),
      .NumLanes(NumLanes)
  ) u_windows (
      .clk_i,
      .rst_ni,
      .win_wr_i,
      .page_i (page),
      .hit_o  (hit),
      .peer_o (peer),
      .delta_o(delta)
  );

  // source ACL, read as the bundle enters the issue stage
  hsk_ingress_acl #(
      .NumLanes (NumLanes),
      .WriteLane(WriteLane),
      .ReadLane (ReadLane)
  ) u_acl (
      .clk_i,
      .rst_ni,
      .commit_i       (acl_commit_i),
      .busy_o         (acl_busy),
      .head_valid_i   (accept_valid),
      .lookup_i       (accept_pop),
      .lookup_part_i  ({accept_head[ReadLane].part, accept_head[WriteLane].part}),
      .lookup_atomic_i(accept_head[WriteLane].atop != '0),
      .peer_i         ({lookup_q[ReadLane].peer, lookup_q[WriteLane].peer}),
      .allow_o        (allow)
  );

  // issue stage: the write lane of a bundle goes first
  assign cur_write = pending_q[WriteLane];
  assign cur = cur_write ? lookup_q[WriteLane] : lookup_q[ReadLane];
  assign cur_mapped = (cur.status == RespOkay);
  assign cur_allowed = cur_write ? allow[WriteLane] : allow[ReadLane];

  // A denied request takes the local error path of a failed burst, after DECERR and SLVERR.
  assign cur_sent = cur_mapped && cur_allowed;
  assign cur_status = !cur_mapped ? cur.status : cur_allowed ? RespOkay : RespSlvErr;
  assign cur_slots = data_slots(cur.first_byte, cur.last_byte);
  assign cur_block = {
    RemotePageW'(cur.addr[HbmAddrW-1:WinShift] + cur.delta), cur.addr[WinShift-1:ByteIdxW]
  };

  assign need_wtag = cur_write;
  assign need_rtag = cur.returns_data;
  assign issue = (pending_q != '0) && (!need_wtag || wtag_avail) && (!need_rtag || rtag_avail) &&
      (!cur_mapped || enq_push_ready) && (!cur_write || info_ready);

  always_comb begin
    pending_next[WriteLane] = pending_q[WriteLane] && !(issue && cur_write);
    pending_next[ReadLane]  = pending_q[ReadLane] && !(issue && !cur_write);
  end

  assign accept_pop = accept_valid && (pending_next == '0) && !acl_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (accept_pop) begin
      pending_q <= {accept_head[ReadLane].valid, accept_head[WriteLane].valid};
    end else begin
      pending_q <= pending_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_pop) lookup_q <= lookup_d;
  end

  // stream generation stamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issue_abandoned_q <= '0;
    else if (accept_pop) issue_abandoned_q <= head_abandoned;
    else issue_abandoned_q <= issue_abandoned_q | abandon_mask;
  end

  // An old request gets a generation that cannot be the current one.
  assign cur_stale = issue_abandoned_q[cur.peer] || (abandon_i.valid && (abandon_i.peer == cur.peer));
  assign cur_gen = stream_gen_i[cur.peer];
  assign cur_stamp = cur_stale ? cur_gen - 1'b1 : cur_gen;

  // tag pools
  hsk_ingress_tag_pool #(
      .NumTags(Cfg.NumWrTags),
      .TagW   (WrTagW)
  ) u_wr_tags (
      .clk_i,
      .rst_ni,
      .avail_o     (wtag_avail),
      .tag_o       (wtag),
      .gen_o       (wgen),
      .take_i      (issue && need_wtag),
      .free_valid_i(tag_free_wr_valid_i),
      .free_tag_i  (tag_free_wr_tag_i),
      .free_count_o()
  );

  hsk_ingress_tag_pool #(
      .NumTags(Cfg.NumRdTags),
      .TagW   (RdTagW)
  ) u_rd_tags (
      .clk_i,
      .rst_ni,
      .avail_o     (rtag_avail),
      .tag_o       (rtag),
      .gen_o       (rgen),
      .take_i      (issue && need_rtag),
      .free_valid_i(tag_free_rd_valid_i),
      .free_tag_i  (tag_free_rd_tag_i),
      .free_count_o()
  );

  // tag caps at the handshakes
  hsk_ingress_caps #(
      .Cfg(Cfg)
  ) u_caps (
      .clk_i,
      .rst_ni,
      .commit_i         (cap_commit_i),
      .aw_valid_i       (fab_req_i.aw_valid),
      .aw_part_i        (fab_req_i.aw.user[PartW-1:0]),
      .aw_returns_data_i(fab_req_i.aw.atop[5]),
      .ar_part_i        (fab_req_i.ar.user[PartW-1:0]),
      .aw_room_o        (aw_room),
      .ar_room_o        (ar_room),
      .aw_fire_i        (aw_fire),
      .ar_fire_i        (ar_fire),
      .take_rd_i        (issue && need_rtag),
      .take_rd_tag_i    (rtag),
      .take_wr_i        (issue && need_wtag),
      .take_wr_tag_i    (wtag),
      .take_part_i      (cur.part),
      .free_rd_i        (tag_free_rd_valid_i),
      .free_rd_tag_i    (tag_free_rd_tag_i),
      .free_wr_i        (tag_free_wr_valid_i),
      .free_wr_tag_i    (tag_free_wr_tag_i)
  );

  // request table
  always_comb begin
    desc = '{
        kind: !cur_write ? ReqRead : (cur.atop != '0) ? ReqAtomic : ReqWrite,
        part: cur.part,
        peer: cur.peer,
        block: cur_block,
        first_byte: cur.first_byte,
        last_byte: cur.last_byte,
        atop: cur.atop,
        asize: cur.size,
        wtag: cur_write ? wtag : '0,
        wgen: cur_write ? wgen : '0,
        rtag: need_rtag ? rtag : '0,
        rgen: need_rtag ? rgen : '0,
        stream_gen: cur_stamp
    };
  end

  // The table write is registered, which keeps the remote block adder away from the RAM inputs.
  // tx reads an entry only after its grant, which comes after the write.
  logic table_wr_q;
  logic [QidW-1:0] table_qid_q;
  req_desc_t table_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) table_wr_q <= 1'b0;
    else table_wr_q <= issue && cur_mapped;
  end

  always_ff @(posedge clk_i) begin
    if (issue && cur_mapped) begin
      table_qid_q  <= cur_write ? qid_of_wtag(wtag) : qid_of_rtag(rtag);
      table_desc_q <= desc;
    end
  end

  hsk_ingress_req_table u_req_table (
      .clk_i,
      .rst_ni,
      .wr_valid_i(table_wr_q),
      .wr_qid_i  (table_qid_q),
      .wr_desc_i (table_desc_q),
      .rd_valid_i(desc_rd_valid_i),
      .rd_qid_i  (desc_rd_qid_i),
      .rd_desc_o (desc_rd_o)
  );

  // shaper queue
  always_comb begin
    enq_entry = '{
        qid: cur_write ? qid_of_wtag(wtag) : qid_of_rtag(rtag),
        kind: desc.kind,
        part: cur.part,
        peer: cur.peer,
        req_slots: cur_write ? 4'(cur_slots) + 4'd2 : 4'd1,
        rsp_slots: cur.returns_data ? 4'(cur_slots) + 4'd1 : 4'd1
    };
  end

  hsk_fifo #(
      .data_t(shp_enq_t),
      .Depth (2)
  ) u_enq (
      .clk_i,
      .rst_ni,
      .push_valid_i(issue && cur_sent),
      .push_ready_o(enq_push_ready),
      .push_data_i (enq_entry),
      .pop_valid_o (enq_valid_o),
      .pop_ready_i (enq_ready_i),
      .pop_data_o  (enq_o),
      .count_o     ()
  );

  // Complete sees ReqAtomic only for an atomic that returns R data. An AtomicStore
  // is answered like a write, with a B alone.
  always_comb begin
    alloc = '{
        id: cur.id,
        kind: !cur_write ? ReqRead : cur.returns_data ? ReqAtomic : ReqWrite,
        peer: cur.peer,
        wtag: cur_write ? wtag : '0,
        wgen: cur_write ? wgen : '0,
        rtag: need_rtag ? rtag : '0,
        rgen: need_rtag ? rgen : '0,
        len: cur.len,
        size: cur.size,
        burst: cur.burst,
        addr_lo: cur.addr[ByteIdxW-1:0],
        status: cur_status,
        stream_gen: cur_stamp
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_rd_alloc_valid_q <= 1'b0;
      cpl_wr_alloc_valid_q <= 1'b0;
      fault_valid_q <= 1'b0;
    end else begin
      cpl_rd_alloc_valid_q <= issue && !cur_write;
      cpl_wr_alloc_valid_q <= issue && cur_write;
      fault_valid_q <= issue && ((cur.status == RespDecErr) || (cur_mapped && !cur_allowed));
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      cpl_alloc_q <= alloc;
      if (cur_mapped) begin
        fault_q <= '{
            code: FaultAcl,
            part: cur.part,
            peer: cur.peer,
            addr: FabAddrW'({cur_block, cur.first_byte})
        };
      end else begin
        fault_q <= '{code: FaultDecErr, part: cur.part, peer: '0, addr: cur.addr};
      end
    end
  end

  assign cpl_rd_alloc_valid_o = cpl_rd_alloc_valid_q;
  assign cpl_rd_alloc_o = cpl_alloc_q;
  assign cpl_wr_alloc_valid_o = cpl_wr_alloc_valid_q;
  assign cpl_wr_alloc_o = cpl_alloc_q;
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;

  // W channel and write-data buffer
  // An atomic's W beat carries its whole outbound data, which for an AtomicCompare that names the
  // upper half starts below AWADDR, so its lanes start at the window aligned to AWSIZE.
  logic [ByteIdxW-1:0] w_addr;
  assign w_addr = (cur.atop != '0) ?
      cur.addr[ByteIdxW-1:0] & ~ByteIdxW'((9'd1 << cur.size) - 9'd1) : cur.addr[ByteIdxW-1:0];

  hsk_ingress_wdata u_wdata (
      .clk_i,
      .rst_ni,
      .active_i         (active_q),
      .aw_accept_i      (aw_fire),
      .w_valid_i        (fab_req_i.w_valid),
      .w_ready_o        (w_ready),
      .w_data_i         (fab_req_i.w.data),
      .w_strb_i         (fab_req_i.w.strb),
      .w_last_i         (fab_req_i.w.last),
      .info_valid_i     (issue && cur_write),
      .info_ready_o     (info_ready),
      .info_wtag_i      (wtag),
      .info_drop_i      (!cur_sent),
      .info_addr_i      (w_addr),
      .info_len_i       (cur.len),
      .info_size_i      (cur.size),
      .info_wrap_i      ((cur.burst == BurstWrap) && (cur.atop == '0)),
      .info_first_byte_i(cur.first_byte),
      .info_last_byte_i (cur.last_byte),
      .rd_valid_i       (wdb_rd_valid_i),
      .rd_wtag_i        (wdb_rd_wtag_i),
      .rd_data_o        (wdb_rd_data_o),
      .wdone_valid_o,
      .wdone_wtag_o,
      .wdone_mapped_o
  );

`ifndef SYNTHESIS
  a_enq_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_o && !enq_ready_i |=> enq_valid_o && $stable(
      enq_o
  ))
  else $error("ingress: enq changed while waiting");
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_i.aw_valid && !fab_rsp_o.aw_ready |=> fab_req_i.aw_valid && $stable(
      fab_req_i.aw
  ))
  else $error("ingress: AW changed while waiting");
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_i.ar_valid && !fab_rsp_o.ar_ready |=> fab_req_i.ar_valid && $stable(
      fab_req_i.ar
  ))
  else $error("ingress: AR changed while waiting");
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !active_q |-> !fab_rsp_o.aw_ready && !fab_rsp_o.ar_ready &&
      !fab_rsp_o.w_ready);
  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cpl_rd_alloc_valid_o && cpl_wr_alloc_valid_o));
  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && !cur_write |-> !pending_q[WriteLane]);
  a_fault_with_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_o |-> (cpl_rd_alloc_valid_o || cpl_wr_alloc_valid_o) &&
      cpl_alloc_q.status == ((fault_o.code == FaultAcl) ? RespSlvErr : RespDecErr));
  a_denied_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && cur_mapped && !cur_allowed |=> fault_valid_o && fault_o.code == FaultAcl);
`endif

endmodule
