// Unit testbench of hsk_complete: ingress, rx and fabric stand-ins with a scoreboard

module tb_complete;
  import hsk_pkg::*;

  localparam int NumRd = MaxRdTags;
  localparam int NumWr = MaxWrTags;

  localparam int KindRead = 0;
  localparam int KindWrite = 1;
  localparam int KindAtomicData = 2;
  localparam int KindAtomicStore = 3;
  localparam int ShotPartAbandon = 62;
  localparam int ShotPartRestart = 63;

  // -------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  csr_cfg_t cfg;
  fab_req_t fab_req;
  fab_rsp_t fab_rsp;
  logic rd_alloc_valid;
  cpl_alloc_t rd_alloc;
  logic wr_alloc_valid;
  cpl_alloc_t wr_alloc;
  logic wdone_valid;
  logic [WrTagW-1:0] wdone_wtag;
  logic shaper_lerr_valid;
  cpl_lerr_t shaper_lerr;
  logic tx_lerr_valid;
  cpl_lerr_t tx_lerr;
  logic tag_free_rd_valid;
  logic [RdTagW-1:0] tag_free_rd_tag;
  logic tag_free_wr_valid;
  logic [WrTagW-1:0] tag_free_wr_tag;
  logic rsp_hdr_valid;
  cpl_rsp_t rsp_hdr;
  logic rsp_hdr_ok;
  logic rsp_fend_valid;
  logic rsp_fend_accept;
  rdb_wr_t [SlotsPerBlock-1:0] rdb_wr;
  logic fault_valid;
  fault_t fault;
  logic grant_fire;
  grant_t grant;
  logic sess_restart_valid;
  logic [PeerW-1:0] sess_restart_peer;
  peer_event_t abandon;
  stream_gen_t [MaxPeers-1:0] stream_gen;

  hsk_complete dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .fab_req_i(fab_req),
      .fab_rsp_o(fab_rsp),
      .rd_alloc_valid_i(rd_alloc_valid),
      .rd_alloc_i(rd_alloc),
      .wr_alloc_valid_i(wr_alloc_valid),
      .wr_alloc_i(wr_alloc),
      .wdone_valid_i(wdone_valid),
      .wdone_wtag_i(wdone_wtag),
      .grant_fire_i(grant_fire),
      .grant_i(grant),
      .shaper_lerr_valid_i(shaper_lerr_valid),
      .shaper_lerr_i(shaper_lerr),
      .tx_lerr_valid_i(tx_lerr_valid),
      .tx_lerr_i(tx_lerr),
      .tag_free_rd_valid_o(tag_free_rd_valid),
      .tag_free_rd_tag_o(tag_free_rd_tag),
      .tag_free_wr_valid_o(tag_free_wr_valid),
      .tag_free_wr_tag_o(tag_free_wr_tag),
      .rsp_hdr_valid_i(rsp_hdr_valid),
      .rsp_hdr_i(rsp_hdr),
      .rsp_hdr_ok_o(rsp_hdr_ok),
      .rsp_fend_valid_i(rsp_fend_valid),
      .rsp_fend_accept_i(rsp_fend_accept),
      .rdb_wr_i(rdb_wr),
      .sess_restart_valid_i(sess_restart_valid),
      .sess_restart_peer_i(sess_restart_peer),
      .abandon_i(abandon),
      .stream_gen_i(stream_gen),
      .fault_valid_o(fault_valid),
      .fault_o(fault)
  );

  // -------------------------------------------------------------------------
  // Model
  // -------------------------------------------------------------------------

  class req_c;
    int uid;
    int kind;
    int id;
    int peer;
    int rtag;
    int rgen;
    int wtag;
    int wgen;
    int len;
    int size;
    int burst;
    int addr;
    int first_byte;
    int last_byte;
    int local_status;
    int final_status;
    bit lerr_planned;
    int lerr_due;
    int part;
    int alloc_cycle;
    bit granted;
    int grant_cycle;
    int fate;
    bit timed_out;
    int rsp_due;
    int rsp_status;
    int wdone_due;
    bit wdone_sent;
    bit committed;
    int commit_cycle;
    int r_beats;
    bit r_done;
    bit b_done;
    byte unsigned data[256];
    // abandonment
    int stream;
    bit in_stream;
    bit abandoned;
    int abandon_cycle;
    bit ended_seen;
    bit either;
    int alt_status;
    bit fault_loose;
    int r_free_by;
    int w_free_by;
    bit hold_flagged;
    bit taken_late;
    bit shot;
  endclass

  class elem_c;
    req_c req;
    bit late;
    bit close;
    bit unsure;
    bit answered;
    elem_kind_e kind;
    int status;
    bit with_data;
    bit expect_ok;
    cpl_rsp_t hdr;
  endclass

  class group_c;
    logic [SlotsPerBlock-1:0] banks;
    int rtag;
    logic [SlotsPerBlock-1:0][SlotW-1:0] data;
  endclass

  // settings
  int test_cycles;
  int p_ar;
  int p_aw;
  int p_r_ready;
  int p_b_ready;
  int p_drop;
  int p_bogus;
  int p_lerr;
  int p_local_err;
  int wide_ids;
  int e2e_timeout;
  int p_close;
  bit slow_fend;
  bit shots;
  string test_name;

  // state
  int cycle;
  int uid_next;
  int errors;
  int gen_rd[NumRd];
  int gen_wr[NumWr];
  int rd_pool[$];
  int wr_pool[$];
  req_c rd_owner[NumRd];
  req_c wr_owner[NumWr];
  req_c rq[int][$];
  req_c bq[int][$];
  req_c live[$];
  elem_c elem_queue[$];
  elem_c frame[$];
  int frame_next;
  int frame_slot;
  elem_c await_ok;
  elem_c issued;
  group_c issued_groups[$];
  group_c data_fifo[$];
  group_c pending_groups[$];
  bit frame_open;
  int last_hdr_cycle;
  req_c burst_req;
  int r_beats_total;
  int b_total;
  int reqs_done;
  int reqs_made;
  bit generating;
  int measure_first_r;
  int measure_last_r;
  int measure_beats;
  int measure_len;
  int measure_addr;
  int beats_at_first;
  int beats_at_last;
  int fend_to_r_min = 1000000;
  int stale_pool[$];
  int stale_tag[$];
  int stale_gen[$];
  int stale_peer[$];
  int fault_part[$];
  int fault_peer[$];
  int fault_opt_part[$];
  int fault_opt_peer[$];
  int restart_cycle_m[MaxPeers];
  int restart_due_peer;
  int abandon_due_peer;
  int abandon_due_cycle;
  bit abandon_aimed;
  int last_abandon_m[MaxPeers];
  int near_deadline;
  int timeouts;
  int late_headers;
  int restarts;
  bit draining;
  int hold_cases;
  int timeout_min = 1000000;
  int timeout_max;
  int p_abandon;
  int stream_gen_m[MaxPeers];
  int abandons;
  int abandoned_reqs;
  int either_reqs;
  int stale_grants;
  int abandon_end_max;
  int close_calls;
  int close_either;
  int close_expired;
  req_c shot_req;
  bit shot_abandon;
  int shot_start;
  int shot_count;
  int shot_next_peer[2];
  int shots_late;
  req_c shot_checks[$];

  function automatic int rnd(int n);
    return (n <= 0) ? 0 : int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // AXI beat address and its active bytes, as block offsets
  function automatic void beat_range(req_c r, int k, output int lo, output int hi);
    int step;
    int mask;
    int a;
    int container;
    int base;
    step = 1 << r.size;
    mask = step - 1;
    if (r.burst == int'(BurstFixed)) begin
      a = r.addr;
    end else if (r.burst == int'(BurstWrap)) begin
      container = step * (r.len + 1);
      base = r.addr & ~(container - 1);
      a = base + ((r.addr - base + k * step) % container);
    end else begin
      a = (k == 0) ? r.addr : ((r.addr & ~mask) + k * step);
    end
    a  = a % 256;
    lo = a;
    hi = a | mask;
  endfunction

  function automatic void touched(req_c r);
    int lo;
    int hi;
    r.first_byte = 255;
    r.last_byte  = 0;
    for (int k = 0; k <= r.len; k++) begin
      beat_range(r, k, lo, hi);
      if (lo < r.first_byte) r.first_byte = lo;
      if (hi > r.last_byte) r.last_byte = hi;
    end
  endfunction

  // random request shape confined to one block
  function automatic void shape(req_c r, bit atomic);
    int beats;
    int step;
    if (atomic) begin
      r.size  = rnd(6);
      r.len   = 0;
      r.burst = int'(BurstIncr);
      r.addr  = rnd(256) & ~((1 << r.size) - 1);
    end else if (test_name == "rate") begin
      r.size  = 7;
      r.burst = int'(BurstIncr);
      r.len   = measure_len;
      r.addr  = measure_addr;
    end else begin
      r.size = rnd(8);
      step   = 1 << r.size;
      case (rnd(
          7
      ))
        0: begin
          r.burst = int'(BurstFixed);
          r.len   = 0;
          r.addr  = rnd(256);
        end
        1, 2: begin
          r.burst = int'(BurstWrap);
          r.len   = (2 << rnd(4)) - 1;
          while (step * (r.len + 1) > 256) r.len = (r.len - 1) / 2;
          if (r.len == 0) r.burst = int'(BurstIncr);
          r.addr = rnd(256) & ~(step - 1);
        end
        default: begin
          r.burst = int'(BurstIncr);
          r.addr  = rnd(256);
          beats   = (256 - (r.addr & ~(step - 1))) / step;
          r.len   = rnd(beats);
        end
      endcase
    end
    touched(r);
  endfunction

  function automatic int pick_id();
    if (wide_ids) return rnd(256);
    if (test_name == "atomics") return rnd(2);
    return chance(90) ? rnd(6) : rnd(256);
  endfunction

  function automatic int take_tag(ref int pool[$]);
    int i;
    int t;
    // Some tests hand out the tag returned last, to reuse tags as soon as possible.
    i = (test_name == "deadline_burst" || p_close > 0) ? pool.size() - 1 : rnd(pool.size());
    t = pool[i];
    pool.delete(i);
    return t;
  endfunction

  function automatic void reset_model();
    rd_pool.delete();
    wr_pool.delete();
    for (int t = 0; t < NumRd; t++) begin
      gen_rd[t]   = 0;
      rd_owner[t] = null;
      rd_pool.push_back(t);
    end
    for (int t = 0; t < NumWr; t++) begin
      gen_wr[t]   = 0;
      wr_owner[t] = null;
      wr_pool.push_back(t);
    end
    rq.delete();
    bq.delete();
    live.delete();
    elem_queue.delete();
    frame.delete();
    data_fifo.delete();
    stale_pool.delete();
    stale_tag.delete();
    stale_gen.delete();
    stale_peer.delete();
    fault_part.delete();
    fault_peer.delete();
    fault_opt_part.delete();
    fault_opt_peer.delete();
    restart_due_peer = -1;
    abandon_due_peer = -1;
    for (int p = 0; p < MaxPeers; p++) begin
      restart_cycle_m[p] = -1;
      last_abandon_m[p]  = -1;
    end
    frame_open = 0;
    await_ok = null;
    issued = null;
    issued_groups.delete();
    pending_groups.delete();
    burst_req = null;
    for (int p = 0; p < MaxPeers; p++) stream_gen_m[p] = 0;
    shot_req = null;
    shot_checks.delete();
  endfunction

  function automatic req_c new_req(int kind);
    req_c r;
    r = new();
    r.uid = uid_next++;
    r.kind = kind;
    r.id = pick_id();
    // few peers, so that an abandonment catches many requests
    r.peer = abandon_aimed ? rnd(8) : (p_abandon > 0) ? rnd(4) : rnd(64);
    r.stream = stream_gen_m[r.peer];
    shape(r, kind >= KindAtomicData);
    r.local_status = int'(RespOkay);
    if (chance(p_local_err)) r.local_status = chance(60) ? int'(RespDecErr) : int'(RespSlvErr);
    if (r.local_status == int'(RespSlvErr) && !(kind >= KindAtomicData) && chance(50)) begin
      // an unsupported burst: any length, block crossing allowed
      r.burst = int'(BurstIncr);
      r.len   = rnd(16);
    end
    r.final_status = r.local_status;
    r.lerr_planned = (r.local_status == int'(RespOkay)) && chance(p_lerr);
    r.lerr_due = cycle + 1 + rnd(30);
    r.rsp_due = cycle + 2 + rnd(60);
    r.part = shots ? rnd(ShotPartAbandon) : rnd(64);
    r.alloc_cycle = cycle;
    r.fate = (e2e_timeout == 0) ? 0 : chance(80) ? 0 : chance(50) ? 1 : 2;
    if (test_name == "deadline_burst") r.fate = chance(30) ? 0 : 1;
    if (p_close > 0) r.fate = chance(p_close) ? 3 : chance(90) ? 0 : 1;
    if (p_abandon > 0 || shots) r.fate = 0;
    if (abandon_aimed) begin
      r.fate = (cycle < test_cycles / 3 && last_abandon_m[r.peer] < 0
                && abandon_due_peer != r.peer && chance(50)) ? 1 : 0;
    end
    if (r.fate != 0) r.lerr_planned = 0;
    r.rsp_status = chance(90) ? int'(RespOkay) : int'(RespSlvErr);
    r.wdone_due  = cycle + rnd(20) - (chance(10) ? 1 : 0);
    r.wdone_sent = (kind == KindRead);
    for (int b = 0; b < 256; b++) r.data[b] = 8'($urandom);
    r.rtag = -1;
    r.wtag = -1;
    r.r_free_by = -1;
    r.w_free_by = -1;
    return r;
  endfunction

  function automatic cpl_alloc_t alloc_record(req_c r);
    cpl_alloc_t a;
    a = '0;
    a.id = FabIdW'(r.id);
    a.kind = (r.kind == KindRead) ? ReqRead : (r.kind == KindAtomicData) ? ReqAtomic : ReqWrite;
    a.peer = PeerW'(r.peer);
    a.wtag = (r.wtag >= 0) ? WrTagW'(r.wtag) : '0;
    a.wgen = GenW'(r.wgen);
    a.rtag = (r.rtag >= 0) ? RdTagW'(r.rtag) : '0;
    a.rgen = GenW'(r.rgen);
    a.len = 8'(r.len);
    a.size = 3'(r.size);
    a.burst = 2'(r.burst);
    a.addr_lo = ByteIdxW'(r.addr);
    a.status = 2'(r.local_status);
    a.stream_gen = StreamGenW'(r.stream);
    return a;
  endfunction

  // -------------------------------------------------------------------------
  // Ingress stand-in
  // -------------------------------------------------------------------------

  task automatic drive_allocs();
    req_c w;
    req_c r;
    int   kind;
    rd_alloc_valid <= 1'b0;
    wr_alloc_valid <= 1'b0;
    if (!generating) return;

    if (chance(p_aw) && wr_pool.size() > 0) begin
      if (test_name == "atomics")
        kind = chance(60) ? KindAtomicData : chance(50) ? KindAtomicStore : KindWrite;
      else kind = chance(80) ? KindWrite : chance(60) ? KindAtomicData : KindAtomicStore;
      if (kind != KindAtomicData || rd_pool.size() > 0) begin
        w = new_req(kind);
        w.wtag = take_tag(wr_pool);
        w.wgen = gen_wr[w.wtag];
        wr_owner[w.wtag] = w;
        if (kind == KindAtomicData) begin
          w.rtag = take_tag(rd_pool);
          w.rgen = gen_rd[w.rtag];
          rd_owner[w.rtag] = w;
          rq[w.id].push_back(w);
        end
        bq[w.id].push_back(w);
        live.push_back(w);
        wr_alloc_valid <= 1'b1;
        wr_alloc <= alloc_record(w);
        if ($test$plusargs("trace"))
          $display(
              "[%0d] alloc w uid %0d wtag %0d kind %0d id %0d gen %0d peer %0d",
              cycle,
              w.uid,
              w.wtag,
              w.kind,
              w.id,
              w.wgen,
              w.peer
          );
        reqs_made++;
      end
    end

    if (shots && shot_req == null && rd_pool.size() > 0 && cycle >= 200 && cycle % 150 == 0
        && shot_next_peer[shot_count % 2] < 32 * (shot_count % 2 + 1)) begin
      start_shot();
    end else if (chance(p_ar) && rd_pool.size() > 0) begin
      r = new_req(KindRead);
      r.rtag = take_tag(rd_pool);
      r.rgen = gen_rd[r.rtag];
      rd_owner[r.rtag] = r;
      rq[r.id].push_back(r);
      live.push_back(r);
      rd_alloc_valid <= 1'b1;
      rd_alloc <= alloc_record(r);
      reqs_made++;
    end
  endtask

  function automatic void add_stale(int pool, int tag, int gen, int peer);
    stale_pool.push_back(pool);
    stale_tag.push_back(tag);
    stale_gen.push_back(gen);
    stale_peer.push_back(peer);
  endfunction

  function automatic void clear_stale(int pool, int tag, int gen, int peer, bit by_peer);
    for (int i = stale_pool.size() - 1; i >= 0; i--) begin
      if ((by_peer && stale_peer[i] == peer)
          || (!by_peer && stale_pool[i] == pool && stale_tag[i] == tag && stale_gen[i] == gen
              && stale_peer[i] == peer)) begin
        stale_pool.delete(i);
        stale_tag.delete(i);
        stale_gen.delete(i);
        stale_peer.delete(i);
      end
    end
  endfunction

  function automatic bit tag_marked(int pool, int tag);
    foreach (stale_pool[i]) begin
      if (stale_pool[i] == pool && stale_tag[i] == tag) return 1;
    end
    return 0;
  endfunction

  // A timeout whose report may not come, because the sweep can end the request first.
  function automatic void loosen_fault(int part, int peer);
    foreach (fault_part[i]) begin
      if (fault_part[i] == part && fault_peer[i] == peer) begin
        fault_part.delete(i);
        fault_peer.delete(i);
        break;
      end
    end
    fault_opt_part.push_back(part);
    fault_opt_peer.push_back(peer);
  endfunction

  function automatic bit is_stale(int pool, int tag, int gen);
    foreach (stale_pool[i]) begin
      if (stale_pool[i] == pool && stale_tag[i] == tag && stale_gen[i] == gen) return 1;
    end
    return 0;
  endfunction

  // Answers near the deadline
  // The response of a close call comes from 120 cycles before the deadline to just after the
  // latest expiry, whatever happened to the request in between. Once the model's deadline has
  // passed, the request may end with SLVERR and a timeout report, or with its response if the
  // design took it first. Either way the response arrives, so no generation stays stale.
  function automatic void close_call(req_c r);
    if (r.granted && !r.committed && cycle >= r.grant_cycle + e2e_timeout) begin
      r.timed_out = 1;
      r.committed = 1;
      r.commit_cycle = cycle;
      r.final_status = int'(RespSlvErr);
      r.either = 1;
      r.alt_status = r.rsp_status;
      fault_opt_part.push_back(r.part);
      fault_opt_peer.push_back(r.peer);
      close_either++;
    end
    if (r.granted && r.rsp_due >= 0 && cycle >= r.rsp_due) begin
      elem_c e;
      e = new();
      e.req = r;
      e.close = 1;
      e.status = r.rsp_status;
      case (r.kind)
        KindRead:  e.kind = ElemRdRsp;
        KindWrite: e.kind = ElemWrRsp;
        default:   e.kind = ElemAtRsp;
      endcase
      e.with_data = (e.status == int'(RespOkay))
          && (r.kind == KindRead || r.kind == KindAtomicData);
      elem_queue.push_back(e);
      r.rsp_due = -1;
      close_calls++;
    end
  endfunction

  // The frame end of a close call. A dropped frame comes again, and the model commits the
  // response only ahead of its deadline. A walk of the frame may still come after the expiry, so
  // the last 100 cycles before the deadline allow either outcome too. A header that the design
  // refused came after the expiry, which leaves SLVERR the only outcome. A frame without data can
  // end before the answer to its last header is seen, and then either outcome stays.
  function automatic void close_frame_end(elem_c e, bit accept);
    req_c r;
    r = e.req;
    if (!accept) begin
      elem_queue.push_back(e);
      return;
    end
    r.taken_late = e.expect_ok;
    if (!r.committed) begin
      if (!e.expect_ok) fail($sformatf("response of uid %0d refused before its deadline", r.uid));
      r.committed = 1;
      r.commit_cycle = cycle;
      r.final_status = e.status;
      if (cycle >= r.grant_cycle + e2e_timeout - 100) begin
        r.either = 1;
        r.alt_status = int'(RespSlvErr);
        fault_opt_part.push_back(r.part);
        fault_opt_peer.push_back(r.peer);
        close_either++;
      end
    end else if (r.timed_out && r.either && e.answered && !e.expect_ok) begin
      r.either = 0;
    end
  endfunction

  task automatic take_grant(req_c r);
    grant_fire <= 1'b1;
    grant.qid <= (r.kind == KindRead) ? qid_of_rtag(RdTagW'(r.rtag)) : qid_of_wtag(WrTagW'(r.wtag));
    grant.part <= PartW'(r.part);
    grant.peer <= PeerW'(r.peer);
    r.granted = 1;
    r.grant_cycle = cycle;
    // tx ends a request of an abandoned stream itself when it takes the grant
    r.in_stream = (r.stream == stream_gen_m[r.peer]);
    if (!r.in_stream) begin
      r.lerr_planned = 1;
      stale_grants++;
    end
    case (r.fate)
      0: r.rsp_due = cycle + 2 + rnd(shots ? 40 : 300);
      1: r.rsp_due = -1;
      // from 120 cycles before the deadline to 40 cycles past its latest expiry
      3: r.rsp_due = cycle + e2e_timeout - 120 + rnd(e2e_timeout / 8 + 160);
      default: r.rsp_due = cycle + e2e_timeout + 500 + rnd(500);
    endcase
    r.lerr_due = cycle + 1 + (r.in_stream ? rnd(30) : rnd(4));
  endtask

  // Grants next to a restart
  // Every 150 cycles a read that is never answered goes to a peer of its own, and that peer
  // restarts four cycles later. Every other time the restart comes two cycles ahead of an
  // abandonment, as tx makes them, and the read is granted in the cycle after the restart. tx still
  // sends that grant in the old stream, so its timeout must leave no mark. Its tag is the highest
  // free one, which the sweep reaches last, because passes here never overlap and so always start
  // at tag 0. The other times the restart comes alone and the read is granted two cycles after it,
  // in the new stream, so its timeout must leave a mark.
  task automatic start_shot();
    req_c r;
    int   best;
    shot_abandon = (shot_count % 2 == 0);
    r = new_req(KindRead);
    r.peer = shot_next_peer[shot_count%2]++;
    r.stream = stream_gen_m[r.peer];
    r.part = shot_abandon ? ShotPartAbandon : ShotPartRestart;
    r.local_status = int'(RespOkay);
    r.final_status = r.local_status;
    shape(r, 0);
    r.lerr_planned = 0;
    r.fate = 1;
    r.shot = 1;
    best = 0;
    foreach (rd_pool[i]) if (rd_pool[i] > rd_pool[best]) best = i;
    r.rtag = shot_abandon ? rd_pool[best] : rd_pool[rnd(rd_pool.size())];
    foreach (rd_pool[i]) begin
      if (rd_pool[i] == r.rtag) begin
        rd_pool.delete(i);
        break;
      end
    end
    r.rgen = gen_rd[r.rtag];
    rd_owner[r.rtag] = r;
    rq[r.id].push_back(r);
    live.push_back(r);
    rd_alloc_valid <= 1'b1;
    rd_alloc <= alloc_record(r);
    reqs_made++;
    shot_req   = r;
    shot_start = cycle;
    shot_count++;
  endtask

  task automatic drive_shot();
    if (shot_req == null || cycle != shot_start + 4) return;
    restart_due_peer = shot_req.peer;
    if (shot_abandon) begin
      abandon_due_peer  = shot_req.peer;
      abandon_due_cycle = cycle + 2;
    end
  endtask

  // The model marks a timeout of the new stream at once, and the design by the latest expiry.
  // The random tag can still hold the mark of an earlier shot, so we also accept the second mark,
  // which is kept on the row's own generation and peer.
  task automatic check_shot_marks();
    for (int i = shot_checks.size() - 1; i >= 0; i--) begin
      req_c r;
      int   t;
      bit   first_mark;
      bit   second_mark;
      r = shot_checks[i];
      if (cycle < r.grant_cycle + e2e_timeout * 9 / 8 + 16) continue;
      t = r.rtag;
      if (!tag_marked(0, t)) fail($sformatf("model holds no mark for read tag %0d", t));
      first_mark = dut.u_rd_deadline.stale_q[t] && int'(dut.u_rd_deadline.stale_gen_q[t]) == r.rgen
          && int'(dut.u_rd_deadline.stale_peer_q[t]) == r.peer;
      second_mark = dut.u_rd_deadline.second_q[t] && int'(dut.u_rd_deadline.gen_i[t]) == r.rgen
          && int'(dut.u_rd_deadline.peer_i[t]) == r.peer;
      if (!first_mark && !second_mark) begin
        fail($sformatf(
             "read tag %0d granted two cycles after a restart of peer %0d timed out with no mark",
             t,
             r.peer
             ));
      end
      shot_checks.delete(i);
    end
  endtask

  // grants, session restarts and timeouts
  task automatic drive_deadline();
    bit grant_used;
    grant_fire <= 1'b0;
    sess_restart_valid <= 1'b0;
    // the restart that goes two cycles ahead of an abandonment, as at the top
    if (restart_due_peer >= 0) begin
      sess_restart_valid <= 1'b1;
      sess_restart_peer  <= PeerW'(restart_due_peer);
      clear_stale(0, 0, 0, restart_due_peer, 1);
      restart_cycle_m[restart_due_peer] = cycle;
      restarts++;
      restart_due_peer = -1;
    end
    if (e2e_timeout == 0) return;
    grant_used = 0;
    if (shot_req != null && cycle == shot_start + (shot_abandon ? 5 : 6)) begin
      take_grant(shot_req);
      grant_used = 1;
      if (!shot_abandon) shot_checks.push_back(shot_req);
      shot_req = null;
    end
    foreach (live[i]) begin
      req_c r;
      r = live[i];
      if (r.local_status != int'(RespOkay)) continue;
      if (!r.granted && !r.shot && r.wdone_sent && cycle >= r.alloc_cycle + 3 && !grant_used
          && chance(
              50
          )) begin
        take_grant(r);
        grant_used = 1;
      end
      if (r.granted && r.fate != 0 && r.fate != 3 && !r.timed_out && !r.abandoned
          && cycle >= r.grant_cycle + e2e_timeout) begin
        r.timed_out = 1;
        r.committed = 1;
        r.commit_cycle = cycle;
        r.final_status = int'(RespSlvErr);
        // No late response can come once the session with the peer has restarted after the grant,
        // or in the cycle before it, because tx moves the stream generation a cycle after complete
        // sees the restart, so a grant in the next cycle is still sent in the old stream.
        if (restart_cycle_m[r.peer] < r.grant_cycle - 1) begin
          if (r.rtag >= 0) add_stale(0, r.rtag, r.rgen, r.peer);
          if (r.wtag >= 0) add_stale(1, r.wtag, r.wgen, r.peer);
        end
        fault_part.push_back(r.part);
        fault_peer.push_back(r.peer);
        timeouts++;
        if ($test$plusargs("trace"))
          $display(
              "[%0d] timeout uid %0d rtag %0d wtag %0d gen %0d/%0d peer %0d part %0d fate %0d granted %0d",
              cycle,
              r.uid,
              r.rtag,
              r.wtag,
              r.rgen,
              r.wgen,
              r.peer,
              r.part,
              r.fate,
              r.grant_cycle
          );
      end
      if (r.fate == 3) close_call(r);
      if (r.fate == 2 && r.timed_out && r.rsp_due >= 0 && cycle >= r.rsp_due) begin
        elem_c e;
        e = new();
        e.req = r;
        e.late = 1;
        e.status = int'(RespOkay);
        case (r.kind)
          KindRead:  e.kind = ElemRdRsp;
          KindWrite: e.kind = ElemWrRsp;
          default:   e.kind = ElemAtRsp;
        endcase
        e.with_data = (r.kind == KindRead || r.kind == KindAtomicData);
        elem_queue.push_back(e);
        r.rsp_due = -1;
      end
    end
    if ((draining || (!abandon_aimed && !shots)) && chance(draining ? 100 : 1)) begin
      int peer;
      peer = draining ? cycle % 64 : rnd(64);
      sess_restart_valid <= 1'b1;
      sess_restart_peer  <= PeerW'(peer);
      clear_stale(0, 0, 0, peer, 1);
      restart_cycle_m[peer] = cycle;
      restarts++;
      if ($test$plusargs("trace")) $display("[%0d] restart peer %0d", cycle, peer);
    end
  endtask

  // Abandonments
  // The stand-in for tx advances the peer's stream generation and pulses the event in one cycle.
  // Every request to that peer granted in its own stream and not yet answered must end with
  // SLVERR. A request answered in the last cycles, or whose response header is already on its way,
  // may end either way, because the sweep and the response race for it.
  // With abandon_aimed set, the session restart goes two cycles ahead of the abandonment, as tx
  // makes them, and each of the eight peers is abandoned once. In the first third of the test a
  // peer is abandoned when at least three requests to it that are never answered are due to time
  // out 3 to 60 cycles later, so that their deadlines fall while the sweep is under way. Then the
  // peers left are abandoned, which clears the stale marks of their timeouts. No request to a peer
  // is lost after its abandonment, so no tag should be held after that.
  function automatic int aimed_peer();
    int due_count[MaxPeers];
    int best;
    best = -1;
    if (cycle >= test_cycles / 3) begin
      for (int p = 7; p >= 0; p--) if (last_abandon_m[p] < 0) best = p;
      return best;
    end
    foreach (live[i]) begin
      req_c r;
      int   due;
      r   = live[i];
      due = r.grant_cycle + e2e_timeout;
      if (r.granted && r.in_stream && r.fate == 1 && !r.committed && due >= cycle + 3
          && due <= cycle + 60 && last_abandon_m[r.peer] < 0) begin
        due_count[r.peer]++;
      end
    end
    for (int p = 0; p < MaxPeers; p++) begin
      if (due_count[p] >= 3 && (best < 0 || due_count[p] > due_count[best])) best = p;
    end
    return best;
  endfunction

  task automatic drive_abandon();
    int peer;
    abandon.valid <= 1'b0;
    if (abandon_aimed || shots) begin
      if (abandon_due_peer >= 0 && cycle == abandon_due_cycle) begin
        peer = abandon_due_peer;
        abandon_due_peer = -1;
        last_abandon_m[peer] = cycle;
      end else begin
        if (abandon_aimed && abandon_due_peer < 0 && generating) begin
          restart_due_peer  = aimed_peer();
          abandon_due_peer  = restart_due_peer;
          abandon_due_cycle = cycle + 2;
        end
        return;
      end
    end else begin
      if (!chance(p_abandon) || !generating) return;
      peer = rnd(4);
    end
    stream_gen_m[peer] = (stream_gen_m[peer] + 1) % 256;
    abandon.valid <= 1'b1;
    abandon.peer <= PeerW'(peer);
    stream_gen[peer] <= StreamGenW'(stream_gen_m[peer]);
    abandons++;
    foreach (live[i]) begin
      req_c r;
      r = live[i];
      if (r.peer != peer || !r.granted || !r.in_stream || r.local_status != int'(RespOkay))
        continue;
      // An earlier abandonment already ended it. Treating its end as a recent commit would send
      // its response after all.
      if (r.abandoned) continue;
      // A timeout of the model that the design has not reached yet may be ended by the sweep.
      if (r.timed_out && !r.fault_loose && cycle <= r.grant_cycle + e2e_timeout * 9 / 8 + 8) begin
        loosen_fault(r.part, r.peer);
        r.fault_loose = 1;
      end
      if (r.committed) begin
        if (cycle - r.commit_cycle < 32 && !r.either) begin
          r.either = 1;
          r.alt_status = int'(RespSlvErr);
          either_reqs++;
        end
        continue;
      end
      r.abandoned = 1;
      r.abandon_cycle = cycle;
      // and the design may expire it before the sweep comes round
      if (cycle + 300 >= r.grant_cycle + e2e_timeout) begin
        fault_opt_part.push_back(r.part);
        fault_opt_peer.push_back(r.peer);
        r.fault_loose = 1;
        if (r.fate != 0) near_deadline++;
      end
      r.committed = 1;
      r.commit_cycle = cycle;
      r.final_status = int'(RespSlvErr);
      r.rsp_due = -1;
      abandoned_reqs++;
    end
    // Responses not yet sent are never sent, and a header already sent may still be taken.
    for (int i = elem_queue.size() - 1; i >= 0; i--) begin
      if (elem_queue[i].req != null && elem_queue[i].req.abandoned
          && elem_queue[i].req.abandon_cycle == cycle) begin
        elem_queue.delete(i);
      end
    end
    foreach (frame[i]) begin
      req_c r;
      r = frame[i].req;
      if (r == null || !r.abandoned || r.abandon_cycle != cycle || r.either) continue;
      if (i < frame_next || frame[i] == issued) begin
        r.either = 1;
        r.alt_status = frame[i].status;
        either_reqs++;
      end
    end
  endtask

  // Each abandoned tag must end within 1,024 cycles. The end is seen at the tag's done flag, since
  // its R or B can wait behind older requests of its ID.
  task automatic check_abandon_bound();
    foreach (live[i]) begin
      req_c r;
      bit   ended;
      r = live[i];
      if (!r.abandoned || r.ended_seen) continue;
      ended = (r.wtag >= 0) ? !dut.wr_await[r.wtag] : !dut.rd_await[r.rtag];
      if (ended) begin
        r.ended_seen = 1;
        if (cycle - r.abandon_cycle > abandon_end_max) abandon_end_max = cycle - r.abandon_cycle;
      end else if (cycle - r.abandon_cycle > 1024) begin
        fail($sformatf(
             "uid %0d still awaits its response 1024 cycles after its peer %0d was abandoned",
             r.uid,
             r.peer
             ));
        r.ended_seen = 1;
      end
    end
  endtask

  // Interface rule: a finished tag goes back unless a timed-out generation of it is still stale.
  // A tag gets 1,000 cycles from its end, or from the clearing of its last mark, which covers the
  // timeout reports that also hold it (one a cycle).
  function automatic int free_deadline(int free_by, bit marked);
    if (marked) return -1;
    return (free_by < 0) ? cycle + 1000 : free_by;
  endfunction

  task automatic check_tag_return();
    foreach (live[i]) begin
      req_c h;
      h = live[i];
      if (h.hold_flagged) continue;
      if (h.rtag >= 0 && h.r_done && rd_owner[h.rtag] == h) begin
        h.r_free_by = free_deadline(h.r_free_by, tag_marked(0, h.rtag));
        if (h.r_free_by >= 0 && cycle > h.r_free_by) begin
          fail($sformatf("read tag %0d held after its R with no stale generation", h.rtag));
          h.hold_flagged = 1;
        end
      end
      if (h.wtag >= 0 && h.b_done && wr_owner[h.wtag] == h) begin
        h.w_free_by = free_deadline(h.w_free_by, tag_marked(1, h.wtag));
        if (h.w_free_by >= 0 && cycle > h.w_free_by) begin
          fail($sformatf("write tag %0d held after its B with no stale generation", h.wtag));
          h.hold_flagged = 1;
        end
      end
    end
  endtask

  // Once traffic has settled, the design may hold a stale mark only where the model holds one.
  task automatic check_marks();
    bit marked;
    for (int t = 0; t < NumRd; t++) begin
      marked = dut.u_rd_deadline.stale_q[t] || dut.u_rd_deadline.second_q[t];
      if (marked && !tag_marked(0, t)) begin
        fail($sformatf("read tag %0d keeps a stale mark with no timeout left unanswered", t));
      end
    end
    for (int t = 0; t < NumWr; t++) begin
      marked = dut.u_wr_deadline.stale_q[t] || dut.u_wr_deadline.second_q[t];
      if (marked && !tag_marked(1, t)) begin
        fail($sformatf("write tag %0d keeps a stale mark with no timeout left unanswered", t));
      end
    end
  endtask

  // wdone, local errors and response scheduling
  task automatic drive_events();
    bit wdone_used;
    bit shaper_used;
    bit tx_used;
    elem_c e;
    wdone_valid <= 1'b0;
    shaper_lerr_valid <= 1'b0;
    tx_lerr_valid <= 1'b0;
    wdone_used = 0;
    shaper_used = 0;
    tx_used = 0;
    foreach (live[i]) begin
      req_c r;
      r = live[i];
      if (!r.wdone_sent && cycle >= r.wdone_due && !wdone_used) begin
        wdone_valid <= 1'b1;
        wdone_wtag  <= WrTagW'(r.wtag);
        r.wdone_sent = 1;
        wdone_used   = 1;
      end
      if (r.local_status != int'(RespOkay) || r.committed || r.final_status != int'(RespOkay))
        continue;
      if (e2e_timeout != 0 && !r.granted) continue;
      if (r.fate != 0) continue;
      if (r.lerr_planned && cycle >= r.lerr_due && r.wdone_sent) begin
        cpl_lerr_t l;
        l.qid = (r.kind == KindRead) ? qid_of_rtag(RdTagW'(r.rtag)) : qid_of_wtag(WrTagW'(r.wtag));
        l.status = RespSlvErr;
        if (!shaper_used && chance(50)) begin
          shaper_lerr_valid <= 1'b1;
          shaper_lerr <= l;
          shaper_used = 1;
          r.final_status = int'(RespSlvErr);
          r.committed = 1;
          r.commit_cycle = cycle;
        end else if (!tx_used) begin
          tx_lerr_valid <= 1'b1;
          tx_lerr <= l;
          tx_used = 1;
          r.final_status = int'(RespSlvErr);
          r.committed = 1;
          r.commit_cycle = cycle;
        end
      end else if (!r.lerr_planned && cycle >= r.rsp_due && r.wdone_sent && r.rsp_due >= 0) begin
        e = new();
        e.req = r;
        e.status = r.rsp_status;
        case (r.kind)
          KindRead:  e.kind = ElemRdRsp;
          KindWrite: e.kind = ElemWrRsp;
          default:   e.kind = ElemAtRsp;
        endcase
        e.with_data = (e.status == int'(RespOkay)) && (r.kind == KindRead || r.kind == KindAtomicData);
        elem_queue.push_back(e);
        r.rsp_due = -1;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Rx stand-in
  // -------------------------------------------------------------------------

  // With recent set, a request answered in the last 200 cycles still counts as awaiting, since
  // the design may not have committed it yet.
  function automatic bit model_match(cpl_rsp_t h, bit recent);
    req_c w;
    req_c r;
    bit   w_ok;
    bit   r_ok;
    w = wr_owner[h.wtag];
    r = rd_owner[h.rtag];
    w_ok = (w != null) && w.local_status == int'(RespOkay)
        && (!w.committed || (recent && cycle - w.commit_cycle < 200))
        && w.wgen == int'(h.wgen) && w.peer == int'(h.peer);
    r_ok = (r != null) && r.local_status == int'(RespOkay)
        && (!r.committed || (recent && cycle - r.commit_cycle < 200))
        && r.rgen == int'(h.rgen) && r.peer == int'(h.peer);
    case (h.kind)
      ElemRdRsp: return r_ok && r.kind == KindRead;
      // the allocation record does not tell an AtomicStore from a write
      ElemWrRsp: return w_ok && (w.kind == KindWrite || w.kind == KindAtomicStore);
      ElemAtRsp:
      return w_ok && (w.kind == KindAtomicStore || w.kind == KindWrite
          || (w.kind == KindAtomicData && r_ok && r == w));
      default: return 0;
    endcase
  endfunction

  function automatic elem_c bogus_elem();
    elem_c e;
    req_c  r;
    e = new();
    e.req = null;
    e.with_data = 0;
    e.hdr = '0;
    e.hdr.kind = elem_kind_e'(4 + rnd(3));
    e.hdr.rtag = RdTagW'(rnd(NumRd));
    e.hdr.wtag = WrTagW'(rnd(NumWr));
    e.hdr.rgen = GenW'(rnd(4));
    e.hdr.wgen = GenW'(rnd(4));
    e.hdr.peer = PeerW'(rnd(64));
    e.hdr.status = RespOkay;
    // near misses of live tags: right tag, wrong generation or peer
    if (live.size() > 0 && chance(70)) begin
      r = live[rnd(live.size())];
      e.hdr.peer = PeerW'(r.peer);
      if (r.rtag >= 0) begin
        e.hdr.rtag = RdTagW'(r.rtag);
        e.hdr.rgen = GenW'(r.rgen);
      end
      if (r.wtag >= 0) begin
        e.hdr.wtag = WrTagW'(r.wtag);
        e.hdr.wgen = GenW'(r.wgen);
      end
      case (rnd(
          3
      ))
        0: e.hdr.peer = PeerW'(r.peer + 1);
        1: begin
          e.hdr.rgen = GenW'(r.rgen + 1);
          e.hdr.wgen = GenW'(r.wgen + 1);
        end
        default: ;  // right tag, maybe the wrong kind, or already answered long ago
      endcase
    end
    return e;
  endfunction

  function automatic void open_frame();
    int slots;
    elem_c e;
    frame.delete();
    slots = 0;
    while (elem_queue.size() > 0) begin
      int need;
      e = elem_queue[0];
      need = 1 + (e.with_data ?
                  int'(data_slots(ByteIdxW'(e.req.first_byte), ByteIdxW'(e.req.last_byte))) : 0);
      if (slots + need > MaxFrameSlots - 1) break;
      void'(elem_queue.pop_front());
      frame.push_back(e);
      slots += need;
      if (chance(p_bogus) && slots < MaxFrameSlots - 2) begin
        frame.push_back(bogus_elem());
        slots++;
      end
    end
    frame_next = 0;
    frame_slot = 1 + rnd(3);
    frame_open = 1;
  endfunction

  task automatic issue_header(elem_c e);
    int s_first;
    int s_last;
    int f_first;
    group_c g;
    if (e.req != null) begin
      e.hdr = '0;
      e.hdr.kind = e.kind;
      e.hdr.peer = PeerW'(e.req.peer);
      e.hdr.wtag = (e.req.wtag >= 0) ? WrTagW'(e.req.wtag) : '0;
      e.hdr.wgen = GenW'(e.req.wgen);
      e.hdr.rtag = (e.req.rtag >= 0) ? RdTagW'(e.req.rtag) : '0;
      e.hdr.rgen = GenW'(e.req.rgen);
      e.hdr.status = 2'(e.status);
    end
    s_first = e.with_data ? e.req.first_byte / 32 : 0;
    s_last = e.with_data ? e.req.last_byte / 32 : -1;
    f_first = frame_slot + 1;
    e.hdr.rot = SlotIdxW'(f_first - s_first);
    // a stray header must never hit a live request by chance
    if (e.req == null) begin
      while (model_match(e.hdr, 1)) e.hdr.peer = e.hdr.peer + 1'b1;
    end
    e.expect_ok = model_match(e.hdr, 0);
    e.answered = 0;
    // The design expires a request between 8/8 and 9/8 of the timeout after its grant.
    e.unsure = e.close && cycle >= e.req.grant_cycle + e2e_timeout - 2
        && cycle <= e.req.grant_cycle + e2e_timeout + e2e_timeout / 8 + 4;
    // any header naming a stale generation is its late response, stray or not
    if (e.hdr.kind == ElemRdRsp || e.hdr.kind == ElemAtRsp) begin
      clear_stale(0, int'(e.hdr.rtag), int'(e.hdr.rgen), int'(e.hdr.peer), 0);
    end
    if (e.hdr.kind == ElemWrRsp || e.hdr.kind == ElemAtRsp) begin
      clear_stale(1, int'(e.hdr.wtag), int'(e.hdr.wgen), int'(e.hdr.peer), 0);
    end
    if (e.late) begin
      late_headers++;
      if ($test$plusargs("trace"))
        $display(
            "[%0d] late hdr uid %0d rtag %0d wtag %0d gen %0d/%0d peer %0d",
            cycle,
            e.req.uid,
            e.req.rtag,
            e.req.wtag,
            e.req.rgen,
            e.req.wgen,
            e.req.peer
        );
    end
    if ($test$plusargs("trace") && e.hdr.wtag == 6)
      $display(
          "[%0d] hdr kind %0d wtag %0d gen %0d peer %0d stray %0d ok %0d committed %0d at %0d",
          cycle,
          e.hdr.kind,
          e.hdr.wtag,
          e.hdr.wgen,
          e.hdr.peer,
          e.req == null,
          e.expect_ok,
          wr_owner[6] != null ? wr_owner[6].committed : 9,
          wr_owner[6] != null ? wr_owner[6].commit_cycle : 0
      );
    rsp_hdr_valid <= 1'b1;
    rsp_hdr <= e.hdr;
    last_hdr_cycle = cycle;
    // data groups, one frame beat each, written once the match is known
    frame_slot = f_first + s_last - s_first + 1;
    if (e.with_data) begin
      g = null;
      for (int s = s_first; s <= s_last; s++) begin
        int f;
        int bank;
        f = f_first + s - s_first;
        bank = f % 8;
        if (g == null || (f % 4) == 0) begin
          g = new();
          g.banks = '0;
          g.rtag = e.req.rtag;
          issued_groups.push_back(g);
        end
        g.banks[bank] = 1'b1;
        for (int i = 0; i < 32; i++) g.data[bank][i*8+:8] = e.req.data[s*32+i];
      end
    end
  endtask

  task automatic drive_rx();
    group_c g;
    rsp_hdr_valid  <= 1'b0;
    rsp_fend_valid <= 1'b0;
    for (int b = 0; b < SlotsPerBlock; b++) rdb_wr[b].valid <= 1'b0;

    // match result of last cycle's header
    if (await_ok != null) begin
      if (await_ok.unsure && !$isunknown(rsp_hdr_ok)) await_ok.expect_ok = rsp_hdr_ok;
      await_ok.answered = 1;
      if (rsp_hdr_ok !== await_ok.expect_ok) begin
        fail($sformatf(
             "rsp_hdr_ok %b, expected %b (kind %0d rtag %0d wtag %0d gen %0d peer %0d)",
             rsp_hdr_ok,
             await_ok.expect_ok,
             await_ok.hdr.kind,
             await_ok.hdr.rtag,
             await_ok.hdr.wtag,
             await_ok.hdr.wgen,
             await_ok.hdr.peer
             ));
        if (wr_owner[await_ok.hdr.wtag] != null) begin
          req_c w;
          w = wr_owner[await_ok.hdr.wtag];
          $display(
              "  write owner uid %0d kind %0d gen %0d peer %0d local %0d committed %0d at %0d lerr %0d final %0d",
              w.uid, w.kind, w.wgen, w.peer, w.local_status, w.committed, w.commit_cycle,
              w.lerr_planned, w.final_status);
        end
        if (rd_owner[await_ok.hdr.rtag] != null) begin
          req_c w;
          w = rd_owner[await_ok.hdr.rtag];
          $display(
              "  read owner uid %0d kind %0d gen %0d peer %0d local %0d committed %0d at %0d lerr %0d final %0d",
              w.uid, w.kind, w.rgen, w.peer, w.local_status, w.committed, w.commit_cycle,
              w.lerr_planned, w.final_status);
        end else $display("  no read owner");
      end
      if (await_ok.expect_ok) begin
        foreach (pending_groups[i]) data_fifo.push_back(pending_groups[i]);
      end else begin
        await_ok.expect_ok = 0;
      end
      pending_groups.delete();
      await_ok = null;
    end

    // The match comes one cycle after the header, seen here one sampling edge later.
    if (issued != null) begin
      await_ok = issued;
      pending_groups = issued_groups;
      issued_groups.delete();
      issued = null;
    end

    // data writes, one frame beat a cycle
    if (data_fifo.size() > 0) begin
      g = data_fifo.pop_front();
      for (int b = 0; b < SlotsPerBlock; b++) begin
        if (g.banks[b]) begin
          rdb_wr[b].valid <= 1'b1;
          rdb_wr[b].rtag  <= RdTagW'(g.rtag);
          rdb_wr[b].data  <= g.data[b];
        end
      end
    end

    if (!frame_open) begin
      if (elem_queue.size() > 0 && chance(80)) open_frame();
      return;
    end

    // headers, one a cycle while the data queue is short
    while (frame_next < frame.size() && frame[frame_next].req != null
           && frame[frame_next].req.abandoned && !frame[frame_next].req.either) begin
      frame_next++;
    end
    if (frame_next < frame.size()) begin
      if (data_fifo.size() < 3 && chance(85)) begin
        issued = frame[frame_next];
        issue_header(frame[frame_next]);
        frame_next++;
      end
      return;
    end

    // frame end after the last header and its data
    // The end may follow the last header at once when no data is still to be written.
    if ((issued == null || issued_groups.size() == 0) && (await_ok == null || pending_groups.size() == 0)
        && data_fifo.size() == 0 && cycle > last_hdr_cycle && chance(
            slow_fend ? 5 : 60
        )) begin
      bit accept;
      accept = !chance(p_drop);
      rsp_fend_valid  <= 1'b1;
      rsp_fend_accept <= accept;
      foreach (frame[i]) begin
        elem_c e;
        e = frame[i];
        if (e.req == null || e.late) continue;
        if (e.close) begin
          close_frame_end(e, accept);
          continue;
        end
        if (e.req.abandoned && (!e.req.either || i >= frame_next)) continue;
        if (!e.expect_ok) begin
          fail("a planned response did not match");
          continue;
        end
        if (e2e_timeout != 0 && cycle > e.req.grant_cycle + e2e_timeout - (shots ? 100 : 400)) begin
          fail($sformatf("testbench: response of uid %0d too close to its deadline", e.req.uid));
        end
        if (e.req.abandoned) continue;
        if (accept) begin
          e.req.committed = 1;
          e.req.commit_cycle = cycle;
          e.req.final_status = e.status;
        end else begin
          elem_queue.push_back(e);
        end
      end
      frame_open = 0;
    end
  endtask

  // -------------------------------------------------------------------------
  // Fabric checks
  // -------------------------------------------------------------------------

  task automatic check_fabric();
    req_c h;
    int   lo;
    int   hi;
    int   id;

    if (fab_rsp.r_valid && fab_req.r_ready) begin
      id = int'(fab_rsp.r.id);
      if (burst_req != null && burst_req.id != id) fail("R bursts interleaved");
      if (!rq.exists(id) || rq[id].size() == 0) begin
        fail($sformatf("R for ID %0d with nothing outstanding", id));
      end else begin
        h = rq[id][0];
        if (burst_req != null && burst_req != h) fail("R burst is not the ID's oldest");
        if (!h.committed && h.local_status == int'(RespOkay)) begin
          fail($sformatf("R for uid %0d before its response was accepted", h.uid));
        end
        if (h.r_beats == 0 && h.either && int'(fab_rsp.r.resp) == h.alt_status) begin
          if (h.fate == 3 && h.alt_status != h.final_status) h.timed_out = !h.timed_out;
          h.final_status = h.alt_status;
        end
        if (h.r_beats == 0 && h.fate == 3 && h.timed_out && h.taken_late
            && h.rsp_status == int'(RespOkay)) begin
          close_expired++;
        end
        if (int'(fab_rsp.r.resp) != h.final_status) begin
          fail($sformatf("R resp %0d, expected %0d (uid %0d)", fab_rsp.r.resp, h.final_status, h.uid
               ));
        end
        // fend driven before edge c is seen in cycle 0, an R sampled at edge c+k was valid in k-1
        if (h.r_beats == 0 && h.local_status == int'(RespOkay) && !h.lerr_planned) begin
          if (cycle - h.commit_cycle - 1 < fend_to_r_min)
            fend_to_r_min = cycle - h.commit_cycle - 1;
        end
        if (h.timed_out && h.r_beats == 0 && h.kind == KindRead) begin
          if (cycle - h.grant_cycle < timeout_min) timeout_min = cycle - h.grant_cycle;
          if (cycle - h.grant_cycle > timeout_max) timeout_max = cycle - h.grant_cycle;
        end
        if (fab_rsp.r.last && is_stale(0, h.rtag, (h.rgen + 1) % 4)) hold_cases++;
        if (h.timed_out && h.r_beats == 0 && cycle < h.grant_cycle + e2e_timeout) begin
          fail($sformatf(
               "R of uid %0d timed out %0d cycles after its grant", h.uid, cycle - h.grant_cycle));
        end
        beat_range(h, h.r_beats, lo, hi);
        if (h.final_status == int'(RespOkay)) begin
          for (int b = lo; b <= hi; b++) begin
            if (fab_rsp.r.data[(b%128)*8+:8] !== h.data[b]) begin
              fail($sformatf(
                   "R data uid %0d beat %0d byte %0d: %h, expected %h",
                   h.uid,
                   h.r_beats,
                   b,
                   fab_rsp.r.data[(b%128)*8+:8],
                   h.data[b]
                   ));
              break;
            end
          end
        end
        if (fab_rsp.r.last !== (h.r_beats == h.len)) begin
          fail($sformatf(
               "R last %b at beat %0d of %0d (uid %0d)", fab_rsp.r.last, h.r_beats, h.len + 1, h.uid
               ));
        end
        h.r_beats++;
        if (test_name == "rate" && h.uid < measure_beats) begin
          if (measure_first_r < 0) begin
            measure_first_r = cycle;
            beats_at_first  = r_beats_total;
          end
          measure_last_r = cycle;
          beats_at_last  = r_beats_total + 1;
        end
        r_beats_total++;
        burst_req = fab_rsp.r.last ? null : h;
        if (fab_rsp.r.last) begin
          void'(rq[id].pop_front());
          h.r_done = 1;
        end
      end
    end

    if (fab_rsp.b_valid && fab_req.b_ready) begin
      id = int'(fab_rsp.b.id);
      if (!bq.exists(id) || bq[id].size() == 0) begin
        fail($sformatf("B for ID %0d with nothing outstanding", id));
      end else begin
        h = bq[id].pop_front();
        if (!h.committed && h.local_status == int'(RespOkay)) fail("B before its response");
        if (!h.wdone_sent) fail("B before the last W beat");
        if (is_stale(1, h.wtag, (h.wgen + 1) % 4)) hold_cases++;
        if (h.either && int'(fab_rsp.b.resp) == h.alt_status) begin
          if (h.fate == 3 && h.alt_status != h.final_status) h.timed_out = !h.timed_out;
          h.final_status = h.alt_status;
        end
        if (h.fate == 3 && h.timed_out && h.taken_late && h.rsp_status == int'(RespOkay)) begin
          close_expired++;
        end
        if (h.timed_out && cycle < h.grant_cycle + e2e_timeout) begin
          fail($sformatf(
               "B of uid %0d timed out %0d cycles after its grant", h.uid, cycle - h.grant_cycle));
        end
        if (int'(fab_rsp.b.resp) != h.final_status) begin
          fail($sformatf("B resp %0d, expected %0d (uid %0d)", fab_rsp.b.resp, h.final_status, h.uid
               ));
        end
        h.b_done = 1;
        b_total++;
      end
    end

    // returned tags
    if (tag_free_rd_valid) begin
      h = rd_owner[tag_free_rd_tag];
      if (h == null || !h.r_done) begin
        fail($sformatf("read tag %0d freed before its R", tag_free_rd_tag));
      end else begin
        rd_owner[tag_free_rd_tag] = null;
        gen_rd[tag_free_rd_tag]   = (gen_rd[tag_free_rd_tag] + 1) % 4;
        if (is_stale(0, tag_free_rd_tag, gen_rd[tag_free_rd_tag])) begin
          fail($sformatf(
               "read tag %0d returned into stale generation %0d",
               tag_free_rd_tag,
               gen_rd[tag_free_rd_tag]
               ));
        end
        rd_pool.push_back(int'(tag_free_rd_tag));
      end
    end
    if (tag_free_wr_valid) begin
      h = wr_owner[tag_free_wr_tag];
      if (h == null || !h.b_done) begin
        fail($sformatf("write tag %0d freed before its B", tag_free_wr_tag));
      end else begin
        wr_owner[tag_free_wr_tag] = null;
        if ($test$plusargs("trace")) $display("[%0d] free wtag %0d", cycle, tag_free_wr_tag);
        gen_wr[tag_free_wr_tag] = (gen_wr[tag_free_wr_tag] + 1) % 4;
        if (is_stale(1, tag_free_wr_tag, gen_wr[tag_free_wr_tag])) begin
          fail($sformatf(
               "write tag %0d returned into stale generation %0d",
               tag_free_wr_tag,
               gen_wr[tag_free_wr_tag]
               ));
        end
        wr_pool.push_back(int'(tag_free_wr_tag));
      end
    end

    // timeout faults
    if (fault_valid) begin
      int found;
      found = -1;
      if (shots && int'(fault.part) == ShotPartAbandon) shots_late++;
      foreach (fault_part[i]) begin
        if (found < 0 && fault_part[i] == int'(fault.part) && fault_peer[i] == int'(fault.peer)) begin
          found = i;
        end
      end
      if (found >= 0) begin
        fault_part.delete(found);
        fault_peer.delete(found);
      end else begin
        foreach (fault_opt_part[i]) begin
          if (found < 0 && fault_opt_part[i] == int'(fault.part)
              && fault_opt_peer[i] == int'(fault.peer)) begin
            found = i;
          end
        end
        if (found >= 0) begin
          fault_opt_part.delete(found);
          fault_opt_peer.delete(found);
        end
      end
      if (fault.code != FaultTimeout || found < 0) begin
        fail($sformatf(
             "unexpected fault code %0d part %0d peer %0d", fault.code, fault.part, fault.peer));
      end
    end

    // retire finished requests, but keep a close call until its response has been sent
    for (int i = live.size() - 1; i >= 0; i--) begin
      h = live[i];
      if (h.fate == 3 && h.granted && h.rsp_due >= 0) continue;
      if ((h.rtag < 0 || (h.r_done && rd_owner[h.rtag] != h))
          && (h.wtag < 0 || (h.b_done && wr_owner[h.wtag] != h))) begin
        live.delete(i);
        reqs_done++;
      end
    end

    fab_req.r_ready <= chance(p_r_ready);
    fab_req.b_ready <= chance(p_b_ready);
  endtask

  // -------------------------------------------------------------------------
  // Run
  // -------------------------------------------------------------------------

  task automatic idle_inputs();
    cfg <= '0;
    cfg.e2e_timeout <= TimerW'(e2e_timeout);
    grant_fire <= 1'b0;
    grant <= '0;
    sess_restart_valid <= 1'b0;
    sess_restart_peer <= '0;
    abandon <= '0;
    stream_gen <= '0;
    fab_req <= '0;
    rd_alloc_valid <= 1'b0;
    rd_alloc <= '0;
    wr_alloc_valid <= 1'b0;
    wr_alloc <= '0;
    wdone_valid <= 1'b0;
    wdone_wtag <= '0;
    shaper_lerr_valid <= 1'b0;
    shaper_lerr <= '0;
    tx_lerr_valid <= 1'b0;
    tx_lerr <= '0;
    rsp_hdr_valid <= 1'b0;
    rsp_hdr <= '0;
    rsp_fend_valid <= 1'b0;
    rsp_fend_accept <= 1'b0;
    rdb_wr <= '0;
  endtask

  task automatic step();
    check_fabric();
    if (e2e_timeout != 0) check_tag_return();
    if (p_abandon > 0 || shots) check_abandon_bound();
    if (shots) begin
      check_shot_marks();
      drive_shot();
    end
    drive_abandon();
    drive_allocs();
    drive_events();
    drive_deadline();
    drive_rx();
  endtask

  function automatic bit first_half_committed();
    foreach (live[i]) begin
      if (live[i].uid < measure_beats && !live[i].committed) return 0;
    end
    return 1;
  endfunction

  task automatic run_cycle();
    @(posedge clk);
    cycle++;
    step();
  endtask

  task automatic measure_rate(int len, int addr, string label);
    int beats;
    int cycles;
    measure_len = len;
    measure_addr = addr;
    measure_first_r = -1;
    measure_last_r = -1;
    p_ar = 100;
    p_aw = 0;
    p_r_ready = 0;
    p_b_ready = 100;
    p_drop = 0;
    p_bogus = 0;
    p_lerr = 0;
    p_local_err = 0;
    wide_ids = 1;

    // Fill half the read tags with responses committed while R is held off.
    measure_beats = uid_next + NumRd / 2;
    generating = 1;
    while (uid_next < measure_beats) run_cycle();
    generating = 0;
    while (!first_half_committed()) run_cycle();
    repeat (200) run_cycle();

    // Release R while the other half is answered, so rx writes compete for the banks.
    p_r_ready  = 100;
    generating = 1;
    while (uid_next < measure_beats + NumRd / 2) run_cycle();
    generating = 0;
    repeat (5000) begin
      run_cycle();
      if (live.size() == 0) break;
    end
    beats  = beats_at_last - beats_at_first;
    cycles = measure_last_r - measure_first_r + 1;
    $display("MEASURE r_beats_per_cycle_%s=%0.3f (%0d beats in %0d cycles)", label,
             real'(beats) / real'(cycles), beats, cycles);
    if (cycles > beats + beats / 20) begin
      fail($sformatf("R rate below 95%% of line rate for %s reads", label));
    end
  endtask

  initial begin
    int seed;
    int reset_at;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", test_cycles)) test_cycles = 20000;
    p_ar = 40;
    p_aw = 30;
    p_r_ready = 70;
    p_b_ready = 70;
    p_drop = 10;
    p_bogus = 10;
    p_lerr = 8;
    p_local_err = 8;
    wide_ids = 0;
    e2e_timeout = 0;
    reset_at = -1;
    p_abandon = 0;
    abandon_aimed = 0;
    p_close = 0;
    slow_fend = 0;
    shots = 0;
    shot_count = 0;
    shot_next_peer[0] = 0;
    shot_next_peer[1] = 32;
    case (test_name)
      "random": ;
      "busy_fabric": begin
        p_r_ready = 15;
        p_b_ready = 15;
      end
      "full_rate": begin
        p_ar = 90;
        p_aw = 60;
        p_r_ready = 100;
        p_b_ready = 100;
        p_drop = 0;
        p_bogus = 0;
      end
      "errors": begin
        p_local_err = 40;
        p_lerr = 30;
        p_drop = 30;
        p_bogus = 40;
      end
      "reset":  reset_at = test_cycles / 2;
      "deadline": begin
        e2e_timeout = 1600;
        p_drop = 5;
        p_ar = 12;
        p_aw = 8;
      end
      "deadline_reset": begin
        e2e_timeout = 1600;
        p_drop = 5;
        p_ar = 12;
        p_aw = 8;
        reset_at = test_cycles / 2;
      end
      "deadline_burst": begin
        e2e_timeout = 1600;
        p_drop = 0;
        p_bogus = 0;
        p_lerr = 0;
        p_ar = 40;
        p_aw = 25;
        p_r_ready = 100;
        p_b_ready = 100;
      end
      "atomics": begin
        p_ar = 60;
        p_aw = 60;
      end
      // deadlines far off, so every SLVERR after a grant comes from an abandonment
      "abandon": begin
        e2e_timeout = 100000;
        p_abandon   = 1;
      end
      "abandon_busy": begin
        e2e_timeout = 100000;
        p_abandon   = 1;
        p_r_ready   = 20;
        p_b_ready   = 20;
      end
      "abandon_reset": begin
        e2e_timeout = 100000;
        p_abandon = 1;
        reset_at = test_cycles / 2;
      end
      // timeouts that fall just after an abandonment, before the sweep reaches their tags
      "abandon_deadline": begin
        e2e_timeout = 1600;
        p_abandon = 1;
        abandon_aimed = 1;
        p_drop = 5;
        p_ar = 15;
        p_aw = 15;
      end
      // responses that arrive around the deadline, frame ends held back
      "deadline_close": begin
        e2e_timeout = 1600;
        p_close = 35;
        slow_fend = 1;
        p_ar = 12;
        p_aw = 8;
      end
      // short deadline, grants in the cycles after a restart
      "restart_grant": begin
        e2e_timeout = 200;
        shots = 1;
        p_drop = 0;
        p_ar = 12;
        p_aw = 8;
      end
      "rate":   ;
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    idle_inputs();
    reset_model();
    cycle = 0;
    errors = 0;
    uid_next = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    if (test_name == "rate") begin
      measure_rate(0, 96, "32B");
      measure_rate(0, 64, "64B");
      measure_rate(0, 0, "128B");
      measure_rate(1, 32, "224B");
      measure_rate(1, 0, "256B");
    end else begin
      // Traffic starts in the first cycle after reset.
      generating = 1;
      for (int c = 0; c < test_cycles; c++) begin
        @(posedge clk);
        cycle++;
        step();
        if (c == reset_at) begin
          // reset in mid-traffic: everything outstanding is forgotten
          rst_n <= 1'b0;
          idle_inputs();
          repeat (3) @(posedge clk);
          reset_model();
          rst_n <= 1'b1;
          $display("[%0d] reset released", cycle);
        end
      end
      generating = 0;
      p_r_ready  = 100;
      p_b_ready  = 100;
      for (int c = 0; c < 6000 && live.size() > 0; c++) begin
        @(posedge clk);
        cycle++;
        step();
      end
      if (e2e_timeout != 0) check_marks();
      // session restarts release the tags still held for responses that never came
      draining = 1;
      for (int c = 0; c < 20000 && live.size() > 0; c++) begin
        @(posedge clk);
        cycle++;
        step();
      end
      repeat (20) begin
        @(posedge clk);
        cycle++;
        step();
      end
    end

    if (live.size() != 0) fail($sformatf("%0d requests never answered", live.size()));
    if (fault_part.size() != 0) fail($sformatf("%0d timeouts never reported", fault_part.size()));
    if (e2e_timeout != 0) begin
      $display("deadline: %0d timeouts, %0d late headers, %0d session restarts", timeouts,
               late_headers, restarts);
      $display("deadline: %0d tags finished while their next generation was stale", hold_cases);
      $display("MEASURE grant_to_timeout_r_cycles min=%0d max=%0d (timeout %0d)", timeout_min,
               timeout_max, e2e_timeout);
      if (p_close > 0) begin
        $display("deadline: %0d answers near the deadline, %0d could end either way", close_calls,
                 close_either);
        $display("deadline: %0d expired after their header matched in an accepted frame",
                 close_expired);
        if (close_either == 0) fail("no answer came near its deadline");
      end
    end
    if (p_abandon > 0) begin
      $display("abandon: %0d abandonments, %0d requests ended, %0d either way, %0d stale grants",
               abandons, abandoned_reqs, either_reqs, stale_grants);
      $display("MEASURE abandon_to_end_cycles_max=%0d (bound 1024)", abandon_end_max);
      if (abandoned_reqs == 0 || (stale_grants == 0 && !abandon_aimed)) begin
        fail("no abandonment caught a request");
      end
      if (abandon_aimed) begin
        $display("abandon: %0d requests abandoned near their deadline", near_deadline);
        if (near_deadline == 0) fail("no abandonment came near a deadline");
      end
    end
    if (shots) begin
      $display("restart_grant: %0d reads granted next to a restart, %0d expiries before the sweep",
               shot_count, shots_late);
      if (shots_late == 0) fail("no grant in the cycle after a restart expired before the sweep");
      if (shot_checks.size() != 0) fail("reads of the new stream left unchecked");
    end
    if (rd_pool.size() != NumRd || wr_pool.size() != NumWr) fail("tags missing at the end");
    $display("%s: %0d requests, %0d R beats, %0d B", test_name, reqs_done, r_beats_total, b_total);
    $display("MEASURE fend_to_r_valid_cycles_min=%0d", fend_to_r_min);
    if (errors == 0) $display("PASS %s", test_name);
    else $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
