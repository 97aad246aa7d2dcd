// Fabric AXI master for one node, fed from the environment's stimulus queues
`timescale 1ns / 1ps

module hsk_tb_fab_bfm
  import hsk_pkg::*;
  import hsk_tb_pkg::*;
#(
    parameter int Node = 0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output fab_req_t fab_req_o,
    input  fab_rsp_t fab_rsp_i
);

  // knobs, percent
  int valid_pct = 70;
  int ready_pct = 70;
  int rd_cap = 4;
  int wr_cap = 2;

  tb_txn aw_txn;
  tb_txn ar_txn;
  tb_txn w_q[$];
  int w_beat;
  bit aw_busy;
  bit ar_busy;
  bit w_busy;

  initial begin
    void'($value$plusargs("fab_valid_pct=%d", valid_pct));
    void'($value$plusargs("fab_ready_pct=%d", ready_pct));
    void'($value$plusargs("fab_rd_cap=%d", rd_cap));
    void'($value$plusargs("fab_wr_cap=%d", wr_cap));
    fab_req_o = '0;
  end

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // an atomic needs its ID to itself, and no other request may join an atomic's ID
  function automatic bit id_free_for(tb_txn t);
    if (env.open_atomic_id[Node].exists(t.id)) return 0;
    if (t.kind == KindAtomic && env.open_any_id[Node].exists(t.id)) return 0;
    return 1;
  endfunction

  function automatic bit within_caps(tb_txn t);
    int rd_limit = (env.part_rd_cap[Node][t.part] >= 0) ? env.part_rd_cap[Node][t.part] : rd_cap;
    int wr_limit = (env.part_wr_cap[Node][t.part] >= 0) ? env.part_wr_cap[Node][t.part] : wr_cap;
    if (t.kind != KindRead && env.open_wr_part[Node][t.part] >= wr_limit) return 0;
    if ((t.kind == KindRead || atop_returns_data(
            t.atop
        )) && env.open_rd_part[Node][t.part] >= rd_limit) begin
      return 0;
    end
    return 1;
  endfunction

  function automatic fab_aw_t make_aw(tb_txn t);
    fab_aw_t aw;
    aw = '0;
    aw.id = t.id;
    aw.addr = t.addr;
    aw.len = 8'(t.len);
    aw.size = 3'(t.size);
    aw.burst = t.burst;
    aw.atop = t.atop;
    aw.user = t.part;
    aw.cache = 4'b0010;
    return aw;
  endfunction

  function automatic fab_ar_t make_ar(tb_txn t);
    fab_ar_t ar;
    ar = '0;
    ar.id = t.id;
    ar.addr = t.addr;
    ar.len = 8'(t.len);
    ar.size = 3'(t.size);
    ar.burst = t.burst;
    ar.user = t.part;
    ar.cache = 4'b0010;
    return ar;
  endfunction

  // a request queued for the first cycle after reset is on the bus when reset ends
  always @(posedge rst_ni) begin
    if (env.first_aw[Node].size() != 0) begin
      aw_txn = env.first_aw[Node].pop_front();
      env.presented[Node]++;
      fab_req_o.aw <= make_aw(aw_txn);
      fab_req_o.aw_valid <= 1'b1;
      aw_busy = 1;
    end
    if (env.first_ar[Node].size() != 0) begin
      ar_txn = env.first_ar[Node].pop_front();
      env.presented[Node]++;
      fab_req_o.ar <= make_ar(ar_txn);
      fab_req_o.ar_valid <= 1'b1;
      ar_busy = 1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // a request on the bus when the node resets is withdrawn; the test drops the rest
      if (aw_busy) env.presented[Node]--;
      if (ar_busy) env.presented[Node]--;
      w_q.delete();
      fab_req_o <= '0;
      aw_busy = 0;
      ar_busy = 0;
      w_busy  = 0;
      w_beat  = 0;
    end else begin
      // handshakes of the cycle that ends now; writes are accepted ahead of reads
      if (fab_req_o.aw_valid && fab_rsp_i.aw_ready) begin
        env.on_aw(aw_txn);
        w_q.push_back(aw_txn);
        aw_busy = 0;
        fab_req_o.aw_valid <= 1'b0;
      end
      if (fab_req_o.ar_valid && fab_rsp_i.ar_ready) begin
        env.on_ar(ar_txn);
        ar_busy = 0;
        fab_req_o.ar_valid <= 1'b0;
      end
      if (fab_req_o.w_valid && fab_rsp_i.w_ready) begin
        w_q[0].w_beats_sent++;
        if (w_beat == w_q[0].len) begin
          w_q[0].w_done = 1;
          w_q[0].w_last_cycle = env.cycle;
          void'(w_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
        w_busy = 0;
        fab_req_o.w_valid <= 1'b0;
      end
      if (fab_rsp_i.r_valid && fab_req_o.r_ready) env.on_r(Node, fab_rsp_i.r);
      if (fab_rsp_i.b_valid && fab_req_o.b_ready) env.on_b(Node, fab_rsp_i.b);

      // next AW
      if (!aw_busy && env.aw_q[Node].size() != 0 && chance(valid_pct)) begin
        automatic tb_txn t = env.aw_q[Node][0];
        if (id_free_for(t) && within_caps(t)) begin
          aw_txn = env.aw_q[Node].pop_front();
          aw_txn.present_cycle = env.cycle;
          env.presented[Node]++;
          fab_req_o.aw <= make_aw(aw_txn);
          fab_req_o.aw_valid <= 1'b1;
          aw_busy = 1;
        end
      end

      // next AR
      if (!ar_busy && env.ar_q[Node].size() != 0 && chance(valid_pct)) begin
        automatic tb_txn t = env.ar_q[Node][0];
        if (id_free_for(t) && within_caps(t)) begin
          ar_txn = env.ar_q[Node].pop_front();
          ar_txn.present_cycle = env.cycle;
          env.presented[Node]++;
          fab_req_o.ar <= make_ar(ar_txn);
          fab_req_o.ar_valid <= 1'b1;
          ar_busy = 1;
        end
      end

      // W beats follow the AW order, never ahead of their AW
      if (!w_busy && w_q.size() != 0 && env.cycle >= w_q[0].accept_cycle + w_q[0].w_hold
          && chance(valid_pct)) begin
        fab_w_t w;
        w.data = w_q[0].wdata[w_beat];
        w.strb = w_q[0].wstrb[w_beat];
        w.last = (w_beat == w_q[0].len);
        fab_req_o.w <= w;
        fab_req_o.w_valid <= 1'b1;
        w_busy = 1;
      end

      fab_req_o.r_ready <= chance(ready_pct);
      fab_req_o.b_ready <= chance(ready_pct);
    end
  end

endmodule
