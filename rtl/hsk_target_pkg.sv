// Types shared by the target's submodules
package hsk_target_pkg;
  import hsk_pkg::*;

  localparam int unsigned BlockW = HbmAddrW - ByteIdxW;
  localparam int unsigned WseqW = 16;
  localparam int unsigned ClassIdxW = RspEntryW - 1;
  localparam int unsigned RestartGenW = 4;

  // response data words: two units share a word, one per line, unless a read takes both lines
  localparam int unsigned RspWords = RspUnits / LinesPerBlock;
  localparam int unsigned RspWordW = $clog2(RspWords);

  // read element with the write sequence mark taken at its push
  typedef struct packed {
    tgt_rd_elem_t elem;
    logic [WseqW-1:0] mark;
    logic [RestartGenW-1:0] restart_gen;
  } rd_item_t;

  // Response entry: the top bit selects the read class, whose index is the response unit
  // {line, word}. A read of both lines takes unit {0, word} and holds {1, word} with it.
  typedef logic [RspEntryW-1:0] entry_t;

  typedef struct packed {
    logic [PeerW-1:0] peer;
    elem_kind_e kind;
    logic [PartW-1:0] part;
    logic [WrTagW-1:0] wtag;
    logic [GenW-1:0] wgen;
    logic [RdTagW-1:0] rtag;
    logic [GenW-1:0] rgen;
    logic [ByteIdxW-1:0] first_byte;
    logic [ByteIdxW-1:0] last_byte;
    logic [BlockW-1:0] block;
  } rsp_info_t;

  typedef struct packed {
    rsp_info_t info;
    logic [FnumW-1:0] fnum;
    logic guard_fail;
    logic stale;
  } alloc_t;

  typedef struct packed {
    entry_t entry;
    logic [1:0] status;
  } done_t;

  // what the claimant's refused frame needs of each reservation count
  typedef struct packed {
    logic [FrameElemW-1:0] rsp_entries;
    logic [LinesPerBlock-1:0][FrameElemW-1:0] rsp_units;
    logic [FrameElemW-1:0] hazards;
    logic [FrameElemW-1:0] rd_queue;
    logic [FrameElemW-1:0] wr_queue;
  } rsv_need_t;

  // 64-byte lines of a block from the first to the last touched one
  function automatic logic [3:0] line64_mask(input logic [1:0] first_line,
                                             input logic [1:0] last_line);
    logic [3:0] mask;
    for (int unsigned l = 0; l < 4; l++) begin
      mask[l] = (first_line <= 2'(l)) && (2'(l) <= last_line);
    end
    return mask;
  endfunction

endpackage
