// R burst sequencer: turns each picked read tag into its beats, one a cycle.
// A picked tag waits in one register while the burst before it finishes, so a new burst starts
// in the cycle after the last beat of the previous one and single-beat bursts run at line rate.
// Every beat carries the 128-byte line it reads and its active byte lanes.
module hsk_complete_rseq
  import hsk_pkg::*;
  import hsk_complete_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // picked read tags
    input  logic                    pick_valid_i,
    output logic                    pick_ready_o,
    input  logic       [RdTagW-1:0] pick_tag_i,
    input  logic       [FabIdW-1:0] pick_id_i,
    // tag lookup for the burst being loaded
    output logic       [RdTagW-1:0] shape_tag_o,
    input  cpl_shape_t              shape_i,
    // beats
    output logic                    beat_valid_o,
    input  logic                    beat_ready_i,
    output cpl_beat_t               beat_o
);

  logic pick_valid_q;
  logic [RdTagW-1:0] pick_tag_q;
  logic [FabIdW-1:0] pick_id_q;

  logic burst_valid_q;
  logic [RdTagW-1:0] tag_q;
  logic [FabIdW-1:0] id_q;
  logic [ByteIdxW-1:0] addr_q;
  logic [ByteIdxW-1:0] size_mask_q;
  logic [ByteIdxW-1:0] wrap_mask_q;
  logic [1:0] burst_q;
  logic [7:0] beats_left_q;
  logic [1:0] resp_q;
  logic data_ok_q;
  logic [SlotIdxW-1:0] rot_q;

  logic beat_fire;
  logic last_beat;
  logic load;
  logic [ByteIdxW-1:0] beat_end;
  logic [ByteIdxW-1:0] addr_step;
  logic [ByteIdxW-1:0] next_addr;

  // current beat
  assign last_beat = (beats_left_q == '0);
  assign beat_end = addr_q | size_mask_q;
  assign beat_valid_o = burst_valid_q;
  assign beat_o.rtag = tag_q;
  assign beat_o.id = id_q;
  assign beat_o.resp = resp_q;
  assign beat_o.last = last_beat;
  assign beat_o.line = addr_q[ByteIdxW-1];
  assign beat_o.byte_lo = addr_q[LineByteW-1:0];
  assign beat_o.byte_hi = beat_end[LineByteW-1:0];
  assign beat_o.rot = rot_q;
  assign beat_o.data_ok = data_ok_q;
  assign beat_fire = beat_valid_o && beat_ready_i;

  // A narrow first beat may start unaligned, so every step goes to the next aligned address.
  assign addr_step = beat_end + 1'b1;
  always_comb begin
    case (burst_q)
      BurstFixed: next_addr = addr_q;
      BurstWrap: next_addr = (addr_q & ~wrap_mask_q) | (addr_step & wrap_mask_q);
      default: next_addr = addr_step;
    endcase
  end

  // loading
  assign load = pick_valid_q && (!burst_valid_q || (beat_fire && last_beat));
  assign pick_ready_o = !pick_valid_q || load;
  assign shape_tag_o = pick_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_tag_q   <= '0;
      pick_id_q    <= '0;
    end else if (pick_ready_o) begin
      pick_valid_q <= pick_valid_i;
      if (pick_valid_i) begin
        pick_tag_q <= pick_tag_i;
        pick_id_q  <= pick_id_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      tag_q <= '0;
      id_q <= '0;
      addr_q <= '0;
      size_mask_q <= '0;
      wrap_mask_q <= '0;
      burst_q <= BurstIncr;
      beats_left_q <= '0;
      resp_q <= RespOkay;
      data_ok_q <= 1'b0;
      rot_q <= '0;
    end else if (load) begin
      burst_valid_q <= 1'b1;
      tag_q <= pick_tag_q;
      id_q <= pick_id_q;
      addr_q <= shape_i.addr_lo;
      size_mask_q <= ByteIdxW'((16'd1 << shape_i.size) - 16'd1);
      wrap_mask_q <= ByteIdxW'(((16'(shape_i.len) + 16'd1) << shape_i.size) - 16'd1);
      burst_q <= shape_i.burst;
      beats_left_q <= shape_i.len;
      resp_q <= shape_i.resp;
      data_ok_q <= shape_i.data_ok;
      rot_q <= shape_i.rot;
    end else if (beat_fire) begin
      if (last_beat) begin
        burst_valid_q <= 1'b0;
      end else begin
        addr_q <= next_addr;
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));
  a_lanes_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o |-> beat_o.byte_lo <= beat_o.byte_hi);
`endif

endmodule
