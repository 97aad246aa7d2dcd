// Link peer played by the testbench, written from the frame format

// a request of the peer's own traffic, open until its answer comes back
class tb_peer_req;
  bit is_write;
  int part;
  int tag;
  int gen;
  int first_byte;
  int last_byte;
  longint unsigned remote_block;
  longint unsigned hbm_block;
endclass

class tb_peer;
  typedef logic [SlotW-1:0] slot_q[$];

  localparam int LinkLsb = 112;
  localparam logic [15:0] EtherType = 16'h88B5;
  localparam int WindowFrames = 64;
  localparam int WireBytesPerCycle = 75;
  localparam int WireOverheadBytes = 24;
  localparam int ReadTags = 1 << RdTagW;
  localparam int WriteTags = 1 << WrTagW;

  // the design node it talks to and the peer number it takes
  int node;
  int peer;
  logic [SessW-1:0] own_sess;

  // knobs
  int max_answers = (MaxFrameSlots - 1) / 2;
  int fill_wait = 0;
  int ack_wait = 8;
  int rtx_cycles = 2048;
  int backoff_cycles = 256;
  int probe_cycles = 0;
  int max_open = 24;
  int max_elems = 6;
  bit sending;

  // Answers collect while hold_answers is set and go out once it clears.
  bit hold_answers;
  // Own traffic of one size (0: 32 or 64 bytes at random), of reads only, and a random wait of
  // traffic_gap_least to traffic_gap cycles after each request frame of it. Frames of own_count
  // requests, or of 1 to max_elems at random when it is 0.
  int own_bytes = 0;
  int own_count = 0;
  bit own_reads_only;
  int traffic_gap = 0;
  int traffic_gap_least = 0;
  longint unsigned next_traffic;

  // SLVERR answers to our reads are taken (the node's HBM answers errors), and a newer session of
  // the node restarts our streams as a receiver does, in place of an error.
  bit slverr_ok;
  bit follow_restarts;

  // A stand-in for a node hands each frame straight to the node's MAC RX once it has taken the
  // last one. A wire-paced peer shares MAC RX with the switch, so its frames take the switch
  // latency and the next one starts only after the last one's wire time.
  bit wire_paced;

  // session with the node
  bit have_sess;
  logic [SessW-1:0] node_sess;
  bit up;
  bit reply_due;
  longint unsigned last_probe;
  longint unsigned next_send;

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
  int replay_from[2] = '{-1, -1};
  longint unsigned replay_at[2];

  // work queued by the test, and what the node answered to it
  slot_q answers[$];
  longint unsigned answer_cycle[$];
  slot_q requests[$];
  slot_q responses[$];

  // own reads and writes, checked against the reference model
  int parts[$];
  longint unsigned read_base;
  longint unsigned write_base;
  tb_peer_req reads[int];
  tb_peer_req writes[int];
  // reads dropped when the node restarted its session, by tag
  tb_peer_req lost_reads[int];
  int next_rtag;
  int next_wtag;
  int rgen[ReadTags];
  int wgen[WriteTags];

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
  int count_reads;
  int count_writes;
  int count_answers;
  int count_slverr;
  int count_served_writes;
  int count_restarts;
  int count_lost;
  int count_lost_answered;

  function new(int node, int peer, int incarnation);
    this.node = node;
    this.peer = peer;
    own_sess = {IncW'(incarnation), RestartW'(0)};
    if (peer >= NumNodes) env.peer_emulated[peer] = 1;
  endfunction

  // Reads and writes of 32 or 64 bytes from the given partitions, reads from the block at base
  // and writes from base + 32 KiB, so that reads always find the initial contents.
  function void set_traffic(int parts[$], longint unsigned base);
    this.parts = parts;
    read_base = base;
    write_base = base + 'h8000;
  endfunction

  function int seq_mask();
    return (1 << TbSeqW) - 1;
  endfunction

  function int in_flight(int fclass);
    return (tx_next[fclass] - tx_base[fclass]) & seq_mask();
  endfunction

  function int open_count();
    return reads.num() + writes.num();
  endfunction

  function int outstanding();
    return in_flight(0) + in_flight(1) + answers.size() + requests.size() + open_count();
  endfunction

  function bit idle();
    return outstanding() == 0;
  endfunction

  // -----------------------------------------------------------------------
  // Slot formats
  // -----------------------------------------------------------------------

  function logic [SlotW-1:0] with_crc(logic [SlotW-1:0] slot);
    logic [15:0] crc = slot_crc(slot);
    slot[(SlotBytes-2)*8+:8] = crc[7:0];
    slot[(SlotBytes-1)*8+:8] = crc[15:8];
    return slot;
  endfunction

  function logic [1:0] ack_kind(int fclass);
    if (nak_due[fclass]) return 2'(AckNak);
    return rx_seen[fclass] ? 2'(AckAck) : 2'(AckNone);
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
    link[90:75] = (fclass == ClassCtrl) ? 16'h0 : 16'(seq);
    link[92:91] = ack_kind(0);
    link[108:93] = 16'(rx_next[0]);
    link[110:109] = ack_kind(1);
    link[126:111] = 16'(rx_next[1]);
    link[127] = !up;
    slot[LinkLsb+:144] = link;
    return with_crc(slot);
  endfunction

  function logic [SlotW-1:0] request_header(int kind, tb_peer_req req);
    logic [SlotW-1:0] slot = '0;
    slot[3:0] = 4'(kind);
    slot[9:4] = 6'(req.part);
    if (req.is_write) begin
      slot[16:10] = 7'(req.tag);
      slot[18:17] = 2'(req.gen);
    end else begin
      slot[26:19] = 8'(req.tag);
      slot[28:27] = 2'(req.gen);
    end
    slot[60:29] = 32'(req.remote_block >> 8);
    slot[68:61] = 8'(req.first_byte);
    slot[76:69] = 8'(req.last_byte);
    return with_crc(slot);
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
    if (fclass > ClassCtrl) begin
      env.error($sformatf("peer%0d: frame of class %0d from node%0d", peer, fclass, node));
      return;
    end
    count_rx[fclass]++;

    // session
    if (have_sess && link[45:18] != node_sess) begin
      if (follow_restarts) begin
        restart_streams();
      end else begin
        env.error($sformatf("peer%0d: node%0d changed its session from %07h to %07h", peer, node,
                            node_sess, link[45:18]));
      end
    end
    have_sess = 1;
    node_sess = link[45:18];
    echo_ok = link[74] && link[73:46] == own_sess;
    if (link[127] || !echo_ok) reply_due = 1;
    if (!echo_ok) begin
      if (up) env.error($sformatf("peer%0d: node%0d no longer echoes the peer's session", peer, node));
      up = 0;
      return;
    end
    if (!up) env.note($sformatf("peer%0d: session with node%0d is up", peer, node));
    up = 1;

    // the node's acknowledgements of our streams
    take_ack(0, int'(link[92:91]), int'(link[108:93]));
    take_ack(1, int'(link[110:109]), int'(link[126:111]));
    if (fclass == ClassCtrl) return;

    // sequence
    ahead = (seq - rx_next[fclass]) & seq_mask();
    if (ahead == 0) begin
      take_elements(frame, fclass);
      rx_next[fclass] = (rx_next[fclass] + 1) & seq_mask();
      rx_seen[fclass] = 1;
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
    if (fclass == ClassReq && peer >= NumNodes) begin
      env.error($sformatf("peer%0d: request frame from node%0d, which has no window here", peer,
                          node));
      return;
    end
    while (index * SlotBytes < frame.data.size()) begin
      logic [SlotW-1:0] hdr = frame_slot(frame, index);
      slot_q element;
      if (hdr[3:0] == 4'(ElemEnd)) break;
      if (!slot_crc_good(hdr)) begin
        env.error($sformatf("peer%0d: element header CRC error in slot %0d of a frame from node%0d",
                            peer, index, node));
        break;
      end
      for (int k = 0; k < elem_slots(elem_hdr_t'(hdr)); k++) begin
        element.push_back(frame_slot(frame, index + k));
      end
      if (fclass == ClassReq) serve(element);
      else if (parts.size() != 0) check_answer(element);
      else responses.push_back(element);
      index += element.size();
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
    logic [1:0] status;
    if (hdr[3:0] == 4'(ElemWrReq)) begin
      serve_write(element);
      return;
    end
    if (hdr[3:0] != 4'(ElemRdReq)) begin
      env.error($sformatf("peer%0d: element of kind %0d from node%0d, the peer serves reads and writes",
                          peer, hdr[3:0], node));
      return;
    end
    rsp[28:0] = hdr[28:0];
    rsp[3:0] = 4'(ElemRdRsp);
    rsp[76:61] = hdr[76:61];
    if (env.guard_check(peer, int'(hdr[9:4]), KindRead, block + first, block + last, hbm_lo)) begin
      status = 2'(env.hbm_err_status[peer][int'(hdr[9:4])]);
    end else begin
      status = RespSlvErr;
    end
    rsp[87:86] = status;
    answer.push_back(with_crc(rsp));
    if (status == RespOkay) begin
      for (int s = first / SlotBytes; s <= last / SlotBytes; s++) begin
        logic [SlotW-1:0] data;
        for (int k = 0; k < SlotBytes; k++) begin
          data[k*8+:8] = env.ref_read(peer, hbm_lo + longint'(s * SlotBytes + k) - longint'(first));
        end
        answer.push_back(data);
      end
    end
    queue_answer(answer);
  endfunction

  function void queue_answer(slot_q answer);
    answers.push_back(answer);
    answer_cycle.push_back(env.cycle);
    count_answered++;
  endfunction

  // A write is executed at once in the HBM of the node the peer stands in for, through that
  // node's guard rows, and answered with the status the test set for its partition.
  function void serve_write(slot_q element);
    logic [SlotW-1:0] hdr = element[0];
    logic [SlotW-1:0] rsp = '0;
    longint unsigned block = longint'(hdr[60:29]) << 8;
    int first = int'(hdr[68:61]);
    int last = int'(hdr[76:69]);
    int part = int'(hdr[9:4]);
    longint unsigned hbm_lo;
    slot_q answer;
    rsp[28:0] = hdr[28:0];
    rsp[3:0] = 4'(ElemWrRsp);
    rsp[76:61] = hdr[76:61];
    if (element.size() != 3 + last / SlotBytes - first / SlotBytes) begin
      env.error($sformatf("peer%0d: write element of %0d slots from node%0d for bytes %0d..%0d",
                          peer, element.size(), node, first, last));
      return;
    end
    if (!env.guard_check(peer, part, KindWrite, block + first, block + last, hbm_lo)) begin
      rsp[87:86] = RespSlvErr;
    end else if (env.hbm_err_status[peer][part] != 0) begin
      rsp[87:86] = 2'(env.hbm_err_status[peer][part]);
    end else begin
      byte unsigned written[longint unsigned];
      for (int b = first; b <= last; b++) begin
        if (!element[1][b]) continue;
        written[hbm_lo + longint'(b - first)] =
            element[2 + b / SlotBytes - first / SlotBytes][(b % SlotBytes) * 8+:8];
      end
      env.on_hbm_exec(peer, HbmUserW'(node * MaxParts + part), 6'd0, hbm_lo, 7, written, '0);
      foreach (written[addr]) env.hbm_mem[peer][addr] = written[addr];
    end
    answer.push_back(with_crc(rsp));
    queue_answer(answer);
    count_served_writes++;
  endfunction

  // answers still held, in a random order of the seed
  function void shuffle_answers();
    slot_q held[$] = answers;
    int order[$];
    foreach (held[i]) order.push_back(i);
    order.shuffle();
    answers.delete();
    foreach (order[i]) answers.push_back(held[order[i]]);
  endfunction

  // an answer to one of our own reads or writes
  function void check_answer(slot_q element);
    logic [SlotW-1:0] hdr = element[0];
    int kind = int'(hdr[3:0]);
    int part = int'(hdr[9:4]);
    int first_byte = int'(hdr[68:61]);
    int last_byte = int'(hdr[76:69]);
    int status = int'(hdr[87:86]);
    bit is_write = kind == ElemWrRsp;
    int tag = is_write ? int'(hdr[16:10]) : int'(hdr[26:19]);
    int gen = is_write ? int'(hdr[18:17]) : int'(hdr[28:27]);
    tb_peer_req req;
    if (kind != ElemRdRsp && kind != ElemWrRsp) begin
      env.error($sformatf("peer%0d: answer of kind %0d from node%0d", peer, kind, node));
      return;
    end
    req = is_write ? (writes.exists(tag) ? writes[tag] : null) :
        (reads.exists(tag) ? reads[tag] : null);
    // The node drops every answer it holds for us when it abandons its streams, so a read that we
    // dropped at its restart must never be answered in the new session.
    if (!is_write && lost_reads.exists(tag) && lost_reads[tag].gen == gen
        && (req == null || req.gen != gen)) begin
      lost_reads.delete(tag);
      count_lost_answered++;
      env.error($sformatf("peer%0d: read tag %0d gen %0d, dropped when node%0d restarted its session, answered in the new session",
                          peer, tag, gen, node));
      return;
    end
    if (req == null) begin
      env.error($sformatf("peer%0d: %s answer tag %0d matches no open request", peer,
                          is_write ? "write" : "read", tag));
      return;
    end
    if (req.gen != gen || req.part != part || req.first_byte != first_byte
        || req.last_byte != last_byte) begin
      env.error($sformatf("peer%0d: %s answer tag %0d gen %0d partition %0d bytes %0d..%0d differs from its request",
                          peer, is_write ? "write" : "read", tag, gen, part, first_byte, last_byte));
    end else if (status == RespSlvErr && !is_write && slverr_ok) begin
      count_slverr++;
    end else if (status != RespOkay) begin
      env.error($sformatf("peer%0d: %s tag %0d answered with status %0d", peer,
                          is_write ? "write" : "read", tag, status));
    end else if (!is_write) begin
      int wrong = 0;
      for (int b = first_byte; b <= last_byte; b++) begin
        int s = 1 + b / SlotBytes - first_byte / SlotBytes;
        if (s >= element.size()
            || element[s][(b%SlotBytes)*8+:8] != hbm_init_byte(node, req.hbm_block + b)) begin
          wrong++;
        end
      end
      if (wrong != 0) env.error($sformatf("peer%0d: read tag %0d returned %0d wrong bytes", peer, tag, wrong));
    end
    if (is_write) writes.delete(tag);
    else reads.delete(tag);
    count_answers++;
  endfunction

  // ACK frees what it names, NAK replays from it, BUSY replays from it after the backoff
  function void take_ack(int fclass, int kind, int seq);
    int n = seq & seq_mask();
    if (kind == AckNone || ((n - tx_base[fclass]) & seq_mask()) > in_flight(fclass)) return;
    while (tx_base[fclass] != n) begin
      tx_body[fclass].delete(tx_base[fclass]);
      tx_base[fclass] = (tx_base[fclass] + 1) & seq_mask();
      tx_progress[fclass] = env.cycle;
    end
    if (replay_from[fclass] >= 0
        && ((replay_from[fclass] - tx_base[fclass]) & seq_mask()) > in_flight(fclass)) begin
      replay_from[fclass] = tx_base[fclass];
    end
    if (in_flight(fclass) == 0) replay_from[fclass] = -1;
    if (kind == AckNak) count_naks[fclass]++;
    if (kind == AckBusy) count_busys[fclass]++;
    if ((kind == AckNak || kind == AckBusy) && n != tx_next[fclass]) begin
      replay_from[fclass] = n;
      replay_at[fclass] = env.cycle + longint'((kind == AckBusy) ? backoff_cycles : 0);
    end
  endfunction

  // The node abandoned its streams with us. Both our receive and send streams begin again at 0,
  // and the answers we hold for it and our open reads are dropped. An open write may or may not
  // have executed, which the reference memory cannot follow, so tests that restart use reads.
  function void restart_streams();
    count_restarts++;
    count_lost += open_count();
    if (writes.num() != 0) begin
      env.error($sformatf("peer%0d: %0d writes open when node%0d restarted its session", peer,
                          writes.num(), node));
    end
    foreach (reads[tag]) lost_reads[tag] = reads[tag];
    reads.delete();
    writes.delete();
    answers.delete();
    answer_cycle.delete();
    ack_due = 0;
    for (int c = 0; c < 2; c++) begin
      rx_seen[c] = 0;
      rx_next[c] = 0;
      nak_due[c] = 0;
      nak_held[c] = 0;
      tx_body[c].delete();
      tx_base[c] = 0;
      tx_next[c] = 0;
      replay_from[c] = -1;
    end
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
    frame.ready_cycle = env.cycle + longint'(wire_paced ? env.sw_latency : 0);
    env.net_rx[node].push_back(frame);
    next_send = env.cycle
        + longint'((frame.data.size() + WireOverheadBytes + WireBytesPerCycle - 1) / WireBytesPerCycle);
    count_sent[fclass]++;
    ack_due = 0;
    nak_due = '{0, 0};
    reply_due = 0;
    if (fclass == ClassCtrl) last_probe = env.cycle;
  endfunction

  function void send_new(int fclass, slot_q body);
    if (in_flight(fclass) == 0) tx_progress[fclass] = env.cycle;
    tx_body[fclass][tx_next[fclass]] = body;
    put_frame(fclass, tx_next[fclass], body);
    tx_next[fclass] = (tx_next[fclass] + 1) & seq_mask();
  endfunction

  function bit can_open(int fclass);
    return up && replay_from[fclass] < 0 && in_flight(fclass) < WindowFrames;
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

  function int free_tag(bit is_write);
    int tags = is_write ? WriteTags : ReadTags;
    for (int k = 0; k < tags; k++) begin
      int tag = ((is_write ? next_wtag : next_rtag) + k) % tags;
      if (is_write ? !writes.exists(tag) : !reads.exists(tag)) begin
        if (is_write) next_wtag = (tag + 1) % tags;
        else next_rtag = (tag + 1) % tags;
        return tag;
      end
    end
    return -1;
  endfunction

  // A write's bytes go to the reference memory now, and its execution is expected in send order
  // behind the peer's earlier writes of the partition.
  function void add_write(tb_peer_req req, ref slot_q body);
    logic [SlotW-1:0] mask_slot = '0;
    slot_q data;
    tb_txn t = new();
    t.serial = env.serial++;
    t.node = peer;
    t.kind = KindWrite;
    t.part = FabUserW'(req.part);
    t.target = node;
    t.exp_resp = RespOkay;
    for (int s = req.first_byte / SlotBytes; s <= req.last_byte / SlotBytes; s++) begin
      logic [SlotW-1:0] slot;
      for (int k = 0; k < SlotW / 32; k++) slot[k*32+:32] = $urandom();
      data.push_back(slot);
    end
    for (int b = req.first_byte; b <= req.last_byte; b++) begin
      byte unsigned value = data[b/SlotBytes-req.first_byte/SlotBytes][(b%SlotBytes)*8+:8];
      if ($urandom_range(9, 0) == 0) continue;
      mask_slot[b] = 1'b1;
      t.exec_bytes[req.hbm_block + b] = value;
      env.ref_mem[node][req.hbm_block+b] = value;
    end
    t.exec_addr = req.hbm_block + req.first_byte;
    env.push_exec(node, peer * MaxParts + req.part, t, 1'b0);
    body.push_back(request_header(ElemWrReq, req));
    body.push_back(mask_slot);
    foreach (data[i]) body.push_back(data[i]);
  endfunction

  // a new request frame of our own reads and writes, empty when no tag is free
  function slot_q traffic_frame();
    slot_q body;
    int count = (own_count != 0) ? own_count : $urandom_range(max_elems, 1);
    for (int i = 0; i < count && open_count() < max_open; i++) begin
      tb_peer_req req = new();
      int bytes = (own_bytes != 0) ? own_bytes : ($urandom_range(1, 0) ? 64 : 32);
      longint unsigned remote;
      longint unsigned hbm;
      req.is_write = own_reads_only ? 1'b0 : 1'($urandom_range(1, 0));
      req.tag = free_tag(req.is_write);
      if (req.tag < 0) break;
      req.part = parts[$urandom_range(parts.size() - 1, 0)];
      req.first_byte = bytes * $urandom_range(BlockBytes / bytes - 1, 0);
      req.last_byte = req.first_byte + bytes - 1;
      remote = (req.is_write ? write_base : read_base) + BlockBytes * $urandom_range(31, 0);
      if (body.size() + (req.is_write ? 2 + bytes / SlotBytes : 1) > MaxFrameSlots - 1) break;
      if (!env.guard_check(node, req.part, req.is_write ? KindWrite : KindRead, remote,
                           remote + BlockBytes - 1, hbm)) begin
        env.error($sformatf("peer%0d: partition %0d has no window at node%0d", peer, req.part, node));
        break;
      end
      req.remote_block = remote;
      req.hbm_block = hbm;
      if (req.is_write) begin
        req.gen = wgen[req.tag];
        wgen[req.tag] = (wgen[req.tag] + 1) % 4;
        writes[req.tag] = req;
        add_write(req, body);
        count_writes++;
      end else begin
        req.gen = rgen[req.tag];
        rgen[req.tag] = (rgen[req.tag] + 1) % 4;
        reads[req.tag] = req;
        body.push_back(request_header(ElemRdReq, req));
        count_reads++;
      end
    end
    return body;
  endfunction

  // Called once a cycle, between edges, so that a frame queued here can start at the next edge.
  // Replays go first, then new frames, then a control frame for an acknowledgement, a NAK, a
  // reply the node asked for or a probe. A response frame waits up to fill_wait cycles for
  // max_answers answers.
  function void step();
    slot_q none;
    while (env.peer_rx[peer].size() != 0 && env.peer_rx[peer][0].ready_cycle <= env.cycle) begin
      receive(env.peer_rx[peer].pop_front());
    end

    // retransmit timers
    for (int c = 0; c < 2; c++) begin
      if (in_flight(c) != 0 && replay_from[c] < 0
          && env.cycle - tx_progress[c] >= longint'(rtx_cycles)) begin
        count_expiries[c]++;
        replay_from[c] = tx_base[c];
        replay_at[c] = env.cycle;
      end
    end

    if (wire_paced ? env.cycle < next_send : env.net_rx[node].size() != 0) return;

    // replays
    for (int c = 1; c >= 0; c--) begin
      if (replay_from[c] >= 0 && env.cycle >= replay_at[c]) begin
        put_frame(c, replay_from[c], tx_body[c][replay_from[c]]);
        count_replayed[c]++;
        tx_progress[c] = env.cycle;
        replay_from[c] = (replay_from[c] + 1) & seq_mask();
        if (replay_from[c] == tx_next[c]) replay_from[c] = -1;
        return;
      end
    end

    // new frames
    if (can_open(1) && answers.size() != 0 && !hold_answers
        && (answers.size() >= max_answers || env.cycle - answer_cycle[0] >= longint'(fill_wait))) begin
      send_new(1, answer_frame());
      return;
    end
    if (can_open(0) && requests.size() != 0) begin
      send_new(0, requests.pop_front());
      return;
    end
    if (can_open(0) && sending && open_count() < max_open && env.cycle >= next_traffic) begin
      slot_q body = traffic_frame();
      if (body.size() != 0) begin
        send_new(0, body);
        if (traffic_gap != 0) begin
          next_traffic = env.cycle + longint'($urandom_range(traffic_gap, traffic_gap_least));
        end
        return;
      end
    end

    // control
    if (reply_due || nak_due[0] || nak_due[1]
        || (ack_due && env.cycle - ack_since >= longint'(ack_wait))
        || (!up && probe_cycles != 0 && env.cycle - last_probe >= longint'(probe_cycles))) begin
      put_frame(ClassCtrl, 0, none);
    end
  endfunction

  function string summary();
    return $sformatf(
        "frames in req=%0d rsp=%0d ctrl=%0d out req=%0d rsp=%0d ctrl=%0d; NAKs req=%0d rsp=%0d; BUSYs req=%0d; replayed req=%0d rsp=%0d; timer req=%0d rsp=%0d; gaps req=%0d rsp=%0d; duplicates req=%0d rsp=%0d; answered %0d; own reads %0d writes %0d answers %0d",
        count_rx[0], count_rx[1], count_rx[2], count_sent[0], count_sent[1], count_sent[2],
        count_naks[0], count_naks[1], count_busys[0], count_replayed[0], count_replayed[1],
        count_expiries[0], count_expiries[1], count_gaps[0], count_gaps[1], count_dups[0],
        count_dups[1], count_answered, count_reads, count_writes, count_answers);
  endfunction

endclass
