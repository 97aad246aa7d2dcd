// AXI burst to 256-byte block range
module hsk_ingress_burst
  import hsk_pkg::*;
(
    input  logic [ByteIdxW-1:0] addr_i,
    input  logic [         7:0] len_i,
    input  logic [         2:0] size_i,
    input  logic [         1:0] burst_i,
    input  logic [         5:0] atop_i,
    output logic                supported_o,
    output logic                returns_data_o,
    output logic [ByteIdxW-1:0] first_byte_o,
    output logic [ByteIdxW-1:0] last_byte_o
);

  localparam int unsigned TotalW = 17;
  localparam logic [2:0] MaxAtomicSize = 3'd5;

  logic [ByteIdxW-1:0] size_mask;
  logic [ByteIdxW-1:0] aligned;
  logic [TotalW-1:0] total;
  logic [TotalW-1:0] incr_end;
  logic [ByteIdxW-1:0] wrap_mask;
  logic [ByteIdxW-1:0] wrap_low;
  logic wrap_len_ok;
  logic is_atomic;
  logic atop_known;
  logic atomic_ok;
  logic [ByteIdxW-1:0] atomic_align;

  // beat and burst sizes
  assign size_mask = ByteIdxW'((9'd1 << size_i) - 9'd1);
  assign aligned = addr_i & ~size_mask;
  assign total = TotalW'({1'b0, len_i} + 9'd1) << size_i;
  assign incr_end = TotalW'(aligned) + total;

  // wrap bursts: 2, 4, 8 or 16 beats, start aligned to the size
  assign wrap_len_ok = (len_i == 8'd1) || (len_i == 8'd3) || (len_i == 8'd7) || (len_i == 8'd15);
  assign wrap_mask = ByteIdxW'(total - TotalW'(1));
  assign wrap_low = addr_i & ~wrap_mask;

  // atomics: AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare
  assign is_atomic = (atop_i != '0);
  assign atop_known = (atop_i[5:4] == AtopStore) || (atop_i[5:4] == AtopLoad) ||
      (atop_i == AtopSwap) || (atop_i == AtopCompare);
  // AtomicCompare may address either half of its outbound data, so it is aligned to half its size.
  assign atomic_align = (atop_i == AtopCompare) ? (size_mask >> 1) : size_mask;
  assign atomic_ok = atop_known && (len_i == 8'd0) && (size_i <= MaxAtomicSize) &&
      ((atop_i != AtopCompare) || (size_i != 3'd0)) && ((addr_i & atomic_align) == '0) &&
      (burst_i != 2'b11);
  assign returns_data_o = atop_i[5];

  always_comb begin
    first_byte_o = addr_i;
    last_byte_o  = ByteIdxW'(incr_end - TotalW'(1));
    supported_o  = 1'b0;
    if (is_atomic) begin
      last_byte_o = addr_i | size_mask;
      supported_o = atomic_ok;
    end else begin
      unique case (burst_i)
        BurstIncr: supported_o = (incr_end <= TotalW'(BlockBytes));
        BurstFixed: supported_o = (len_i == 8'd0);
        BurstWrap: begin
          first_byte_o = wrap_low;
          last_byte_o  = wrap_low | wrap_mask;
          supported_o  = wrap_len_ok && (addr_i == aligned) && (total <= TotalW'(BlockBytes));
        end
        default: supported_o = 1'b0;
      endcase
    end
  end

endmodule
