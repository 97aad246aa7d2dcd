// MAC transmit side for one node: paced TREADY, stream checks, frames to the switch
`timescale 1ns / 1ps

module hsk_tb_mac_tx
  import hsk_pkg::*;
  import hsk_tb_pkg::*;
#(
    parameter int Node = 0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axis_req_t tx_req_i,
    output axis_rsp_t tx_rsp_o
);

  // 200 Gb/s at 3 ns is 75 bytes a cycle; preamble, gap and FCS are charged per frame
  localparam int BytesPerCycle = 75;
  localparam int WireOverhead = 24;
  localparam int CreditCap = 2 * LineBytes;

  // bytes the MAC may take ahead of the wire; a test raises it to model a deeper FIFO
  int credit_cap = CreditCap;
  int credit;
  bit in_frame;
  bit waiting;
  bit gap_reported;
  axis_t held;
  tb_frame frame;

  function automatic int keep_bytes(logic [StrbW-1:0] keep);
    int count = 0;
    for (int k = 0; k < StrbW; k++) count += int'(keep[k]);
    return count;
  endfunction

  function automatic bit keep_contiguous(logic [StrbW-1:0] keep);
    logic [StrbW:0] plus_one;
    plus_one = {1'b0, keep} + 1'b1;
    return keep[0] && ((plus_one & {1'b0, keep}) == '0);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit = 0;
      in_frame = 0;
      waiting = 0;
      gap_reported = 0;
      tx_rsp_o.tready <= 1'b0;
    end else begin
      if (in_frame && tx_req_i.tvalid !== 1'b1 && !gap_reported) begin
        env.error($sformatf("node%0d MAC TX: TVALID dropped inside a frame", Node));
        gap_reported = 1;
      end
      if (waiting && tx_req_i.tvalid === 1'b1 && tx_req_i.t !== held) begin
        env.error($sformatf("node%0d MAC TX: beat changed while not accepted", Node));
      end

      // first TVALID of a frame, for latency
      if (tx_req_i.tvalid === 1'b1 && !in_frame && !waiting) begin
        link_hdr_t link;
        link = unpack_link(tx_req_i.t.data[SlotW-1:0]);
        env.log_tx_start[Node].push_back(env.cycle);
        env.log_tx_class[Node].push_back(link.fclass);
      end
      env.stages.tx_cycle(Node, env.cycle, tx_req_i.tvalid !== 1'b1);
      waiting = (tx_req_i.tvalid === 1'b1) && !tx_rsp_o.tready;
      held = tx_req_i.t;

      if (tx_req_i.tvalid === 1'b1 && tx_rsp_o.tready) begin
        automatic int count = keep_bytes(tx_req_i.t.keep);
        if (!in_frame) begin
          frame = new();
          gap_reported = 0;
        end
        if (!tx_req_i.t.last && tx_req_i.t.keep != '1) begin
          env.error($sformatf("node%0d MAC TX: partial TKEEP before TLAST", Node));
        end
        if (!keep_contiguous(tx_req_i.t.keep)) begin
          env.error($sformatf("node%0d MAC TX: TKEEP not contiguous (%032h)", Node, tx_req_i.t.keep
                    ));
        end
        for (int k = 0; k < count; k++) frame.data.push_back(tx_req_i.t.data[k*8+:8]);
        frame.beat_cycle.push_back(env.cycle);
        credit -= count;
        in_frame = !tx_req_i.t.last;
        if (tx_req_i.t.last) begin
          // the MAC pads short frames with zero bytes
          while (frame.data.size() < MinFrameBytes) begin
            frame.data.push_back(8'h00);
            credit--;
          end
          credit -= WireOverhead;
          frame.src = Node;
          frame.bad = 0;
          env.on_wire_tx(Node, frame);
          env.net_tx[Node].push_back(frame);
          env.count_frames_tx[Node]++;
        end
      end

      credit = (credit + BytesPerCycle > credit_cap) ? credit_cap : credit + BytesPerCycle;
      // a MAC that takes every beat owes no wire time
      if (env.mac_tx_ready_all[Node] && credit < 0) credit = 0;
      tx_rsp_o.tready <= (credit > 0) || env.mac_tx_ready_all[Node];
    end
  end

endmodule
