// Types shared by the submodules of hsk_complete
package hsk_complete_pkg;
  import hsk_pkg::*;

  localparam int unsigned LineByteW = $clog2(StrbW);
  localparam int unsigned PendDepth = 128;
  localparam int unsigned FrameMarkDepth = PendDepth;

  // matched response header waiting for its frame end
  typedef enum logic [1:0] {
    PendRead   = 2'd0,
    PendWrite  = 2'd1,
    PendAtomic = 2'd2
  } cpl_pend_kind_e;

  typedef struct packed {
    cpl_pend_kind_e kind;
    logic [PeerW-1:0] peer;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [1:0] status;
    logic [SlotIdxW-1:0] rot;
  } cpl_pend_t;

  // table state of the tags a response header names
  typedef struct packed {
    logic rd_valid;
    logic rd_await;
    logic rd_atomic;
    logic [GenW-1:0] rd_gen;
    logic [PeerW-1:0] rd_peer;
    logic wr_valid;
    logic wr_await;
    logic wr_atomic;
    logic [GenW-1:0] wr_gen;
    logic [PeerW-1:0] wr_peer;
    logic [RdTagW-1:0] wr_rtag;
  } cpl_tag_view_t;

  // burst shape and outcome of a read tag, looked up when its burst starts
  typedef struct packed {
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [ByteIdxW-1:0] addr_lo;
    logic [1:0] resp;
    logic data_ok;
    logic [SlotIdxW-1:0] rot;
  } cpl_shape_t;

  // one R beat on its way through the read-data buffer
  typedef struct packed {
    logic [RdTagW-1:0] rtag;
    logic [FabIdW-1:0] id;
    logic [1:0] resp;
    logic last;
    logic line;
    logic [LineByteW-1:0] byte_lo;
    logic [LineByteW-1:0] byte_hi;
    logic [SlotIdxW-1:0] rot;
    logic data_ok;
  } cpl_beat_t;

  // R beat ready for the fabric
  typedef struct packed {
    logic [RdTagW-1:0] rtag;
    logic [FabIdW-1:0] id;
    logic [DataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } cpl_rbeat_t;

  // B ready for the fabric
  typedef struct packed {
    logic [WrTagW-1:0] wtag;
    logic [FabIdW-1:0] id;
    logic [1:0] resp;
  } cpl_bresp_t;

  // ok headers counted at the end of one response frame
  typedef struct packed {
    logic accept;
    logic [FrameSlotW-1:0] count;
  } cpl_frame_mark_t;

endpackage
