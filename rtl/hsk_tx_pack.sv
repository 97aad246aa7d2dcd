// Frame packer: slot 0, element slots into beats, frame ends, and the beat register to the MAC.
//
// A frame opens by building slot 0 into the hold register. Each cycle up to four slots of the
// head element join the held slots, and a full beat is pushed only once a later slot of the frame
// exists, so the held slots can still become the last beat. Once a frame is on the wire we close
// it whenever the output would run dry, which keeps TVALID high inside every frame without ever
// waiting for data that is not yet fetched.
module hsk_tx_pack
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t,
    localparam int unsigned ElemSlots = 2 + SlotsPerBlock,
    localparam int unsigned SeqW = Cfg.SeqW,
    localparam int unsigned PeerIdxW = (Cfg.NumPeers > 1) ? $clog2(Cfg.NumPeers) : 1,
    localparam int unsigned StreamW = PeerIdxW + 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // only the link enable and the addressing fields are used
    input  csr_cfg_t                               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ MaxPeers-1:0]            sess_up_i,
    input  logic                                   restart_valid_i,
    input  logic        [    PeerW-1:0]            restart_peer_i,
    // element queue head
    input  logic                                   elem_valid_i,
    output logic                                   elem_ready_o,
    input  logic                                   elem_more_i,
    input  logic        [    PeerW-1:0]            elem_peer_i,
    input  fclass_e                                elem_class_i,
    input  logic                                   elem_first_i,
    input  logic        [          3:0]            elem_slots_i,
    input  logic        [          1:0]            elem_rsv_i,
    input  logic        [ElemSlots-1:0][SlotW-1:0] elem_data_i,
    // oldest element still being fetched
    input  logic                                   stage_valid_i,
    input  logic        [    PeerW-1:0]            stage_peer_i,
    input  fclass_e                                stage_class_i,
    input  logic                                   stage_follows_i,
    // link state for slot 0
    output logic        [    PeerW-1:0]            link_peer_o,
    // verilator lint_off UNUSEDSIGNAL
    // the session flag comes on its own port
    input  link_state_t                            link_state_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                   ack_sent_valid_o,
    output logic        [    PeerW-1:0]            ack_sent_peer_o,
    // replay control
    output logic                                   start_valid_o,
    output logic        [  StreamW-1:0]            start_stream_o,
    input  logic        [     SeqW-1:0]            start_seq_i,
    output logic                                   beat_valid_o,
    output logic                                   beat_first_o,
    output logic                                   beat_last_o,
    output logic        [    DataW-1:0]            beat_data_o,
    output logic                                   release_valid_o,
    output logic                                   release_rsp_o,
    output logic        [          6:0]            release_lines_o,
    // MAC TX
    output axis_req_t                              mac_tx_req_o,
    input  axis_rsp_t                              mac_tx_rsp_i
);

  // slot 0 bits that come from the link state
  function automatic logic [SlotW-1:0] state_bits();
    eth_hdr_t  eth;
    link_hdr_t link;
    eth = '0;
    link = '0;
    link.src_sess = '1;
    link.echo_sess = '1;
    link.echo_valid = 1'b1;
    link.req_ack_kind = AckBusy;
    link.req_ack_seq = '1;
    link.rsp_ack_kind = AckBusy;
    link.rsp_ack_seq = '1;
    return pack_slot0(eth, link);
  endfunction

  localparam logic [SlotW-1:0] StateMask = state_bits();
  localparam logic [15:0] ZeroCrc = crc16_slot('0);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // frame state
  logic open_q;
  logic fresh_q;
  logic on_wire_q;
  logic [1:0] quad_q;
  logic [2:0] hold_count_q;
  logic [SlotsPerBeat-1:0][SlotW-1:0] hold_q;
  logic slot0_pending_q;
  logic [SlotW-1:0] slot0_raw_q;
  logic [PeerW-1:0] frame_peer_q;
  fclass_e frame_class_q;
  logic [6:0] frame_rsv_q;
  logic [3:0] frame_beats_q;

  // output register pair
  axis_t out_beat;
  axis_t out_head;
  logic out_valid;
  logic out_leaving;
  logic out_room;
  logic out_push_ready;
  logic [OutCountW-1:0] out_count;
  logic must_push;

  // candidate for the next frame
  logic cand_valid;
  logic [PeerW-1:0] cand_peer;
  fclass_e cand_class;
  logic cand_drop;
  logic cand_blocked;

  // slots of this cycle
  logic [3:0] remaining;
  logic [2:0] new_count;
  logic more;
  logic [3:0] total;
  logic [7:0][SlotW-1:0] combined;

  // actions
  logic start;
  logic take;
  logic pop;
  logic drop;
  logic push;
  logic push_last;
  logic [2:0] push_count;
  logic push_from_hold;
  logic close;
  logic hold_load;
  logic hold_shift;
  logic [SlotW-1:0] slot0_raw;
  logic [SlotW-1:0] slot0_built;
  logic [15:0] crc_fixed;
  logic [15:0] crc_fixed_q;

  assign out_room = out_count < OutCountW'(OutDepth);
  assign out_leaving = out_valid && mac_tx_rsp_i.tready;
  assign must_push = on_wire_q && out_count == OutCountW'(1) && out_leaving;

  // -------------------------------------------------------------------------
  // Next frame
  // -------------------------------------------------------------------------

  assign cand_valid = elem_valid_i || stage_valid_i;
  assign cand_peer = elem_valid_i ? elem_peer_i : stage_peer_i;
  assign cand_class = elem_valid_i ? elem_class_i : stage_class_i;
  assign cand_drop = !cfg_i.link_en || (cand_class != ClassCtrl && !sess_up_i[cand_peer]);
  assign cand_blocked = restart_valid_i && restart_peer_i == cand_peer;

  // slot 0
  always_comb begin
    eth_hdr_t  eth;
    link_hdr_t link;
    eth.dst = peer_mac(cfg_i.mac_prefix, cand_peer);
    eth.src = peer_mac(cfg_i.mac_prefix, cfg_i.own_peer);
    eth.etype = cfg_i.etype;
    link = '0;
    link.version = 4'(LinkVersion);
    link.fclass = cand_class;
    link.src_peer = cfg_i.own_peer;
    link.dst_peer = cand_peer;
    link.src_sess = link_state_i.own_sess;
    link.echo_sess = link_state_i.peer_sess;
    link.echo_valid = link_state_i.peer_sess_valid;
    link.seq = (cand_class == ClassCtrl) ? '0 : SeqWireW'(start_seq_i);
    link.req_ack_kind = link_state_i.req_kind;
    link.req_ack_seq = link_state_i.req_seq;
    link.rsp_ack_kind = link_state_i.rsp_kind;
    link.rsp_ack_seq = link_state_i.rsp_seq;
    slot0_raw = pack_slot0(eth, link);
  end

  // The link state comes back combinationally through rx, so slot 0 is registered in the opening
  // cycle with the CRC of everything else, and the link state's share of the CRC is added in the
  // next. The CRC is linear, so the two shares and the CRC of an all-zero slot combine by XOR.
  // Slot 0 then stands in for held lane 0 right at the output and hold muxes.
  assign crc_fixed = crc16_slot(slot0_raw & ~StateMask);
  assign slot0_built = {
    crc_fixed_q ^ crc16_slot(slot0_raw_q & StateMask) ^ ZeroCrc, slot0_raw_q[SlotW-17:0]
  };


  assign link_peer_o = cand_peer;
  assign ack_sent_valid_o = start;
  assign ack_sent_peer_o = cand_peer;
  assign start_valid_o = start && cand_class != ClassCtrl;
  assign start_stream_o = {PeerIdxW'(cand_peer), cand_class == ClassRsp};

  // -------------------------------------------------------------------------
  // Slots of this cycle
  // -------------------------------------------------------------------------

  assign remaining = elem_slots_i - {quad_q, 2'b00};
  assign more = remaining > 4'd4;
  assign new_count = more ? 3'd4 : remaining[2:0];
  assign total = 4'(hold_count_q) + 4'(new_count);

  // held slots first, then slots of the head element from the current group of four
  always_comb begin
    for (int unsigned lane = 0; lane < 8; lane++) begin
      int unsigned index;
      index = 4 * int'(quad_q) + lane - int'(hold_count_q);
      if (lane < int'(hold_count_q)) combined[lane] = hold_q[lane[1:0]];
      else if (index < ElemSlots) combined[lane] = elem_data_i[index];
      else combined[lane] = '0;
    end
  end

  // -------------------------------------------------------------------------
  // Decision
  // -------------------------------------------------------------------------

  always_comb begin
    start = 1'b0;
    take = 1'b0;
    pop = 1'b0;
    drop = 1'b0;
    push = 1'b0;
    push_last = 1'b0;
    push_count = 3'd4;
    push_from_hold = 1'b0;
    close = 1'b0;
    hold_load = 1'b0;
    hold_shift = 1'b0;

    if (!open_q) begin
      // idle: drop what may not be sent, else open a frame for the next element
      if (elem_valid_i && cand_drop) begin
        drop = 1'b1;
        pop  = 1'b1;
      end else if (cand_valid && !cand_drop && !cand_blocked) begin
        start = 1'b1;
      end
    end else if (quad_q != '0 || (elem_valid_i && (fresh_q || !elem_first_i))) begin
      // the head element belongs to this frame
      if (total > 4'd4 || (total == 4'd4 && more)) begin
        if (out_room) begin
          take = 1'b1;
          push = 1'b1;
          hold_shift = 1'b1;
          pop = !more;
        end
      end else if ((elem_class_i == ClassCtrl || must_push ||
                    (!on_wire_q && !elem_more_i && !stage_follows_i)) && out_room) begin
        take = 1'b1;
        pop = 1'b1;
        push = 1'b1;
        push_last = 1'b1;
        push_count = total[2:0];
        close = 1'b1;
      end else begin
        take = 1'b1;
        pop = 1'b1;
        hold_load = 1'b1;
      end
    end else if (elem_valid_i) begin
      // the head element starts a new run
      if (out_room) begin
        push = 1'b1;
        push_last = 1'b1;
        push_count = hold_count_q;
        push_from_hold = 1'b1;
        close = 1'b1;
        start = !cand_drop && !cand_blocked;
      end
    end else if (!fresh_q && (must_push || (!on_wire_q && !stage_follows_i)) && out_room) begin
      // nothing more for this frame in time
      push = 1'b1;
      push_last = 1'b1;
      push_count = hold_count_q;
      push_from_hold = 1'b1;
      close = 1'b1;
    end
  end

  assign elem_ready_o = pop;

  // beat to the output
  always_comb begin
    out_beat = '0;
    for (int unsigned lane = 0; lane < SlotsPerBeat; lane++) begin
      if (lane < int'(push_count)) begin
        out_beat.data[lane*SlotW+:SlotW] = push_from_hold ? hold_q[lane] : combined[lane];
        out_beat.keep[lane*SlotBytes+:SlotBytes] = '1;
      end
    end
    if (slot0_pending_q) out_beat.data[SlotW-1:0] = slot0_built;
    out_beat.last = push_last;
  end

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      fresh_q <= 1'b0;
      on_wire_q <= 1'b0;
      quad_q <= '0;
      hold_count_q <= '0;
      frame_peer_q <= '0;
      frame_class_q <= ClassReq;
      frame_rsv_q <= '0;
      frame_beats_q <= '0;
      slot0_pending_q <= 1'b0;
    end else begin
      slot0_pending_q <= start;
      if (take) begin
        fresh_q <= 1'b0;
        quad_q  <= pop ? '0 : quad_q + 1'b1;
        if (pop) frame_rsv_q <= frame_rsv_q + 7'(elem_rsv_i);
      end
      if (push) begin
        on_wire_q <= 1'b1;
        frame_beats_q <= frame_beats_q + 1'b1;
      end
      if (hold_shift) hold_count_q <= 3'(total - 4'd4);
      if (hold_load) hold_count_q <= total[2:0];
      if (close) begin
        open_q <= 1'b0;
        on_wire_q <= 1'b0;
        hold_count_q <= '0;
      end
      // a close and a start in one cycle hand the hold straight to the next frame
      if (start) begin
        open_q <= 1'b1;
        fresh_q <= 1'b1;
        on_wire_q <= 1'b0;
        quad_q <= '0;
        hold_count_q <= 3'd1;
        frame_peer_q <= cand_peer;
        frame_class_q <= cand_class;
        frame_rsv_q <= '0;
        frame_beats_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      hold_q <= '0;
      slot0_raw_q <= slot0_raw;
      crc_fixed_q <= crc_fixed;
    end else if (hold_shift) begin
      for (int unsigned lane = 0; lane < SlotsPerBeat; lane++) hold_q[lane] <= combined[4+lane];
    end else if (hold_load) begin
      for (int unsigned lane = 0; lane < SlotsPerBeat; lane++) hold_q[lane] <= combined[lane];
      if (slot0_pending_q) hold_q[0] <= slot0_built;
    end else if (slot0_pending_q) begin
      hold_q[0] <= slot0_built;
    end
  end

  // replay and line accounting
  assign beat_valid_o = push && frame_class_q != ClassCtrl;
  assign beat_first_o = frame_beats_q == '0;
  assign beat_last_o  = push_last;
  assign beat_data_o  = out_beat.data;

  always_comb begin
    release_valid_o = 1'b0;
    release_rsp_o   = 1'b0;
    release_lines_o = '0;
    if (drop) begin
      release_valid_o = 1'b1;
      release_rsp_o   = elem_class_i == ClassRsp;
      release_lines_o = 7'(elem_rsv_i);
    end else if (close && frame_class_q != ClassCtrl) begin
      release_valid_o = 1'b1;
      release_rsp_o = frame_class_q == ClassRsp;
      release_lines_o = frame_rsv_q + ((take && pop) ? 7'(elem_rsv_i) : 7'd0) -
          7'(frame_beats_q) - 7'd1;
    end
  end

  // -------------------------------------------------------------------------
  // Output
  // -------------------------------------------------------------------------

  hsk_fifo #(
      .data_t(axis_t),
      .Depth (OutDepth)
  ) u_out (
      .clk_i,
      .rst_ni,
      .push_valid_i(push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_beat),
      .pop_valid_o (out_valid),
      .pop_ready_i (mac_tx_rsp_i.tready),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  always_comb begin
    mac_tx_req_o = '0;
    mac_tx_req_o.t = out_head;
    mac_tx_req_o.t.user = 1'b0;
    mac_tx_req_o.tvalid = out_valid;
  end

`ifndef SYNTHESIS
  logic wire_in_frame_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wire_in_frame_q <= 1'b0;
    else if (out_leaving) wire_in_frame_q <= !out_head.last;
  end

  a_tvalid_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wire_in_frame_q |-> out_valid)
  else $error("hsk_tx_pack: TVALID dropped inside a frame");
  a_tdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !mac_tx_rsp_i.tready |=> out_valid && $stable(
      out_head
  ))
  else $error("hsk_tx_pack: beat changed while not accepted");
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> out_room && out_push_ready)
  else $error("hsk_tx_pack: output overflow");
  a_push_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_count != '0 && push_count <= 3'd4)
  else $error("hsk_tx_pack: beat with no slots");
  a_frame_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> int'(frame_beats_q) < int'(MaxFrameBeats) &&
               (!push_last || 4 * int'(frame_beats_q) + int'(push_count) <= int'(MaxFrameSlots)))
  else $error("hsk_tx_pack: frame longer than the maximum");
  a_release_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close && frame_class_q != ClassCtrl |->
          int'(frame_rsv_q) + ((take && pop) ? int'(elem_rsv_i) : 0) >= int'(frame_beats_q) + 1)
  else $error("hsk_tx_pack: frame wrote more lines than it reserved");
  a_element_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_q != '0 |-> elem_valid_i && elem_peer_i == frame_peer_q && elem_class_i == frame_class_q)
  else $error("hsk_tx_pack: element changed while partly packed");
  a_slot0_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !slot0_pending_q)
  else $error("hsk_tx_pack: frame opened while slot 0 is completed");
  a_same_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> elem_peer_i == frame_peer_q && elem_class_i == frame_class_q)
  else $error("hsk_tx_pack: element packed into a frame of another stream");
`endif

endmodule
