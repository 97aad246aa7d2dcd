// Reference model, scoreboard and state shared by the testbench models

class tb_env;

  // time and errors
  longint unsigned cycle;
  int errors;
  int serial;

  // tables as programmed by the test
  fab_win_t fab_win[NumNodes][FabWindows];
  guard_win_t guard_row[NumNodes][MaxParts][GuardWindows];

  // predicted and actual HBM contents (written bytes only)
  byte unsigned ref_mem[NumNodes][longint unsigned];
  byte unsigned hbm_mem[NumNodes][longint unsigned];

  // stimulus queues read by the fabric BFMs
  tb_txn aw_q[NumNodes][$];
  tb_txn ar_q[NumNodes][$];

  // expected responses per node and AXI ID, in acceptance order
  tb_txn exp_r[NumNodes][int][$];
  tb_txn exp_b[NumNodes][int][$];
  tb_txn open_rd[NumNodes][$];
  int open_count[NumNodes];
  int presented[NumNodes];
  int open_rd_part[NumNodes][MaxParts];
  int open_wr_part[NumNodes][MaxParts];
  int open_atomic_id[NumNodes][int];
  int open_any_id[NumNodes][int];
  int r_burst_id[NumNodes];
  tb_txn decerr_log[NumNodes][$];

  // writes and atomics awaiting execution at each target, per initiator {source peer, partition}
  tb_txn exec_q[NumNodes][int][$];
  int count_exec[NumNodes];

  // HBM bytes whose final value is left open (failed or racing writes)
  bit loose[NumNodes][longint unsigned];

  // per-partition caps kept by the fabric masters (-1: the master's default)
  int part_rd_cap[NumNodes][MaxParts];
  int part_wr_cap[NumNodes][MaxParts];

  // requests to or from a node in this state may end with SLVERR
  bit loss_ok[NumNodes];
  int count_allowed_fail;

  // deadline a test has set at a node (0: requests there are never expected to time out)
  int e2e_cycles[NumNodes];
  int count_timed_out;

  // a guard row being replaced: the old one holds until GUARD_COMMIT.BUSY clears
  guard_win_t guard_old[NumNodes][MaxParts][GuardWindows];
  bit guard_moving[NumNodes][MaxParts];
  // the row being written, which can take effect before the test has committed it
  guard_win_t guard_new[NumNodes][MaxParts][GuardWindows];
  bit guard_staged[NumNodes][MaxParts];

  // source ACL rows as committed by the test
  bit acl_set[NumNodes][MaxParts];
  logic [MaxPeers-1:0] acl_read[NumNodes][MaxParts];
  logic [MaxPeers-1:0] acl_write[NumNodes][MaxParts];
  logic [MaxPeers-1:0] acl_atomic[NumNodes][MaxParts];
  tb_txn acl_log[NumNodes][$];

  // transfers offered in the first cycle after a node's reset ends
  tb_txn first_ar[NumNodes][$];
  tb_txn first_aw[NumNodes][$];
  bit first_rx[NumNodes];
  bit first_hbm[NumNodes];
  int count_stray_taken[NumNodes];

  // frames between MAC models and the switch
  tb_frame net_tx[NumNodes][$];
  tb_frame net_rx[NumNodes][$];
  bit node_in_reset[NumNodes];

  // statistics
  int count_done[NumNodes];
  int count_resp[4];
  int count_hbm_rd[NumNodes];
  int count_hbm_wr[NumNodes];
  int count_frames_tx[NumNodes];
  int count_frames_dropped;
  int count_frames_corrupted;
  int count_frames_truncated;

  // switch knobs, per mille
  int sw_drop;
  int sw_corrupt;
  int sw_truncate;
  int sw_latency;
  int sw_delay;
  int sw_ack_delay;
  int sw_ctrl_drop;

  // targeted fault on the next request frames that match: bad FCS after a stall, or a cut
  // inside a write element
  int fault_bad_reads;
  int fault_cut_writes;
  int fault_stall;
  int count_targeted;
  longint unsigned targeted_first[$];
  longint unsigned targeted_last[$];
  int targeted_node[$];

  // port events logged for latency measurement
  longint unsigned log_tx_start[NumNodes][$];
  fclass_e log_tx_class[NumNodes][$];
  longint unsigned log_rx_first[NumNodes][$];
  longint unsigned log_rx_last[NumNodes][$];
  fclass_e log_rx_class[NumNodes][$];
  bit log_rx_bad[NumNodes][$];
  longint unsigned log_hbm_ar[NumNodes][$];
  longint unsigned log_hbm_aw[NumNodes][$];
  longint unsigned log_fab_ar[NumNodes][$];

  // HBM accesses that a test makes slow: the next reads or writes accepted answer late
  int hbm_slow_rd[NumNodes];
  int hbm_slow_wr[NumNodes];
  int hbm_slow_cycles[NumNodes];
  // cycles an HBM model held ARREADY low for a read ID that has a read outstanding
  int hbm_id_held[NumNodes];

  // switch paths for single tests: cut paths, control frames to drop, request frames to hold
  // until released, control frames to deliver once more after a delay
  bit sw_cut[NumNodes][NumNodes];
  int sw_ctrl_drop_next[NumNodes][NumNodes];
  int sw_hold_req[NumNodes][NumNodes];
  int sw_dup_ctrl[NumNodes][NumNodes];
  int sw_dup_delay;
  tb_frame held_frames[$];
  tb_frame late_frames[$];
  int count_cut;

  // Frames for the peer model (peer_rx), either addressed to a peer number that no node has
  // (peer_emulated) or diverted from the node they are addressed to (sw_divert). The switch also
  // cuts frames inside the last slot of an element of one kind while the FCS stays good.
  bit sw_divert[NumNodes][NumNodes];
  bit peer_emulated[MaxPeers];
  tb_frame peer_rx[MaxPeers][$];
  int sw_short[NumNodes][NumNodes];
  int sw_short_kind;
  int sw_short_keep;
  int count_short;

  // per-access stage times for the rate tests
  tb_stages stages;

  // request elements on the wire, first transmissions only, while logging is on
  bit wire_log_on;
  tb_wire_elem wire_req[NumNodes][$];
  int wire_next_seq[NumNodes][NumNodes];
  // response elements on the wire, first transmissions only, while logging is on
  int wire_next_rsp_seq[NumNodes][NumNodes];
  logic [2*SessW-1:0] wire_rsp_sess[NumNodes][NumNodes];
  bit wire_rsp_seen[NumNodes][NumNodes];
  longint unsigned wire_rsp_cycle[NumNodes][$];
  int wire_rsp_dst[NumNodes][$];
  logic [2*SessW-1:0] wire_sess[NumNodes][NumNodes];
  bit wire_sess_seen[NumNodes][NumNodes];
  int count_replayed[NumNodes];
  int count_busy_sent[NumNodes][NumNodes];
  int count_nak_sent[NumNodes][NumNodes];
  int count_rsp_nak_sent[NumNodes][NumNodes];
  int count_ctrl_sent[NumNodes][NumNodes];
  tb_wire_frame wire_frames[NumNodes][$];
  // every frame a node's MAC RX delivered while logging is on, with its first and last beat
  tb_wire_frame wire_rx[NumNodes][$];

  // checks of slot 0 and element header CRCs on every frame sent, and a MAC TX that takes a beat
  // every cycle
  bit crc_check_on;
  int count_crc_bad;
  bit mac_tx_ready_all[NumNodes];

  // status with which a node's HBM answers every access of a partition (0: OKAY, as modelled);
  // only the peer model serves it
  int hbm_err_status[NumNodes][MaxParts];

  // HBM accesses held back until a release cycle that the test sets later (0: not yet)
  int hbm_hold_rd[NumNodes];
  int hbm_hold_wr[NumNodes];
  longint unsigned hbm_release[NumNodes];

  // Abandonment model. Requests from node a to node b belong to numbered sessions of the pair
  // (pair_epoch[a][b]). While an abandonment is under way (pair_open), a request accepted may
  // fall on either side of it; the pair settles once the wire shows both nodes echoing each
  // other's current session, and every older request must then end within AbandonEndCycles.
  int pair_epoch[NumNodes][NumNodes];
  bit pair_open[NumNodes][NumNodes];
  int pair_settled[NumNodes][NumNodes];
  longint unsigned pair_settle_cycle[NumNodes][NumNodes];
  longint unsigned restart_asked[NumNodes][NumNodes];
  logic [SessW-1:0] trig_src[NumNodes][NumNodes];
  int count_settled[NumNodes][NumNodes];
  int abandon_slack;
  longint signed abandon_worst;
  int due_from[$];
  int due_to[$];
  int due_epoch[$];
  longint unsigned due_cycle[$];

  // sessions on the wire, per sender and destination, and the restart count advances seen
  bit sess_seen[NumNodes][NumNodes];
  logic [SessW-1:0] sess_src[NumNodes][NumNodes];
  logic [SessW-1:0] sess_echo[NumNodes][NumNodes];
  bit sess_echo_valid[NumNodes][NumNodes];
  longint unsigned sess_change_cycle[NumNodes][NumNodes];
  longint unsigned sess_frame_cycle[NumNodes][NumNodes];
  int count_advances[NumNodes][NumNodes];
  longint signed advance_min_gap[NumNodes][NumNodes];
  // a restart count may advance at most once per this many cycles (0: not checked)
  int advance_spacing[NumNodes];
  bit sess_trace;

  // every write and atomic predicted OKAY, per target and initiator, for the final replay
  tb_txn wr_log[NumNodes][int][$];

  // request frames that the switch delivers a second time, per mille, after up to sw_dup_delay
  // cycles, and the cycle each copy's last beat reached its node
  int sw_dup_req[NumNodes][NumNodes];
  // request frames that the switch loses on one path, per mille
  int sw_drop_req[NumNodes][NumNodes];
  // response frames that the switch loses on one path, per mille
  int sw_drop_rsp[NumNodes][NumNodes];
  longint unsigned copy_end[NumNodes][$];
  int copy_src[NumNodes][$];

  // Replayed data frames against their first copy. A replay of frame n in one session is frame n
  // again, so everything after slot 0 must match. Per class: replays compared, and those of them
  // with a beat that carries two or more element headers.
  bit replay_copy_on;
  byte unsigned first_copy[string][$];
  int count_copy_checked[2];
  int count_copy_packed[2];

  function new();
    errors = 0;
    serial = 0;
    sw_latency = 16;
    abandon_slack = 256;
    sess_trace = $test$plusargs("sess_trace");
    abandon_worst = -1;
    stages = new();
    for (int a = 0; a < NumNodes; a++) begin
      for (int b = 0; b < NumNodes; b++) advance_min_gap[a][b] = -1;
    end
    for (int n = 0; n < NumNodes; n++) begin
      for (int w = 0; w < FabWindows; w++) fab_win[n][w] = '0;
      for (int p = 0; p < MaxParts; p++) begin
        for (int w = 0; w < GuardWindows; w++) guard_row[n][p][w] = '0;
        open_rd_part[n][p] = 0;
        open_wr_part[n][p] = 0;
        part_rd_cap[n][p] = -1;
        part_wr_cap[n][p] = -1;
      end
      open_count[n] = 0;
      presented[n] = 0;
      count_done[n] = 0;
      r_burst_id[n] = -1;
    end
  endfunction

  function void error(string msg, bit always_print = 0);
    errors++;
    if (errors <= MaxErrorLines || always_print) $display("ERROR [%0d] %s", cycle, msg);
  endfunction

  // A missed rate target names its MEASURE figure, so that a known issue can waive that figure
  // and nothing else. Every miss is printed.
  function void rate_miss(string figure, string msg);
    error($sformatf("rate miss %s: %s", figure, msg), 1);
  endfunction

  function void note(string msg);
    $display("NOTE  [%0d] %s", cycle, msg);
  endfunction

  // -----------------------------------------------------------------------
  // Prediction
  // -----------------------------------------------------------------------

  // fabric window lookup, lowest index wins
  function bit fab_lookup(int node, longint unsigned addr, output int peer,
                          output longint unsigned remote);
    for (int w = 0; w < FabWindows; w++) begin
      fab_win_t win = fab_win[node][w];
      longint unsigned page = addr >> WinShift;
      if (win.valid && page >= win.base && page <= win.limit) begin
        peer = win.peer;
        remote = ((longint'(win.remote) << WinShift) + (addr - (longint'(win.base) << WinShift)))
            & 40'hFF_FFFF_FFFF;
        return 1;
      end
    end
    return 0;
  endfunction

  // guard check at the target; returns the relocated HBM address of lo
  function bit guard_check(int target, int part, txn_kind_e kind, longint unsigned lo,
                           longint unsigned hi, output longint unsigned hbm_lo);
    for (int w = 0; w < GuardWindows; w++) begin
      guard_win_t win = guard_row[target][part][w];
      bit permit;
      permit = (kind == KindRead) ? win.perm_read :
          (kind == KindWrite) ? win.perm_write : win.perm_atomic;
      if (win.valid && permit && (lo >> WinShift) >= win.base && (hi >> WinShift) <= win.limit
          && (hi >> WinShift) >= (lo >> WinShift)) begin
        hbm_lo = ((longint'(win.reloc) << WinShift) + (lo - (longint'(win.base) << WinShift)))
            & 40'hFF_FFFF_FFFF;
        return 1;
      end
    end
    return 0;
  endfunction

  function bit guard_check_old(int target, int part, txn_kind_e kind, longint unsigned lo,
                               longint unsigned hi, output longint unsigned hbm_lo);
    guard_win_t saved[GuardWindows];
    bit ok;
    for (int w = 0; w < GuardWindows; w++) begin
      saved[w] = guard_row[target][part][w];
      guard_row[target][part][w] = guard_old[target][part][w];
    end
    ok = guard_check(target, part, kind, lo, hi, hbm_lo);
    for (int w = 0; w < GuardWindows; w++) guard_row[target][part][w] = saved[w];
    return ok;
  endfunction

  function bit guard_check_new(int target, int part, txn_kind_e kind, longint unsigned lo,
                               longint unsigned hi, output longint unsigned hbm_lo);
    guard_win_t saved[GuardWindows];
    bit ok;
    if (!guard_staged[target][part]) return 0;
    for (int w = 0; w < GuardWindows; w++) begin
      saved[w] = guard_row[target][part][w];
      guard_row[target][part][w] = guard_new[target][part][w];
    end
    ok = guard_check(target, part, kind, lo, hi, hbm_lo);
    for (int w = 0; w < GuardWindows; w++) guard_row[target][part][w] = saved[w];
    return ok;
  endfunction

  function bit acl_allows(int node, int part, int peer, txn_kind_e kind);
    if (!acl_set[node][part]) return 1;
    case (kind)
      KindRead: return acl_read[node][part][peer];
      KindWrite: return acl_write[node][part][peer];
      default: return acl_atomic[node][part][peer];
    endcase
  endfunction

  function byte unsigned ref_read(int target, longint unsigned addr);
    if (ref_mem[target].exists(addr)) return ref_mem[target][addr];
    return hbm_init_byte(target, addr);
  endfunction

  // status and mapping of a request, before its data
  function void log_decerr(tb_txn t);
    if (t.exp_resp == RespDecErr && t.target < 0) decerr_log[t.node].push_back(t);
  endfunction

  // Burst forms the fabric port takes. Reads and writes: INCR inside one 256-byte block, FIXED of
  // one beat, and WRAP of 2, 4, 8 or 16 beats that starts aligned to its size and covers at most
  // 256 bytes. Atomics: AtomicStore, AtomicLoad, AtomicSwap or AtomicCompare, one beat of 1 to 32
  // bytes aligned to its size (AtomicCompare 2 to 32 bytes aligned to half its size), any burst
  // type but the reserved one. Everything else is refused with SLVERR.
  function bit form_accepted(tb_txn t);
    longint unsigned lo;
    longint unsigned hi;
    int bytes = 1 << t.size;
    burst_range(t.addr, t.len, t.size, t.burst, lo, hi);
    if ((lo >> 8) != (hi >> 8)) return 0;
    if (t.kind == KindAtomic) begin
      if (t.atop[5:4] != AtopStore && t.atop[5:4] != AtopLoad && t.atop != AtopSwap
          && t.atop != AtopCompare) begin
        return 0;
      end
      if (t.burst == 2'b11) return 0;
      if (t.len != 0 || t.size > 5) return 0;
      if (t.atop == AtopCompare) return t.size != 0 && t.addr % (bytes / 2) == 0;
      return t.addr % bytes == 0;
    end
    case (t.burst)
      BurstFixed: return t.len == 0;
      BurstIncr: return 1;
      BurstWrap: return wrap_legal(t.addr, t.len, t.size) && bytes * (t.len + 1) <= BlockBytes;
      default: return 0;
    endcase
  endfunction

  function void predict_route(tb_txn t);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned remote_lo;
    longint unsigned hbm_lo;
    int peer;
    t.target = -1;
    if (!fab_lookup(t.node, t.addr, peer, remote_lo)) begin
      t.exp_resp = RespDecErr;
      return;
    end
    if (!form_accepted(t)) begin
      t.exp_resp = RespSlvErr;
      return;
    end
    // an accepted form stays in the page of its start, so lo maps through the same window
    burst_range(t.addr, t.len, t.size, t.burst, lo, hi);
    remote_lo -= t.addr - lo;
    if (!acl_allows(t.node, t.part, peer, t.kind)) begin
      t.exp_resp = RespSlvErr;
      t.exec_addr = remote_lo;
      acl_log[t.node].push_back(t);
      return;
    end
    t.target = peer;
    if (loss_ok[peer] || loss_ok[t.node]) t.may_fail = 1;
    stamp_epoch(t);
    // while a row is being staged and committed, a request may meet either row
    if (guard_moving[peer][t.part]) begin
      // a window that the new row adds may already be in force; tests keep its relocation
      if (!guard_check_old(peer, t.part, t.kind, remote_lo, remote_lo + (hi - lo), hbm_lo)
          && !guard_check(peer, t.part, t.kind, remote_lo, remote_lo + (hi - lo), hbm_lo)
          && !guard_check_new(peer, t.part, t.kind, remote_lo, remote_lo + (hi - lo), hbm_lo)) begin
        t.exp_resp = RespSlvErr;
        return;
      end
      t.may_fail = 1;
    end else if (!guard_check(peer, t.part, t.kind, remote_lo, remote_lo + (hi - lo), hbm_lo)) begin
      t.exp_resp = RespSlvErr;
      return;
    end
    if (hbm_err_status[peer][t.part] != 0) begin
      t.exp_resp = 2'(hbm_err_status[peer][t.part]);
      return;
    end
    t.exp_resp = RespOkay;
    t.hbm_lo   = hbm_lo;
    t.hbm_hi   = hbm_lo + (hi - lo);
  endfunction

  function longint unsigned hbm_of(tb_txn t, longint unsigned fab_addr);
    longint unsigned lo;
    longint unsigned hi;
    burst_range(t.addr, t.len, t.size, t.burst, lo, hi);
    return t.hbm_lo + (fab_addr - lo);
  endfunction

  // a younger write may pass an open read of the same initiator: allow its bytes too
  function void add_alternatives(tb_txn w, longint unsigned addr, byte unsigned value);
    for (int i = 0; i < open_rd[w.node].size(); i++) begin
      tb_txn r = open_rd[w.node][i];
      if (r.exp_resp != RespOkay || r.target != w.target || r.part != w.part) continue;
      if (addr < r.hbm_lo || addr > r.hbm_hi) continue;
      foreach (r.byte_hbm[key]) begin
        if (r.byte_hbm[key] == addr) begin
          byte unsigned values[$];
          if (r.alt_byte.exists(key)) values = r.alt_byte[key];
          values.push_back(value);
          r.alt_byte[key] = values;
        end
      end
    end
  endfunction

  // AW handshake: apply the write to the reference memory in acceptance order
  function void on_aw(tb_txn t);
    presented[t.node]--;
    t.accept_cycle = cycle;
    predict_route(t);
    log_decerr(t);
    stage_accept(t);
    t.exp_rdata = (t.kind == KindAtomic) && atop_returns_data(t.atop);
    if (t.exp_resp == RespOkay) expect_exec(t);
    if (t.exp_resp == RespOkay && t.race) begin
      foreach (t.exec_bytes[addr]) loose[t.target][addr] = 1;
    end else if (t.exp_resp == RespOkay) begin
      // A write that must execute settles its bytes: an older write of the same initiator
      // that may have failed either ran before it or never runs.
      if (!t.may_fail && t.kind == KindWrite) foreach (t.exec_bytes[addr]) loose[t.target].delete(addr);
      if (t.kind == KindWrite) begin
        for (int b = 0; b < t.beats(); b++) begin
          longint unsigned first;
          int count;
          beat_span(t.addr, t.len, t.size, t.burst, b, first, count);
          for (int k = 0; k < count; k++) begin
            int lane = int'((first + k) % LineBytes);
            if (t.wstrb[b][lane]) begin
              longint unsigned hbm = hbm_of(t, first + k);
              byte unsigned value = t.wdata[b][lane*8+:8];
              ref_mem[t.target][hbm] = value;
              add_alternatives(t, hbm, value);
            end
          end
        end
      end else begin
        longint unsigned first;
        int count;
        byte unsigned old[];
        byte unsigned result[];
        atomic_span(t.atop, t.size, t.addr, first, count);
        old = new[count];
        for (int k = 0; k < count; k++) old[k] = ref_read(t.target, hbm_of(t, first + k));
        atomic_compute(t.atop, t.size, first, t.wdata[0], old, result);
        // An atomic that meets an open byte cannot be predicted: its result and returned old
        // value are left open too.
        for (int k = 0; k < count; k++) if (loose[t.target].exists(hbm_of(t, first + k))) t.race = 1;
        for (int k = 0; k < count; k++) begin
          longint unsigned hbm = hbm_of(t, first + k);
          ref_mem[t.target][hbm] = result[k];
          add_alternatives(t, hbm, result[k]);
          t.exp_byte[int'((first+k)%LineBytes)] = old[k];
          t.byte_hbm[int'((first+k)%LineBytes)] = hbm;
          if (t.race) loose[t.target][hbm] = 1;
        end
      end
      if (t.may_fail) foreach (t.exec_bytes[addr]) loose[t.target][addr] = 1;
    end
    exp_b[t.node][t.id].push_back(t);
    t.outstanding_wr = 1;
    if (t.exp_rdata) begin
      exp_r[t.node][t.id].push_back(t);
      t.outstanding_rd = 1;
      open_rd_part[t.node][t.part]++;
    end
    open_wr_part[t.node][t.part]++;
    open_count[t.node]++;
    if (t.kind == KindAtomic) open_atomic_id[t.node][t.id] = 1;
    open_any_id[t.node][t.id] = open_any_id[t.node].exists(t.id) ? open_any_id[t.node][t.id] + 1 :
        1;
  endfunction

  // AR handshake: take the expected data from the reference memory now
  function void on_ar(tb_txn t);
    presented[t.node]--;
    t.accept_cycle = cycle;
    log_fab_ar[t.node].push_back(cycle);
    predict_route(t);
    log_decerr(t);
    stage_accept(t);
    t.exp_rdata = 1;
    if (t.exp_resp == RespOkay) begin
      for (int b = 0; b < t.beats(); b++) begin
        longint unsigned first;
        int count;
        beat_span(t.addr, t.len, t.size, t.burst, b, first, count);
        for (int k = 0; k < count; k++) begin
          int key = b * LineBytes + int'((first + k) % LineBytes);
          longint unsigned hbm = hbm_of(t, first + k);
          t.exp_byte[key] = ref_read(t.target, hbm);
          t.byte_hbm[key] = hbm;
          if (loose[t.target].exists(hbm)) t.open_byte[key] = 1;
        end
      end
      open_rd[t.node].push_back(t);
    end
    exp_r[t.node][t.id].push_back(t);
    t.outstanding_rd = 1;
    open_rd_part[t.node][t.part]++;
    open_count[t.node]++;
    open_any_id[t.node][t.id] = open_any_id[t.node].exists(t.id) ? open_any_id[t.node][t.id] + 1 :
        1;
  endfunction

  // the remote first byte that the access's element will carry
  function void stage_accept(tb_txn t);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned remote;
    int peer;
    if (!stages.armed || t.exp_resp != RespOkay) return;
    burst_range(t.addr, t.len, t.size, t.burst, lo, hi);
    if (fab_lookup(t.node, lo, peer, remote)) stages.on_accept(t, remote, cycle);
  endfunction

  // strobed bytes a write or atomic must leave at HBM, queued per initiator in send order
  function void expect_exec(tb_txn t);
    int key = t.node * MaxParts + int'(t.part);
    if (t.kind == KindWrite) begin
      for (int b = 0; b < t.beats(); b++) begin
        longint unsigned first;
        int count;
        beat_span(t.addr, t.len, t.size, t.burst, b, first, count);
        for (int k = 0; k < count; k++) begin
          int lane = int'((first + k) % LineBytes);
          if (t.wstrb[b][lane]) t.exec_bytes[hbm_of(t, first + k)] = t.wdata[b][lane*8+:8];
        end
      end
    end else begin
      for (int lane = 0; lane < LineBytes; lane++) begin
        longint unsigned fab = (longint'(t.addr) & ~longint'(LineBytes - 1)) + lane;
        if (t.wstrb[0][lane]) t.exec_bytes[hbm_of(t, fab)] = t.wdata[0][lane*8+:8];
      end
    end
    t.exec_addr = hbm_of(t, t.addr);
    exec_q[t.target][key].push_back(t);
    wr_log[t.target][key].push_back(t);
  endfunction

  // An expected execution, and its write-log entry, for requests that a test or the peer model
  // builds itself. Verilator reads a queue inside an associative array through another class
  // handle as constant, so the push must happen in a method of this class.
  function void push_exec(int node, int key, tb_txn t, bit logged = 1'b1);
    exec_q[node][key].push_back(t);
    if (logged) wr_log[node][key].push_back(t);
  endfunction

  function bit exec_optional(tb_txn t);
    return t.may_fail || t.abandoned || t.exec_bytes.size() == 0;
  endfunction

  function bit exec_matches(tb_txn t, logic [5:0] atop, longint unsigned addr, int size,
                            byte unsigned bytes[longint unsigned], logic [DataW-1:0] beat);
    if (t.kind == KindAtomic) begin
      // an atomic leaves at the relocated block plus its first byte, with its own AWSIZE
      if (atop != t.atop || addr != t.exec_addr || size != t.size) return 0;
      foreach (t.exec_bytes[a]) begin
        if (beat[(a%LineBytes)*8+:8] != t.exec_bytes[a]) return 0;
      end
      return 1;
    end
    if (atop != 0 || bytes.size() != t.exec_bytes.size()) return 0;
    foreach (bytes[a]) begin
      if (!t.exec_bytes.exists(a) || t.exec_bytes[a] != bytes[a]) return 0;
    end
    return 1;
  endfunction

  // one write or atomic executed by an HBM model: it must be the oldest one of its initiator
  // still due, and no write may execute twice
  function void on_hbm_exec(int node, logic [HbmUserW-1:0] user, logic [5:0] atop,
                            longint unsigned addr, int size, byte unsigned bytes[longint unsigned],
                            logic [DataW-1:0] beat);
    int key = int'(user);
    int found = -1;
    count_exec[node]++;
    if (atop == 0 && bytes.size() == 0) return;
    if (exec_q[node].exists(key)) begin
      for (int i = 0; i < exec_q[node][key].size(); i++) begin
        if (exec_matches(exec_q[node][key][i], atop, addr, size, bytes, beat)) begin
          found = i;
          break;
        end
      end
    end
    if (found < 0) begin
      error($sformatf(
            "node%0d HBM %s (atop %02h, size %0d) at %010h from peer %0d partition %0d matches no write due: executed twice or never sent",
            node, atop != 0 ? "atomic" : "write", atop, size, addr, user[HbmUserW-1:PartW],
            user[PartW-1:0]));
      return;
    end
    for (int i = 0; i < found; i++) begin
      tb_txn skipped = exec_q[node][key][i];
      if (!exec_optional(skipped)) begin
        error($sformatf("node%0d HBM executed a write of peer %0d partition %0d ahead of %s",
                        node, user[HbmUserW-1:PartW], user[PartW-1:0], skipped.describe()));
      end else if (skipped.at_risk && exec_q[node][key][found].epoch_max <= skipped.epoch_min) begin
        // the writes of one session that execute must be a first part of them
        error($sformatf("node%0d HBM executed %s of the session of %s, which never executed",
                        node, exec_q[node][key][found].describe(), skipped.describe()));
      end
    end
    if (exec_q[node][key][found].no_exec_after != 0
        && cycle >= exec_q[node][key][found].no_exec_after) begin
      error($sformatf("node%0d HBM executed %s from a frame that had to be dropped", node,
                      exec_q[node][key][found].describe()));
    end
    exec_q[node][key][found].exec_count++;
    for (int i = 0; i <= found; i++) void'(exec_q[node][key].pop_front());
  endfunction

  function void mark_loose(tb_txn t);
    if (t.target < 0 || t.exp_resp != RespOkay) return;
    foreach (t.exec_bytes[addr]) loose[t.target][addr] = 1;
  endfunction

  // an SLVERR where OKAY was predicted, allowed for this request
  function bit allowed_fail(tb_txn t, logic [1:0] resp);
    if (!(resp == RespSlvErr && t.exp_resp == RespOkay)) return 0;
    // with a short deadline, a request answered a deadline or more after acceptance may
    // have timed out; its later beats then follow its first
    if (!t.may_fail && e2e_cycles[t.node] != 0 && cycle - t.accept_cycle >= e2e_cycles[t.node]) begin
      t.may_fail = 1;
      count_timed_out++;
    end
    if (!t.may_fail) return 0;
    count_allowed_fail++;
    mark_loose(t);
    return 1;
  endfunction

  // the node was reset: its own open requests are gone, and what they wrote is left open
  function void abandon_node(int node);
    tb_txn gone[$];
    int id;
    if (exp_r[node].first(id)) begin
      do for (int i = 0; i < exp_r[node][id].size(); i++) gone.push_back(exp_r[node][id][i]); while (exp_r[node].next(id));
    end
    if (exp_b[node].first(id)) begin
      do for (int i = 0; i < exp_b[node][id].size(); i++) gone.push_back(exp_b[node][id][i]); while (exp_b[node].next(id));
    end
    for (int peer = 0; peer < NumNodes; peer++) begin
      if (peer != node) pair_trigger(node, peer, 1);
    end
    foreach (gone[i]) begin
      tb_txn t = gone[i];
      if (t.abandoned) continue;
      t.abandoned = 1;
      mark_loose(t);
      t.outstanding_rd = 0;
      t.outstanding_wr = 0;
      retire(t);
    end
    exp_r[node].delete();
    exp_b[node].delete();
    aw_q[node].delete();
    ar_q[node].delete();
    r_burst_id[node] = -1;
    decerr_log[node].delete();
    acl_log[node].delete();
    for (int w = 0; w < FabWindows; w++) fab_win[node][w] = '0;
    for (int p = 0; p < MaxParts; p++) begin
      acl_set[node][p] = 0;
      guard_moving[node][p] = 0;
      guard_staged[node][p] = 0;
    end
  endfunction

  // requests to the node that are still open may now end with SLVERR
  function void open_to_failure(int target);
    for (int n = 0; n < NumNodes; n++) begin
      int id;
      if (exp_r[n].first(id)) begin
        do for (int i = 0; i < exp_r[n][id].size(); i++) if (exp_r[n][id][i].target == target) begin
          exp_r[n][id][i].may_fail = 1;
          mark_loose(exp_r[n][id][i]);
        end while (exp_r[n].next(id));
      end
      if (exp_b[n].first(id)) begin
        do for (int i = 0; i < exp_b[n][id].size(); i++) if (exp_b[n][id][i].target == target) begin
          exp_b[n][id][i].may_fail = 1;
          mark_loose(exp_b[n][id][i]);
        end while (exp_b[n].next(id));
      end
    end
  endfunction

  function void retire(tb_txn t);
    if (t.outstanding_rd || t.outstanding_wr) return;
    t.done_cycle = cycle;
    open_count[t.node]--;
    count_done[t.node]++;
    count_resp[t.exp_resp]++;
    if (t.kind != KindRead) open_wr_part[t.node][t.part]--;
    if (t.kind == KindRead || t.exp_rdata) open_rd_part[t.node][t.part]--;
    if (t.kind == KindAtomic) open_atomic_id[t.node].delete(t.id);
    open_any_id[t.node][t.id]--;
    if (open_any_id[t.node][t.id] == 0) open_any_id[t.node].delete(t.id);
    for (int i = 0; i < open_rd[t.node].size(); i++) begin
      if (open_rd[t.node][i] == t) begin
        open_rd[t.node].delete(i);
        break;
      end
    end
  endfunction

  // -----------------------------------------------------------------------
  // Abandonment
  // -----------------------------------------------------------------------

  function void stamp_epoch(tb_txn t);
    int a = t.node;
    int b = t.target;
    if (pair_open[a][b]) begin
      t.epoch_min = pair_epoch[a][b] - 1;
      t.epoch_max = pair_epoch[a][b] + 1;
      t.may_fail = 1;
      t.at_risk = 1;
    end else begin
      t.epoch_min = pair_epoch[a][b];
      t.epoch_max = pair_epoch[a][b];
    end
  endfunction

  // requests of node a to node b still open, both channels
  function void open_requests(int a, int b, ref tb_txn list[$]);
    int id;
    if (exp_r[a].first(id)) begin
      do begin
        for (int i = 0; i < exp_r[a][id].size(); i++) begin
          if (exp_r[a][id][i].target == b) list.push_back(exp_r[a][id][i]);
        end
      end while (exp_r[a].next(id));
    end
    if (exp_b[a].first(id)) begin
      do begin
        for (int i = 0; i < exp_b[a][id].size(); i++) begin
          // a data-returning atomic with its R still due is on the list already
          if (exp_b[a][id][i].exp_rdata && exp_b[a][id][i].outstanding_rd) continue;
          if (exp_b[a][id][i].target == b) list.push_back(exp_b[a][id][i]);
        end
      end while (exp_b[a].next(id));
    end
  endfunction

  function void open_pair(int a, int b);
    tb_txn list[$];
    if (pair_open[a][b]) return;
    pair_open[a][b] = 1;
    pair_epoch[a][b]++;
    open_requests(a, b, list);
    foreach (list[i]) begin
      list[i].may_fail = 1;
      list[i].at_risk = 1;
      mark_loose(list[i]);
    end
  endfunction

  // Node a starts a new session with b: a reset of a (fresh, its older requests are gone), a
  // restart command at a for b, or a cut path that will make a mark b down. Both directions
  // of the pair are affected, because b abandons its streams when it records a's new session.
  function void pair_trigger(int a, int b, bit fresh);
    // a reset takes effect at once; a restart may wait for the spacing of its restart count
    restart_asked[a][b] = fresh ? 0 : cycle;
    if (!pair_open[a][b] && !pair_open[b][a]) begin
      trig_src[a][b] = sess_src[a][b];
      trig_src[b][a] = sess_src[b][a];
    end
    open_pair(b, a);
    if (fresh) begin
      pair_open[a][b] = 0;
      pair_epoch[a][b] += 2;
      pair_settled[a][b] = pair_epoch[a][b];
      pair_settle_cycle[a][b] = cycle;
    end else begin
      open_pair(a, b);
    end
  endfunction

  function void settle(int a, int b);
    if (!pair_open[a][b]) return;
    pair_open[a][b] = 0;
    pair_epoch[a][b]++;
    pair_settled[a][b] = pair_epoch[a][b];
    pair_settle_cycle[a][b] = cycle;
    count_settled[a][b]++;
    due_from.push_back(a);
    due_to.push_back(b);
    due_epoch.push_back(pair_settled[a][b]);
    due_cycle.push_back(cycle + AbandonEndCycles + abandon_slack);
  endfunction

  // A restart asked for takes effect within an interval of the last advance, and we allow two.
  // The wire shows the new session only in the next frame the node sends that peer, which for a
  // pair out of session is a probe up to two intervals later. The session we settle on must
  // therefore come from a frame sent after that time, or we would settle on one that the node
  // has already abandoned.
  function bit restart_due(int a, int b);
    longint unsigned hold = 2 * longint'(advance_spacing[a] != 0 ? advance_spacing[a] : 2048) + 256;
    if (restart_asked[a][b] == 0) return 0;
    return cycle < restart_asked[a][b] + hold || sess_frame_cycle[a][b] < restart_asked[a][b] + hold;
  endfunction

  // both nodes echo each other's current session, which differs from the one before the
  // trigger, and no restart asked for is still to come
  function void try_settle(int a, int b);
    if (!pair_open[a][b] && !pair_open[b][a]) return;
    if (!sess_seen[a][b] || !sess_seen[b][a]) return;
    if (!sess_echo_valid[a][b] || !sess_echo_valid[b][a]) return;
    if (sess_echo[a][b] != sess_src[b][a] || sess_echo[b][a] != sess_src[a][b]) return;
    if (sess_src[a][b] == trig_src[a][b] && sess_src[b][a] == trig_src[b][a]) return;
    if (restart_due(a, b) || restart_due(b, a)) return;
    note($sformatf("node%0d and node%0d echo each other's new sessions", a, b));
    settle(a, b);
    settle(b, a);
  endfunction

  function void track_session(int node, int dst, link_hdr_t link);
    if (sess_trace && (!sess_seen[node][dst] || link.src_sess != sess_src[node][dst]
        || link.echo_sess != sess_echo[node][dst] || link.echo_valid != sess_echo_valid[node][dst])) begin
      note($sformatf("node%0d to node%0d %s src=%07h echo=%07h%s ask=%0d", node, dst,
                     link.fclass.name(), link.src_sess, link.echo_sess,
                     link.echo_valid ? "" : " (none)", link.ask));
    end
    if (sess_seen[node][dst] && link.src_sess != sess_src[node][dst]) begin
      // the restart count of one incarnation advances at most once per spacing interval
      if (link.src_sess[SessW-1-:IncW] == sess_src[node][dst][SessW-1-:IncW]) begin
        int steps = int'(RestartW'(link.src_sess[RestartW-1:0] - sess_src[node][dst][RestartW-1:0]));
        longint signed gap = longint'(cycle - sess_change_cycle[node][dst]);
        count_advances[node][dst] += steps;
        if (advance_min_gap[node][dst] < 0 || gap < advance_min_gap[node][dst]) begin
          advance_min_gap[node][dst] = gap;
        end
        if (advance_spacing[node] != 0 && longint'(steps - 1) * advance_spacing[node] > gap) begin
          error($sformatf("node%0d restart count for node%0d advanced %0d times in %0d cycles",
                          node, dst, steps, gap));
        end
      end
      sess_change_cycle[node][dst] = cycle;
    end else if (!sess_seen[node][dst]) begin
      sess_change_cycle[node][dst] = cycle;
    end
    sess_seen[node][dst] = 1;
    sess_frame_cycle[node][dst] = cycle;
    sess_src[node][dst] = link.src_sess;
    sess_echo[node][dst] = link.echo_sess;
    sess_echo_valid[node][dst] = link.echo_valid;
    try_settle(node, dst);
  endfunction

  // Cycles from the settling of its pair to the end of a request of an abandoned session. A
  // request caught by an abandonment either belongs to the old session and ends by the bound,
  // or to the new one and must not fail at all, so an SLVERR after the bound is wrong either way.
  // One that was never sent ends when its turn comes, which in these tests is as soon as the
  // session is up, because nothing else of its partition waits.
  function void note_old_end(tb_txn t);
    longint signed late;
    if (t.target < 0 || t.exp_resp != RespOkay || !t.at_risk) return;
    if (pair_open[t.node][t.target] || t.epoch_max > pair_settled[t.node][t.target]) return;
    late = longint'(cycle - pair_settle_cycle[t.node][t.target]);
    if (t.seen_resp == RespSlvErr && late > AbandonEndCycles + abandon_slack) begin
      error($sformatf("%s caught by an abandonment ended with SLVERR %0d cycles after node%0d and node%0d settled",
                      t.describe(), late, t.node, t.target));
    end
    if (t.epoch_max >= pair_settled[t.node][t.target]) return;
    if (longint'(cycle - pair_settle_cycle[t.node][t.target]) > abandon_worst) begin
      abandon_worst = longint'(cycle - pair_settle_cycle[t.node][t.target]);
    end
  endfunction

  // every cycle: requests of an abandoned session still open too long after their pair settled
  function void tick();
    while (due_cycle.size() != 0 && due_cycle[0] <= cycle) begin
      int a = due_from.pop_front();
      int b = due_to.pop_front();
      int epoch = due_epoch.pop_front();
      tb_txn list[$];
      void'(due_cycle.pop_front());
      open_requests(a, b, list);
      foreach (list[i]) begin
        if (list[i].epoch_max < epoch && list[i].exp_resp == RespOkay) begin
          error($sformatf("%s of an abandoned session still open %0d cycles after node%0d and node%0d settled",
                          list[i].describe(), AbandonEndCycles + abandon_slack, a, b));
        end
      end
    end
  endfunction

  // -----------------------------------------------------------------------
  // Fabric response checks
  // -----------------------------------------------------------------------

  function void on_r(int node, fab_r_t r);
    tb_txn t;
    int beat;
    int last_beat;
    if (!exp_r[node].exists(int'(r.id)) || exp_r[node][int'(r.id)].size() == 0) begin
      error($sformatf("node%0d R id=%02h with no outstanding read", node, r.id));
      return;
    end
    if (r_burst_id[node] >= 0 && r_burst_id[node] != int'(r.id)) begin
      error($sformatf(
            "node%0d R id=%02h interleaved into the burst of id=%02h", node, r.id, r_burst_id[node]
            ));
    end
    r_burst_id[node] = r.last ? -1 : int'(r.id);
    t = exp_r[node][int'(r.id)][0];
    beat = t.r_beats;
    last_beat = (t.kind == KindRead) ? t.len : 0;
    if (beat == 0 && t.race) t.r_data = r.data;
    if (beat == 0) begin
      t.seen_resp = r.resp;
      note_old_end(t);
      stages.on_done(t, cycle);
    end
    if (r.resp !== t.exp_resp && !(beat != 0 && t.may_fail && r.resp == RespSlvErr)
        && !(beat == 0 && allowed_fail(t, r.resp))) begin
      error($sformatf(
            "node%0d R beat %0d resp=%0d expected %0d for %s",
            node,
            beat,
            r.resp,
            t.exp_resp,
            t.describe()
            ));
    end
    if (r.last != (beat == last_beat)) begin
      error($sformatf("node%0d R beat %0d last=%0b for %s", node, beat, r.last, t.describe()));
    end
    if (r.resp == RespOkay && t.exp_resp == RespOkay && !t.race) check_rdata(t, beat, r.data);
    t.r_beats++;
    if (r.last || beat >= last_beat) begin
      void'(exp_r[node][int'(r.id)].pop_front());
      t.r_seen = 1;
      t.outstanding_rd = 0;
      retire(t);
    end
  endfunction

  function void check_rdata(tb_txn t, int beat, logic [DataW-1:0] data);
    int bad;
    string first_bad;
    bad = 0;
    for (int lane = 0; lane < LineBytes; lane++) begin
      int key;
      byte unsigned seen;
      bit ok;
      key = (t.kind == KindRead) ? beat * LineBytes + lane : lane;
      if (!t.exp_byte.exists(key)) continue;
      if (t.byte_hbm.exists(key) && loose[t.target].exists(t.byte_hbm[key])) continue;
      // A write that must execute can settle an open byte after the read was accepted. The read
      // may still see whatever the open write left, so the byte stays unchecked.
      if (t.open_byte.exists(key)) continue;
      seen = data[lane*8+:8];
      ok   = (seen == t.exp_byte[key]);
      if (!ok && t.alt_byte.exists(key)) begin
        for (int i = 0; i < t.alt_byte[key].size(); i++) if (t.alt_byte[key][i] == seen) ok = 1;
      end
      if (!ok) begin
        if (bad == 0) begin
          first_bad = $sformatf("lane %0d got %02h expected %02h", lane, seen, t.exp_byte[key]);
        end
        bad++;
      end
    end
    if (bad != 0) begin
      error($sformatf(
            "node%0d R beat %0d data: %0d bytes wrong, first %s, for %s",
            t.node,
            beat,
            bad,
            first_bad,
            t.describe()
            ));
    end
  endfunction

  function void on_b(int node, fab_b_t b);
    tb_txn t;
    if (!exp_b[node].exists(int'(b.id)) || exp_b[node][int'(b.id)].size() == 0) begin
      error($sformatf("node%0d B id=%02h with no outstanding write", node, b.id));
      return;
    end
    t = exp_b[node][int'(b.id)].pop_front();
    if (!t.w_done) error($sformatf("node%0d B before the last W beat of %s", node, t.describe()));
    if (b.resp !== t.exp_resp && !(t.exp_rdata && t.r_seen && t.may_fail)
        && !allowed_fail(t, b.resp)) begin
      error($sformatf("node%0d B resp=%0d expected %0d for %s accepted at %0d%s", node, b.resp,
                      t.exp_resp, t.describe(), t.accept_cycle, t.may_fail ? " (may fail)" : ""));
    end
    if (b.resp == RespOkay && t.exp_resp == RespOkay && t.exec_count != 1
        && t.exec_bytes.size() != 0) begin
      error($sformatf("node%0d B OKAY for a write executed %0d times at HBM: %s", node,
                      t.exec_count, t.describe()));
    end
    t.b_seen = 1;
    t.seen_resp = b.resp;
    stages.on_done(t, cycle);
    note_old_end(t);
    t.outstanding_wr = 0;
    retire(t);
  endfunction

  function int outstanding();
    int total = 0;
    for (int n = 0; n < NumNodes; n++) begin
      total += open_count[n] + presented[n] + aw_q[n].size() + ar_q[n].size();
    end
    return total;
  endfunction

  // -----------------------------------------------------------------------
  // HBM port checks
  // -----------------------------------------------------------------------

  // no access outside a partition's windows reaches HBM
  function void on_hbm_access(int node, bit is_write, logic [5:0] atop, longint unsigned lo,
                              longint unsigned hi, logic [HbmUserW-1:0] user);
    int part = int'(user[PartW-1:0]);
    int src = int'(user[HbmUserW-1:PartW]);
    bit allowed = 0;
    for (int w = 0; w < GuardWindows; w++) begin
      guard_win_t win = guard_row[node][part][w];
      longint unsigned win_lo = longint'(win.reloc) << WinShift;
      longint unsigned win_hi = win_lo + ((longint'(win.limit) - longint'(win.base) + 1) << WinShift) - 1;
      bit permit = !is_write ? win.perm_read : (atop != 0) ? win.perm_atomic : win.perm_write;
      if (win.valid && permit && lo >= win_lo && hi <= win_hi) allowed = 1;
      if (guard_moving[node][part]) begin
        win = guard_old[node][part][w];
        win_lo = longint'(win.reloc) << WinShift;
        win_hi = win_lo + ((longint'(win.limit) - longint'(win.base) + 1) << WinShift) - 1;
        permit = !is_write ? win.perm_read : (atop != 0) ? win.perm_atomic : win.perm_write;
        if (win.valid && permit && lo >= win_lo && hi <= win_hi) allowed = 1;
      end
      if (guard_staged[node][part]) begin
        win = guard_new[node][part][w];
        win_lo = longint'(win.reloc) << WinShift;
        win_hi = win_lo + ((longint'(win.limit) - longint'(win.base) + 1) << WinShift) - 1;
        permit = !is_write ? win.perm_read : (atop != 0) ? win.perm_atomic : win.perm_write;
        if (win.valid && permit && lo >= win_lo && hi <= win_hi) allowed = 1;
      end
    end
    if (!allowed) begin
      error($sformatf(
            "node%0d HBM %s %010h..%010h from peer %0d partition %0d outside its windows",
            node,
            is_write ? "write" : "read",
            lo,
            hi,
            src,
            part
            ));
    end
    if (is_write) count_hbm_wr[node]++;
    else count_hbm_rd[node]++;
  endfunction

  function byte unsigned hbm_read(int node, longint unsigned addr);
    if (hbm_mem[node].exists(addr)) return hbm_mem[node][addr];
    return hbm_init_byte(node, addr);
  endfunction

  // -----------------------------------------------------------------------
  // Wire monitor
  // -----------------------------------------------------------------------

  // charge of a request element: wire bytes of it and of its response, plus two allowances
  function int elem_charge(elem_hdr_t hdr);
    int touched = int'(data_slots(hdr.first_byte, hdr.last_byte));
    int req_slots;
    int rsp_slots;
    case (hdr.kind)
      ElemRdReq: begin
        req_slots = 1;
        rsp_slots = 1 + touched;
      end
      ElemWrReq: begin
        req_slots = 2 + touched;
        rsp_slots = 1;
      end
      default: begin
        req_slots = 2 + touched;
        rsp_slots = atop_returns_data(hdr.atop) ? 1 + touched : 1;
      end
    endcase
    return SlotBytes * (req_slots + rsp_slots) + 2 * ChargeAllowance;
  endfunction

  function void log_responses(int node, int dst, link_hdr_t link, tb_frame frame);
    int mask = (1 << TbSeqW) - 1;
    int seq = int'(link.seq) & mask;
    int index = 1;
    if (!wire_rsp_seen[node][dst] || wire_rsp_sess[node][dst] != {link.src_sess, link.echo_sess}) begin
      wire_rsp_seen[node][dst] = 1;
      wire_rsp_sess[node][dst] = {link.src_sess, link.echo_sess};
      wire_next_rsp_seq[node][dst] = 0;
    end
    if (((seq - wire_next_rsp_seq[node][dst]) & mask) >= (1 << (TbSeqW - 1))) return;
    wire_next_rsp_seq[node][dst] = (seq + 1) & mask;
    if (!wire_log_on) return;
    while (index * SlotBytes < frame.data.size()) begin
      elem_hdr_t hdr = elem_hdr_t'(frame_slot(frame, index));
      if (hdr.kind == ElemEnd) break;
      wire_rsp_cycle[node].push_back(frame.beat_cycle[index/SlotsPerBeat]);
      wire_rsp_dst[node].push_back(dst);
      index += elem_slots(hdr);
    end
  endfunction

  // element headers in the fullest beat of a frame
  function int most_elements_in_beat(tb_frame frame);
    int index = 1;
    int per_beat[int];
    int most = 0;
    while (index * SlotBytes < frame.data.size()) begin
      elem_hdr_t hdr = elem_hdr_t'(frame_slot(frame, index));
      int beat = index / SlotsPerBeat;
      if (hdr.kind == ElemEnd) break;
      per_beat[beat] = per_beat.exists(beat) ? per_beat[beat] + 1 : 1;
      if (per_beat[beat] > most) most = per_beat[beat];
      index += elem_slots(hdr);
    end
    return most;
  endfunction

  function void check_replay_copy(int node, int dst, link_hdr_t link, tb_frame frame);
    int mask = (1 << TbSeqW) - 1;
    int c = int'(link.fclass);
    string key;
    byte unsigned body[$];
    // A frame opened in the cycle of a session restart goes out with its slot 0 CRC inverted
    // and may carry a sequence number of the old stream, so it has no first copy to match.
    if (!replay_copy_on || link.fclass == ClassCtrl || !slot_crc_good(frame_slot(frame, 0))) return;
    key = $sformatf("%0d %0d %0d %07h %07h %0d", node, dst, c, link.src_sess, link.echo_sess,
                    int'(link.seq) & mask);
    for (int k = SlotBytes; k < frame.data.size(); k++) body.push_back(frame.data[k]);
    if (!first_copy.exists(key)) begin
      first_copy[key] = body;
      return;
    end
    count_copy_checked[c]++;
    if (most_elements_in_beat(frame) >= 2) count_copy_packed[c]++;
    if (body != first_copy[key]) begin
      int first_diff = 0;
      while (first_diff < body.size() && first_diff < first_copy[key].size()
             && body[first_diff] == first_copy[key][first_diff]) first_diff++;
      error($sformatf("node%0d %s frame %0d to node%0d replayed with other contents: %0d bytes against %0d, first difference at byte %0d",
                      node, link.fclass.name(), int'(link.seq) & mask, dst, body.size() + SlotBytes,
                      first_copy[key].size() + SlotBytes, first_diff + SlotBytes));
    end
  endfunction

  function void log_wire_frame(int node, int dst, link_hdr_t link, tb_frame frame);
    int mask = (1 << TbSeqW) - 1;
    tb_wire_frame seen = new();
    seen.cycle = frame.beat_cycle[0];
    seen.dst = dst;
    seen.fclass = link.fclass;
    seen.seq = int'(link.seq) & mask;
    seen.req_ack_kind = link.req_ack_kind;
    seen.req_ack_seq = int'(link.req_ack_seq) & mask;
    seen.replay = 0;
    seen.rsp_ack_kind = link.rsp_ack_kind;
    seen.rsp_ack_seq = int'(link.rsp_ack_seq) & mask;
    seen.bytes = frame.data.size();
    seen.src = node;
    seen.end_cycle = frame.beat_cycle[$];
    seen.raw = frame;
    wire_frames[node].push_back(seen);
  endfunction

  function string slot_bytes(logic [SlotW-1:0] slot);
    string text = "";
    for (int k = 0; k < SlotBytes; k++) text = {text, $sformatf("%02h", slot[k*8+:8])};
    return text;
  endfunction

  // slot 0 and every element header of a frame carry the CRC of their own bytes
  function void check_frame_crcs(int node, int dst, link_hdr_t link, tb_frame frame);
    logic [SlotW-1:0] slot = frame_slot(frame, 0);
    int index = 1;
    if (!slot_crc_good(slot)) begin
      count_crc_bad++;
      error($sformatf("node%0d %s frame %0d to peer %0d at %0d: slot 0 CRC field %04h, its bytes give %04h (slot 0 %s)",
                      node, link.fclass.name(), int'(link.seq), dst, frame.beat_cycle[0],
                      {slot[(SlotBytes-1)*8+:8], slot[(SlotBytes-2)*8+:8]}, slot_crc(slot),
                      slot_bytes(slot)));
    end
    if (link.fclass == ClassCtrl) return;
    while (index * SlotBytes < frame.data.size()) begin
      elem_hdr_t hdr;
      slot = frame_slot(frame, index);
      hdr = elem_hdr_t'(slot);
      if (hdr.kind == ElemEnd) break;
      if (!slot_crc_good(slot)) begin
        count_crc_bad++;
        error($sformatf("node%0d %s frame %0d to peer %0d at %0d: element header in slot %0d fails its CRC",
                        node, link.fclass.name(), int'(link.seq), dst, frame.beat_cycle[0], index));
      end
      index += elem_slots(hdr);
    end
  endfunction

  // every frame a node sends: acknowledgement counts, and the request elements of each new
  // request frame with the cycle their header slot left the block
  function void on_wire_tx(int node, tb_frame frame);
    link_hdr_t link;
    int dst;
    int seq;
    int mask = (1 << TbSeqW) - 1;
    int index;
    link = unpack_link(frame_slot(frame, 0));
    dst  = int'(link.dst_peer);
    if (crc_check_on) check_frame_crcs(node, dst, link, frame);
    if (dst >= NumNodes) begin
      if (wire_log_on) log_wire_frame(node, dst, link, frame);
      return;
    end
    track_session(node, dst, link);
    check_replay_copy(node, dst, link, frame);
    if (link.req_ack_kind == AckBusy) count_busy_sent[node][dst]++;
    if (link.req_ack_kind == AckNak) count_nak_sent[node][dst]++;
    if (link.rsp_ack_kind == AckNak) count_rsp_nak_sent[node][dst]++;
    if (link.fclass == ClassCtrl) count_ctrl_sent[node][dst]++;
    if (wire_log_on) log_wire_frame(node, dst, link, frame);
    if (link.fclass != ClassReq) stages.on_tx(node, dst, link, frame, 0);
    if (link.fclass == ClassRsp) log_responses(node, dst, link, frame);
    if (link.fclass != ClassReq) return;

    // a restarted stream begins again at zero
    if (!wire_sess_seen[node][dst] || wire_sess[node][dst] != {link.src_sess, link.echo_sess}) begin
      wire_sess_seen[node][dst] = 1;
      wire_sess[node][dst] = {link.src_sess, link.echo_sess};
      wire_next_seq[node][dst] = 0;
    end
    seq = int'(link.seq) & mask;
    if (((seq - wire_next_seq[node][dst]) & mask) >= (1 << (TbSeqW - 1))) begin
      count_replayed[node]++;
      if (wire_log_on) wire_frames[node][$].replay = 1;
      stages.on_tx(node, dst, link, frame, 1);
      return;
    end
    wire_next_seq[node][dst] = (seq + 1) & mask;
    stages.on_tx(node, dst, link, frame, 0);
    if (!wire_log_on) return;

    index = 1;
    while (index * SlotBytes < frame.data.size()) begin
      elem_hdr_t hdr = elem_hdr_t'(frame_slot(frame, index));
      tb_wire_elem elem;
      if (hdr.kind == ElemEnd) break;
      elem = new();
      elem.cycle = frame.beat_cycle[index/SlotsPerBeat];
      elem.src = node;
      elem.dst = dst;
      elem.part = int'(hdr.part);
      elem.kind = hdr.kind;
      elem.charge = elem_charge(hdr);
      elem.seq = seq;
      wire_req[node].push_back(elem);
      index += elem_slots(hdr);
    end
  endfunction

  // -----------------------------------------------------------------------
  // End of test
  // -----------------------------------------------------------------------

  // Bytes left open by writes that may have failed: replay each initiator's writes in
  // acceptance order, only those that executed, and compare. Bytes that an atomic or a racing
  // request touched are left out.
  function void replay_check();
    for (int n = 0; n < NumNodes; n++) begin
      byte unsigned image[longint unsigned];
      bit skip[longint unsigned];
      int wrong = 0;
      int checked = 0;
      int key;
      longint unsigned addr;
      if (wr_log[n].first(key)) begin
        do begin
          for (int i = 0; i < wr_log[n][key].size(); i++) begin
            tb_txn t = wr_log[n][key][i];
            if (t.kind != KindWrite || t.race) begin
              foreach (t.exec_bytes[a]) skip[a] = 1;
              continue;
            end
            foreach (t.exec_bytes[a]) begin
              if (t.exec_count != 0) image[a] = t.exec_bytes[a];
              else if (!image.exists(a)) image[a] = hbm_init_byte(n, a);
            end
          end
        end while (wr_log[n].next(key));
      end
      if (image.first(addr)) begin
        do begin
          if (loose[n].exists(addr) && !skip.exists(addr)) begin
            checked++;
            if (hbm_read(n, addr) != image[addr]) begin
              if (wrong < 4) begin
                error($sformatf("node%0d HBM byte %010h is %02h, its executed writes leave %02h", n,
                                addr, hbm_read(n, addr), image[addr]));
              end
              wrong++;
            end
          end
        end while (image.next(addr));
      end
      if (checked != 0) begin
        $display("STATS node%0d replayed %0d open bytes, %0d wrong", n, checked, wrong);
      end
    end
  endfunction

  // the logged writes and atomics that touch one HBM byte, for a wrong byte's report
  function void explain_byte(int n, longint unsigned addr);
    int key;
    if (!wr_log[n].first(key)) return;
    do begin
      for (int i = 0; i < wr_log[n][key].size(); i++) begin
        tb_txn t = wr_log[n][key][i];
        bit hit = t.exec_bytes.exists(addr);
        foreach (t.byte_hbm[k]) if (t.byte_hbm[k] == addr) hit = 1;
        if (!hit) continue;
        note($sformatf("  %s accepted at %0d: executed %0d, response %0d%s%s", t.describe(),
                       t.accept_cycle, t.exec_count, t.seen_resp, t.may_fail ? ", may fail" : "",
                       t.at_risk ? ", caught by an abandonment" : ""));
      end
    end while (wr_log[n].next(key));
  endfunction

  function void final_check();
    replay_check();
    for (int n = 0; n < NumNodes; n++) begin
      int wrong = 0;
      int extra = 0;
      longint unsigned addr;
      int id;
      if (ref_mem[n].first(addr)) begin
        do begin
          if (!loose[n].exists(addr) && hbm_read(n, addr) != ref_mem[n][addr]) begin
            if (wrong < 2) explain_byte(n, addr);
            if (wrong < 4) begin
              error($sformatf(
                    "node%0d HBM byte %010h is %02h, expected %02h",
                    n,
                    addr,
                    hbm_read(
                        n, addr
                    ),
                    ref_mem[n][addr]
                    ));
            end
            wrong++;
          end
        end while (ref_mem[n].next(
            addr
        ));
      end
      if (hbm_mem[n].first(addr)) begin
        do begin
          if (!ref_mem[n].exists(addr) && !loose[n].exists(addr)
              && hbm_mem[n][addr] != hbm_init_byte(n, addr)) begin
            if (extra < 4) error($sformatf("node%0d HBM byte %010h written unexpectedly", n, addr));
            extra++;
          end
        end while (hbm_mem[n].next(
            addr
        ));
      end
      if (wrong + extra != 0) begin
        error($sformatf(
              "node%0d final memory: %0d wrong bytes, %0d unexpected bytes", n, wrong, extra), 1);
      end
      if (exp_r[n].first(id)) begin
        do begin
          if (exp_r[n][id].size() != 0) begin
            error($sformatf(
                  "node%0d %0d reads without response, first %s",
                  n,
                  exp_r[n][id].size(),
                  exp_r[n][id][0].describe()
                  ), 1);
          end
        end while (exp_r[n].next(
            id
        ));
      end
      if (exp_b[n].first(id)) begin
        do begin
          if (exp_b[n][id].size() != 0) begin
            error($sformatf(
                  "node%0d %0d writes without response, first %s",
                  n,
                  exp_b[n][id].size(),
                  exp_b[n][id][0].describe()
                  ), 1);
          end
        end while (exp_b[n].next(
            id
        ));
      end
    end
  endfunction

endclass
