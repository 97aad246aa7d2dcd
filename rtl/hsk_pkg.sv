// Shared sizes, wire formats and unit interface types
package hsk_pkg;

  // -------------------------------------------------------------------------
  // Fixed sizes
  // -------------------------------------------------------------------------

  // datapath
  localparam int unsigned DataW = 1024;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned SlotW = 256;
  localparam int unsigned SlotBytes = SlotW / 8;
  localparam int unsigned SlotsPerBeat = DataW / SlotW;
  localparam int unsigned BlockBytes = 256;
  localparam int unsigned SlotsPerBlock = BlockBytes / SlotBytes;
  localparam int unsigned LinesPerBlock = BlockBytes / StrbW;
  localparam int unsigned ByteIdxW = $clog2(BlockBytes);
  localparam int unsigned SlotIdxW = $clog2(SlotsPerBlock);
  localparam int unsigned LaneIdxW = $clog2(SlotsPerBeat);

  // fabric port
  localparam int unsigned FabAddrW = 48;
  localparam int unsigned FabIdW = 8;
  localparam int unsigned FabUserW = 6;

  // HBM port
  localparam int unsigned HbmAddrW = 40;
  // one read ID per response unit, so no two reads at HBM share an ID
  localparam int unsigned HbmIdW = 9;
  localparam int unsigned HbmUserW = 12;

  // APB port
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // peers, partitions, tags
  localparam int unsigned MaxPeers = 64;
  localparam int unsigned PeerW = $clog2(MaxPeers);
  localparam int unsigned MaxParts = 64;
  localparam int unsigned PartW = $clog2(MaxParts);
  localparam int unsigned MaxRdTags = 256;
  localparam int unsigned RdTagW = $clog2(MaxRdTags);
  localparam int unsigned MaxWrTags = 128;
  localparam int unsigned WrTagW = $clog2(MaxWrTags);
  localparam int unsigned GenW = 2;

  // queue entry ids: write tags first, then read tags
  localparam int unsigned NumQids = MaxWrTags + MaxRdTags;
  localparam int unsigned QidW = $clog2(NumQids);

  // windows
  localparam int unsigned FabWindows = 64;
  localparam int unsigned FabWinIdxW = $clog2(FabWindows);
  localparam int unsigned WinShift = 12;
  localparam int unsigned GuardWindows = 8;
  localparam int unsigned GuardWinIdxW = $clog2(GuardWindows);

  // link
  localparam int unsigned SeqWireW = 16;
  localparam int unsigned IncW = 16;
  localparam int unsigned RestartW = 12;
  localparam int unsigned SessW = IncW + RestartW;
  localparam int unsigned MaxFrameSlots = 47;
  localparam int unsigned FrameSlotW = $clog2(MaxFrameSlots + 1);
  localparam int unsigned MaxFrameBeats = (MaxFrameSlots + SlotsPerBeat - 1) / SlotsPerBeat;
  localparam int unsigned FrameBeatW = $clog2(MaxFrameBeats + 1);
  localparam int unsigned FramingBytes = 56;
  localparam int unsigned AckFrameBytes = 84;
  localparam int unsigned ChargeAllowance = FramingBytes + AckFrameBytes;
  localparam int unsigned LinkVersion = 1;

  // request frames in flight between rx and the target
  localparam int unsigned FnumW = 4;
  localparam int unsigned NumFnums = 2 ** FnumW;

  // buffers
  localparam int unsigned ReplayLines = 512;
  localparam int unsigned ReplayLineW = $clog2(ReplayLines);
  localparam int unsigned LandLines = 128;
  localparam int unsigned LandLineW = $clog2(LandLines);
  // A response unit holds one 128-byte line of a response data word, or the whole word for a read
  // that touches both lines, so there are two units per word.
  localparam int unsigned RspUnits = 256;
  localparam int unsigned RspUnitW = $clog2(RspUnits);
  localparam int unsigned RspEntries = 384;
  localparam int unsigned RspEntryW = $clog2(RspEntries);
  localparam int unsigned HazardEntries = 64;
  localparam int unsigned EpochW = 2;
  localparam int unsigned StreamGenW = 8;

  // CSR counters and timers
  localparam int unsigned TimerW = 24;
  localparam int unsigned RetryW = 4;
  // tx's acknowledgement ages and control-frame waits, in cycles, saturating
  localparam int unsigned AckAgeW = 4;
  // Acknowledgement budget of tx, from rx's report to the first beat on MAC TX: the specification's
  // 16 cycles from the end of the answered frame, less the 4 that rx takes to report it.
  localparam int unsigned AckBudget = 12;
  // A replayed frame cannot end early, and news of its first cycle leaves two cycles after its last
  // beat, so a frame of this many beats opens only when no news of another peer can appear
  // unsampled in its first two cycles.
  localparam int unsigned AckLongBeats = AckBudget - 1;
  // A frame opened for an element still being fetched shows its first beat up to four cycles after
  // it opens, and up to two more behind the beats of the frame before. It takes the place of a due
  // control frame only while the news is no older than this.
  localparam int unsigned AckStageAge = AckBudget - 6;
  // A queued first element of four slots or more does not join slot 0 as its frame opens, so its
  // first beat leaves up to three cycles after the frame opens, a cycle after a control frame's
  // would, and up to two more behind the beats of the frame before. Such a frame takes the place of
  // a due control frame only while the news is no older than this.
  localparam int unsigned AckLargeAge = AckBudget - 5;

  // -------------------------------------------------------------------------
  // Configuration struct
  // -------------------------------------------------------------------------

  // Counts may be lowered below the fixed widths above (proofs, small tests).
  typedef struct packed {
    int unsigned NumPeers;
    int unsigned NumParts;
    int unsigned NumRdTags;
    int unsigned NumWrTags;
    int unsigned SeqW;
    int unsigned NumFabWindows;
    int unsigned NumReplayLines;
    int unsigned NumLandLines;
    int unsigned NumRspUnits;
    int unsigned NumRspEntries;
    int unsigned NumHazardEntries;
    int unsigned RdElemDepth;
    int unsigned WrElemDepth;
    int unsigned AckDelay;
  } hsk_cfg_t;

  localparam hsk_cfg_t DefaultCfg = '{
      NumPeers: MaxPeers,
      NumParts: MaxParts,
      NumRdTags: MaxRdTags,
      NumWrTags: MaxWrTags,
      SeqW: SeqWireW,
      NumFabWindows: FabWindows,
      NumReplayLines: ReplayLines,
      NumLandLines: LandLines,
      NumRspUnits: RspUnits,
      NumRspEntries: RspEntries,
      NumHazardEntries: HazardEntries,
      RdElemDepth: 64,
      WrElemDepth: 32,
      AckDelay: 16
  };

  // -------------------------------------------------------------------------
  // Port structs (defaults for the type parameters of hsk_top)
  // -------------------------------------------------------------------------

  // AXI burst and response codes
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // AWATOP encodings
  localparam logic [1:0] AtopNone = 2'b00;
  localparam logic [1:0] AtopStore = 2'b01;
  localparam logic [1:0] AtopLoad = 2'b10;
  localparam logic [5:0] AtopSwap = 6'b110000;
  localparam logic [5:0] AtopCompare = 6'b110001;

  // fabric AXI4 slave with AWATOP
  typedef struct packed {
    logic [FabIdW-1:0] id;
    logic [FabAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
    logic [5:0] atop;
    logic [FabUserW-1:0] user;
  } fab_aw_t;

  typedef struct packed {
    logic [FabIdW-1:0] id;
    logic [FabAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
    logic [FabUserW-1:0] user;
  } fab_ar_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } fab_w_t;

  typedef struct packed {
    logic [FabIdW-1:0] id;
    logic [1:0] resp;
  } fab_b_t;

  typedef struct packed {
    logic [FabIdW-1:0] id;
    logic [DataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } fab_r_t;

  typedef struct packed {
    fab_aw_t aw;
    logic aw_valid;
    fab_w_t w;
    logic w_valid;
    logic b_ready;
    fab_ar_t ar;
    logic ar_valid;
    logic r_ready;
  } fab_req_t;

  typedef struct packed {
    logic aw_ready;
    logic ar_ready;
    logic w_ready;
    fab_b_t b;
    logic b_valid;
    fab_r_t r;
    logic r_valid;
  } fab_rsp_t;

  // HBM AXI5 master with AWATOP; user = {source peer, partition}
  typedef struct packed {
    logic [HbmIdW-1:0] id;
    logic [HbmAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [5:0] atop;
    logic [HbmUserW-1:0] user;
  } hbm_aw_t;

  typedef struct packed {
    logic [HbmIdW-1:0] id;
    logic [HbmAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [HbmUserW-1:0] user;
  } hbm_ar_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } hbm_w_t;

  typedef struct packed {
    logic [HbmIdW-1:0] id;
    logic [1:0] resp;
  } hbm_b_t;

  typedef struct packed {
    logic [HbmIdW-1:0] id;
    logic [DataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } hbm_r_t;

  typedef struct packed {
    hbm_aw_t aw;
    logic aw_valid;
    hbm_w_t w;
    logic w_valid;
    logic b_ready;
    hbm_ar_t ar;
    logic ar_valid;
    logic r_ready;
  } hbm_req_t;

  typedef struct packed {
    logic aw_ready;
    logic ar_ready;
    logic w_ready;
    hbm_b_t b;
    logic b_valid;
    hbm_r_t r;
    logic r_valid;
  } hbm_rsp_t;

  // MAC AXI4-Stream; user is the bad-frame flag on the last receive beat
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] keep;
    logic last;
    logic user;
  } axis_t;

  typedef struct packed {
    axis_t t;
    logic tvalid;
  } axis_req_t;

  typedef struct packed {logic tready;} axis_rsp_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [ApbDataW/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataW-1:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  // -------------------------------------------------------------------------
  // Wire formats
  // -------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ClassReq = 2'd0,
    ClassRsp = 2'd1,
    ClassCtrl = 2'd2
  } fclass_e;

  typedef enum logic [1:0] {
    AckNone = 2'd0,
    AckAck = 2'd1,
    AckNak = 2'd2,
    AckBusy = 2'd3
  } ack_kind_e;

  typedef enum logic [3:0] {
    ElemEnd = 4'd0,
    ElemRdReq = 4'd1,
    ElemWrReq = 4'd2,
    ElemAtReq = 4'd3,
    ElemRdRsp = 4'd4,
    ElemWrRsp = 4'd5,
    ElemAtRsp = 4'd6
  } elem_kind_e;

  typedef logic [SessW-1:0] sess_t;

  // Ethernet header, bytes 0 to 13 of slot 0, in network byte order
  typedef struct packed {
    logic [47:0] dst;
    logic [47:0] src;
    logic [15:0] etype;
  } eth_hdr_t;

  // Link header, bytes 14 to 31 of slot 0 (slot bits 255:112), little-endian
  typedef struct packed {
    logic [15:0] crc;
    logic ask;
    logic [SeqWireW-1:0] rsp_ack_seq;
    ack_kind_e rsp_ack_kind;
    logic [SeqWireW-1:0] req_ack_seq;
    ack_kind_e req_ack_kind;
    logic [SeqWireW-1:0] seq;
    logic echo_valid;
    sess_t echo_sess;
    sess_t src_sess;
    logic [PeerW-1:0] dst_peer;
    logic [PeerW-1:0] src_peer;
    fclass_e fclass;
    logic [3:0] version;
  } link_hdr_t;

  // Element header slot, little-endian (bit 0 is bit 0 of the slot's byte 0)
  typedef struct packed {
    logic [15:0] crc;
    logic [151:0] rsvd;
    logic [1:0] status;
    logic [2:0] asize;
    logic [5:0] atop;
    logic [ByteIdxW-1:0] last_byte;
    logic [ByteIdxW-1:0] first_byte;
    logic [HbmAddrW-ByteIdxW-1:0] block;
    logic [GenW-1:0] rgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] wgen;
    logic [WrTagW-1:0] wtag;
    logic [PartW-1:0] part;
    elem_kind_e kind;
  } elem_hdr_t;

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // CRC-16/CCITT-FALSE over bytes 0..29 of a slot, byte 0 first, MSB first
  localparam logic [15:0] Crc16Poly = 16'h1021;
  localparam logic [15:0] Crc16Init = 16'hFFFF;
  localparam int unsigned CrcBytes = SlotBytes - 2;

  function automatic logic [15:0] crc16_slot(input logic [SlotW-1:0] slot);
    logic [15:0] crc;
    logic feedback;
    crc = Crc16Init;
    for (int unsigned byte_idx = 0; byte_idx < CrcBytes; byte_idx++) begin
      for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
        feedback = crc[15] ^ slot[byte_idx*8+bit_idx];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ Crc16Poly;
      end
    end
    return crc;
  endfunction

  // CRC-16 as one XOR tree per bit. The CRC is linear, so each bit is the XOR of a fixed set of
  // message bits and one bit of the initial value's term. The sets come from the serial form at
  // elaboration, which gives balanced trees instead of a 240-step chain.
  typedef logic [15:0][CrcBytes*8-1:0] crc16_rows_t;

  function automatic crc16_rows_t crc16_rows();
    crc16_rows_t rows;
    logic [SlotW-1:0] one_hot;
    logic [15:0] column;
    rows = '0;
    for (int unsigned k = 0; k < CrcBytes * 8; k++) begin
      one_hot = '0;
      one_hot[k] = 1'b1;
      column = crc16_slot(one_hot) ^ crc16_slot('0);
      for (int unsigned i = 0; i < 16; i++) rows[i][k] = column[i];
    end
    return rows;
  endfunction

  localparam crc16_rows_t Crc16Rows = crc16_rows();
  localparam logic [15:0] Crc16InitTerm = crc16_slot('0);

  // bytes 30 and 31 of the slot hold the CRC itself and are ignored
  function automatic logic [15:0] crc16_tree(input logic [SlotW-1:0] slot);
    logic [15:0] crc;
    for (int unsigned i = 0; i < 16; i++) begin
      crc[i] = Crc16InitTerm[i] ^ (^(slot[CrcBytes*8-1:0] & Crc16Rows[i]));
    end
    return crc;
  endfunction

  // slot 0 assembly
  function automatic logic [SlotW-1:0] pack_slot0(input eth_hdr_t eth, input link_hdr_t link);
    logic [SlotW-1:0] slot;
    logic [111:0] eth_bits;
    for (int unsigned byte_idx = 0; byte_idx < 14; byte_idx++) begin
      eth_bits[byte_idx*8+:8] = eth[(13-byte_idx)*8+:8];
    end
    slot = {link, eth_bits};
    return slot;
  endfunction

  function automatic eth_hdr_t unpack_eth(input logic [SlotW-1:0] slot);
    eth_hdr_t eth;
    for (int unsigned byte_idx = 0; byte_idx < 14; byte_idx++) begin
      eth[(13-byte_idx)*8+:8] = slot[byte_idx*8+:8];
    end
    return eth;
  endfunction

  function automatic link_hdr_t unpack_link(input logic [SlotW-1:0] slot);
    return link_hdr_t'(slot[SlotW-1:112]);
  endfunction

  // MAC address of peer p
  function automatic logic [47:0] peer_mac(input logic [47:PeerW] prefix,
                                           input logic [PeerW-1:0] peer);
    return {prefix, peer};
  endfunction

  // Sessions order by incarnation, then by restart count, each as a serial number. Comparing the
  // 20-bit concatenation instead would make a wrapped restart count look older.
  function automatic logic sess_older(input sess_t a, input sess_t b);
    logic [IncW-1:0] inc_diff;
    logic [RestartW-1:0] restart_diff;
    inc_diff = a[SessW-1-:IncW] - b[SessW-1-:IncW];
    restart_diff = a[RestartW-1:0] - b[RestartW-1:0];
    if (inc_diff != '0) return inc_diff[IncW-1];
    return restart_diff[RestartW-1];
  endfunction

  // a differs from b and is not older: taken as newer
  function automatic logic sess_newer(input sess_t a, input sess_t b);
    return (a != b) && !sess_older(a, b);
  endfunction

  // wire slots of an element
  function automatic logic [SlotIdxW:0] data_slots(input logic [ByteIdxW-1:0] first_byte,
                                                   input logic [ByteIdxW-1:0] last_byte);
    return {1'b0, last_byte[ByteIdxW-1-:SlotIdxW]} - {1'b0, first_byte[ByteIdxW-1-:SlotIdxW]} + 1;
  endfunction

  // queue entry id of a tag
  function automatic logic [QidW-1:0] qid_of_wtag(input logic [WrTagW-1:0] wtag);
    return QidW'(wtag);
  endfunction

  function automatic logic [QidW-1:0] qid_of_rtag(input logic [RdTagW-1:0] rtag);
    return QidW'(MaxWrTags) + QidW'(rtag);
  endfunction

  // -------------------------------------------------------------------------
  // Runtime configuration from the CSR
  // -------------------------------------------------------------------------

  typedef struct packed {
    logic link_en;
    logic [PeerW-1:0] own_peer;
    logic [47:PeerW] mac_prefix;
    logic [15:0] etype;
    logic [IncW-1:0] incarnation;
    logic [TimerW-1:0] rtx_timeout;
    logic [RetryW-1:0] retry_limit;
    logic [TimerW-1:0] busy_backoff;
    logic [TimerW-1:0] e2e_timeout;
  } csr_cfg_t;

  // fabric window table entry (4 KiB granules, limit inclusive)
  typedef struct packed {
    logic valid;
    logic [FabAddrW-1:WinShift] base;
    logic [FabAddrW-1:WinShift] limit;
    logic [PeerW-1:0] peer;
    logic [HbmAddrW-1:WinShift] remote;
  } fab_win_t;

  typedef struct packed {
    logic valid;
    logic [FabWinIdxW-1:0] idx;
    fab_win_t win;
  } fab_win_wr_t;

  // guard window (4 KiB granules, limit inclusive)
  typedef struct packed {
    logic valid;
    logic perm_atomic;
    logic perm_write;
    logic perm_read;
    logic [HbmAddrW-1:WinShift] base;
    logic [HbmAddrW-1:WinShift] limit;
    logic [HbmAddrW-1:WinShift] reloc;
  } guard_win_t;

  // staged row of one partition: written to the shadow copy, swapped in at a frame boundary
  typedef struct packed {
    logic valid;
    logic [PartW-1:0] part;
    guard_win_t [GuardWindows-1:0] row;
  } guard_commit_t;

  // -------------------------------------------------------------------------
  // Unit interfaces
  // -------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ReqRead = 2'd0,
    ReqWrite = 2'd1,
    ReqAtomic = 2'd2
  } req_kind_e;

  // ingress -> shaper: one accepted request (valid/ready)
  typedef struct packed {
    logic [QidW-1:0] qid;
    req_kind_e kind;
    logic [PartW-1:0] part;
    logic [PeerW-1:0] peer;
    logic [3:0] req_slots;
    logic [3:0] rsp_slots;
  } shp_enq_t;

  // shaper -> tx: one grant (valid/ready), also seen by complete
  typedef struct packed {
    logic [QidW-1:0] qid;
    req_kind_e kind;
    logic [PartW-1:0] part;
    logic [PeerW-1:0] peer;
    logic [3:0] req_slots;
  } grant_t;

  // ingress request table entry, read by tx by qid
  typedef struct packed {
    req_kind_e kind;
    logic [PartW-1:0] part;
    logic [PeerW-1:0] peer;
    logic [HbmAddrW-ByteIdxW-1:0] block;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
    logic [5:0] atop;
    logic [2:0] asize;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    // send-stream generation of the peer at acceptance
    logic [StreamGenW-1:0] stream_gen;
  } req_desc_t;

  // ingress -> complete: per accepted request, in acceptance order per channel
  typedef struct packed {
    logic [FabIdW-1:0] id;
    req_kind_e kind;
    logic [PeerW-1:0] peer;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [ByteIdxW-1:0] addr_lo;
    logic [1:0] status;
    logic [StreamGenW-1:0] stream_gen;
  } cpl_alloc_t;

  // local completion with an error status (shaper ACL, tx peer down)
  typedef struct packed {
    logic [QidW-1:0] qid;
    logic [1:0] status;
  } cpl_lerr_t;

  // complete -> ingress: tag returned to its pool
  typedef struct packed {
    logic is_write;
    logic [RdTagW-1:0] tag;
  } tag_free_t;

  // rx -> complete: response element header
  typedef struct packed {
    elem_kind_e kind;
    logic [PeerW-1:0] peer;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [1:0] status;
    logic [SlotIdxW-1:0] rot;
  } cpl_rsp_t;

  // rx -> complete: one response data slot into one read-data buffer bank
  typedef struct packed {
    logic valid;
    logic [RdTagW-1:0] rtag;
    logic [SlotW-1:0] data;
  } rdb_wr_t;

  // rx -> guard lookup, result two cycles later
  typedef struct packed {
    req_kind_e kind;
    logic [PartW-1:0] part;
    logic [HbmAddrW-ByteIdxW-1:0] block;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
  } guard_req_t;

  typedef struct packed {
    logic ok;
    logic [HbmAddrW-ByteIdxW-1:0] block;
    logic [EpochW-1:0] epoch;
  } guard_rsp_t;

  // rx -> target: read element
  typedef struct packed {
    logic [FnumW-1:0] fnum;
    logic [PeerW-1:0] src;
    logic [PartW-1:0] part;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [HbmAddrW-ByteIdxW-1:0] block;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
    logic guard_ok;
    logic [EpochW-1:0] epoch;
  } tgt_rd_elem_t;

  // rx -> target: write or atomic element; data already in the landing lines
  typedef struct packed {
    logic [FnumW-1:0] fnum;
    logic [PeerW-1:0] src;
    logic [PartW-1:0] part;
    logic is_atomic;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [HbmAddrW-ByteIdxW-1:0] block;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
    logic [5:0] atop;
    logic [2:0] asize;
    logic guard_ok;
    logic [EpochW-1:0] epoch;
    logic [LinesPerBlock-1:0] line_used;
    logic [LinesPerBlock-1:0][LandLineW-1:0] line;
  } tgt_wr_elem_t;

  // rx -> target: end of a request frame
  typedef struct packed {
    logic [FnumW-1:0] fnum;
    logic accept;
  } tgt_fend_t;

  // 128-byte lines of a block that an access touches, which are the response units it needs
  typedef logic [LinesPerBlock-1:0] line_mask_t;

  function automatic line_mask_t unit_lines(input logic [ByteIdxW-1:0] first_byte,
                                            input logic [ByteIdxW-1:0] last_byte);
    return {last_byte[ByteIdxW-1], !first_byte[ByteIdxW-1]};
  endfunction

  // target -> rx: free reservations, response units per line of the block
  typedef struct packed {
    logic [RspEntryW:0] rsp_entries;
    logic [LinesPerBlock-1:0][RspUnitW-1:0] rsp_units;
    logic [$clog2(HazardEntries):0] hazards;
    logic [7:0] rd_queue;
    logic [7:0] wr_queue;
    logic [NumFnums-1:0] fnum_busy;
  } tgt_rsv_t;

  // target -> rx: the refused source that holds the claim, and the counts left to all others
  typedef struct packed {
    logic valid;
    logic [PeerW-1:0] src;
    logic [RspEntryW:0] rsp_entries;
    logic [LinesPerBlock-1:0][RspUnitW-1:0] rsp_units;
    logic [$clog2(HazardEntries):0] hazards;
    logic [7:0] rd_queue;
    logic [7:0] wr_queue;
  } tgt_claim_t;

  // counts that a request frame from src may reserve
  function automatic tgt_rsv_t rsv_for_src(input tgt_rsv_t rsv, input tgt_claim_t claim,
                                           input logic [PeerW-1:0] src);
    tgt_rsv_t view;
    view = rsv;
    if (claim.valid && (claim.src != src)) begin
      view.rsp_entries = claim.rsp_entries;
      view.rsp_units = claim.rsp_units;
      view.hazards = claim.hazards;
      view.rd_queue = claim.rd_queue;
      view.wr_queue = claim.wr_queue;
    end
    return view;
  endfunction

  // rx -> target: a request frame refused BUSY, with its elements by kind
  localparam int unsigned FrameElemW = $clog2(MaxFrameSlots);

  typedef struct packed {
    logic valid;
    logic [PeerW-1:0] src;
    logic [FrameElemW-1:0] reads;
    logic [FrameElemW-1:0] writes;
    logic [FrameElemW-1:0] atomics;
    logic [LinesPerBlock-1:0][FrameElemW-1:0] line_units;
  } tgt_refusal_t;

  // landing buffer line: one HBM W beat
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } land_line_t;

  // target -> tx: one response element ready to send (valid/ready)
  typedef struct packed {
    logic [PeerW-1:0] peer;
    elem_kind_e kind;
    logic [PartW-1:0] part;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [1:0] status;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
    logic has_data;
    logic [RspUnitW-1:0] unit;
  } rsp_desc_t;

  // rx -> tx: acknowledgement fields of a received frame with good FCS
  typedef struct packed {
    logic [PeerW-1:0] peer;
    ack_kind_e req_kind;
    logic [SeqWireW-1:0] req_seq;
    ack_kind_e rsp_kind;
    logic [SeqWireW-1:0] rsp_seq;
  } ack_in_t;

  // rx -> tx: what to stamp into slot 0 for one destination peer
  typedef struct packed {
    ack_kind_e req_kind;
    logic [SeqWireW-1:0] req_seq;
    ack_kind_e rsp_kind;
    logic [SeqWireW-1:0] rsp_seq;
    sess_t own_sess;
    sess_t peer_sess;
    logic peer_sess_valid;
    logic sess_up;
  } link_state_t;

  // one event for one peer, a pulse
  typedef struct packed {
    logic valid;
    logic [PeerW-1:0] peer;
  } peer_event_t;

  // generation of the send streams to one peer, advanced at every abandonment
  typedef logic [StreamGenW-1:0] stream_gen_t;

  // tx -> csr: link counter events, at most one of each kind a cycle
  typedef struct packed {
    peer_event_t rtx_expire;
    peer_event_t nak_rx;
    peer_event_t busy_rx;
    peer_event_t replay_frame;
  } tx_count_t;

  // rx -> csr: link counter events and frame discards by reason
  typedef struct packed {
    peer_event_t nak_tx;
    peer_event_t busy_tx;
    logic fcs;
    logic hdr_crc;
    logic elem_crc;
    logic truncated;
    logic seq_gap;
    logic duplicate;
    logic refused;
    logic session;
  } rx_count_t;

  // target -> csr: HBM answers that match nothing outstanding
  typedef struct packed {
    logic stray_r;
    logic stray_b;
  } tgt_count_t;

  // fault log entry
  typedef enum logic [3:0] {
    FaultNone = 4'd0,
    FaultDecErr = 4'd1,
    FaultAcl = 4'd2,
    FaultGuard = 4'd3,
    FaultTimeout = 4'd4,
    FaultPeerDown = 4'd5,
    FaultSessRestart = 4'd6
  } fault_code_e;

  typedef struct packed {
    fault_code_e code;
    logic [PartW-1:0] part;
    logic [PeerW-1:0] peer;
    logic [FabAddrW-1:0] addr;
  } fault_t;

endpackage
