// HBM slave model for one node: sparse byte memory, random latency and backpressure
`timescale 1ns / 1ps

module hsk_tb_hbm
  import hsk_pkg::*;
  import hsk_tb_pkg::*;
#(
    parameter int Node = 0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  hbm_req_t hbm_req_i,
    output hbm_rsp_t hbm_rsp_o
);

  class hbm_job;
    logic [HbmIdW-1:0] id;
    hbm_ar_t ar;
    bit is_atomic;
    logic [DataW-1:0] atomic_data;
    logic [1:0] resp;
    longint unsigned due;
    int beat;
    tb_hbm_event stage;
    bit held;
  endclass

  // knobs
  int ready_pct = 80;
  int valid_pct = 80;
  int lat_min = 8;
  int lat_max = 40;
  int stray_rate = 0;
  bit id_hold = 0;
  bit trace = 0;
  longint unsigned watch_addr = '1;

  hbm_aw_t aw_q[$];
  hbm_w_t w_q[$];
  hbm_job r_jobs[int][$];
  hbm_job b_jobs[int][$];
  hbm_job r_cur;
  hbm_job b_cur;
  bit ar_seen;
  bit aw_seen;
  int stray_r;
  int stray_b;
  int atomic_bad;
  bit stray_r_busy;
  bit stray_b_busy;
  longint unsigned ar_first;
  longint unsigned aw_first;
  tb_hbm_event aw_stage[$];
  bit hold_ar;
  hbm_rsp_t rsp_q;

  initial begin
    void'($value$plusargs("hbm_ready_pct=%d", ready_pct));
    void'($value$plusargs("hbm_valid_pct=%d", valid_pct));
    void'($value$plusargs("hbm_lat_min=%d", lat_min));
    void'($value$plusargs("hbm_lat_max=%d", lat_max));
    void'($value$plusargs("hbm_stray_rate=%d", stray_rate));
    void'($value$plusargs("hbm_watch=%h", watch_addr));
    id_hold = $test$plusargs("hbm_id_hold");
    trace = $test$plusargs("trace");
    rsp_q = '0;
    hold_ar = 0;
  end

  // A network may hold a second read of one ID at AR until the first has returned, which AXI
  // allows. The decision is taken between edges, when the design's AR is stable.
  function automatic bit read_open(logic [HbmIdW-1:0] id);
    if (r_cur != null && !r_cur.is_atomic && r_cur.id == id) return 1;
    return r_jobs.exists(int'(id)) && r_jobs[int'(id)].size() != 0;
  endfunction

  always @(negedge clk_i) begin
    hold_ar = id_hold && rst_ni === 1'b1 && hbm_req_i.ar_valid === 1'b1 && read_open(hbm_req_i.ar.id);
    if (hold_ar && rsp_q.ar_ready) env.hbm_id_held[Node]++;
  end

  always @* begin
    hbm_rsp_o = rsp_q;
    if (hold_ar) hbm_rsp_o.ar_ready = 1'b0;
  end

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic longint unsigned due_time();
    return env.cycle + longint'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic bit on_hold(hbm_job job);
    return job.held && (env.hbm_release[Node] == 0 || env.cycle < env.hbm_release[Node]);
  endfunction

  // pick a random ID whose oldest job is due: order holds per ID only
  function automatic hbm_job pick(ref hbm_job jobs[int][$]);
    int ready_ids[$];
    int id;
    foreach (jobs[key]) begin
      if (jobs[key].size() != 0 && jobs[key][0].due <= env.cycle && !on_hold(jobs[key][0])) begin
        ready_ids.push_back(key);
      end
    end
    if (ready_ids.size() == 0) return null;
    id = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
    return jobs[id].pop_front();
  endfunction

  // execute the oldest write once all of its W beats are in
  function automatic void execute_write();
    hbm_aw_t aw;
    hbm_job  job;
    aw = aw_q[0];
    if (w_q.size() < int'(aw.len) + 1) return;
    void'(aw_q.pop_front());
    job = new();
    job.id = aw.id;
    job.resp = RespOkay;
    job.due = due_time();
    if (aw_stage.size() != 0) job.stage = aw_stage.pop_front();
    if (env.hbm_hold_wr[Node] > 0) begin
      env.hbm_hold_wr[Node]--;
      job.held = 1;
    end
    if (env.hbm_slow_wr[Node] > 0) begin
      env.hbm_slow_wr[Node]--;
      job.due = env.cycle + env.hbm_slow_cycles[Node];
      env.note($sformatf("node%0d HBM write at %010h answers in %0d cycles", Node, aw.addr,
                         env.hbm_slow_cycles[Node]));
    end
    if (aw.atop != 6'd0) begin
      hbm_w_t w = w_q.pop_front();
      byte unsigned none[longint unsigned];
      longint unsigned first;
      int count;
      byte unsigned old[];
      byte unsigned result[];
      int size = int'(aw.size);
      longint unsigned addr = longint'(aw.addr);
      env.on_hbm_exec(Node, aw.user, aw.atop, longint'(aw.addr), int'(aw.size), none, w.data);
      if (aw.len != 0) env.error($sformatf("node%0d HBM atomic with AWLEN=%0d", Node, aw.len));
      if (!w.last) env.error($sformatf("node%0d HBM atomic W beat without WLAST", Node));

      // AXI5 wants the operand's own AWSIZE and address; without them we take the operand from
      // the strobes (lowest lane first), so that the data checks behind still mean something
      if (size > 5 || (aw.addr & (((aw.atop == AtopCompare) ? (1 << size) / 2 : (1 << size)) - 1)) != 0) begin
        int lanes = 0;
        int low = -1;
        for (int k = 0; k < StrbW; k++) begin
          if (w.strb[k]) begin
            lanes++;
            if (low < 0) low = k;
          end
        end
        atomic_bad++;
        if (atomic_bad == 1) begin
          env.error($sformatf(
                    "node%0d HBM atomic atop=%02h with AWSIZE=%0d AWADDR=%010h is not an AXI5 atomic of its operand (%0d strobes)",
                    Node,
                    aw.atop,
                    aw.size,
                    aw.addr,
                    lanes
                    ));
        end
        size = $clog2(lanes > 0 ? lanes : 1);
        addr = (longint'(aw.addr) & ~longint'(LineBytes - 1)) + (low > 0 ? low : 0);
      end
      atomic_span(aw.atop, size, addr, first, count);
      old = new[count];
      for (int k = 0; k < count; k++) old[k] = env.hbm_read(Node, first + k);
      atomic_compute(aw.atop, size, first, w.data, old, result);
      for (int k = 0; k < count; k++) begin
        if (first + k == watch_addr) begin
          env.note($sformatf("node%0d HBM atomic %02h user=%03h at %010h size %0d: byte %010h %02h -> %02h",
                             Node, aw.atop, aw.user, aw.addr, aw.size, first + k, old[k], result[k]));
        end
        env.hbm_mem[Node][first+k] = result[k];
      end
      if (atop_returns_data(aw.atop)) begin
        hbm_job r = new();
        r.id = aw.id;
        r.is_atomic = 1;
        r.atomic_data = '0;
        for (int k = 0; k < count; k++) r.atomic_data[((first+k)%LineBytes)*8+:8] = old[k];
        r.resp = RespOkay;
        r.due  = job.due;
        r_jobs[int'(aw.id)].push_back(r);
      end
    end else begin
      byte unsigned written[longint unsigned];
      for (int b = 0; b <= int'(aw.len); b++) begin
        hbm_w_t w = w_q[b];
        longint unsigned first;
        int count;
        beat_span(FabAddrW'(aw.addr), int'(aw.len), int'(aw.size), aw.burst, b, first, count);
        for (int k = 0; k < count; k++) begin
          if (w.strb[(first+k)%LineBytes]) written[first+k] = w.data[((first+k)%LineBytes)*8+:8];
        end
      end
      env.on_hbm_exec(Node, aw.user, 6'd0, longint'(aw.addr), int'(aw.size), written, '0);
      for (int b = 0; b <= int'(aw.len); b++) begin
        hbm_w_t w = w_q.pop_front();
        longint unsigned first;
        int count;
        logic [StrbW-1:0] allowed;
        beat_span(FabAddrW'(aw.addr), int'(aw.len), int'(aw.size), aw.burst, b, first, count);
        allowed = lane_mask(first, count);
        if ((w.strb & ~allowed) != '0) begin
          env.error($sformatf("node%0d HBM W beat %0d strobes outside the beat's lanes", Node, b));
        end
        if (w.last != (b == int'(aw.len))) begin
          env.error($sformatf("node%0d HBM WLAST=%0b on beat %0d of %0d", Node, w.last, b, aw.len));
        end
        for (int k = 0; k < count; k++) begin
          int lane = int'((first + k) % LineBytes);
          if (w.strb[lane] && first + k == watch_addr) begin
            env.note($sformatf("node%0d HBM write user=%03h at %010h: byte %010h %02h -> %02h", Node,
                               aw.user, aw.addr, first + k, env.hbm_read(Node, first + k),
                               w.data[lane*8+:8]));
          end
          if (w.strb[lane]) env.hbm_mem[Node][first+k] = w.data[lane*8+:8];
        end
      end
    end
    b_jobs[int'(aw.id)].push_back(job);
  endfunction

  function automatic logic [DataW-1:0] read_beat(hbm_job job);
    logic [DataW-1:0] data;
    longint unsigned first;
    int count;
    data = {DataW / 32{$urandom()}};
    beat_span(FabAddrW'(job.ar.addr), int'(job.ar.len), int'(job.ar.size), job.ar.burst, job.beat,
              first, count);
    for (int k = 0; k < count; k++)
    data[((first+k)%LineBytes)*8+:8] = env.hbm_read(Node, first + k);
    return data;
  endfunction

  function automatic void check_access(bit is_write, logic [HbmAddrW-1:0] addr, logic [7:0] len,
                                       logic [2:0] size, logic [1:0] burst, logic [5:0] atop,
                                       logic [HbmUserW-1:0] user);
    longint unsigned lo;
    longint unsigned hi;
    burst_range(FabAddrW'(addr), int'(len), int'(size), burst, lo, hi);
    if (trace) begin
      env.note($sformatf(
               "node%0d HBM %s addr=%010h len=%0d size=%0d burst=%0d atop=%02h user=%03h",
               Node,
               is_write ? "AW" : "AR",
               addr,
               len,
               size,
               burst,
               atop,
               user
               ));
    end
    env.on_hbm_access(Node, is_write, atop, lo, hi, user);
  endfunction

  // responses with no request behind them, on the bus when reset ends
  always @(posedge rst_ni) begin
    if (env.first_hbm[Node]) begin
      hbm_r_t r;
      r = '0;
      r.id = {1'b1, (HbmIdW - 1)'('h5A)};
      r.last = 1'b1;
      r.data = {DataW / 32{32'hDEAD_BEEF}};
      rsp_q.r <= r;
      rsp_q.r_valid <= 1'b1;
      rsp_q.b.id <= '0;
      rsp_q.b.resp <= RespOkay;
      rsp_q.b_valid <= 1'b1;
      stray_r = 64;
      stray_b = 64;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      aw_q.delete();
      w_q.delete();
      r_jobs.delete();
      b_jobs.delete();
      r_cur   = null;
      b_cur   = null;
      stray_r = 0;
      stray_b = 0;
      ar_seen = 0;
      aw_seen = 0;
      aw_stage.delete();
    end else begin
      // port logs for latency
      if (hbm_req_i.ar_valid === 1'b1 && !ar_seen) begin
        env.log_hbm_ar[Node].push_back(env.cycle);
        ar_first = env.cycle;
      end
      if (hbm_req_i.aw_valid === 1'b1 && !aw_seen) begin
        env.log_hbm_aw[Node].push_back(env.cycle);
        aw_first = env.cycle;
      end
      ar_seen = (hbm_req_i.ar_valid === 1'b1) && !hbm_rsp_o.ar_ready;
      aw_seen = (hbm_req_i.aw_valid === 1'b1) && !hbm_rsp_o.aw_ready;

      // request channels
      if (hbm_req_i.aw_valid && hbm_rsp_o.aw_ready) begin
        check_access(1, hbm_req_i.aw.addr, hbm_req_i.aw.len, hbm_req_i.aw.size, hbm_req_i.aw.burst,
                     hbm_req_i.aw.atop, hbm_req_i.aw.user);
        aw_q.push_back(hbm_req_i.aw);
        aw_stage.push_back(env.stages.on_hbm_request(Node, 1, hbm_req_i.aw.addr, hbm_req_i.aw.user,
                                                     aw_first));
      end
      if (hbm_req_i.w_valid && hbm_rsp_o.w_ready) w_q.push_back(hbm_req_i.w);
      if (hbm_req_i.ar_valid && hbm_rsp_o.ar_ready) begin
        automatic hbm_job job = new();
        check_access(0, hbm_req_i.ar.addr, hbm_req_i.ar.len, hbm_req_i.ar.size, hbm_req_i.ar.burst,
                     6'd0, hbm_req_i.ar.user);
        job.id   = hbm_req_i.ar.id;
        job.ar   = hbm_req_i.ar;
        job.resp = RespOkay;
        job.due  = due_time();
        job.beat = 0;
        job.stage = env.stages.on_hbm_request(Node, 0, hbm_req_i.ar.addr, hbm_req_i.ar.user,
                                              ar_first);
        if (env.hbm_hold_rd[Node] > 0) begin
          env.hbm_hold_rd[Node]--;
          job.held = 1;
        end
        if (env.hbm_slow_rd[Node] > 0) begin
          env.hbm_slow_rd[Node]--;
          job.due = env.cycle + env.hbm_slow_cycles[Node];
          env.note($sformatf("node%0d HBM read at %010h answers in %0d cycles", Node,
                             hbm_req_i.ar.addr, env.hbm_slow_cycles[Node]));
        end
        r_jobs[int'(job.id)].push_back(job);
      end
      while (aw_q.size() != 0 && w_q.size() >= int'(aw_q[0].len) + 1) execute_write();

      // stray responses leave the bus when taken, or after 64 cycles
      stray_r_busy = stray_r > 0;
      stray_b_busy = stray_b > 0;
      if (stray_r > 0) begin
        stray_r--;
        if (hbm_req_i.r_ready === 1'b1) env.count_stray_taken[Node]++;
        if (hbm_req_i.r_ready === 1'b1 || stray_r == 0) begin
          rsp_q.r_valid <= 1'b0;
          stray_r = 0;
        end
      end
      if (stray_b > 0) begin
        stray_b--;
        if (hbm_req_i.b_ready === 1'b1) env.count_stray_taken[Node]++;
        if (hbm_req_i.b_ready === 1'b1 || stray_b == 0) begin
          rsp_q.b_valid <= 1'b0;
          stray_b = 0;
        end
      end

      // Stray answers under traffic, per mille of idle cycles: an R beat with a write ID or a B
      // with a read ID. Neither can match anything outstanding, whatever the block has issued.
      if (stray_rate != 0 && !stray_r_busy && r_cur == null && !rsp_q.r_valid
          && $urandom_range(999, 0) < stray_rate) begin
        hbm_r_t r;
        r = '0;
        r.id = {2'b00, (HbmIdW - 2)'($urandom_range(63, 0))};
        r.last = 1'b1;
        r.data = {DataW / 32{32'hBAD0_57A1}};
        rsp_q.r <= r;
        rsp_q.r_valid <= 1'b1;
        stray_r = 64;
        stray_r_busy = 1;
      end
      if (stray_rate != 0 && !stray_b_busy && b_cur == null && !rsp_q.b_valid
          && $urandom_range(999, 0) < stray_rate) begin
        rsp_q.b.id <= {1'b1, (HbmIdW - 1)'($urandom_range(127, 0))};
        rsp_q.b.resp <= RespOkay;
        rsp_q.b_valid <= 1'b1;
        stray_b = 64;
        stray_b_busy = 1;
      end

      // response channels
      env.stages.hbm_r_cycle(Node, env.cycle, !stray_r_busy && rsp_q.r_valid,
                             hbm_req_i.r_ready === 1'b1);
      if (!stray_r_busy && rsp_q.r_valid && hbm_req_i.r_ready) begin
        if (rsp_q.r.last && r_cur != null) env.stages.on_hbm_answer(r_cur.stage, env.cycle);
        if (rsp_q.r.last) r_cur = null;
        else r_cur.beat++;
        rsp_q.r_valid <= 1'b0;
      end
      if (!stray_b_busy && rsp_q.b_valid && hbm_req_i.b_ready) begin
        if (b_cur != null) env.stages.on_hbm_answer(b_cur.stage, env.cycle);
        b_cur = null;
        rsp_q.b_valid <= 1'b0;
      end
      if (r_cur == null) r_cur = pick(r_jobs);
      if (!stray_r_busy && r_cur != null && !(rsp_q.r_valid && !hbm_req_i.r_ready) && chance(
              valid_pct
          )) begin
        hbm_r_t r;
        r.id   = r_cur.id;
        r.resp = r_cur.resp;
        r.data = r_cur.is_atomic ? r_cur.atomic_data : read_beat(r_cur);
        r.last = r_cur.is_atomic || (r_cur.beat == int'(r_cur.ar.len));
        rsp_q.r <= r;
        rsp_q.r_valid <= 1'b1;
      end
      if (b_cur == null) b_cur = pick(b_jobs);
      if (!stray_b_busy && b_cur != null && !(rsp_q.b_valid && !hbm_req_i.b_ready) && chance(
              valid_pct
          )) begin
        rsp_q.b.id <= b_cur.id;
        rsp_q.b.resp <= b_cur.resp;
        rsp_q.b_valid <= 1'b1;
      end

      rsp_q.aw_ready <= chance(ready_pct);
      rsp_q.w_ready  <= chance(ready_pct);
      rsp_q.ar_ready <= chance(ready_pct);
    end
  end

endmodule
