// Source ACL: read, write and atomic permission of every partition towards every peer.
// The rows sit in two one-port RAMs, one for the read lane and one for the write lane, so both
// lanes of a bundle look up their partitions in the cycle the bundle enters the issue stage. The
// peer is only known there, so the row is read first and the peer's bit picked a cycle later. A
// partition whose row was never committed allows everything.
module hsk_ingress_acl
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
#(
    parameter int unsigned NumLanes  = 2,
    parameter int unsigned WriteLane = 0,
    parameter int unsigned ReadLane  = 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  acl_commit_t                           commit_i,
    // lookups are held off for one cycle while a commit writes the RAMs
    output logic                                  busy_o,
    input  logic                                  head_valid_i,
    input  logic                                  lookup_i,
    input  logic        [NumLanes-1:0][PartW-1:0] lookup_part_i,
    input  logic                                  lookup_atomic_i,
    // issue stage
    input  logic        [NumLanes-1:0][PeerW-1:0] peer_i,
    output logic        [NumLanes-1:0]            allow_o
);

  localparam int unsigned WriteRowW = 2 * MaxPeers;

  logic pending_q;
  logic [PartW-1:0] commit_part_q;
  logic [MaxPeers-1:0] commit_read_q;
  logic [WriteRowW-1:0] commit_write_q;
  logic [MaxParts-1:0] written_q;
  logic ram_write;

  // The commit waits one cycle in a register and then takes both RAM ports, which holds off the
  // lookups of that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      written_q <= '0;
    end else begin
      pending_q <= commit_i.valid;
      if (pending_q) written_q[commit_part_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i.valid) begin
      commit_part_q  <= commit_i.part;
      commit_read_q  <= commit_i.read;
      commit_write_q <= {commit_i.atomic, commit_i.write};
    end
  end

  assign busy_o = pending_q;
  assign ram_write = pending_q;

  // The RAMs read the head bundle whenever there is one, so their enables do not wait for the
  // issue decision that pops it.
  logic [ MaxPeers-1:0] read_row;
  logic [WriteRowW-1:0] write_row;

  hsk_ram_1p #(
      .Depth(MaxParts),
      .Width(MaxPeers)
  ) u_read_rows (
      .clk_i,
      .req_i  (ram_write || head_valid_i),
      .we_i   (ram_write),
      .addr_i (ram_write ? commit_part_q : lookup_part_i[ReadLane]),
      .wdata_i(commit_read_q),
      .rdata_o(read_row)
  );

  hsk_ram_1p #(
      .Depth(MaxParts),
      .Width(WriteRowW)
  ) u_write_rows (
      .clk_i,
      .req_i  (ram_write || head_valid_i),
      .we_i   (ram_write),
      .addr_i (ram_write ? commit_part_q : lookup_part_i[WriteLane]),
      .wdata_i(commit_write_q),
      .rdata_o(write_row)
  );

  // The RAM output is only good in the cycle after the read, and a lane can wait in the issue
  // stage for many cycles, so the row is captured then and used from the capture afterwards.
  logic fresh_q;
  logic atomic_q;
  logic [NumLanes-1:0] checked_q;
  logic [NumLanes-1:0][MaxPeers-1:0] held_q;
  logic [NumLanes-1:0][MaxPeers-1:0] row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q   <= 1'b0;
      atomic_q  <= 1'b0;
      checked_q <= '0;
    end else begin
      fresh_q <= lookup_i;
      if (lookup_i) begin
        atomic_q <= lookup_atomic_i;
        checked_q[WriteLane] <= written_q[lookup_part_i[WriteLane]];
        checked_q[ReadLane] <= written_q[lookup_part_i[ReadLane]];
      end
    end
  end

  assign row[ReadLane] = fresh_q ? read_row : held_q[ReadLane];
  assign row[WriteLane] = fresh_q ? (atomic_q ? write_row[WriteRowW-1:MaxPeers] :
                                                write_row[MaxPeers-1:0]) : held_q[WriteLane];

  always_ff @(posedge clk_i) begin
    if (fresh_q) held_q <= row;
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_allow
    assign allow_o[lane] = !checked_q[lane] || row[lane][peer_i[lane]];
  end

`ifndef SYNTHESIS
  a_lookup_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> head_valid_i);
  a_no_lookup_during_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write |-> !lookup_i)
  else $error("ingress acl: lookup while a commit writes the rows");
  a_allow_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(checked_q));
`endif

endmodule
