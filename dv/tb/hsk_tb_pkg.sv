// Testbench transactions, shared model state and the reference model
`timescale 1ns / 1ps

package hsk_tb_pkg;
  import hsk_pkg::*;

  localparam int NumNodes = 3;
  localparam int LineBytes = 128;
  localparam int MinFrameBytes = 60;
  localparam int MaxErrorLines = 40;
  // a request of an abandoned session ends this soon after the abandonment (specification)
  localparam int AbandonEndCycles = 1024;

  // the sequence width can be cut down to make streams wrap within a short test
`ifndef HSK_TB_SEQW
`define HSK_TB_SEQW 16
`endif

  function automatic hsk_cfg_t tb_cfg();
    hsk_cfg_t cfg = DefaultCfg;
    cfg.SeqW = `HSK_TB_SEQW;
    return cfg;
  endfunction

  localparam hsk_cfg_t TbCfg = tb_cfg();
  localparam int TbSeqW = `HSK_TB_SEQW;

  // node addressing used by every test
  localparam logic [47:PeerW] MacPrefix = 42'h008_1234_5678;
  localparam logic [47:0] FabPeerStride = 48'h0010_0000_0000;
  localparam logic [47:0] FabPeerBase = 48'h0010_0000_0000;
  localparam logic [39:0] RemoteSourceStride = 40'h00_0100_0000;
  localparam logic [39:0] HbmPartStride = 40'h00_0400_0000;

  // partitions with special guard rows at every target
  localparam int PartNoWindow = 60;
  localparam int PartReadOnly = 61;
  localparam int PartSmallWindow = 62;
  localparam int SmallWindowPages = 2;

  // partitions whose guard rows make two initiators share HBM bytes at node 2
  localparam int PartShareA = 8;
  localparam int PartShareB = 9;
  localparam int ShareTarget = 2;

  typedef enum int {
    KindRead,
    KindWrite,
    KindAtomic
  } txn_kind_e;

  // one frame between a MAC model and the switch
  class tb_frame;
    byte unsigned data[$];
    bit bad;
    int src;
    longint unsigned ready_cycle;
    int stall;
    bit targeted;
    longint unsigned beat_cycle[$];
    bit copy;
  endclass

  // one frame seen at a MAC: its slot 0, its first and last beat, and whether it was a replay
  class tb_wire_frame;
    longint unsigned cycle;
    int dst;
    fclass_e fclass;
    int seq;
    bit replay;
    ack_kind_e req_ack_kind;
    int req_ack_seq;
    ack_kind_e rsp_ack_kind;
    int rsp_ack_seq;
    int bytes;
    int src;
    longint unsigned end_cycle;
    bit bad;
    tb_frame raw;
  endclass

  // one request element seen leaving a MAC for the first time
  class tb_wire_elem;
    longint unsigned cycle;
    int src;
    int dst;
    int part;
    elem_kind_e kind;
    int charge;
    int seq;
  endclass

  // one fabric transaction with its prediction
  class tb_txn;
    int serial;
    int node;
    txn_kind_e kind;
    logic [FabIdW-1:0] id;
    logic [FabAddrW-1:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    logic [FabUserW-1:0] part;
    logic [5:0] atop;
    logic [DataW-1:0] wdata[$];
    logic [StrbW-1:0] wstrb[$];

    // prediction, filled at acceptance
    logic [1:0] exp_resp;
    bit exp_rdata;
    int target;
    longint unsigned hbm_lo;
    longint unsigned hbm_hi;
    byte unsigned exp_byte[int];
    byte unsigned alt_byte[int][$];
    longint unsigned byte_hbm[int];
    // bytes of a read that were open when it was accepted
    bit open_byte[int];

    // progress
    longint unsigned present_cycle;
    longint unsigned accept_cycle;
    int w_beats_sent;
    bit w_done;
    bit b_seen;
    bit r_seen;
    int r_beats;
    bit outstanding_rd;
    bit outstanding_wr;

    // outcome latitude: may_fail allows SLVERR for OKAY (reset, revocation), race leaves the
    // data to an order-insensitive check
    bit may_fail;
    bit race;
    bit abandoned;

    // sessions of its node pair it may belong to (see the abandonment model in tb_env), and
    // whether an abandonment met it while it was open
    int epoch_min;
    int epoch_max;
    bit at_risk;

    // W beats held back until this many cycles after the AW handshake
    int w_hold;
    longint unsigned w_last_cycle;
    // an HBM execution at or after this cycle is an error (0: no limit)
    longint unsigned no_exec_after;

    // HBM execution of a write or atomic: expected strobed bytes and times seen
    byte unsigned exec_bytes[longint unsigned];
    longint unsigned exec_addr;
    int exec_count;
    logic [DataW-1:0] r_data;
    logic [1:0] seen_resp;
    longint unsigned done_cycle;

    function int beats();
      return len + 1;
    endfunction

    function string describe();
      return $sformatf(
          "#%0d node%0d %s id=%02h part=%0d addr=%012h len=%0d size=%0d burst=%0d atop=%02h",
          serial,
          node,
          kind.name(),
          id,
          part,
          addr,
          len,
          size,
          burst,
          atop
      );
    endfunction
  endclass

  // a WRAP of 2, 4, 8 or 16 beats that starts aligned to its size
  function automatic bit wrap_legal(input logic [FabAddrW-1:0] addr, input int len, input int size);
    return (len == 1 || len == 3 || len == 7 || len == 15) && (addr & ((64'd1 << size) - 1)) == 0;
  endfunction

  // AXI beat geometry: first byte address and byte count of beat i. The port refuses a WRAP that
  // is not wrap_legal, so only the strobes of its W beats are formed here. We step its beats
  // through the 256-byte block of its start.
  function automatic void beat_span(input logic [FabAddrW-1:0] addr, input int len, input int size,
                                    input logic [1:0] burst, input int beat,
                                    output longint unsigned first, output int count);
    longint unsigned bytes_per_beat;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned wrap_lo;
    longint unsigned block;
    bytes_per_beat = 64'd1 << size;
    aligned = addr & ~(bytes_per_beat - 1);
    case (burst)
      BurstFixed: begin
        first = addr;
        count = int'(aligned + bytes_per_beat - addr);
      end
      BurstWrap: begin
        if (wrap_legal(addr, len, size)) begin
          total   = bytes_per_beat * (len + 1);
          wrap_lo = addr & ~(total - 1);
          first   = wrap_lo + ((addr - wrap_lo) + beat * bytes_per_beat) % total;
        end else begin
          block = addr & ~longint'(BlockBytes - 1);
          first = block + ((aligned - block) + beat * bytes_per_beat) % BlockBytes;
        end
        count = int'(bytes_per_beat);
      end
      default: begin
        first = (beat == 0) ? addr : aligned + beat * bytes_per_beat;
        count = int'(aligned + (beat + 1) * bytes_per_beat - first);
      end
    endcase
  endfunction

  // Whole byte range touched by a burst. For a refused WRAP (see beat_span) it is the first beat,
  // which stays in the page and block of its start and so decides the same window.
  function automatic void burst_range(input logic [FabAddrW-1:0] addr, input int len,
                                      input int size, input logic [1:0] burst,
                                      output longint unsigned lo, output longint unsigned hi);
    longint unsigned bytes_per_beat;
    longint unsigned aligned;
    longint unsigned total;
    bytes_per_beat = 64'd1 << size;
    aligned = addr & ~(bytes_per_beat - 1);
    case (burst)
      BurstWrap: begin
        if (wrap_legal(addr, len, size)) begin
          total = bytes_per_beat * (len + 1);
          lo = addr & ~(total - 1);
          hi = lo + total - 1;
        end else begin
          lo = addr;
          hi = aligned + bytes_per_beat - 1;
        end
      end
      BurstFixed: begin
        lo = addr;
        hi = aligned + bytes_per_beat - 1;
      end
      default: begin
        lo = addr;
        hi = aligned + (len + 1) * bytes_per_beat - 1;
      end
    endcase
  endfunction

  // contents of HBM bytes never written
  function automatic byte unsigned hbm_init_byte(input int node, input longint unsigned addr);
    return byte'(addr ^ (addr >> 8) ^ (addr >> 17) ^ (node * 37 + 11));
  endfunction

  function automatic bit atop_returns_data(input logic [5:0] atop);
    return atop != 6'd0 && atop[5:4] != AtopStore;
  endfunction

  // bytes an atomic operates on: address and count of the target value
  function automatic void atomic_span(input logic [5:0] atop, input int size,
                                      input longint unsigned addr, output longint unsigned first,
                                      output int count);
    first = addr;
    count = (atop == AtopCompare) ? (1 << size) / 2 : (1 << size);
  endfunction

  // AXI5 atomic result, little-endian; old and result are the target bytes
  function automatic void atomic_compute(input logic [5:0] atop, input int size,
                                         input longint unsigned addr, input logic [DataW-1:0] beat,
                                         input byte unsigned old[], output byte unsigned result[]);
    int count;
    int lane;
    int other;
    longint unsigned old_value;
    longint unsigned operand;
    longint unsigned new_value;
    longint signed old_signed;
    longint signed operand_signed;
    bit equal;
    count  = old.size();
    result = new[count];
    lane   = int'(addr % LineBytes);
    if (atop == AtopCompare) begin
      // compare value sits at the address when it is aligned to the whole operand, else swap does
      other = ((addr % (2 * count)) == 0) ? lane + count : lane - count;
      equal = 1;
      for (int k = 0; k < count; k++) begin
        if (old[k] != beat[(lane+k)*8+:8]) equal = 0;
      end
      for (int k = 0; k < count; k++) begin
        result[k] = equal ? beat[(other+k)*8+:8] : old[k];
      end
      return;
    end
    if (atop == AtopSwap) begin
      for (int k = 0; k < count; k++) result[k] = beat[(lane+k)*8+:8];
      return;
    end
    old_value = 0;
    operand   = 0;
    for (int k = 0; k < count; k++) begin
      old_value |= longint'(old[k]) << (8 * k);
      operand |= longint'(beat[(lane+k)*8+:8]) << (8 * k);
    end
    old_signed = longint'(old_value << (64 - 8 * count)) >>> (64 - 8 * count);
    operand_signed = longint'(operand << (64 - 8 * count)) >>> (64 - 8 * count);
    case (atop[2:0])
      3'd0: new_value = old_value + operand;
      3'd1: new_value = old_value & ~operand;
      3'd2: new_value = old_value ^ operand;
      3'd3: new_value = old_value | operand;
      3'd4: new_value = (operand_signed > old_signed) ? operand : old_value;
      3'd5: new_value = (operand_signed < old_signed) ? operand : old_value;
      3'd6: new_value = (operand > old_value) ? operand : old_value;
      default: new_value = (operand < old_value) ? operand : old_value;
    endcase
    for (int k = 0; k < count; k++) result[k] = byte'(new_value >> (8 * k));
  endfunction

  // AXI beat byte lanes as a strobe mask
  function automatic logic [StrbW-1:0] lane_mask(input longint unsigned first, input int count);
    logic [StrbW-1:0] mask;
    mask = '0;
    for (int k = 0; k < count; k++) mask[(first+k)%LineBytes] = 1'b1;
    return mask;
  endfunction

  // slot i of a frame as the MAC saw it, zero past its end
  function automatic logic [SlotW-1:0] frame_slot(tb_frame frame, int index);
    logic [SlotW-1:0] slot;
    slot = '0;
    for (int k = 0; k < SlotBytes && index * SlotBytes + k < frame.data.size(); k++) begin
      slot[k*8+:8] = frame.data[index*SlotBytes+k];
    end
    return slot;
  endfunction

  // CRC-16/CCITT-FALSE of slot bytes 0 to 29, written from the frame format, not the design
  function automatic logic [15:0] slot_crc(logic [SlotW-1:0] slot);
    logic [15:0] crc = 16'hFFFF;
    for (int k = 0; k < SlotBytes - 2; k++) begin
      crc ^= {slot[k*8+:8], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? {crc[14:0], 1'b0} ^ 16'h1021 : {crc[14:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic bit slot_crc_good(logic [SlotW-1:0] slot);
    return slot_crc(slot) == {slot[(SlotBytes-1)*8+:8], slot[(SlotBytes-2)*8+:8]};
  endfunction

  // slots an element takes, its header included
  function automatic int elem_slots(elem_hdr_t hdr);
    case (hdr.kind)
      ElemWrReq, ElemAtReq: return 2 + int'(data_slots(hdr.first_byte, hdr.last_byte));
      ElemRdRsp: return (hdr.status == RespOkay) ? 1 + int'(data_slots(hdr.first_byte, hdr.last_byte)) : 1;
      ElemAtRsp: begin
        if (hdr.status == RespOkay && atop_returns_data(hdr.atop)) begin
          return 1 + int'(data_slots(hdr.first_byte, hdr.last_byte));
        end
        return 1;
      end
      default: return 1;
    endcase
  endfunction

  `include "hsk_tb_stages.svh"

  `include "hsk_tb_env.svh"

tb_env env = new();

  `include "hsk_tb_peer.svh"

endpackage
