// Types shared by the receive parser stages
package hsk_rx_pkg;

  import hsk_pkg::*;

  localparam int unsigned ElemIdxW = 6;
  // Response frames are numbered so that a beat in the ring is never taken for a beat of another
  // frame. Frames without data leave no beat behind, so the number must outlast every frame that
  // can wait in the item queue.
  localparam int unsigned RspTagW = 6;
  localparam int unsigned ItemDepth = 48;
  localparam int unsigned FrameSlotIdxW = 7;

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
  } rx_fin_t;

  // what the parser hands to the element pipeline, in arrival order
  typedef struct packed {
    logic is_start;
    logic is_elem;
    logic is_end;
    logic req_frame;
    logic rsp_frame;
    logic crc_ok;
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

  // CRC-16 of a slot as one XOR tree per bit. The CRC is linear, so each bit is the XOR of a fixed set
  // of message bits and a term from the initial value. The sets are worked out at elaboration.
  localparam int unsigned CrcMsgBits = CrcBytes * 8;

  typedef logic [15:0][CrcMsgBits-1:0] crc_rows_t;

  function automatic logic [15:0] crc16_serial(input logic [CrcMsgBits-1:0] msg,
                                               input logic [15:0] init);
    logic [15:0] crc;
    logic feedback;
    crc = init;
    for (int unsigned byte_idx = 0; byte_idx < CrcBytes; byte_idx++) begin
      for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
        feedback = crc[15] ^ msg[byte_idx*8+bit_idx];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ Crc16Poly;
      end
    end
    return crc;
  endfunction

  function automatic crc_rows_t crc16_rows();
    crc_rows_t rows;
    logic [CrcMsgBits-1:0] one_hot;
    logic [15:0] column;
    rows = '0;
    for (int unsigned k = 0; k < CrcMsgBits; k++) begin
      one_hot = '0;
      one_hot[k] = 1'b1;
      column = crc16_serial(one_hot, 16'h0000);
      for (int unsigned i = 0; i < 16; i++) rows[i][k] = column[i];
    end
    return rows;
  endfunction

  localparam crc_rows_t CrcRows = crc16_rows();
  localparam logic [15:0] CrcInitTerm = crc16_serial('0, Crc16Init);

  function automatic logic [15:0] crc16_tree(input logic [CrcMsgBits-1:0] msg);
    logic [15:0] crc;
    for (int unsigned i = 0; i < 16; i++) begin
      crc[i] = CrcInitTerm[i] ^ (^(msg & CrcRows[i]));
    end
    return crc;
  endfunction

  // one stored beat of a response frame, lanes that carry response data
  typedef struct packed {
    logic [RspTagW-1:0] rsp_tag;
    logic [FrameSlotIdxW-1:0] slot_base;
    logic [SlotsPerBeat-1:0] lane_data;
    logic [SlotsPerBeat-1:0][ElemIdxW-1:0] lane_elem;
  } rx_rsp_beat_t;

endpackage
