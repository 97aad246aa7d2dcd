// Shaping settings that the CSR commits to ingress and the shaper
package hsk_shaper_pkg;
  import hsk_pkg::*;

  // bucket and DRR field widths
  localparam int unsigned RateFracW = 16;
  localparam int unsigned RateW = 8 + RateFracW;
  localparam int unsigned BurstW = 17;
  localparam int unsigned QuantumW = 12;
  localparam int unsigned MaxBurst = 65536;

  // reset settings of every partition
  localparam logic [RateW-1:0] ResetRate = '1;
  localparam logic [BurstW-1:0] ResetBurst = BurstW'(MaxBurst);
  localparam logic [QuantumW-1:0] ResetQuantum = QuantumW'(640);

  // tag caps count tags, so they need one bit more than a tag
  localparam int unsigned RdCapW = RdTagW + 1;
  localparam int unsigned WrCapW = WrTagW + 1;

  // source ACL row of one partition, bit p = peer p
  typedef struct packed {
    logic valid;
    logic [PartW-1:0] part;
    logic [MaxPeers-1:0] atomic;
    logic [MaxPeers-1:0] write;
    logic [MaxPeers-1:0] read;
  } acl_commit_t;

  // token bucket and DRR settings of one partition
  typedef struct packed {
    logic valid;
    logic [PartW-1:0] part;
    logic enable;
    logic [RateW-1:0] rate;
    logic [BurstW-1:0] burst;
    logic [QuantumW-1:0] quantum;
  } bucket_commit_t;

  // tag caps of one partition
  typedef struct packed {
    logic valid;
    logic [PartW-1:0] part;
    logic [RdCapW-1:0] rd_cap;
    logic [WrCapW-1:0] wr_cap;
  } cap_commit_t;

endpackage
