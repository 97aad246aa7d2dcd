// Far-end peer played by the testbench: reads and writes one node over the link protocol

class tb_peer_req;
  bit is_write;
  int part;
  int tag;
  int gen;
  int first_byte;
  int last_byte;
  longint unsigned remote_block;
  longint unsigned hbm_block;
  longint unsigned sent_cycle;
endclass

class tb_peer;
  localparam int RetransmitCycles = 4096;
  localparam int BusyWait = 300;
  localparam int ProbeCycles = 512;
  localparam int AckHold = 2;
  localparam int FrameSlotsMax = 46;
  localparam logic [15:0] EtherType = 16'h88B5;

  int peer;
  int node;
  int parts[$];
  longint unsigned read_base;
  longint unsigned write_base;
  logic [SessW-1:0] own_sess;
  int max_open = 24;
  int max_elems = 6;
  bit sending;

  // sessions
  logic [SessW-1:0] node_sess;
  bit node_sess_seen;
  bit up;
  bit answer_asked;
  longint unsigned last_probe;

  // request stream to the node, frames kept until acknowledged
  int next_seq;
  int oldest;
  byte unsigned body[int][$];
  int replay_seq = -1;
  longint unsigned replay_at;
  longint unsigned timer_start;
  longint unsigned next_send;

  // response stream from the node
  int rsp_expected;
  bit rsp_seen;
  bit ack_due;
  longint unsigned ack_due_since;
  bit nak_pending;
  bit nak_sent;

  // open requests by tag, and tag state
  tb_peer_req reads[int];
  tb_peer_req writes[int];
  int next_rtag;
  int next_wtag;
  int rgen[256];
  int wgen[128];

  int count_reads;
  int count_writes;
  int count_answers;
  int count_frames;
  int count_replays;
  int count_busy;
  int count_ctrl;

  function new(int peer, int node, int parts[$], longint unsigned base, int incarnation);
    this.peer = peer;
    this.node = node;
    this.parts = parts;
    read_base = base;
    write_base = base + 'h8000;
    own_sess = {IncW'(incarnation), RestartW'(0)};
    env.peer_emulated[peer] = 1;
  endfunction

  function int mask();
    return (1 << TbSeqW) - 1;
  endfunction

  function int open_count();
    return reads.num() + writes.num();
  endfunction

  function bit idle();
    return open_count() == 0 && oldest == next_seq;
  endfunction

  // -----------------------------------------------------------------------
  // Slots
  // -----------------------------------------------------------------------

  function logic [SlotW-1:0] seal(logic [SlotW-1:0] slot);
    logic [15:0] crc = slot_crc(slot);
    slot[(SlotBytes-2)*8+:8] = crc[7:0];
    slot[(SlotBytes-1)*8+:8] = crc[15:8];
    return slot;
  endfunction

  function logic [SlotW-1:0] make_slot0(fclass_e fclass, int seq);
    logic [SlotW-1:0] slot = '0;
    logic [47:0] dst_mac = {MacPrefix, PeerW'(node)};
    logic [47:0] src_mac = {MacPrefix, PeerW'(peer)};
    int at = 112;
    for (int k = 0; k < 6; k++) begin
      slot[k*8+:8] = dst_mac[(5-k)*8+:8];
      slot[(6+k)*8+:8] = src_mac[(5-k)*8+:8];
    end
    slot[12*8+:8] = EtherType[15:8];
    slot[13*8+:8] = EtherType[7:0];
    slot[at+:4] = 4'd1;
    slot[at+4+:2] = 2'(fclass);
    slot[at+6+:6] = 6'(peer);
    slot[at+12+:6] = 6'(node);
    slot[at+18+:28] = own_sess;
    slot[at+46+:28] = node_sess_seen ? node_sess : '0;
    slot[at+74] = node_sess_seen;
    slot[at+75+:16] = 16'(seq);
    if (rsp_seen || nak_pending) begin
      slot[at+109+:2] = nak_pending ? 2'(AckNak) : 2'(AckAck);
      slot[at+111+:16] = 16'(rsp_expected);
    end
    slot[at+127] = !up;
    return seal(slot);
  endfunction

  function logic [SlotW-1:0] elem_slot(int kind, tb_peer_req req);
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
    return seal(slot);
  endfunction

  function void push_slot(ref byte unsigned bytes[$], input logic [SlotW-1:0] slot);
    for (int k = 0; k < SlotBytes; k++) bytes.push_back(slot[k*8+:8]);
  endfunction

  // -----------------------------------------------------------------------
  // Sending
  // -----------------------------------------------------------------------

  function void send_frame(fclass_e fclass, int seq, byte unsigned elems[$]);
    tb_frame frame = new();
    push_slot(frame.data, make_slot0(fclass, seq));
    foreach (elems[k]) frame.data.push_back(elems[k]);
    while (frame.data.size() < MinFrameBytes) frame.data.push_back(8'h00);
    frame.src = peer;
    frame.bad = 0;
    frame.ready_cycle = env.cycle + env.sw_latency;
    env.net_rx[node].push_back(frame);
    next_send = env.cycle + (frame.data.size() + 24 + 74) / 75;
    ack_due = 0;
    answer_asked = 0;
    nak_pending = 0;
    count_frames++;
    if (fclass == ClassCtrl) count_ctrl++;
  endfunction

  function int free_tag(bit is_write);
    for (int k = 0; k < (is_write ? 128 : 256); k++) begin
      int tag = is_write ? (next_wtag + k) % 128 : (next_rtag + k) % 256;
      if (is_write ? !writes.exists(tag) : !reads.exists(tag)) begin
        if (is_write) next_wtag = (tag + 1) % 128;
        else next_rtag = (tag + 1) % 256;
        return tag;
      end
    end
    return -1;
  endfunction

  // a new request frame of reads and writes of 32 or 64 bytes
  function void send_requests();
    byte unsigned elems[$];
    int count = $urandom_range(max_elems, 1);
    int slots = 0;
    for (int i = 0; i < count && open_count() < max_open; i++) begin
      tb_peer_req req = new();
      int bytes = $urandom_range(1, 0) ? 64 : 32;
      longint unsigned remote;
      longint unsigned hbm;
      req.is_write = $urandom_range(1, 0);
      req.tag = free_tag(req.is_write);
      if (req.tag < 0) break;
      req.part = parts[$urandom_range(parts.size() - 1, 0)];
      req.first_byte = bytes * $urandom_range(BlockBytes / bytes - 1, 0);
      req.last_byte = req.first_byte + bytes - 1;
      remote = (req.is_write ? write_base : read_base) + BlockBytes * $urandom_range(31, 0);
      if (slots + (req.is_write ? 2 + bytes / SlotBytes : 1) > FrameSlotsMax) break;
      if (!env.guard_check(node, req.part, req.is_write ? KindWrite : KindRead, remote,
                           remote + BlockBytes - 1, hbm)) begin
        env.error($sformatf("peer%0d: partition %0d has no window at node%0d", peer, req.part, node));
        break;
      end
      req.remote_block = remote;
      req.hbm_block = hbm;
      req.sent_cycle = env.cycle;
      if (req.is_write) begin
        req.gen = wgen[req.tag];
        wgen[req.tag] = (wgen[req.tag] + 1) % 4;
        writes[req.tag] = req;
        add_write(req, elems);
        slots += 2 + bytes / SlotBytes;
        count_writes++;
      end else begin
        req.gen = rgen[req.tag];
        rgen[req.tag] = (rgen[req.tag] + 1) % 4;
        reads[req.tag] = req;
        push_slot(elems, elem_slot(ElemRdReq, req));
        slots++;
        count_reads++;
      end
    end
    if (elems.size() == 0) return;
    body[next_seq] = elems;
    if (oldest == next_seq) timer_start = env.cycle;
    send_frame(ClassReq, next_seq, elems);
    next_seq = (next_seq + 1) & mask();
  endfunction

  // A write's bytes go to the reference memory now, and its execution is expected in send order
  // behind the peer's earlier writes of the partition.
  function void add_write(tb_peer_req req, ref byte unsigned elems[$]);
    logic [SlotW-1:0] mask_slot = '0;
    logic [SlotW-1:0] data[$];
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
    env.exec_q[node][peer*MaxParts+req.part].push_back(t);
    push_slot(elems, elem_slot(ElemWrReq, req));
    push_slot(elems, mask_slot);
    foreach (data[i]) push_slot(elems, data[i]);
  endfunction

  // -----------------------------------------------------------------------
  // Receiving
  // -----------------------------------------------------------------------

  function void take_ack(int kind, int number);
    int span = (next_seq - oldest) & mask();
    if (kind == AckNone || ((number - oldest) & mask()) > span) return;
    while (oldest != number) begin
      body.delete(oldest);
      oldest = (oldest + 1) & mask();
    end
    timer_start = env.cycle;
    if (replay_seq >= 0 && ((replay_seq - oldest) & mask()) > ((next_seq - oldest) & mask())) begin
      replay_seq = oldest;
    end
    if (oldest == next_seq) replay_seq = -1;
    if ((kind == AckNak || kind == AckBusy) && number != next_seq) begin
      replay_seq = number;
      replay_at = env.cycle + ((kind == AckBusy) ? BusyWait : 0);
      if (kind == AckBusy) count_busy++;
    end
  endfunction

  function void take_answers(tb_frame frame);
    int index = 1;
    while (index * SlotBytes < frame.data.size()) begin
      logic [SlotW-1:0] slot = frame_slot(frame, index);
      int kind = int'(slot[3:0]);
      int part = int'(slot[9:4]);
      int first_byte = int'(slot[68:61]);
      int last_byte = int'(slot[76:69]);
      int status = int'(slot[87:86]);
      bit is_write = kind == ElemWrRsp;
      int tag = is_write ? int'(slot[16:10]) : int'(slot[26:19]);
      int gen = is_write ? int'(slot[18:17]) : int'(slot[28:27]);
      tb_peer_req req;
      if (kind == ElemEnd) break;
      if (!slot_crc_good(slot) || (kind != ElemRdRsp && kind != ElemWrRsp)) begin
        env.error($sformatf("peer%0d: answer in slot %0d of a frame from node%0d is kind %0d%s", peer,
                            index, node, kind, slot_crc_good(slot) ? "" : " with a bad CRC"));
        return;
      end
      req = is_write ? (writes.exists(tag) ? writes[tag] : null) :
          (reads.exists(tag) ? reads[tag] : null);
      if (req == null || req.gen != gen || req.part != part || req.first_byte != first_byte
          || req.last_byte != last_byte) begin
        env.error($sformatf("peer%0d: %s answer tag %0d gen %0d partition %0d bytes %0d..%0d matches no open request",
                            peer, is_write ? "write" : "read", tag, gen, part, first_byte, last_byte));
      end else if (status != RespOkay) begin
        env.error($sformatf("peer%0d: %s tag %0d answered with status %0d", peer,
                            is_write ? "write" : "read", tag, status));
      end else if (!is_write) begin
        int wrong = 0;
        for (int b = first_byte; b <= last_byte; b++) begin
          int at = (index + 1 + b / SlotBytes - first_byte / SlotBytes) * SlotBytes + b % SlotBytes;
          if (at >= frame.data.size() || frame.data[at] != hbm_init_byte(node, req.hbm_block + b)) wrong++;
        end
        if (wrong != 0) env.error($sformatf("peer%0d: read tag %0d returned %0d wrong bytes", peer, tag, wrong));
      end
      if (req != null) begin
        if (is_write) writes.delete(tag);
        else reads.delete(tag);
        count_answers++;
      end
      index += 1 + ((kind == ElemRdRsp && status == RespOkay) ?
                    last_byte / SlotBytes - first_byte / SlotBytes + 1 : 0);
    end
  endfunction

  function void receive(tb_frame frame);
    logic [SlotW-1:0] slot = frame_slot(frame, 0);
    int at = 112;
    fclass_e fclass = fclass_e'(slot[at+4+:2]);
    logic [SessW-1:0] src_sess = slot[at+18+:28];
    logic [SessW-1:0] echo_sess = slot[at+46+:28];
    bit echo_valid = slot[at+74];
    int seq = int'(slot[at+75+:16]) & mask();
    int req_kind = int'(slot[at+91+:2]);
    int req_seq = int'(slot[at+93+:16]) & mask();
    bit ask = slot[at+127];
    if (!slot_crc_good(slot)) return;
    if (node_sess_seen && src_sess != node_sess) begin
      env.error($sformatf("peer%0d: node%0d changed its session from %07h to %07h", peer, node,
                          node_sess, src_sess));
    end
    node_sess = src_sess;
    node_sess_seen = 1;
    if (ask) answer_asked = 1;
    if (!echo_valid || echo_sess != own_sess) begin
      if (up) env.error($sformatf("peer%0d: node%0d no longer echoes the peer's session", peer, node));
      up = 0;
      answer_asked = 1;
      return;
    end
    up = 1;
    take_ack(req_kind, req_seq);
    if (fclass == ClassReq) begin
      env.error($sformatf("peer%0d: request frame from node%0d, which has no window here", peer, node));
    end else if (fclass == ClassRsp) begin
      int ahead = (seq - rsp_expected) & mask();
      if (ahead == 0) begin
        take_answers(frame);
        rsp_expected = (rsp_expected + 1) & mask();
        rsp_seen = 1;
        nak_sent = 0;
      end else if (ahead < (1 << (TbSeqW - 1)) && !nak_sent) begin
        nak_sent = 1;
        nak_pending = 1;
      end
      if (!ack_due) ack_due_since = env.cycle;
      ack_due = 1;
    end
  endfunction

  // -----------------------------------------------------------------------
  // Every cycle
  // -----------------------------------------------------------------------

  function void tick();
    while (env.emulated_rx[peer].size() != 0 && env.emulated_rx[peer][0].ready_cycle <= env.cycle) begin
      receive(env.emulated_rx[peer].pop_front());
    end
    if (env.cycle < next_send) return;

    if (replay_seq < 0 && oldest != next_seq && env.cycle - timer_start > RetransmitCycles) begin
      replay_seq = oldest;
      replay_at = env.cycle;
      timer_start = env.cycle;
    end
    if (replay_seq >= 0 && env.cycle >= replay_at) begin
      send_frame(ClassReq, replay_seq, body[replay_seq]);
      count_replays++;
      replay_seq = (replay_seq + 1) & mask();
      if (replay_seq == next_seq) replay_seq = -1;
      return;
    end

    if (up && sending && replay_seq < 0 && open_count() < max_open
        && ((next_seq - oldest) & mask()) < 64) begin
      send_requests();
      if (env.cycle < next_send) return;
    end
    if ((ack_due && env.cycle >= ack_due_since + AckHold) || answer_asked
        || (!up && env.cycle - last_probe >= ProbeCycles)) begin
      byte unsigned none[$];
      last_probe = env.cycle;
      send_frame(ClassCtrl, 0, none);
    end
  endfunction

endclass
