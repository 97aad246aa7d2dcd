// MAC receive side for one node: paced beats from the switch, bad flag on the last beat
`timescale 1ns / 1ps

module hsk_tb_mac_rx
  import hsk_pkg::*;
  import hsk_tb_pkg::*;
#(
    parameter int Node = 0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output axis_req_t rx_req_o,
    input  axis_rsp_t rx_rsp_i
);

  localparam int BytesPerCycle = 75;
  localparam int WireOverhead = 24;
  localparam int CreditCap = 2 * LineBytes;

  // knob: percent of cycles with a bubble inside a frame
  int bubble_pct = 0;

  int credit;
  int offset;
  tb_frame frame;
  int tready_low;
  int stall_left;
  longint unsigned frame_first;
  longint unsigned beat_cycles[$];

  // slot 0 of a delivered frame, for the acknowledgement checks
  function automatic void log_frame(tb_frame delivered, longint unsigned last_cycle);
    tb_wire_frame seen = new();
    logic [SlotW-1:0] slot = '0;
    link_hdr_t link;
    int mask = (1 << TbSeqW) - 1;
    for (int k = 0; k < SlotBytes && k < delivered.data.size(); k++) begin
      slot[k*8+:8] = delivered.data[k];
    end
    link = unpack_link(slot);
    seen.cycle = frame_first;
    seen.end_cycle = last_cycle;
    seen.src = delivered.src;
    seen.dst = Node;
    seen.fclass = link.fclass;
    seen.seq = int'(link.seq) & mask;
    seen.req_ack_kind = link.req_ack_kind;
    seen.req_ack_seq = int'(link.req_ack_seq) & mask;
    seen.rsp_ack_kind = link.rsp_ack_kind;
    seen.rsp_ack_seq = int'(link.rsp_ack_seq) & mask;
    seen.bytes = delivered.data.size();
    seen.bad = delivered.bad;
    seen.replay = 0;
    seen.raw = delivered;
    env.wire_rx[Node].push_back(seen);
  endfunction

  initial begin
    void'($value$plusargs("rx_bubble_pct=%d", bubble_pct));
    rx_req_o = '0;
  end

  // the oldest waiting frame starts in the first cycle after reset when the test asks for it
  always @(posedge rst_ni) begin
    if (env.first_rx[Node] && env.net_rx[Node].size() != 0) begin
      axis_t beat;
      automatic int count;
      frame = env.net_rx[Node].pop_front();
      count = (frame.data.size() > LineBytes) ? LineBytes : frame.data.size();
      beat  = '0;
      for (int k = 0; k < count; k++) begin
        beat.data[k*8+:8] = frame.data[k];
        beat.keep[k] = 1'b1;
      end
      beat.last = (frame.data.size() <= LineBytes);
      beat.user = beat.last && frame.bad;
      offset = 0;
      stall_left = 0;
      rx_req_o.t <= beat;
      rx_req_o.tvalid <= 1'b1;
      env.note($sformatf("node%0d MAC RX: frame offered in the first cycle after reset", Node));
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_req_o.tvalid <= 1'b0;
      credit = 0;
      offset = 0;
      frame = null;
      tready_low = 0;
    end else begin
      // report the first cycle of each stretch only
      if (rx_rsp_i.tready !== 1'b1) begin
        if (tready_low == 0) env.error($sformatf("node%0d MAC RX: TREADY low out of reset", Node));
        tready_low++;
      end else begin
        tready_low = 0;
      end

      // beat accepted at this edge
      if (rx_req_o.tvalid && rx_rsp_i.tready === 1'b1) begin
        if (rx_req_o.t.last) begin
          frame  = null;
          offset = 0;
        end else begin
          offset += LineBytes;
        end
        rx_req_o.tvalid <= 1'b0;
      end

      if (frame == null && env.net_rx[Node].size() != 0
          && env.net_rx[Node][0].ready_cycle <= env.cycle && credit > 0) begin
        frame = env.net_rx[Node].pop_front();
        offset = 0;
        stall_left = frame.stall;
        credit -= frame.data.size() + WireOverhead;
      end

      if (rx_req_o.tvalid && rx_rsp_i.tready !== 1'b1) begin
        // held beat stays on the bus
      end else if (frame != null && offset != 0 && frame.data.size() - offset <= LineBytes
                   && stall_left > 0) begin
        stall_left--;
      end else if (frame != null && !(offset != 0 && $urandom_range(99, 0) < bubble_pct)) begin
        axis_t beat;
        automatic int remaining = frame.data.size() - offset;
        automatic int count = (remaining > LineBytes) ? LineBytes : remaining;
        beat = '0;
        for (int k = 0; k < count; k++) begin
          beat.data[k*8+:8] = frame.data[offset+k];
          beat.keep[k] = 1'b1;
        end
        beat.last = (remaining <= LineBytes);
        beat.user = beat.last && frame.bad;
        if (offset == 0) beat_cycles.delete();
        beat_cycles.push_back(env.cycle + 1);
        if (offset == 0) begin
          link_hdr_t link;
          link = unpack_link(beat.data[SlotW-1:0]);
          env.log_rx_first[Node].push_back(env.cycle + 1);
          frame_first = env.cycle + 1;
          env.log_rx_class[Node].push_back(link.fclass);
          env.log_rx_bad[Node].push_back(frame.bad);
        end
        if (beat.last) env.log_rx_last[Node].push_back(env.cycle + 1);
        if (beat.last && env.wire_log_on) log_frame(frame, env.cycle + 1);
        if (beat.last) env.stages.on_rx(Node, frame, beat_cycles);
        if (beat.last && frame.copy) begin
          env.copy_end[Node].push_back(env.cycle + 1);
          env.copy_src[Node].push_back(frame.src);
        end
        if (frame.targeted && offset == 0) begin
          env.targeted_first.push_back(env.cycle + 1);
          env.targeted_node.push_back(Node);
        end
        if (frame.targeted && beat.last) env.targeted_last.push_back(env.cycle + 1);
        rx_req_o.t <= beat;
        rx_req_o.tvalid <= 1'b1;
      end

      credit = (credit + BytesPerCycle > CreditCap) ? CreditCap : credit + BytesPerCycle;
    end
  end

endmodule
