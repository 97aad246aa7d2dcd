// Receive parser: input register, then the slot CRCs, slot 0 checks and element walk of one beat.
// All four slots of a beat are checked in parallel, and a chain over the lanes finds which slots are
// element headers from the lengths of the headers before them. Headers and slot 0 leave as items for
// the frame stage, data slots of writes go to the landing buffer with their lines allocated here,
// and beats with response data go to the response ring.
module hsk_rx_parse
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    localparam int unsigned BankLines = Cfg.NumLandLines / 2,
    localparam int unsigned BankIdxW = $clog2(BankLines),
    localparam int unsigned BankCountW = $clog2(BankLines + 1)
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  csr_cfg_t                                                       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  axis_req_t                                                      mac_rx_req_i,
    // items for the frame stage
    output logic         [ SlotsPerBeat-1:0]                               item_valid_o,
    output rx_item_t     [ SlotsPerBeat-1:0]                               item_o,
    input  logic         [RspItemCountW-1:0]                               rsp_free_i,
    output logic                                                           req_open_o,
    output logic                                                           hdr_crc_bad_o,
    // first write header of the beat, for its guard lookup in this cycle
    output logic                                                           wr_look_valid_o,
    output logic         [     LaneIdxW-1:0]                               wr_look_lane_o,
    output guard_req_t                                                     wr_look_o,
    // landing line allocation, two lines a bank at most
    input  logic         [              1:0][BankCountW-1:0]               land_free_i,
    input  logic         [              1:0][           1:0][BankIdxW-1:0] land_head_i,
    output logic         [              1:0][           1:0]               land_pop_o,
    // data lanes for the landing buffer, one cycle later
    output logic                                                           s2_valid_o,
    output logic         [        DataW-1:0]                               s2_data_o,
    output logic         [ SlotsPerBeat-1:0]                               s2_mask_o,
    output logic         [ SlotsPerBeat-1:0]                               s2_land_o,
    output logic         [ SlotsPerBeat-1:0][  SlotIdxW-1:0]               s2_block_slot_o,
    output logic         [ SlotsPerBeat-1:0][ LandLineW-1:0]               s2_line_o,
    output logic         [ SlotsPerBeat-1:0]                               s2_line_start_o,
    output logic         [ SlotsPerBeat-1:0]                               s2_line_last_o,
    output logic                                                           s2_frame_last_o,
    // beats with response data, one cycle later
    input  logic         [RspRingCountW-1:0]                               ring_free_i,
    output logic                                                           s2_ring_valid_o,
    output rx_rsp_beat_t                                                   s2_ring_beat_o
);

  localparam int unsigned BeatCountW = 5;
  localparam int unsigned MaxBeatIdx = (1 << BeatCountW) - 1;
  localparam int unsigned MaxRingBeats = (MaxFrameSlots + SlotsPerBeat - 1) / SlotsPerBeat;

  // header fields that the walk needs, decoded for both frame classes
  typedef struct packed {
    logic end_kind;
    logic req_bad;
    logic req_write;
    logic [3:0] req_len;
    logic rsp_bad;
    logic rsp_data;
    logic [3:0] rsp_len;
  } lane_dec_t;

  // verilator lint_off UNUSEDSIGNAL
  // only the kind, status, atomic opcode and byte range matter here
  function automatic lane_dec_t decode(input logic [SlotW-1:0] slot);
    elem_hdr_t h;
    logic [SlotIdxW:0] slots;
    lane_dec_t dec;
    h = elem_hdr_t'(slot);
    slots = data_slots(h.first_byte, h.last_byte);
    dec = '0;
    dec.end_kind = (h.kind == ElemEnd);
    dec.req_bad = (h.first_byte > h.last_byte);
    dec.rsp_bad = (h.first_byte > h.last_byte);
    unique case (h.kind)
      ElemEnd, ElemRdReq: ;
      ElemWrReq, ElemAtReq: begin
        dec.req_write = 1'b1;
        dec.req_len   = 4'(slots) + 4'd1;
      end
      default: dec.req_bad = 1'b1;
    endcase
    unique case (h.kind)
      ElemEnd, ElemWrRsp: ;
      ElemRdRsp: dec.rsp_data = (h.status == RespOkay);
      ElemAtRsp: dec.rsp_data = (h.status == RespOkay) && (h.atop[5:4] != AtopStore);
      default: dec.rsp_bad = 1'b1;
    endcase
    if (dec.rsp_data) dec.rsp_len = 4'(slots);
    if (dec.end_kind) begin
      dec.req_bad = 1'b0;
      dec.rsp_bad = 1'b0;
    end
    return dec;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // -------------------------------------------------------------------------
  // Input register
  // -------------------------------------------------------------------------

  logic s1_valid_q;
  logic [DataW-1:0] s1_data_q;
  logic s1_slot0_full_q;
  logic s1_last_q;
  logic s1_user_q;
  logic [SlotsPerBeat-1:0] s1_present_q;
  logic [SlotsPerBeat-1:0] s1_whole_q;
  lane_dec_t [SlotsPerBeat-1:0] s1_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_last_q    <= 1'b0;
      s1_user_q    <= 1'b0;
      s1_present_q <= '0;
      s1_whole_q   <= '0;
    end else begin
      s1_valid_q <= mac_rx_req_i.tvalid;
      s1_last_q  <= mac_rx_req_i.t.last;
      s1_user_q  <= mac_rx_req_i.t.user;
      for (int j = 0; j < SlotsPerBeat; j++) begin
        s1_present_q[j] <= !mac_rx_req_i.t.last ||
            (mac_rx_req_i.t.keep[SlotBytes*j+:SlotBytes] != '0);
        s1_whole_q[j] <= !mac_rx_req_i.t.last ||
            (mac_rx_req_i.t.keep[SlotBytes*j+:SlotBytes] == '1);
      end
    end
  end

  // Zero-fill the bytes the MAC did not keep, so padding reads as ElemEnd. The header fields of
  // every lane are decoded here already, to shorten the walk in the next cycle.
  logic [DataW-1:0] in_data;

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      in_data[8*b+:8] = mac_rx_req_i.t.keep[b] ? mac_rx_req_i.t.data[8*b+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mac_rx_req_i.tvalid) begin
      s1_data_q <= in_data;
      s1_slot0_full_q <= (mac_rx_req_i.t.keep[SlotBytes-1:0] == '1);
      for (int j = 0; j < SlotsPerBeat; j++) begin
        s1_dec_q[j] <= decode(in_data[SlotW*j+:SlotW]);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Frame state
  // -------------------------------------------------------------------------

  logic in_frame_q;
  logic [BeatCountW-1:0] beat_idx_q;
  logic drop_q;
  logic no_lane_q;
  fclass_e fclass_q;
  logic [FrameSlotIdxW-1:0] next_hdr_q;
  logic done_q;
  logic bad_q;
  logic malformed_q;
  logic land_fail_q;
  logic [RingBeatsW-1:0] ring_beats_q;
  logic [ElemIdxW-1:0] elem_count_q;
  logic [RspTagW-1:0] rsp_tag_q;
  logic alloc_bank_q;

  // element whose body continues into the next beat
  logic [FrameSlotIdxW-1:0] ctx_hdr_slot_q;
  logic ctx_write_q;
  logic ctx_rsp_data_q;
  logic [SlotIdxW-1:0] ctx_first_slot_q;
  logic [SlotIdxW-1:0] ctx_last_slot_q;
  logic ctx_land_ok_q;
  logic [LinesPerBlock-1:0][LandLineW-1:0] ctx_line_q;
  logic [ElemIdxW-1:0] ctx_elem_idx_q;

  logic first_beat;
  logic [FrameSlotIdxW-1:0] slot_base;
  logic [DataW-1:0] beat_data;
  logic [SlotsPerBeat-1:0] lane_present;
  logic [SlotsPerBeat-1:0][SlotW-1:0] lane;
  logic [SlotsPerBeat-1:0] lane_crc_ok;

  assign first_beat = s1_valid_q && !in_frame_q;
  assign slot_base  = first_beat ? '0 : {beat_idx_q, 2'b00};

  assign beat_data  = s1_data_q;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      lane[j] = beat_data[SlotW*j+:SlotW];
      lane_present[j] = s1_present_q[j];
      lane_crc_ok[j] = (crc16_tree(lane[j]) == lane[j][SlotW-1-:16]);
    end
  end

  // -------------------------------------------------------------------------
  // Slot 0 checks
  // -------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // the source MAC, the CRC field and reserved bits are not checked here
  eth_hdr_t eth;
  link_hdr_t link;
  // verilator lint_on UNUSEDSIGNAL
  logic link_ok;
  fclass_e fclass;
  logic drop;

  assign eth = unpack_eth(lane[0]);
  assign link = unpack_link(lane[0]);

  assign link_ok = cfg_i.link_en && s1_slot0_full_q && (eth.dst == peer_mac(
      cfg_i.mac_prefix, cfg_i.own_peer
  )) && (eth.etype == cfg_i.etype) && lane_crc_ok[0] && (link.version == 4'(LinkVersion)) &&
      (link.dst_peer == cfg_i.own_peer) && (int'(link.src_peer) < Cfg.NumPeers) &&
      (link.fclass != fclass_e'(2'd3));

  // A response frame goes to the lane whole or not at all. At its slot 0 the lane must have room
  // for the longest frame, 46 headers and an end of its own, and for the beat of items in the frame
  // stage, which the count does not hold yet, and the ring for 12 beats and the one on its way.
  // Otherwise the frame is overrun: it still goes through the frame stage, which makes its stream
  // decision, but none of its items and beats go to the lane.
  logic no_lane;

  assign fclass = first_beat ? link.fclass : fclass_q;
  assign drop = first_beat ? !link_ok : drop_q;
  assign no_lane = first_beat ? ((link.fclass == ClassRsp) &&
      ((rsp_free_i < RspItemCountW'(MaxFrameSlots + SlotsPerBeat)) ||
       (ring_free_i < RspRingCountW'(MaxRingBeats + 1)))) : no_lane_q;

  // -------------------------------------------------------------------------
  // Element headers of each lane
  // -------------------------------------------------------------------------

  elem_hdr_t [SlotsPerBeat-1:0] hdr;
  logic [SlotsPerBeat-1:0][3:0] body_len;
  logic [SlotsPerBeat-1:0] kind_end;
  logic [SlotsPerBeat-1:0] kind_bad;
  logic [SlotsPerBeat-1:0] kind_write;
  logic [SlotsPerBeat-1:0] kind_rsp_data;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      hdr[j] = elem_hdr_t'(lane[j]);
      kind_end[j] = s1_dec_q[j].end_kind;
      if (fclass == ClassReq) begin
        kind_bad[j] = s1_dec_q[j].req_bad;
        kind_write[j] = s1_dec_q[j].req_write;
        kind_rsp_data[j] = 1'b0;
        body_len[j] = s1_dec_q[j].req_len;
      end else begin
        kind_bad[j] = s1_dec_q[j].rsp_bad;
        kind_write[j] = 1'b0;
        kind_rsp_data[j] = s1_dec_q[j].rsp_data;
        body_len[j] = s1_dec_q[j].rsp_len;
      end
    end
  end

  // chain over the lanes: where the next header sits
  logic [SlotsPerBeat-1:0][FrameSlotIdxW-1:0] lane_slot;
  logic [SlotsPerBeat:0][FrameSlotIdxW-1:0] next_at;
  logic [SlotsPerBeat:0] done_at;
  logic [SlotsPerBeat-1:0] is_hdr;
  logic [SlotsPerBeat-1:0] is_body;

  always_comb begin
    logic [FrameSlotIdxW-1:0] next;
    logic done;
    // the walk of a first beat does not wait for the slot 0 checks
    next = first_beat ? FrameSlotIdxW'(1) : next_hdr_q;
    done = first_beat ? (fclass == ClassCtrl) : (done_q || drop_q);
    next_at[0] = next;
    done_at[0] = done;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      lane_slot[j] = slot_base + FrameSlotIdxW'(j);
      is_hdr[j] = s1_valid_q && lane_present[j] && !done && !(first_beat && j == 0) &&
          (lane_slot[j] == next);
      is_body[j] = s1_valid_q && lane_present[j] && !done && !(first_beat && j == 0) &&
          (lane_slot[j] < next);
      if (is_hdr[j]) begin
        if (kind_end[j] || kind_bad[j]) begin
          done = 1'b1;
        end else begin
          next = lane_slot[j] + FrameSlotIdxW'(1) + FrameSlotIdxW'(body_len[j]);
        end
      end
      next_at[j+1] = next;
      done_at[j+1] = done;
    end
  end

  // real elements, and the CRC state of the frame up to each lane
  logic [SlotsPerBeat-1:0] is_elem;
  logic [SlotsPerBeat:0] bad_at;
  logic [SlotsPerBeat-1:0][ElemIdxW-1:0] elem_idx;
  logic [SlotsPerBeat:0][ElemIdxW-1:0] elem_count_at;

  always_comb begin
    logic bad;
    logic [ElemIdxW-1:0] count;
    bad = first_beat ? 1'b0 : bad_q;
    count = first_beat ? '0 : elem_count_q;
    bad_at[0] = bad;
    elem_count_at[0] = count;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      is_elem[j] = is_hdr[j] && !kind_end[j] && !kind_bad[j];
      elem_idx[j] = count;
      count = count + ElemIdxW'(is_elem[j]);
      bad = bad || (is_hdr[j] && (kind_bad[j] || (!kind_end[j] && !lane_crc_ok[j])));
      bad_at[j+1] = bad;
      elem_count_at[j+1] = count;
    end
  end

  // -------------------------------------------------------------------------
  // Owner of each body lane
  // -------------------------------------------------------------------------

  logic [SlotsPerBeat-1:0][FrameSlotIdxW-1:0] own_hdr_slot;
  logic [SlotsPerBeat-1:0] own_write;
  logic [SlotsPerBeat-1:0] own_rsp_data;
  logic [SlotsPerBeat-1:0][SlotIdxW-1:0] own_first_slot;
  logic [SlotsPerBeat-1:0][SlotIdxW-1:0] own_last_slot;
  logic [SlotsPerBeat-1:0][ElemIdxW-1:0] own_elem_idx;

  always_comb begin
    logic [FrameSlotIdxW-1:0] hdr_slot;
    logic write;
    logic rsp_data;
    logic [SlotIdxW-1:0] first_slot;
    logic [SlotIdxW-1:0] last_slot;
    logic [ElemIdxW-1:0] idx;
    hdr_slot = ctx_hdr_slot_q;
    write = ctx_write_q && !first_beat;
    rsp_data = ctx_rsp_data_q && !first_beat;
    first_slot = ctx_first_slot_q;
    last_slot = ctx_last_slot_q;
    idx = ctx_elem_idx_q;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      own_hdr_slot[j] = hdr_slot;
      own_write[j] = write;
      own_rsp_data[j] = rsp_data;
      own_first_slot[j] = first_slot;
      own_last_slot[j] = last_slot;
      own_elem_idx[j] = idx;
      if (is_elem[j]) begin
        hdr_slot = lane_slot[j];
        write = kind_write[j];
        rsp_data = kind_rsp_data[j];
        first_slot = hdr[j].first_byte[ByteIdxW-1-:SlotIdxW];
        last_slot = hdr[j].last_byte[ByteIdxW-1-:SlotIdxW];
        idx = elem_idx[j];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Item admission
  // -------------------------------------------------------------------------

  logic start_item;
  logic write_elems;

  assign start_item = first_beat && !drop;

  logic [SlotsPerBeat-1:0] rsp_lane;
  logic ring_store;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      rsp_lane[j] = is_body[j] && own_rsp_data[j] && (fclass == ClassRsp);
    end
  end

  assign write_elems = !no_lane && !drop;

  // The walk of a first beat runs before the slot 0 checks, so a dropped frame's first beat can
  // show response data lanes. It must not reach the ring, where it would carry the number of the
  // next response frame. Beats past the longest frame are not stored either, so that a frame's count
  // of ring beats stays within its field. Such a frame is malformed and discarded anyway.
  assign ring_store = (rsp_lane != '0) && !no_lane && !drop &&
      (slot_base < FrameSlotIdxW'(MaxRingBeats * SlotsPerBeat));

  // ring beats of the frame so far, this beat's included
  logic [RingBeatsW-1:0] ring_beats;

  assign ring_beats = (first_beat ? '0 : ring_beats_q) + RingBeatsW'(ring_store);

  // -------------------------------------------------------------------------
  // Landing line allocation, banks alternating so that neighbours never share a bank
  // -------------------------------------------------------------------------

  // Lines are taken before the header CRC is known, to keep the CRC off this path. An element that
  // is not pushed returns its lines from the element pipeline.

  logic [SlotsPerBeat-1:0][1:0] need;
  logic [SlotsPerBeat-1:0] land_ok;
  logic [SlotsPerBeat-1:0][LinesPerBlock-1:0][LandLineW-1:0] new_line;
  logic [2:0] alloc_total;
  logic [1:0][2:0] bank_take;
  logic land_fail;

  // A beat takes at most two lines from a bank, so two free lines in each bank are enough for any
  // beat and the check needs nothing from the beat itself.
  logic room;

  assign room = (land_free_i[0] >= BankCountW'(2)) && (land_free_i[1] >= BankCountW'(2));

  always_comb begin
    logic [2:0] k;
    logic stop;
    logic [1:0][2:0] take;
    logic bank;
    k = '0;
    stop = (first_beat ? 1'b0 : land_fail_q) || !room || !write_elems;
    take = '0;
    bank = 1'b0;
    land_ok = '0;
    new_line = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      need[j][0] = !hdr[j].first_byte[ByteIdxW-1];
      need[j][1] = hdr[j].last_byte[ByteIdxW-1];
    end
    for (int j = 0; j < SlotsPerBeat; j++) begin
      if (is_elem[j] && kind_write[j] && !stop) begin
        land_ok[j] = 1'b1;
        for (int l = 0; l < LinesPerBlock; l++) begin
          if (need[j][l]) begin
            bank = alloc_bank_q ^ k[0];
            new_line[j][l] = {land_head_i[bank][take[bank][0]], bank};
            take[bank] = take[bank] + 3'd1;
            k = k + 3'd1;
          end
        end
      end
    end
    alloc_total = k;
    bank_take   = take;
    land_fail   = first_beat ? 1'b0 : land_fail_q;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      if (is_elem[j] && kind_write[j] && stop) land_fail = 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      land_pop_o[b][0] = (bank_take[b] >= 3'd1);
      land_pop_o[b][1] = (bank_take[b] >= 3'd2);
    end
  end

  // landing lines of the owner
  logic [SlotsPerBeat-1:0] own_land_ok;
  logic [SlotsPerBeat-1:0][LinesPerBlock-1:0][LandLineW-1:0] own_line;

  always_comb begin
    logic ok;
    logic [LinesPerBlock-1:0][LandLineW-1:0] line;
    ok   = ctx_land_ok_q && !first_beat;
    line = ctx_line_q;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      own_land_ok[j] = ok;
      own_line[j] = line;
      if (is_elem[j]) begin
        ok   = land_ok[j];
        line = new_line[j];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Items
  // -------------------------------------------------------------------------

  // A slot cut short by the frame's end still decodes, as padding or as a header with a bad CRC,
  // but only whole slots count as present for the end check. Otherwise a data slot cut short
  // would pass with its missing bytes read as zero.
  rx_fin_t fin;
  logic [FrameSlotIdxW-1:0] present_end;
  logic [FrameSlotIdxW-1:0] whole_end;
  logic frame_end;

  always_comb begin
    present_end = slot_base;
    whole_end   = slot_base;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      if (lane_present[j]) present_end = slot_base + FrameSlotIdxW'(j + 1);
      if (s1_whole_q[j]) whole_end = slot_base + FrameSlotIdxW'(j + 1);
    end
  end

  assign frame_end = s1_valid_q && s1_last_q && !drop;
  assign fin.fcs_bad = s1_user_q;
  assign fin.early_end = !done_at[SlotsPerBeat] && (next_at[SlotsPerBeat] > whole_end);
  assign fin.overrun = no_lane;
  assign fin.malformed = (first_beat ? 1'b0 : malformed_q) || bad_at[SlotsPerBeat] ||
      (beat_idx_q == BeatCountW'(MaxBeatIdx)) || (int'(present_end) > MaxFrameSlots);
  assign fin.ring_beats = ring_beats;

  always_comb begin
    rx_start_t start;
    logic [SlotsPerBeat-1:0] valid;
    start = '{
        fclass: link.fclass,
        src: link.src_peer,
        src_sess: link.src_sess,
        echo_sess: link.echo_sess,
        echo_valid: link.echo_valid,
        ask: link.ask,
        seq: link.seq,
        req_ack_kind: link.req_ack_kind,
        req_ack_seq: link.req_ack_seq,
        rsp_ack_kind: link.rsp_ack_kind,
        rsp_ack_seq: link.rsp_ack_seq,
        rsp_tag: rsp_tag_q
    };
    for (int j = 0; j < SlotsPerBeat; j++) begin
      rx_elem_t elem;
      elem = '{
          kind: hdr[j].kind,
          part: hdr[j].part,
          wtag: hdr[j].wtag,
          wgen: hdr[j].wgen,
          rtag: hdr[j].rtag,
          rgen: hdr[j].rgen,
          block: hdr[j].block,
          first_byte: hdr[j].first_byte,
          last_byte: hdr[j].last_byte,
          atop: hdr[j].atop,
          asize: hdr[j].asize,
          status: hdr[j].status,
          rot:
          SlotIdxW
          '(
          lane_slot[j] + FrameSlotIdxW'(1)
          ) -
          hdr[j].first_byte[ByteIdxW-1-:SlotIdxW],
          elem_idx: elem_idx[j],
          has_data: kind_rsp_data[j],
          land_ok: land_ok[j],
          line_used: need[j] & {LinesPerBlock{kind_write[j]}},
          line: new_line[j]
      };
      item_o[j] = '0;
      item_o[j].req_frame = (fclass == ClassReq);
      item_o[j].rsp_frame = (fclass == ClassRsp);
      item_o[j].crc_ok = lane_crc_ok[j];
      item_o[j].no_lane = no_lane;
      item_o[j].fin = fin;
      if (first_beat && j == 0) begin
        item_o[j].is_start = 1'b1;
        item_o[j].payload = PayloadBits'(start);
        valid[j] = start_item;
      end else begin
        item_o[j].is_elem = 1'b1;
        item_o[j].payload = PayloadBits'(elem);
        valid[j] = is_elem[j] && write_elems;
      end
    end

    // the frame end rides on the last item of the beat, or on an item of its own
    if (frame_end && (valid == '0)) begin
      valid[SlotsPerBeat-1] = 1'b1;
      item_o[SlotsPerBeat-1].is_elem = 1'b0;
      item_o[SlotsPerBeat-1].payload = '0;
    end
    for (int j = 0; j < SlotsPerBeat; j++) begin
      logic later;
      later = 1'b0;
      for (int i = j + 1; i < SlotsPerBeat; i++) later = later || valid[i];
      item_o[j].is_end = frame_end && !later;
    end
    item_valid_o = valid;
  end

  // first write header for the write lane's guard lookup, before the CRCs and slot 0 are known
  always_comb begin
    wr_look_valid_o = 1'b0;
    wr_look_lane_o  = '0;
    for (int j = SlotsPerBeat - 1; j >= 0; j--) begin
      if (is_elem[j] && kind_write[j]) begin
        wr_look_valid_o = 1'b1;
        wr_look_lane_o  = LaneIdxW'(j);
      end
    end
    wr_look_o = '{
        kind: (hdr[wr_look_lane_o].kind == ElemAtReq) ? ReqAtomic : ReqWrite,
        part: hdr[wr_look_lane_o].part,
        block: hdr[wr_look_lane_o].block,
        first_byte: hdr[wr_look_lane_o].first_byte,
        last_byte: hdr[wr_look_lane_o].last_byte
    };
  end

  assign req_open_o = in_frame_q && !drop_q && (fclass_q == ClassReq);
  assign hdr_crc_bad_o = first_beat && s1_slot0_full_q && !lane_crc_ok[0];

  // -------------------------------------------------------------------------
  // Frame state update
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q       <= 1'b0;
      beat_idx_q       <= '0;
      drop_q           <= 1'b0;
      no_lane_q        <= 1'b0;
      fclass_q         <= ClassReq;
      next_hdr_q       <= '0;
      done_q           <= 1'b0;
      bad_q            <= 1'b0;
      malformed_q      <= 1'b0;
      land_fail_q      <= 1'b0;
      ring_beats_q     <= '0;
      elem_count_q     <= '0;
      rsp_tag_q        <= '0;
      alloc_bank_q     <= 1'b0;
      ctx_hdr_slot_q   <= '0;
      ctx_write_q      <= 1'b0;
      ctx_rsp_data_q   <= 1'b0;
      ctx_first_slot_q <= '0;
      ctx_last_slot_q  <= '0;
      ctx_land_ok_q    <= 1'b0;
      ctx_line_q       <= '0;
      ctx_elem_idx_q   <= '0;
    end else if (s1_valid_q) begin
      in_frame_q <= !s1_last_q;
      if (beat_idx_q != BeatCountW'(MaxBeatIdx)) beat_idx_q <= beat_idx_q + 1'b1;
      if (s1_last_q) beat_idx_q <= '0;
      if (first_beat) begin
        beat_idx_q <= s1_last_q ? '0 : BeatCountW'(1);
        drop_q <= !link_ok;
        no_lane_q <= no_lane;
        fclass_q <= link.fclass;
        if (link_ok && link.fclass == ClassRsp) rsp_tag_q <= rsp_tag_q + 1'b1;
      end
      next_hdr_q <= next_at[SlotsPerBeat];
      done_q <= done_at[SlotsPerBeat];
      bad_q <= bad_at[SlotsPerBeat];
      malformed_q <= fin.malformed;
      land_fail_q <= land_fail;
      ring_beats_q <= ring_beats;
      elem_count_q <= elem_count_at[SlotsPerBeat];
      alloc_bank_q <= alloc_bank_q ^ alloc_total[0];
      ctx_hdr_slot_q <= own_hdr_slot[SlotsPerBeat-1];
      ctx_write_q <= own_write[SlotsPerBeat-1];
      ctx_rsp_data_q <= own_rsp_data[SlotsPerBeat-1];
      ctx_first_slot_q <= own_first_slot[SlotsPerBeat-1];
      ctx_last_slot_q <= own_last_slot[SlotsPerBeat-1];
      ctx_land_ok_q <= own_land_ok[SlotsPerBeat-1];
      ctx_line_q <= own_line[SlotsPerBeat-1];
      ctx_elem_idx_q <= own_elem_idx[SlotsPerBeat-1];
      for (int j = 0; j < SlotsPerBeat; j++) begin
        if (is_elem[j]) begin
          ctx_hdr_slot_q <= lane_slot[j];
          ctx_write_q <= kind_write[j];
          ctx_rsp_data_q <= kind_rsp_data[j];
          ctx_first_slot_q <= hdr[j].first_byte[ByteIdxW-1-:SlotIdxW];
          ctx_last_slot_q <= hdr[j].last_byte[ByteIdxW-1-:SlotIdxW];
          ctx_land_ok_q <= land_ok[j];
          ctx_line_q <= new_line[j];
          ctx_elem_idx_q <= elem_idx[j];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Second stage: data lanes for the landing buffer and the response ring
  // -------------------------------------------------------------------------

  logic [SlotsPerBeat-1:0] body_write;
  logic [SlotsPerBeat-1:0][FrameSlotIdxW-1:0] rel_slot;
  logic [SlotsPerBeat-1:0][SlotIdxW-1:0] block_slot;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      rel_slot[j]   = lane_slot[j] - own_hdr_slot[j];
      body_write[j] = is_body[j] && own_write[j] && own_land_ok[j] && (fclass == ClassReq);
      if (own_write[j]) begin
        block_slot[j] = own_first_slot[j] + SlotIdxW'(rel_slot[j] - FrameSlotIdxW'(2));
      end else begin
        block_slot[j] = own_first_slot[j] + SlotIdxW'(rel_slot[j] - FrameSlotIdxW'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_o      <= 1'b0;
      s2_mask_o       <= '0;
      s2_land_o       <= '0;
      s2_frame_last_o <= 1'b0;
      s2_ring_valid_o <= 1'b0;
    end else begin
      s2_valid_o <= s1_valid_q;
      s2_frame_last_o <= s1_valid_q && s1_last_q;
      s2_ring_valid_o <= s1_valid_q && ring_store;
      for (int j = 0; j < SlotsPerBeat; j++) begin
        s2_mask_o[j] <= body_write[j] && (rel_slot[j] == FrameSlotIdxW'(1));
        s2_land_o[j] <= body_write[j] && (rel_slot[j] != FrameSlotIdxW'(1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_data_o <= beat_data;
      s2_ring_beat_o.rsp_tag <= rsp_tag_q - RspTagW'(!first_beat);
      s2_ring_beat_o.slot_base <= slot_base;
      s2_ring_beat_o.lane_data <= rsp_lane;
      for (int j = 0; j < SlotsPerBeat; j++) begin
        s2_block_slot_o[j] <= block_slot[j];
        s2_line_o[j] <= own_line[j][block_slot[j][SlotIdxW-1]];
        s2_line_start_o[j] <= (block_slot[j] == own_first_slot[j]) ||
            (block_slot[j][SlotIdxW-2:0] == '0);
        s2_line_last_o[j] <= (block_slot[j] == own_last_slot[j]) || (block_slot[j][SlotIdxW-2:0] == '1);
        s2_ring_beat_o.lane_elem[j] <= own_elem_idx[j];
      end
    end
  end

`ifndef SYNTHESIS
  a_alloc_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_total <= 3'd4);
`endif

endmodule
