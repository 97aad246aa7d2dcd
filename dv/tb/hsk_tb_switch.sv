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
    void'($value$plusargs("sw_ctrl_drop=%d", env.sw_ctrl_drop));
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

  function automatic logic [SlotW-1:0] slot_of(tb_frame frame, int index);
    logic [SlotW-1:0] slot;
    slot = '0;
    for (int k = 0; k < SlotBytes && index * SlotBytes + k < frame.data.size(); k++) begin
      slot[k*8+:8] = frame.data[index*SlotBytes+k];
    end
    return slot;
  endfunction

  // first element of a kind in a request frame: its first slot and its slot count
  function automatic bit find_element(tb_frame frame, elem_kind_e kind, output int first,
                                      output int slots);
    int index = 1;
    if (unpack_link(slot_of(frame, 0)).fclass != ClassReq) return 0;
    while (index * SlotBytes < frame.data.size()) begin
      elem_hdr_t hdr = elem_hdr_t'(slot_of(frame, index));
      int length;
      if (hdr.kind == ElemEnd) return 0;
      length = (hdr.kind == ElemWrReq || hdr.kind == ElemAtReq) ?
          2 + int'(data_slots(hdr.first_byte, hdr.last_byte)) : 1;
      if (hdr.kind == kind) begin
        first = index;
        slots = length;
        return 1;
      end
      index += length;
    end
    return 0;
  endfunction

  // bad FCS after a long stall before the last beat, so that early reads return first; or a
  // cut inside the data of a write
  function automatic bit targeted_fault(tb_frame frame);
    int first;
    int slots;
    // Fault only frames whose first read header arrives before the last beat, so that the read
    // can be issued early at all.
    if (env.fault_bad_reads != 0 && find_element(frame, ElemRdReq, first, slots)
        && (first * SlotBytes) / LineBytes < (frame.data.size() - 1) / LineBytes) begin
      env.fault_bad_reads--;
      frame.bad = 1;
      frame.stall = env.fault_stall;
      frame.targeted = 1;
      env.count_targeted++;
      return 1;
    end
    if (env.fault_cut_writes != 0 && find_element(frame, ElemWrReq, first, slots)) begin
      automatic
      int
      keep = $urandom_range(
          (first + slots) * SlotBytes - 1, (first + 1) * SlotBytes + 1
      );
      if (keep >= frame.data.size()) keep = frame.data.size() - 1;
      env.fault_cut_writes--;
      while (frame.data.size() > keep) void'(frame.data.pop_back());
      frame.bad = 1;
      frame.targeted = 1;
      env.count_targeted++;
      return 1;
    end
    return 0;
  endfunction

  // cut the first element of the chosen kind inside its last slot, FCS left good
  function automatic bit cut_short(tb_frame frame);
    int index = 1;
    while ((index + 1) * SlotBytes <= frame.data.size()) begin
      elem_hdr_t hdr = elem_hdr_t'(slot_of(frame, index));
      int last;
      if (hdr.kind == ElemEnd) return 0;
      last = index + elem_slots(hdr) - 1;
      if (int'(hdr.kind) == env.sw_short_kind && last > index
          && (last + 1) * SlotBytes <= frame.data.size()) begin
        while (frame.data.size() > last * SlotBytes + env.sw_short_keep) void'(frame.data.pop_back());
        env.count_short++;
        env.note($sformatf("switch: frame from node%0d cut to %0d bytes inside slot %0d", frame.src,
                           frame.data.size(), last));
        return 1;
      end
      index = last + 1;
    end
    return 0;
  endfunction

  function automatic int destination(tb_frame frame);
    logic [47:0] mac;
    for (int k = 0; k < 6; k++) mac[(5-k)*8+:8] = frame.data[k];
    if (mac[47:PeerW] != MacPrefix || int'(mac[PeerW-1:0]) >= NumNodes) return -1;
    return int'(mac[PeerW-1:0]);
  endfunction

  // the peer number that the peer model plays for this frame from node src, or -1
  function automatic int model_destination(int src, tb_frame frame);
    logic [47:0] mac;
    int peer;
    for (int k = 0; k < 6; k++) mac[(5-k)*8+:8] = frame.data[k];
    peer = int'(mac[PeerW-1:0]);
    if (mac[47:PeerW] != MacPrefix) return -1;
    if (env.peer_emulated[peer] || (peer < NumNodes && env.sw_divert[src][peer])) return peer;
    return -1;
  endfunction

  function automatic tb_frame copy_frame(tb_frame frame);
    tb_frame copy = new();
    copy.data = frame.data;
    copy.bad  = frame.bad;
    copy.src  = frame.src;
    return copy;
  endfunction

  always @(posedge clk_i) begin
    // late copies of control frames join their output queue when due, behind what waits there
    for (int i = 0; i < env.late_frames.size(); i++) begin
      if (env.late_frames[i].ready_cycle <= env.cycle) begin
        automatic tb_frame late = env.late_frames[i];
        automatic int dst = destination(late);
        env.late_frames.delete(i);
        i--;
        if (late.ready_cycle < last_ready[dst]) late.ready_cycle = last_ready[dst];
        last_ready[dst] = late.ready_cycle;
        env.net_rx[dst].push_back(late);
      end
    end

    for (int n = 0; n < NumNodes; n++) begin
      while (env.net_tx[n].size() != 0) begin
        automatic tb_frame frame = env.net_tx[n].pop_front();
        automatic int dst = destination(frame);
        automatic int played = model_destination(n, frame);
        longint unsigned ready;
        if (played >= 0) begin
          frame.ready_cycle = env.cycle + env.sw_latency;
          env.peer_rx[played].push_back(frame);
          continue;
        end
        if (dst < 0) begin
          env.error($sformatf("switch: frame from node%0d to an unknown MAC", n));
          continue;
        end
        if (env.sw_cut[n][dst]) begin
          env.count_cut++;
          continue;
        end
        if (env.sw_ctrl_drop_next[n][dst] > 0 && unpack_link(slot_of(frame, 0)).fclass == ClassCtrl) begin
          env.sw_ctrl_drop_next[n][dst]--;
          env.note($sformatf("switch: control frame from node%0d to node%0d dropped", n, dst));
          continue;
        end
        if (env.sw_hold_req[n][dst] > 0 && unpack_link(slot_of(frame, 0)).fclass == ClassReq) begin
          env.sw_hold_req[n][dst]--;
          env.held_frames.push_back(frame);
          env.note($sformatf("switch: request frame from node%0d to node%0d held", n, dst));
          continue;
        end
        if (env.sw_dup_ctrl[n][dst] > 0 && unpack_link(slot_of(frame, 0)).fclass == ClassCtrl) begin
          automatic tb_frame copy = copy_frame(frame);
          env.sw_dup_ctrl[n][dst]--;
          copy.ready_cycle = env.cycle + env.sw_dup_delay;
          env.late_frames.push_back(copy);
        end
        if (per_mille(env.sw_dup_req[n][dst]) && unpack_link(slot_of(frame, 0)).fclass == ClassReq) begin
          automatic tb_frame copy = copy_frame(frame);
          copy.copy = 1;
          copy.ready_cycle = env.cycle + env.sw_latency + $urandom_range(env.sw_dup_delay, 0);
          env.late_frames.push_back(copy);
        end
        if (per_mille(env.sw_drop_req[n][dst]) && unpack_link(slot_of(frame, 0)).fclass == ClassReq) begin
          env.count_frames_dropped++;
          continue;
        end
        if (per_mille(env.sw_drop_rsp[n][dst]) && unpack_link(slot_of(frame, 0)).fclass == ClassRsp) begin
          env.count_frames_dropped++;
          continue;
        end
        if (per_mille(env.sw_drop)) begin
          env.count_frames_dropped++;
          continue;
        end
        if (env.sw_ctrl_drop != 0 && unpack_link(
                slot_of(frame, 0)
            ).fclass == ClassCtrl && per_mille(
                env.sw_ctrl_drop
            )) begin
          env.count_frames_dropped++;
          continue;
        end
        if (env.sw_short[n][dst] > 0 && cut_short(frame)) env.sw_short[n][dst]--;
        if (targeted_fault(frame)) begin
          // frame already faulted
        end else if (per_mille(env.sw_corrupt)) begin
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
