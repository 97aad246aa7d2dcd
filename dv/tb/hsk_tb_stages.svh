// Stage tracker: where each access spends its cycles, seen from the ports and the wire only

  // one access from its fabric handshake to its R or B, with the cycle it passed each point
  class tb_stage_rec;
    tb_txn txn;
    int node;
    int target;
    bit is_read;
    longint unsigned hbm_key;
    longint unsigned accept;
    longint unsigned tx;
    longint unsigned rx;
    longint unsigned hbm_valid;
    longint unsigned hbm_answer;
    longint unsigned rsp_tx;
    longint unsigned rsp_rx;
    longint unsigned done;
  endclass

  // one HBM request: the first cycle of its AxVALID, and its last R beat or its B
  class tb_hbm_event;
    longint unsigned key;
    longint unsigned valid;
    longint unsigned answer;
  endclass

  class tb_stage_frame;
    longint unsigned cycle;
    fclass_e fclass;
    int bytes;
    int elems;
    ack_kind_e req_ack;
    ack_kind_e rsp_ack;
  endclass

  // An access is matched at its own MAC TX by peer, partition, kind and remote first byte, and
  // from then on by its tag. At the peer's HBM port it is the oldest request of its source,
  // partition and first line that was presented after the last copy of its element arrived, so
  // reads issued early from a frame that was then refused do not count.
  // an element counts as waiting only once it is older than the idle latency to the wire
  localparam int StagePipeCycles = 10;

  class tb_stages;
    bit armed;
    longint unsigned from;
    longint unsigned stop_at;

    tb_stage_rec recs[$];
    tb_stage_rec by_serial[int];
    tb_stage_rec waiting_tx[NumNodes][longint unsigned][$];
    tb_stage_rec by_tag[NumNodes][NumNodes][int];
    tb_hbm_event hbm_open[NumNodes][longint unsigned][$];
    tb_stage_frame frames[NumNodes][$];
    bit tx_idle[NumNodes][longint unsigned];
    int hbm_r_beats[NumNodes];
    int hbm_r_held[NumNodes];

    function void start(longint unsigned window_from, longint unsigned window_to);
      recs.delete();
      by_serial.delete();
      for (int n = 0; n < NumNodes; n++) begin
        waiting_tx[n].delete();
        hbm_open[n].delete();
        frames[n].delete();
        tx_idle[n].delete();
        hbm_r_beats[n] = 0;
        hbm_r_held[n] = 0;
        for (int m = 0; m < NumNodes; m++) by_tag[n][m].delete();
      end
      from = window_from;
      stop_at = window_to;
      armed = 1;
    endfunction

    function longint unsigned wire_key(int peer, int part, elem_kind_e kind,
                                       longint unsigned remote);
      return (longint'(peer) << 56) | (longint'(part) << 48) | (longint'(kind) << 44)
          | (remote & 64'hFF_FFFF_FFFF);
    endfunction

    function longint unsigned hbm_key(int src, int part, bit is_write, longint unsigned addr);
      return (longint'(is_write) << 62) | (longint'(src) << 52) | (longint'(part) << 44)
          | (addr >> 7);
    endfunction

    // reads and their responses carry the read tag, writes and atomics the write tag
    function int tag_key(elem_hdr_t hdr);
      if (hdr.kind == ElemRdReq || hdr.kind == ElemRdRsp) return 1024 + int'({hdr.rgen, hdr.rtag});
      return int'({hdr.wgen, hdr.wtag});
    endfunction

    // -----------------------------------------------------------------------
    // Events
    // -----------------------------------------------------------------------

    function void on_accept(tb_txn t, longint unsigned remote, longint unsigned cycle);
      tb_stage_rec rec;
      elem_kind_e kind;
      if (!armed || t.exp_resp != RespOkay || t.target < 0) return;
      kind = (t.kind == KindRead) ? ElemRdReq : (t.kind == KindWrite) ? ElemWrReq : ElemAtReq;
      rec = new();
      rec.txn = t;
      rec.node = t.node;
      rec.target = t.target;
      rec.is_read = (t.kind == KindRead);
      rec.hbm_key = hbm_key(t.node, int'(t.part), t.kind != KindRead, t.hbm_lo);
      rec.accept = cycle;
      recs.push_back(rec);
      by_serial[t.serial] = rec;
      waiting_tx[t.node][wire_key(t.target, int'(t.part), kind, remote)].push_back(rec);
    endfunction

    function void on_done(tb_txn t, longint unsigned cycle);
      if (!by_serial.exists(t.serial)) return;
      if (by_serial[t.serial].done == 0) by_serial[t.serial].done = cycle;
    endfunction

    function tb_hbm_event on_hbm_request(int node, bit is_write, longint unsigned addr,
                                         logic [HbmUserW-1:0] user, longint unsigned valid);
      tb_hbm_event ev;
      if (!armed) return null;
      ev = new();
      ev.key = hbm_key(int'(user[HbmUserW-1:PartW]), int'(user[PartW-1:0]), is_write, addr);
      ev.valid = valid;
      hbm_open[node][ev.key].push_back(ev);
      return ev;
    endfunction

    function void on_hbm_answer(tb_hbm_event ev, longint unsigned cycle);
      if (ev != null && ev.answer == 0) ev.answer = cycle;
    endfunction

    function void tx_cycle(int node, longint unsigned cycle, bit idle);
      if (armed && idle && cycle >= from && cycle < stop_at) tx_idle[node][cycle] = 1;
    endfunction

    // R beats the HBM model offered, and those the design left waiting with RREADY low
    function void hbm_r_cycle(int node, longint unsigned cycle, bit offered, bit taken);
      if (!armed || cycle < from || cycle >= stop_at || !offered) return;
      hbm_r_beats[node] += int'(taken);
      hbm_r_held[node] += int'(!taken);
    endfunction

    function void sent_request(int node, int dst, elem_hdr_t hdr, longint unsigned cycle);
      longint unsigned key = wire_key(dst, int'(hdr.part), hdr.kind, {hdr.block, hdr.first_byte});
      tb_stage_rec rec;
      if (!waiting_tx[node].exists(key) || waiting_tx[node][key].size() == 0) return;
      rec = waiting_tx[node][key].pop_front();
      rec.tx = cycle;
      by_tag[node][dst][tag_key(hdr)] = rec;
    endfunction

    function void sent_response(int node, int dst, elem_hdr_t hdr, longint unsigned cycle);
      int key = tag_key(hdr);
      tb_stage_rec rec;
      if (!by_tag[dst][node].exists(key)) return;
      rec = by_tag[dst][node][key];
      if (rec.rsp_tx != 0) return;
      rec.rsp_tx = cycle;
      if (!hbm_open[node].exists(rec.hbm_key)) return;
      for (int i = 0; i < hbm_open[node][rec.hbm_key].size(); i++) begin
        tb_hbm_event ev = hbm_open[node][rec.hbm_key][i];
        if (ev.valid >= rec.rx && ev.answer != 0 && ev.answer <= cycle) begin
          rec.hbm_valid = ev.valid;
          rec.hbm_answer = ev.answer;
          hbm_open[node][rec.hbm_key].delete(i);
          break;
        end
      end
    endfunction

    // every frame a node's MAC TX took, replays included
    function void on_tx(int node, int dst, link_hdr_t link, tb_frame frame, bit replay);
      tb_stage_frame seen;
      int index = 1;
      if (!armed) return;
      seen = new();
      seen.cycle = frame.beat_cycle[0];
      seen.fclass = link.fclass;
      seen.bytes = frame.data.size();
      seen.req_ack = link.req_ack_kind;
      seen.rsp_ack = link.rsp_ack_kind;
      seen.elems = 0;
      frames[node].push_back(seen);
      if (link.fclass == ClassCtrl) return;
      while (index * SlotBytes < frame.data.size()) begin
        elem_hdr_t hdr = elem_hdr_t'(frame_slot(frame, index));
        longint unsigned cycle;
        if (hdr.kind == ElemEnd) break;
        cycle = frame.beat_cycle[index/SlotsPerBeat];
        seen.elems++;
        if (link.fclass == ClassReq && !replay) sent_request(node, dst, hdr, cycle);
        if (link.fclass == ClassRsp) sent_response(node, dst, hdr, cycle);
        index += elem_slots(hdr);
      end
    endfunction

    // every good frame a node's MAC RX delivered, with the cycle of each beat
    function void on_rx(int node, tb_frame frame, longint unsigned beats[$]);
      link_hdr_t link;
      int index = 1;
      if (!armed || frame.bad || frame.src < 0 || frame.src >= NumNodes) return;
      link = unpack_link(frame_slot(frame, 0));
      if (link.fclass == ClassCtrl) return;
      while (index * SlotBytes < frame.data.size() && index / SlotsPerBeat < beats.size()) begin
        elem_hdr_t hdr = elem_hdr_t'(frame_slot(frame, index));
        int key;
        int initiator;
        int target;
        tb_stage_rec rec;
        if (hdr.kind == ElemEnd) break;
        key = tag_key(hdr);
        initiator = (link.fclass == ClassReq) ? frame.src : node;
        target = (link.fclass == ClassReq) ? node : frame.src;
        if (by_tag[initiator][target].exists(key)) begin
          rec = by_tag[initiator][target][key];
          if (link.fclass == ClassReq && rec.rsp_tx == 0) rec.rx = beats[index/SlotsPerBeat];
          if (link.fclass == ClassRsp && rec.rsp_tx != 0 && rec.rsp_rx == 0) begin
            rec.rsp_rx = beats[index/SlotsPerBeat];
          end
        end
        index += elem_slots(hdr);
      end
    endfunction

    // -----------------------------------------------------------------------
    // Report
    // -----------------------------------------------------------------------

    function string figure(longint unsigned values[$]);
      real sum = 0.0;
      int index;
      if (values.size() == 0) return "-";
      values.sort();
      foreach (values[i]) sum += real'(values[i]);
      index = (99 * values.size() + 99) / 100 - 1;
      return $sformatf("%.1f/%0d", sum / real'(values.size()), values[index]);
    endfunction

    function bit in_window(longint unsigned cycle);
      return cycle >= from && cycle < stop_at;
    endfunction

    function bit traced(tb_stage_rec rec);
      return rec.tx != 0 && rec.rx != 0 && rec.hbm_valid != 0 && rec.hbm_answer != 0
          && rec.rsp_tx != 0 && rec.rsp_rx != 0 && rec.done != 0;
    endfunction

    // cycles of the window spent inside [start, stop), clipped
    function longint unsigned overlap(longint unsigned start, longint unsigned stop);
      longint unsigned lo = (start > from) ? start : from;
      longint unsigned hi = (stop < stop_at) ? stop : stop_at;
      return (hi > lo) ? hi - lo : 0;
    endfunction

    // offsets in the window of [start, stop), clipped; empty when last is not above first
    function void span_of(longint unsigned start, longint unsigned stop, output int first,
                          output int last);
      longint unsigned lo = (start > from) ? start : from;
      longint unsigned hi = (stop < stop_at) ? stop : stop_at;
      first = int'(lo - from);
      last = (hi > lo) ? int'(hi - from) : first;
    endfunction

    function void report_stages(string label, int node, bit is_read);
      longint unsigned spans[8][$];
      int total = 0;
      foreach (recs[i]) begin
        tb_stage_rec r = recs[i];
        if (r.node != node || r.is_read != is_read || !in_window(r.accept)) continue;
        total++;
        if (!traced(r)) continue;
        spans[0].push_back(r.tx - r.accept);
        spans[1].push_back(r.hbm_valid - r.tx);
        spans[2].push_back(r.hbm_valid - r.rx);
        spans[3].push_back(r.hbm_answer - r.hbm_valid);
        spans[4].push_back(r.rsp_tx - r.hbm_answer);
        spans[5].push_back(r.done - r.rsp_tx);
        spans[6].push_back(r.done - r.rsp_rx);
        spans[7].push_back(r.done - r.accept);
      end
      if (total == 0) return;
      $display("STAGES %s node%0d %s accesses=%0d traced=%0d (mean/p99 cycles) fab_to_wire=%s wire_to_axvalid=%s (rx_to_axvalid=%s) hbm=%s answer_to_wire=%s wire_to_fab=%s (rx_to_fab=%s) total=%s",
               label, node, is_read ? "reads" : "writes", total, spans[0].size(), figure(spans[0]),
               figure(spans[1]), figure(spans[2]), figure(spans[3]), figure(spans[4]),
               figure(spans[5]), figure(spans[6]), figure(spans[7]));
    endfunction

    function void report_node(string label, int node);
      int window = int'(stop_at - from);
      int req_wait[] = new[window + 1];
      int rsp_wait[] = new[window + 1];
      int count[3] = '{0, 0, 0};
      longint unsigned bytes[3] = '{0, 0, 0};
      int elems[3] = '{0, 0, 0};
      longint unsigned wire_bytes = 0;
      int busy = 0;
      int nak = 0;
      longint unsigned read_tags = 0;
      longint unsigned write_tags = 0;
      int idle = 0;
      int idle_req = 0;
      int idle_rsp = 0;
      int idle_any = 0;
      int req_now = 0;
      int rsp_now = 0;
      int first;
      int last;
      string mix = "";

      // tags held from acceptance to the last response handshake
      foreach (recs[i]) begin
        tb_stage_rec r = recs[i];
        longint unsigned stop = (r.txn.done_cycle != 0) ? r.txn.done_cycle : stop_at;
        if (r.node == node) begin
          if (r.is_read || r.txn.exp_rdata) read_tags += overlap(r.accept, stop);
          if (!r.is_read) write_tags += overlap(r.accept, stop);
          span_of(r.accept + StagePipeCycles, (r.tx != 0) ? r.tx : stop_at, first, last);
          if (last > first) begin
            req_wait[first] = req_wait[first] + 1;
            req_wait[last] = req_wait[last] - 1;
          end
        end
        if (r.target == node && r.hbm_answer != 0) begin
          span_of(r.hbm_answer + StagePipeCycles, (r.rsp_tx != 0) ? r.rsp_tx : stop_at, first,
                  last);
          if (last > first) begin
            rsp_wait[first] = rsp_wait[first] + 1;
            rsp_wait[last] = rsp_wait[last] - 1;
          end
        end
      end
      $display("TAGS %s node%0d read_tags_mean=%.1f write_tags_mean=%.1f", label, node,
               real'(read_tags) / real'(window), real'(write_tags) / real'(window));

      for (int i = 0; i < frames[node].size(); i++) begin
        tb_stage_frame f = frames[node][i];
        int c = int'(f.fclass);
        if (!in_window(f.cycle) || c > 2) continue;
        count[c]++;
        bytes[c] += longint'(f.bytes);
        elems[c] += f.elems;
        wire_bytes += longint'(((f.bytes < MinFrameBytes) ? MinFrameBytes : f.bytes) + 24);
        busy += int'(f.req_ack == AckBusy) + int'(f.rsp_ack == AckBusy);
        nak += int'(f.req_ack == AckNak) + int'(f.rsp_ack == AckNak);
      end
      for (int c = 0; c < 3; c++) begin
        mix = {mix, $sformatf(" %s=%0d frames of %0d bytes, %.1f elements", (c == 0) ? "request" :
                              (c == 1) ? "response" : "control", count[c],
                              count[c] ? bytes[c] / count[c] : 0,
                              count[c] ? real'(elems[c]) / real'(count[c]) : 0.0)};
      end
      $display("FRAMEBYTES %s node%0d%s, wire busy %.1f%%", label, node, mix,
               100.0 * real'(wire_bytes) / (75.0 * real'(window)));

      for (int c = 0; c < window; c++) begin
        bit is_idle = tx_idle[node].exists(from + c);
        req_now += req_wait[c];
        rsp_now += rsp_wait[c];
        idle += int'(is_idle);
        idle_req += int'(is_idle && req_now > 0);
        idle_rsp += int'(is_idle && rsp_now > 0);
        idle_any += int'(is_idle && (req_now > 0 || rsp_now > 0));
      end
      $display("TXIDLE %s node%0d idle=%0d of %0d cycles, with a request waiting=%0d, with an answer waiting=%0d, with either=%0d",
               label, node, idle, window, idle_req, idle_rsp, idle_any);
      $display("ACKS %s node%0d sent BUSY=%0d NAK=%0d", label, node, busy, nak);
      $display("HBMR %s node%0d R beats taken=%0d, cycles with an R beat held by RREADY low=%0d",
               label, node, hbm_r_beats[node], hbm_r_held[node]);
    endfunction

    function void report(string label, int nodes[$]);
      foreach (nodes[i]) begin
        report_stages(label, nodes[i], 1);
        report_stages(label, nodes[i], 0);
        report_node(label, nodes[i]);
      end
      armed = 0;
    endfunction
  endclass
