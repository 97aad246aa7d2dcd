// Element fetch: turns accepted grants and responses into whole elements for the frame builder.
//
// A request reads its descriptor in the accept cycle, builds its header with CRC and reads its
// mask and touched data slots in the next, and captures them into the element queue in the
// third. A response takes the same path with its data from the response data buffer. Acceptance
// is credit based, so the queue always has room for what the pipeline carries.
module hsk_tx_fetch
  import hsk_pkg::*;
#(
    parameter int unsigned Depth = 4,
    localparam int unsigned ElemSlots = 2 + SlotsPerBlock,
    localparam int unsigned InflightW = $clog2(Depth + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // accepted element
    input  logic                                        take_valid_i,
    input  fclass_e                                     take_class_i,
    input  logic                                        take_first_i,
    input  logic      [        PeerW-1:0]               take_peer_i,
    input  logic      [              3:0]               take_slots_i,
    input  logic      [              1:0]               take_rsv_i,
    input  logic      [   StreamGenW-1:0]               take_gen_i,
    input  logic      [         QidW-1:0]               take_qid_i,
    input  rsp_desc_t                                   take_rsp_i,
    output logic                                        room_o,
    output logic      [    InflightW-1:0]               inflight_o,
    // grant of an old stream generation, completed locally
    output logic                                        void_valid_o,
    output logic      [         QidW-1:0]               void_qid_o,
    // oldest element not yet queued
    output logic                                        stage_valid_o,
    output logic      [        PeerW-1:0]               stage_peer_o,
    output fclass_e                                     stage_class_o,
    output logic                                        stage_follows_o,
    // ingress request table and write-data buffer
    output logic                                        desc_rd_valid_o,
    output logic      [         QidW-1:0]               desc_rd_qid_o,
    input  req_desc_t                                   desc_rd_i,
    output logic      [  SlotsPerBlock:0]               wdb_rd_valid_o,
    output logic      [  SlotsPerBlock:0][  WrTagW-1:0] wdb_rd_wtag_o,
    input  logic      [  SlotsPerBlock:0][   SlotW-1:0] wdb_rd_data_i,
    // response data buffer
    output logic      [SlotsPerBlock-1:0]               rsb_rd_valid_o,
    output logic      [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit_o,
    input  logic      [SlotsPerBlock-1:0][   SlotW-1:0] rsb_rd_data_i,
    output logic                                        rsp_release_valid_o,
    output logic      [     RspUnitW-1:0]               rsp_release_unit_o,
    // element queue head
    output logic                                        elem_valid_o,
    input  logic                                        elem_ready_i,
    output logic                                        elem_more_o,
    output logic      [        PeerW-1:0]               elem_peer_o,
    output fclass_e                                     elem_class_o,
    output logic                                        elem_first_o,
    output logic      [              3:0]               elem_slots_o,
    output logic      [              1:0]               elem_rsv_o,
    output logic                                        elem_void_o,
    output logic      [   StreamGenW-1:0]               elem_gen_o,
    output logic      [    ElemSlots-1:0][   SlotW-1:0] elem_data_o
);

  typedef struct packed {
    logic [PeerW-1:0] peer;
    fclass_e fclass;
    logic first;
    logic [3:0] slots;
    logic [1:0] rsv;
    logic void_grant;
    logic [StreamGenW-1:0] gen;
  } elem_info_t;

  localparam int unsigned QueueCountW = $clog2(Depth + 1);

  // stage 1: descriptor on the input, data reads issued
  logic s1_valid_q;
  fclass_e s1_class_q;
  logic s1_first_q;
  logic [PeerW-1:0] s1_peer_q;
  logic [3:0] s1_slots_q;
  logic [1:0] s1_rsv_q;
  logic [StreamGenW-1:0] s1_gen_q;
  logic [QidW-1:0] s1_qid_q;
  rsp_desc_t s1_rsp_q;

  // stage 2: data on the input, captured into the queue
  logic s2_valid_q;
  fclass_e s2_class_q;
  logic s2_first_q;
  logic [PeerW-1:0] s2_peer_q;
  logic [3:0] s2_slots_q;
  logic [1:0] s2_rsv_q;
  logic s2_void_q;
  logic [StreamGenW-1:0] s2_gen_q;
  logic [QidW-1:0] s2_qid_q;
  logic [SlotW-1:0] s2_header_q;
  logic s2_write_q;
  logic s2_rsp_data_q;
  logic [SlotIdxW-1:0] s2_first_slot_q;
  logic [RspUnitW-1:0] s2_unit_q;

  elem_info_t s2_info;
  elem_info_t head;
  logic [ElemSlots-1:0][SlotW-1:0] s2_data;
  logic queue_push_ready;
  logic [QueueCountW-1:0] queue_count;
  logic [ElemSlots-1:0] slot_push_ready;
  logic [ElemSlots-1:0] slot_pop_valid;
  logic [ElemSlots-1:0][QueueCountW-1:0] slot_count;

  // -------------------------------------------------------------------------
  // Stage 0
  // -------------------------------------------------------------------------

  assign desc_rd_valid_o = take_valid_i && take_class_i == ClassReq;
  assign desc_rd_qid_o = take_qid_i;

  assign inflight_o = InflightW'(s1_valid_q) + InflightW'(s2_valid_q) + InflightW'(queue_count);
  assign room_o = inflight_o < InflightW'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_class_q <= ClassReq;
      s1_first_q <= 1'b0;
      s1_peer_q  <= '0;
      s1_slots_q <= '0;
      s1_rsv_q   <= '0;
      s1_gen_q   <= '0;
      s1_qid_q   <= '0;
      s1_rsp_q   <= '0;
    end else begin
      s1_valid_q <= take_valid_i;
      if (take_valid_i) begin
        s1_class_q <= take_class_i;
        s1_first_q <= take_first_i;
        s1_peer_q  <= take_peer_i;
        s1_slots_q <= take_slots_i;
        s1_rsv_q   <= take_rsv_i;
        s1_gen_q   <= take_gen_i;
        s1_qid_q   <= take_qid_i;
        s1_rsp_q   <= take_rsp_i;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1
  // -------------------------------------------------------------------------

  elem_hdr_t header_body;
  elem_hdr_t header;
  logic [15:0] header_crc;
  logic s1_write;
  logic s1_void;
  logic s1_rsp_data;
  logic [SlotIdxW-1:0] first_slot;
  logic [SlotIdxW-1:0] last_slot;
  logic [ByteIdxW-1:0] first_byte;
  logic [ByteIdxW-1:0] last_byte;
  logic [SlotsPerBlock-1:0] touched;

  assign s1_write = s1_valid_q && s1_class_q == ClassReq && desc_rd_i.kind != ReqRead;
  assign s1_rsp_data = s1_valid_q && s1_class_q == ClassRsp && s1_rsp_q.has_data;

  // A request stamped with an older generation than the one its grant was taken in was accepted
  // before its peer's last abandonment. It becomes an element with no slots, so that its lines go
  // back through the packer, and is completed with SLVERR here.
  assign s1_void = s1_valid_q && s1_class_q == ClassReq && desc_rd_i.stream_gen != s1_gen_q;
  assign first_byte = (s1_class_q == ClassReq) ? desc_rd_i.first_byte : s1_rsp_q.first_byte;
  assign last_byte = (s1_class_q == ClassReq) ? desc_rd_i.last_byte : s1_rsp_q.last_byte;
  assign first_slot = first_byte[ByteIdxW-1-:SlotIdxW];
  assign last_slot = last_byte[ByteIdxW-1-:SlotIdxW];

  assign touched = ({SlotsPerBlock{1'b1}} << first_slot) &
      ({SlotsPerBlock{1'b1}} >> (SlotIdxW'(SlotsPerBlock - 1) - last_slot));

  // header
  always_comb begin
    header_body = '0;
    if (s1_class_q == ClassReq) begin
      unique case (desc_rd_i.kind)
        ReqWrite:  header_body.kind = ElemWrReq;
        ReqAtomic: header_body.kind = ElemAtReq;
        default:   header_body.kind = ElemRdReq;
      endcase
      header_body.part  = desc_rd_i.part;
      header_body.wtag  = desc_rd_i.wtag;
      header_body.wgen  = desc_rd_i.wgen;
      header_body.rtag  = desc_rd_i.rtag;
      header_body.rgen  = desc_rd_i.rgen;
      header_body.block = desc_rd_i.block;
      header_body.atop  = desc_rd_i.atop;
      header_body.asize = desc_rd_i.asize;
    end else begin
      header_body.kind   = s1_rsp_q.kind;
      header_body.part   = s1_rsp_q.part;
      header_body.wtag   = s1_rsp_q.wtag;
      header_body.wgen   = s1_rsp_q.wgen;
      header_body.rtag   = s1_rsp_q.rtag;
      header_body.rgen   = s1_rsp_q.rgen;
      header_body.status = s1_rsp_q.status;
    end
    header_body.first_byte = first_byte;
    header_body.last_byte  = last_byte;
  end

  assign header_crc = crc16_tree(SlotW'(header_body));

  always_comb begin
    header = header_body;
    header.crc = header_crc;
  end

  // data reads
  always_comb begin
    wdb_rd_valid_o = '0;
    wdb_rd_valid_o[SlotsPerBlock] = s1_write;
    wdb_rd_valid_o[SlotsPerBlock-1:0] = s1_write ? touched : '0;
    for (int unsigned macro = 0; macro <= SlotsPerBlock; macro++) begin
      wdb_rd_wtag_o[macro] = desc_rd_i.wtag;
    end
    rsb_rd_valid_o = s1_rsp_data ? touched : '0;
    for (int unsigned macro = 0; macro < SlotsPerBlock; macro++) begin
      rsb_rd_unit_o[macro] = s1_rsp_q.unit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_class_q <= ClassReq;
      s2_first_q <= 1'b0;
      s2_peer_q <= '0;
      s2_slots_q <= '0;
      s2_rsv_q <= '0;
      s2_void_q <= 1'b0;
      s2_gen_q <= '0;
      s2_qid_q <= '0;
      s2_header_q <= '0;
      s2_write_q <= 1'b0;
      s2_rsp_data_q <= 1'b0;
      s2_first_slot_q <= '0;
      s2_unit_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_class_q <= s1_class_q;
        s2_first_q <= s1_first_q;
        s2_peer_q <= s1_peer_q;
        s2_slots_q <= s1_slots_q;
        s2_rsv_q <= s1_rsv_q;
        s2_void_q <= s1_void;
        s2_gen_q <= s1_gen_q;
        s2_qid_q <= s1_qid_q;
        s2_header_q <= SlotW'(header);
        s2_write_q <= s1_write;
        s2_rsp_data_q <= s1_rsp_data;
        s2_first_slot_q <= first_slot;
        s2_unit_q <= s1_rsp_q.unit;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2
  // -------------------------------------------------------------------------

  // Data slots are packed from the first touched block slot, so block slot s lands in element
  // slot 2 + s - first for a write and 1 + s - first for a response.
  always_comb begin
    logic [SlotsPerBlock-1:0][SlotW-1:0] write_rot;
    logic [SlotsPerBlock-1:0][SlotW-1:0] rsp_rot;
    for (int unsigned slot = 0; slot < SlotsPerBlock; slot++) begin
      write_rot[slot] = wdb_rd_data_i[SlotIdxW'(slot+s2_first_slot_q)];
      rsp_rot[slot]   = rsb_rd_data_i[SlotIdxW'(slot+s2_first_slot_q)];
    end

    s2_info.peer = s2_peer_q;
    s2_info.fclass = s2_class_q;
    s2_info.first = s2_first_q;
    s2_info.slots = s2_slots_q;
    s2_info.rsv = s2_rsv_q;
    s2_info.void_grant = s2_void_q;
    s2_info.gen = s2_gen_q;
    s2_data = '0;
    s2_data[0] = s2_header_q;
    if (s2_write_q) begin
      s2_data[1] = wdb_rd_data_i[SlotsPerBlock];
      for (int unsigned slot = 0; slot < SlotsPerBlock; slot++) begin
        s2_data[2+slot] = write_rot[slot];
      end
    end else if (s2_rsp_data_q) begin
      for (int unsigned slot = 0; slot < SlotsPerBlock; slot++) begin
        s2_data[1+slot] = rsp_rot[slot];
      end
    end
  end

  assign void_valid_o = s2_valid_q && s2_void_q;
  assign void_qid_o = s2_qid_q;

  // The unit is released the cycle after its only read.
  assign rsp_release_valid_o = s2_valid_q && s2_rsp_data_q;
  assign rsp_release_unit_o  = s2_unit_q;

  // The queue is one FIFO per element slot plus one for the element fields, so that no single
  // array goes over the size that synthesis builds from registers. The fields of the head element
  // sit in a register of their own in front of a FIFO one entry shorter, so that the packer's
  // frame decision starts from flops and not from the read select of the queue.
  logic head_valid_q;
  elem_info_t head_q;
  logic rest_push;
  logic rest_push_ready;
  logic rest_valid;
  elem_info_t rest_head;
  logic [QueueCountW-2:0] rest_count;
  logic head_pop;
  logic head_load;

  assign head_pop  = head_valid_q && elem_ready_i;
  assign head_load = s2_valid_q && (!head_valid_q || (head_pop && !rest_valid));
  assign rest_push = s2_valid_q && !head_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
    end else begin
      if (head_pop && rest_valid) begin
        head_valid_q <= 1'b1;
        head_q <= rest_head;
      end else if (head_load) begin
        head_valid_q <= 1'b1;
        head_q <= s2_info;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  hsk_fifo #(
      .data_t(elem_info_t),
      .Depth (Depth - 1)
  ) u_info (
      .clk_i,
      .rst_ni,
      .push_valid_i(rest_push),
      .push_ready_o(rest_push_ready),
      .push_data_i (s2_info),
      .pop_valid_o (rest_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (rest_head),
      .count_o     (rest_count)
  );

  assign elem_valid_o = head_valid_q;
  assign head = head_q;
  assign queue_count = QueueCountW'(head_valid_q) + QueueCountW'(rest_count);
  assign queue_push_ready = queue_count != QueueCountW'(Depth);

  for (genvar slot = 0; slot < ElemSlots; slot++) begin : gen_slot
    hsk_fifo #(
        .data_t(logic [SlotW-1:0]),
        .Depth (Depth)
    ) u_slot (
        .clk_i,
        .rst_ni,
        .push_valid_i(s2_valid_q),
        .push_ready_o(slot_push_ready[slot]),
        .push_data_i (s2_data[slot]),
        .pop_valid_o (slot_pop_valid[slot]),
        .pop_ready_i (elem_ready_i),
        .pop_data_o  (elem_data_o[slot]),
        .count_o     (slot_count[slot])
    );
  end

  assign elem_more_o = queue_count > QueueCountW'(1);
  assign elem_peer_o = head.peer;
  assign elem_class_o = head.fclass;
  assign elem_first_o = head.first;
  assign elem_slots_o = head.slots;
  assign elem_rsv_o = head.rsv;
  assign elem_void_o = head.void_grant;
  assign elem_gen_o = head.gen;

  // oldest element still in the pipeline
  assign stage_valid_o = s2_valid_q || s1_valid_q;
  assign stage_peer_o = s2_valid_q ? s2_peer_q : s1_peer_q;
  assign stage_class_o = s2_valid_q ? s2_class_q : s1_class_q;
  assign stage_follows_o = s2_valid_q ? !s2_first_q : (s1_valid_q && !s1_first_q);

`ifndef SYNTHESIS
  logic [3:0] desc_slots;
  assign desc_slots = (desc_rd_i.kind == ReqRead) ? 4'd1 : 4'd2 + 4'(data_slots(
      desc_rd_i.first_byte, desc_rd_i.last_byte
  ));

  a_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_valid_i |-> room_o)
  else $error("hsk_tx_fetch: element taken without room");
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> queue_push_ready && &slot_push_ready)
  else $error("hsk_tx_fetch: element queue overflow");
  for (genvar slot = 0; slot < ElemSlots; slot++) begin : gen_slot_check
    a_slot_in_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_count[slot] == queue_count && slot_pop_valid[slot] == elem_valid_o)
    else $error("hsk_tx_fetch: slot queue out of step");
  end
  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rest_valid |-> head_valid_q)
  else $error("hsk_tx_fetch: queued element fields behind an empty head");
  a_rest_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rest_push |-> rest_push_ready)
  else $error("hsk_tx_fetch: element fields lost behind the head");
  a_desc_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_class_q == ClassReq |->
          desc_rd_i.peer == s1_peer_q && desc_slots == s1_slots_q)
  else $error("hsk_tx_fetch: descriptor does not match its grant");
  a_rsp_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_class_q == ClassRsp |-> s1_rsp_q.peer == s1_peer_q)
  else $error("hsk_tx_fetch: response element for another peer");
  a_slots_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_valid_i |-> int'(take_slots_i) <= ElemSlots && take_slots_i != '0)
  else $error("hsk_tx_fetch: element size out of range");
`endif

endmodule
