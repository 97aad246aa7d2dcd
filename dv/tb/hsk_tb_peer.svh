// Link peer written from the frame format, for frames that no node of the testbench would send

class tb_peer;
  typedef logic [SlotW-1:0] slot_q[$];

  localparam int LinkLsb = 112;
  localparam logic [15:0] EtherType = 16'h88B5;
  localparam int KindReadReq = 1;
  localparam int KindReadRsp = 4;
  localparam int KindWriteRsp = 5;
  localparam int ClassControl = 2;
  localparam int AckFieldAck = 1;
  localparam int AckFieldNak = 2;
  localparam int AckFieldBusy = 3;

  // the design node it talks to and the peer number it takes
  int node;
  int peer;
  logic [SessW-1:0] own_sess;

  // knobs
  int max_answers = (MaxFrameSlots - 1) / 2;
  int fill_wait = 0;
  int rtx_cycles = 2048;
  int backoff_cycles = 256;
  int ack_wait = 8;

  // session with the node
  bit have_sess;
  logic [SessW-1:0] node_sess;
  bit up;
  bit reply_due;

  // receive streams from the node, per class
  bit rx_seen[2];
  int rx_next[2];
  bit nak_due[2];
  bit nak_held[2];
  bit ack_due;
  longint unsigned ack_since;

  // send streams to the node; bodies are kept until acknowledged
  int tx_base[2];
  int tx_next[2];
  slot_q tx_body[2][int];
  longint unsigned tx_progress[2];
  longint unsigned replay_at[2];
  int replay_start[2];
  int replay_class[$];
  int replay_seq[$];

  // work to send, and what the node answered
  slot_q answers[$];
  longint unsigned answer_cycle[$];
  slot_q requests[$];
  slot_q responses[$];
  longint unsigned response_cycle[$];

  // counts
  int count_rx[3];
  int count_sent[3];
  int count_naks[2];
  int count_busys[2];
  int count_replayed[2];
  int count_expiries[2];
  int count_gaps[2];
  int count_dups[2];
  int count_answered;

  function new(int node, int peer, logic [15:0] incarnation);
    this.node = node;
    this.peer = peer;
    own_sess = {incarnation, 12'h000};
  endfunction

  function int seq_mask();
    return (1 << TbSeqW) - 1;
  endfunction

  // -----------------------------------------------------------------------
  // Slot formats
  // -----------------------------------------------------------------------

  function logic [SlotW-1:0] with_crc(logic [SlotW-1:0] slot);
    logic [15:0] crc = slot_crc(slot);
    slot[30*8+:8] = crc[7:0];
    slot[31*8+:8] = crc[15:8];
    return slot;
  endfunction

  function logic [1:0] ack_kind(int fclass);
    if (nak_due[fclass]) return 2'(AckFieldNak);
    return rx_seen[fclass] ? 2'(AckFieldAck) : 2'd0;
  endfunction

  function logic [SlotW-1:0] header_slot(int fclass, int seq);
    logic [SlotW-1:0] slot = '0;
    logic [47:0] dst_mac = {MacPrefix, PeerW'(node)};
    logic [47:0] src_mac = {MacPrefix, PeerW'(peer)};
    logic [143:0] link = '0;
    for (int k = 0; k < 6; k++) begin
      slot[k*8+:8] = dst_mac[(5-k)*8+:8];
      slot[(6+k)*8+:8] = src_mac[(5-k)*8+:8];
    end
    slot[12*8+:8] = EtherType[15:8];
    slot[13*8+:8] = EtherType[7:0];
    link[3:0] = 4'd1;
    link[5:4] = 2'(fclass);
    link[11:6] = PeerW'(peer);
    link[17:12] = PeerW'(node);
    link[45:18] = own_sess;
    link[73:46] = have_sess ? node_sess : '0;
    link[74] = have_sess;
    link[90:75] = (fclass == ClassControl) ? 16'h0 : 16'(seq);
    link[92:91] = ack_kind(0);
    link[108:93] = 16'(rx_next[0]);
    link[110:109] = ack_kind(1);
    link[126:111] = 16'(rx_next[1]);
    link[127] = !up;
    slot[LinkLsb+:144] = link;
    return with_crc(slot);
  endfunction

  // slots of an element, its header included
  function int element_slots(logic [SlotW-1:0] hdr);
    int kind = int'(hdr[3:0]);
    int touched = int'(hdr[76:69]) / SlotBytes - int'(hdr[68:61]) / SlotBytes + 1;
    bit okay = hdr[87:86] == 2'd0;
    case (kind)
      2, 3: return 2 + touched;
      4: return okay ? 1 + touched : 1;
      6: return (okay && atop_returns_data(hdr[82:77])) ? 1 + touched : 1;
      default: return 1;
    endcase
  endfunction

  // -----------------------------------------------------------------------
  // Frames from the node
  // -----------------------------------------------------------------------

  function void receive(tb_frame frame);
    logic [SlotW-1:0] slot0 = frame_slot(frame, 0);
    logic [143:0] link = slot0[LinkLsb+:144];
    int fclass = int'(link[5:4]);
    int seq = int'(link[90:75]) & seq_mask();
    int ahead;
    bit echo_ok;
    if (!slot_crc_good(slot0)) begin
      env.error($sformatf("peer%0d: frame from node%0d with a bad link header CRC", peer, node));
      return;
    end
    if (fclass > ClassControl) begin
      env.error($sformatf("peer%0d: frame of class %0d from node%0d", peer, fclass, node));
      return;
    end
    count_rx[fclass]++;

    // session
    if (have_sess && link[45:18] != node_sess) begin
      env.error($sformatf("peer%0d: node%0d changed its session from %07h to %07h", peer, node,
                          node_sess, link[45:18]));
    end
    have_sess = 1;
    node_sess = link[45:18];
    echo_ok = link[74] && link[73:46] == own_sess;
    if (echo_ok && !up) env.note($sformatf("peer%0d: session with node%0d is up", peer, node));
    if (echo_ok) up = 1;
    if (link[127] || !echo_ok) reply_due = 1;
    if (!echo_ok) return;

    // the node's acknowledgements of our streams
    take_ack(0, int'(link[92:91]), int'(link[108:93]));
    take_ack(1, int'(link[110:109]), int'(link[126:111]));
    if (fclass == ClassControl) return;

    // sequence
    if (!rx_seen[fclass]) begin
      rx_seen[fclass] = 1;
      rx_next[fclass] = 0;
    end
    ahead = (seq - rx_next[fclass]) & seq_mask();
    if (ahead == 0) begin
      take_elements(frame, fclass);
      rx_next[fclass] = (rx_next[fclass] + 1) & seq_mask();
      nak_held[fclass] = 0;
    end else if (ahead < (1 << (TbSeqW - 1))) begin
      count_gaps[fclass]++;
      if (!nak_held[fclass]) begin
        nak_due[fclass]  = 1;
        nak_held[fclass] = 1;
      end
    end else begin
      count_dups[fclass]++;
    end
    if (!ack_due) ack_since = env.cycle;
    ack_due = 1;
  endfunction

  function void take_elements(tb_frame frame, int fclass);
    int index = 1;
    while ((index + 1) * SlotBytes <= frame.data.size()) begin
      logic [SlotW-1:0] hdr = frame_slot(frame, index);
      slot_q element;
      int length;
      if (hdr[3:0] == 4'd0) break;
      if (!slot_crc_good(hdr)) begin
        env.error($sformatf("peer%0d: element header CRC error in a frame from node%0d", peer,
                            node));
        break;
      end
      length = element_slots(hdr);
      for (int k = 0; k < length; k++) element.push_back(frame_slot(frame, index + k));
      if (fclass == 0) serve(element);
      else begin
        responses.push_back(element);
        response_cycle.push_back(env.cycle);
      end
      index += length;
    end
  endfunction

  // A read is answered at once from the reference memory of the node the peer stands in for,
  // through that node's guard rows as the test programmed them.
  function void serve(slot_q element);
    logic [SlotW-1:0] hdr = element[0];
    logic [SlotW-1:0] rsp = '0;
    longint unsigned block = longint'(hdr[60:29]) << 8;
    int first = int'(hdr[68:61]);
    int last = int'(hdr[76:69]);
    longint unsigned hbm_lo;
    slot_q answer;
    if (int'(hdr[3:0]) != KindReadReq) begin
      env.error($sformatf("peer%0d: element of kind %0d from node%0d, the peer serves reads only",
                          peer, hdr[3:0], node));
      return;
    end
    rsp[28:0] = hdr[28:0];
    rsp[3:0] = 4'(KindReadRsp);
    rsp[76:61] = hdr[76:61];
    if (env.guard_check(peer, int'(hdr[9:4]), KindRead, block + first, block + last, hbm_lo)) begin
      answer.push_back(with_crc(rsp));
      for (int s = first / SlotBytes; s <= last / SlotBytes; s++) begin
        logic [SlotW-1:0] data;
        for (int k = 0; k < SlotBytes; k++) begin
          data[k*8+:8] = env.ref_read(peer, hbm_lo + longint'(s * SlotBytes + k) - longint'(first));
        end
        answer.push_back(data);
      end
    end else begin
      rsp[87:86] = RespSlvErr;
      answer.push_back(with_crc(rsp));
    end
    answers.push_back(answer);
    answer_cycle.push_back(env.cycle);
    count_answered++;
  endfunction

  // ACK frees what it names, NAK replays from it, BUSY replays from it after the backoff
  function void take_ack(int fclass, int kind, int seq);
    int n = seq & seq_mask();
    int span = (tx_next[fclass] - tx_base[fclass]) & seq_mask();
    int offset = (n - tx_base[fclass]) & seq_mask();
    if (kind == 0 || offset > span) return;
    while (tx_base[fclass] != n) begin
      tx_body[fclass].delete(tx_base[fclass]);
      tx_base[fclass] = (tx_base[fclass] + 1) & seq_mask();
      tx_progress[fclass] = env.cycle;
    end
    if (kind == AckFieldNak) begin
      count_naks[fclass]++;
      if (n != tx_next[fclass]) schedule_replay(fclass, n, env.cycle);
    end else if (kind == AckFieldBusy) begin
      count_busys[fclass]++;
      if (n != tx_next[fclass]) schedule_replay(fclass, n, env.cycle + backoff_cycles);
    end
  endfunction

  function void schedule_replay(int fclass, int from, longint unsigned when);
    for (int i = replay_class.size() - 1; i >= 0; i--) begin
      if (replay_class[i] == fclass) begin
        replay_class.delete(i);
        replay_seq.delete(i);
      end
    end
    replay_at[fclass] = when;
    replay_start[fclass] = from;
  endfunction

  // -----------------------------------------------------------------------
  // Frames to the node
  // -----------------------------------------------------------------------

  function void put_frame(int fclass, int seq, slot_q body);
    tb_frame frame = new();
    logic [SlotW-1:0] slot0 = header_slot(fclass, seq);
    for (int k = 0; k < SlotBytes; k++) frame.data.push_back(slot0[k*8+:8]);
    foreach (body[i]) for (int k = 0; k < SlotBytes; k++) frame.data.push_back(body[i][k*8+:8]);
    while (frame.data.size() < MinFrameBytes) frame.data.push_back(8'h00);
    frame.src = peer;
    frame.bad = 0;
    frame.ready_cycle = env.cycle;
    env.net_rx[node].push_back(frame);
    count_sent[fclass]++;
    ack_due = 0;
    nak_due = '{0, 0};
    if (fclass == ClassControl) reply_due = 0;
  endfunction

  function void send_new(int fclass, slot_q body);
    if (tx_base[fclass] == tx_next[fclass]) tx_progress[fclass] = env.cycle;
    tx_body[fclass][tx_next[fclass]] = body;
    put_frame(fclass, tx_next[fclass], body);
    tx_next[fclass] = (tx_next[fclass] + 1) & seq_mask();
  endfunction

  // answers waiting, as many as the frame and the limit take
  function slot_q answer_frame();
    slot_q body;
    int taken = 0;
    while (answers.size() != 0 && taken < max_answers
           && body.size() + answers[0].size() <= MaxFrameSlots - 1) begin
      slot_q answer = answers.pop_front();
      void'(answer_cycle.pop_front());
      foreach (answer[i]) body.push_back(answer[i]);
      taken++;
    end
    return body;
  endfunction

  // called once a cycle: take the node's frames, run the timers, and start one frame whenever
  // the node's MAC has taken the last one, so that frames follow at the wire's pace. A response
  // frame waits up to fill_wait cycles for max_answers answers.
  function void step();
    while (env.diverted[peer].size() != 0 && env.diverted[peer][0].ready_cycle <= env.cycle) begin
      receive(env.diverted[peer].pop_front());
    end

    for (int c = 0; c < 2; c++) begin
      if (tx_base[c] != tx_next[c] && replay_at[c] == 0
          && env.cycle - tx_progress[c] >= longint'(rtx_cycles)) begin
        count_expiries[c]++;
        schedule_replay(c, tx_base[c], env.cycle);
      end
      if (replay_at[c] != 0 && replay_at[c] <= env.cycle) begin
        for (int s = replay_start[c]; s != tx_next[c]; s = (s + 1) & seq_mask()) begin
          replay_class.push_back(c);
          replay_seq.push_back(s);
        end
        replay_at[c] = 0;
        tx_progress[c] = env.cycle;
      end
    end

    if (env.net_rx[node].size() != 0) return;
    while (replay_class.size() != 0) begin
      int c = replay_class.pop_front();
      int s = replay_seq.pop_front();
      if (!tx_body[c].exists(s)) continue;
      put_frame(c, s, tx_body[c][s]);
      count_replayed[c]++;
      return;
    end
    if (up && answers.size() != 0
        && (answers.size() >= max_answers || env.cycle - answer_cycle[0] >= longint'(fill_wait))) begin
      send_new(1, answer_frame());
    end
    else if (up && requests.size() != 0) send_new(0, requests.pop_front());
    else if (reply_due || nak_due[0] || nak_due[1]
             || (ack_due && env.cycle - ack_since >= longint'(ack_wait))) begin
      slot_q none;
      put_frame(ClassControl, 0, none);
    end
  endfunction

  function int outstanding();
    return ((tx_next[0] - tx_base[0]) & seq_mask()) + ((tx_next[1] - tx_base[1]) & seq_mask())
        + answers.size() + requests.size();
  endfunction

  function string summary();
    return $sformatf(
        "frames in req=%0d rsp=%0d ctrl=%0d out req=%0d rsp=%0d ctrl=%0d; NAKs req=%0d rsp=%0d; BUSYs req=%0d; replayed req=%0d rsp=%0d; timer req=%0d rsp=%0d; gaps req=%0d rsp=%0d; answered %0d",
        count_rx[0], count_rx[1], count_rx[2], count_sent[0], count_sent[1], count_sent[2],
        count_naks[0], count_naks[1], count_busys[0], count_replayed[0], count_replayed[1],
        count_expiries[0], count_expiries[1], count_gaps[0], count_gaps[1], count_answered);
  endfunction

endclass
