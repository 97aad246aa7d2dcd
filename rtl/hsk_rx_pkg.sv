// Types shared by the receive parser stages
package hsk_rx_pkg;

  import hsk_pkg::*;

  localparam int unsigned ElemIdxW = 6;
  // Response frames are numbered so that a beat in the ring is never taken for a beat of another
  // frame. Frames without data leave no beat behind, so the number must outlast every frame that
  // can wait in the item queue.
  localparam int unsigned RspTagW = 10;
  localparam int unsigned ItemDepth = 128;
  // response lane queue, enough for an answer to every tag of both pools
  localparam int unsigned RspItemDepth = 512;
  localparam int unsigned RspItemCountW = $clog2(RspItemDepth + 1);
  // beats of the response data ring
  localparam int unsigned RspRingDepth = 512;
  localparam int unsigned RspRingCountW = $clog2(RspRingDepth + 1);
  localparam int unsigned FrameSlotIdxW = 7;
  // ring beats of one frame, 12 at most
  localparam int unsigned RingBeatsW = 4;

  // slot 0 of a frame that passed the link checks
  typedef struct packed {
    fclass_e fclass;
    logic [PeerW-1:0] src;
    sess_t src_sess;
    sess_t echo_sess;
    logic echo_valid;
    logic ask;
    logic [SeqWireW-1:0] seq;
    ack_kind_e req_ack_kind;
    logic [SeqWireW-1:0] req_ack_seq;
    ack_kind_e rsp_ack_kind;
    logic [SeqWireW-1:0] rsp_ack_seq;
    logic [RspTagW-1:0] rsp_tag;
  } rx_start_t;

  // one element header with what the parser worked out for it
  typedef struct packed {
    elem_kind_e kind;
    logic [PartW-1:0] part;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [HbmAddrW-ByteIdxW-1:0] block;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
    logic [5:0] atop;
    logic [2:0] asize;
    logic [1:0] status;
    logic [SlotIdxW-1:0] rot;
    logic [ElemIdxW-1:0] elem_idx;
    logic has_data;
    logic land_ok;
    logic [LinesPerBlock-1:0] line_used;
    logic [LinesPerBlock-1:0][LandLineW-1:0] line;
  } rx_elem_t;

  localparam int unsigned ElemBits = $bits(rx_elem_t);
  localparam int unsigned StartBits = $bits(rx_start_t);
  localparam int unsigned PayloadBits = (ElemBits > StartBits) ? ElemBits : StartBits;

  // frame ending status, valid on the last item of a frame
  typedef struct packed {
    logic fcs_bad;
    logic early_end;
    logic overrun;
    logic malformed;
    logic [RingBeatsW-1:0] ring_beats;
  } rx_fin_t;

  // what the parser hands to the element pipeline, in arrival order
  typedef struct packed {
    logic is_start;
    logic is_elem;
    logic is_end;
    logic req_frame;
    logic rsp_frame;
    logic crc_ok;
    logic no_lane;
    rx_fin_t fin;
    logic [PayloadBits-1:0] payload;
  } rx_item_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic rx_start_t item_start(input rx_item_t item);
    return rx_start_t'(item.payload[StartBits-1:0]);
  endfunction

  function automatic rx_elem_t item_elem(input rx_item_t item);
    return rx_elem_t'(item.payload[ElemBits-1:0]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Streams of a peer are reset at most a few times while its frames wait in the response lane, so
  // two bits of reset count are enough to tell that a reset came in between.
  localparam int unsigned ResetGenW = 2;

  // request frames whose writes a read may have to wait for
  localparam int unsigned WriteCountW = 8;

  // item of the response lane, decided in the frame stage
  typedef struct packed {
    logic is_start;
    logic is_elem;
    logic is_end;
    logic send;
    logic accept;
    logic [PeerW-1:0] src;
    logic [ResetGenW-1:0] gen;
    logic [RspTagW-1:0] rsp_tag;
    elem_kind_e kind;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [1:0] status;
    logic [SlotIdxW-1:0] rot;
    logic [ElemIdxW-1:0] elem_idx;
    logic has_data;
    logic [RingBeatsW-1:0] ring_beats;
  } rx_rsp_item_t;

  // read waiting in the read lane, with the count of writes it must not pass; the guard fields
  // are filled in at the push
  typedef struct packed {
    tgt_rd_elem_t elem;
    logic [WriteCountW-1:0] after_writes;
  } rx_rd_t;

  // one stored beat of a response frame, lanes that carry response data
  typedef struct packed {
    logic [RspTagW-1:0] rsp_tag;
    logic [FrameSlotIdxW-1:0] slot_base;
    logic [SlotsPerBeat-1:0] lane_data;
    logic [SlotsPerBeat-1:0][ElemIdxW-1:0] lane_elem;
  } rx_rsp_beat_t;

endpackage
