// Slots of the target's write queue with their age matrices: overall and within one source.
// An element stays in the slot it was pushed into, so a pick only clears a valid bit and never
// moves other entries. The next free slot is found a cycle ahead from the valid flops alone: the
// lowest one, or the highest when the last push took the lowest.
module hsk_target_wr_slots
  import hsk_pkg::*;
  import hsk_target_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned Depth = Cfg.WrElemDepth,
    localparam int unsigned HazIdxW = $clog2(Cfg.NumHazardEntries)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // push, and whether it leaves at once without entering a slot
    input  logic                                            push_i,
    input  tgt_wr_elem_t                                    push_elem_i,
    input  logic         [    HazIdxW-1:0]                  push_hazard_i,
    input  logic         [RestartGenW-1:0]                  push_restart_gen_i,
    input  logic                                            bypass_i,
    // whether each source may release a write or an atomic in the next cycle
    input  logic         [   MaxPeers-1:0]                  source_write_ok_i,
    input  logic         [   MaxPeers-1:0]                  source_atomic_ok_i,
    // picked slot leaving
    input  logic                                            remove_i,
    input  logic         [      Depth-1:0]                  remove_slot_i,
    // slots
    output logic         [      Depth-1:0]                  valid_o,
    output tgt_wr_elem_t [      Depth-1:0]                  elem_o,
    output logic         [      Depth-1:0][    HazIdxW-1:0] hazard_o,
    output logic         [      Depth-1:0][RestartGenW-1:0] restart_gen_o,
    output logic         [      Depth-1:0]                  source_ok_o,
    output logic         [      Depth-1:0][      Depth-1:0] older_o,
    output logic         [      Depth-1:0][      Depth-1:0] older_src_o,
    // slots holding an element of the pushed element's source
    output logic         [      Depth-1:0]                  push_src_match_o
);

  localparam int unsigned QueueIdxW = $clog2(Depth);

  logic [Depth-1:0] q_valid_d;
  logic [QueueIdxW-1:0] free_slot;
  logic free_valid;
  logic [QueueIdxW-1:0] free_lo_q;
  logic [QueueIdxW-1:0] free_hi_q;
  logic free_lo_valid_q;
  logic free_hi_valid_q;
  logic took_q;
  logic [QueueIdxW-1:0] took_slot_q;
  logic free_lo_found;
  logic free_hi_found;
  logic [QueueIdxW-1:0] free_lo;
  logic [QueueIdxW-1:0] free_hi;

  always_comb begin
    for (int k = 0; k < Depth; k++) push_src_match_o[k] = (elem_o[k].src == push_elem_i.src);
  end

  // Free slot
  // A slot freed in this cycle is seen a cycle later, which rx's reservations allow for, since a
  // push comes a cycle or more after its reservation.
  always_comb begin
    if (took_q && (free_lo_q == took_slot_q)) begin
      free_valid = free_hi_valid_q;
      free_slot  = free_hi_q;
    end else begin
      free_valid = free_lo_valid_q;
      free_slot  = free_lo_q;
    end
  end

  always_comb begin
    free_lo_found = 1'b0;
    free_hi_found = 1'b0;
    free_lo = '0;
    free_hi = '0;
    for (int k = Depth - 1; k >= 0; k--) begin
      if (!valid_o[k]) begin
        free_lo_found = 1'b1;
        free_lo = QueueIdxW'(k);
      end
    end
    for (int k = 0; k < Depth; k++) begin
      if (!valid_o[k]) begin
        free_hi_found = 1'b1;
        free_hi = QueueIdxW'(k);
      end
    end
  end

  always_comb begin
    q_valid_d = valid_o;
    if (remove_i) q_valid_d = q_valid_d & ~remove_slot_i;
    if (push_i && !bypass_i) q_valid_d[free_slot] = 1'b1;
  end

  // Slots and ages
  // The pushed element is younger than every entry held, and older than none, so its own row of
  // the age matrix is written and its column cleared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= '0;
      older_o <= '0;
      older_src_o <= '0;
      free_lo_valid_q <= 1'b1;
      free_lo_q <= '0;
      free_hi_valid_q <= 1'b1;
      free_hi_q <= QueueIdxW'(Depth - 1);
      took_q <= 1'b0;
      took_slot_q <= '0;
    end else begin
      valid_o <= q_valid_d;
      // A push that is released at once still writes its slot, which stays invalid, so these
      // writes do not wait for the pick.
      if (push_i && free_valid) begin
        for (int k = 0; k < Depth; k++) begin
          older_o[k][free_slot] <= 1'b0;
          older_src_o[k][free_slot] <= 1'b0;
        end
        older_o[free_slot] <= valid_o;
        older_src_o[free_slot] <= valid_o & push_src_match_o;
      end
      took_q <= push_i && !bypass_i;
      took_slot_q <= free_slot;
      free_lo_valid_q <= free_lo_found;
      free_lo_q <= free_lo;
      free_hi_valid_q <= free_hi_found && (free_hi != free_lo);
      free_hi_q <= free_hi;
    end
  end

  // Source state per slot
  // Each slot looks up its source's state a cycle ahead, from what the per-source flags will hold,
  // which keeps the source lookup out of the pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_ok_o <= '0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        logic pushed;
        logic [PeerW-1:0] source;
        logic is_atomic;
        pushed = push_i && free_valid && (free_slot == QueueIdxW'(k));
        source = pushed ? push_elem_i.src : elem_o[k].src;
        is_atomic = pushed ? push_elem_i.is_atomic : elem_o[k].is_atomic;
        source_ok_o[k] <= is_atomic ? source_atomic_ok_i[source] : source_write_ok_i[source];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && free_valid) begin
      elem_o[free_slot] <= push_elem_i;
      hazard_o[free_slot] <= push_hazard_i;
      restart_gen_o[free_slot] <= push_restart_gen_i;
    end
  end

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> free_valid || bypass_i)
  else $error("hsk_target_wr_slots: write queue overflow");

  a_remove_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) remove_i |-> $onehot(
      remove_slot_i
  ) && (remove_slot_i & ~valid_o) == '0)
  else $error("hsk_target_wr_slots: pick of an empty slot");
`endif

endmodule
