// Store-and-forward switch joining the nodes, with fault knobs that are off by default
`timescale 1ns / 1ps

module hsk_tb_switch
  import hsk_pkg::*;
  import hsk_tb_pkg::*;
(
    input logic clk_i
);

  longint unsigned last_ready[NumNodes];

  initial begin
    void'($value$plusargs("sw_drop=%d", env.sw_drop));
    void'($value$plusargs("sw_corrupt=%d", env.sw_corrupt));
    void'($value$plusargs("sw_truncate=%d", env.sw_truncate));
    void'($value$plusargs("sw_latency=%d", env.sw_latency));
    void'($value$plusargs("sw_delay=%d", env.sw_delay));
    void'($value$plusargs("sw_ack_delay=%d", env.sw_ack_delay));
    for (int n = 0; n < NumNodes; n++) last_ready[n] = 0;
  end

  function automatic bit per_mille(int rate);
    return rate != 0 && $urandom_range(999, 0) < rate;
  endfunction

  // a frame carries acknowledgements if it is a control frame or has an ack field set
  function automatic bit carries_ack(tb_frame frame);
    logic [SlotW-1:0] slot;
    link_hdr_t link;
    slot = '0;
    for (int k = 0; k < SlotBytes && k < frame.data.size(); k++) slot[k*8+:8] = frame.data[k];
    link = unpack_link(slot);
    return link.fclass == ClassCtrl || link.req_ack_kind != AckNone || link.rsp_ack_kind != AckNone;
  endfunction

  function automatic int destination(tb_frame frame);
    logic [47:0] mac;
    for (int k = 0; k < 6; k++) mac[(5-k)*8+:8] = frame.data[k];
    if (mac[47:PeerW] != MacPrefix || int'(mac[PeerW-1:0]) >= NumNodes) return -1;
    return int'(mac[PeerW-1:0]);
  endfunction

  always @(posedge clk_i) begin
    for (int n = 0; n < NumNodes; n++) begin
      while (env.net_tx[n].size() != 0) begin
        automatic tb_frame frame = env.net_tx[n].pop_front();
        automatic int dst = destination(frame);
        longint unsigned ready;
        if (dst < 0) begin
          env.error($sformatf("switch: frame from node%0d to an unknown MAC", n));
          continue;
        end
        if (per_mille(env.sw_drop)) begin
          env.count_frames_dropped++;
          continue;
        end
        if (per_mille(env.sw_corrupt)) begin
          automatic int index = $urandom_range(frame.data.size() - 1, 0);
          frame.data[index] ^= 8'(1 << $urandom_range(7, 0));
          frame.bad = 1;
          env.count_frames_corrupted++;
        end else if (per_mille(env.sw_truncate) && frame.data.size() > 1) begin
          automatic int keep = $urandom_range(frame.data.size() - 1, 1);
          while (frame.data.size() > keep) void'(frame.data.pop_back());
          frame.bad = 1;
          env.count_frames_truncated++;
        end
        ready = env.cycle + env.sw_latency;
        if (env.sw_delay != 0) ready += $urandom_range(env.sw_delay, 0);
        if (env.sw_ack_delay != 0 && carries_ack(frame)) ready += env.sw_ack_delay;
        if (ready < last_ready[dst]) ready = last_ready[dst];
        last_ready[dst]   = ready;
        frame.ready_cycle = ready;
        env.net_rx[dst].push_back(frame);
      end
    end
  end

endmodule
