// Synthesized netlist from unknown or random state through reset, with every control output checked
`timescale 1ns / 1ps

module hsk_gate_reset_tb;
  import hsk_pkg::*;

  localparam int MaxReports = 20;
  localparam logic [ApbAddrW-1:0] RegId = 16'h000;
  localparam logic [ApbDataW-1:0] BlockId = 32'h48534B01;

  logic clk;
  logic rst_n;
  fab_req_t fab_req;
  fab_rsp_t fab_rsp;
  hbm_req_t hbm_req;
  hbm_rsp_t hbm_rsp;
  axis_req_t mac_tx_req;
  axis_rsp_t mac_tx_rsp;
  axis_req_t mac_rx_req;
  axis_rsp_t mac_rx_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;

  int reset_cycles = 16;
  int check_cycles = 500;
  int cycle;
  int failures;
  int waited;
  bit random_start;

  // 333 MHz
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // Idle inputs: no valid, every sink ready
  initial begin
    fab_req = '0;
    hbm_rsp = '0;
    hbm_rsp.aw_ready = 1'b1;
    hbm_rsp.w_ready = 1'b1;
    hbm_rsp.ar_ready = 1'b1;
    mac_tx_rsp = '0;
    mac_tx_rsp.tready = 1'b1;
    mac_rx_req = '0;
    apb_req = '0;
  end

  gate_hsk_top u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fab_req_i(fab_req),
      .fab_rsp_o(fab_rsp),
      .hbm_req_o(hbm_req),
      .hbm_rsp_i(hbm_rsp),
      .mac_tx_req_o(mac_tx_req),
      .mac_tx_rsp_i(mac_tx_rsp),
      .mac_rx_req_i(mac_rx_req),
      .mac_rx_rsp_o(mac_rx_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq)
  );

  // Control outputs
  // Valids, readies and irq_o must always be known. The other fields of a channel that control
  // the transfer must be known whenever its valid is high. Data, strobes and PRDATA may stay X.
  function automatic int unknown_controls(bit report);
    int count = 0;
    string names[$];

    if ($isunknown(fab_rsp.aw_ready)) names.push_back("fab_rsp_o.aw_ready");
    if ($isunknown(fab_rsp.ar_ready)) names.push_back("fab_rsp_o.ar_ready");
    if ($isunknown(fab_rsp.w_ready)) names.push_back("fab_rsp_o.w_ready");
    if ($isunknown(fab_rsp.b_valid)) names.push_back("fab_rsp_o.b_valid");
    if ($isunknown(fab_rsp.r_valid)) names.push_back("fab_rsp_o.r_valid");
    if (fab_rsp.b_valid === 1'b1 && $isunknown(fab_rsp.b)) names.push_back("fab_rsp_o.b");
    if (fab_rsp.r_valid === 1'b1 && $isunknown(
            {fab_rsp.r.id, fab_rsp.r.resp, fab_rsp.r.last}
        )) begin
      names.push_back("fab_rsp_o.r id, resp or last");
    end

    if ($isunknown(hbm_req.aw_valid)) names.push_back("hbm_req_o.aw_valid");
    if ($isunknown(hbm_req.w_valid)) names.push_back("hbm_req_o.w_valid");
    if ($isunknown(hbm_req.b_ready)) names.push_back("hbm_req_o.b_ready");
    if ($isunknown(hbm_req.ar_valid)) names.push_back("hbm_req_o.ar_valid");
    if ($isunknown(hbm_req.r_ready)) names.push_back("hbm_req_o.r_ready");
    if (hbm_req.aw_valid === 1'b1 && $isunknown(hbm_req.aw)) names.push_back("hbm_req_o.aw");
    if (hbm_req.w_valid === 1'b1 && $isunknown(hbm_req.w.last)) names.push_back("hbm_req_o.w.last");
    if (hbm_req.ar_valid === 1'b1 && $isunknown(hbm_req.ar)) names.push_back("hbm_req_o.ar");

    if ($isunknown(mac_tx_req.tvalid)) names.push_back("mac_tx_req_o.tvalid");
    if (mac_tx_req.tvalid === 1'b1 && $isunknown({mac_tx_req.t.keep, mac_tx_req.t.last})) begin
      names.push_back("mac_tx_req_o tkeep or tlast");
    end
    if ($isunknown(mac_rx_rsp.tready)) names.push_back("mac_rx_rsp_o.tready");

    if ($isunknown(apb_rsp.pready)) names.push_back("apb_rsp_o.pready");
    if (apb_rsp.pready === 1'b1 && $isunknown(apb_rsp.pslverr))
      names.push_back("apb_rsp_o.pslverr");
    if ($isunknown(irq)) names.push_back("irq_o");

    foreach (names[i]) begin
      if (report && failures + count < MaxReports) begin
        $display("ERROR cycle %0d after reset: %s is unknown", cycle, names[i]);
      end
      count++;
    end
    return count;
  endfunction

  // No request has been made, so no AXI transfer may start. From a random start this is the
  // check that counts, because a two-state run never shows X.
  function automatic int idle_valids(bit report);
    int count = 0;
    string names[$];
    if (fab_rsp.b_valid === 1'b1) names.push_back("fab_rsp_o.b_valid");
    if (fab_rsp.r_valid === 1'b1) names.push_back("fab_rsp_o.r_valid");
    if (hbm_req.aw_valid === 1'b1) names.push_back("hbm_req_o.aw_valid");
    if (hbm_req.w_valid === 1'b1) names.push_back("hbm_req_o.w_valid");
    if (hbm_req.ar_valid === 1'b1) names.push_back("hbm_req_o.ar_valid");

    foreach (names[i]) begin
      if (report && failures + count < MaxReports) begin
        $display("ERROR cycle %0d after reset: %s high with no request", cycle, names[i]);
      end
      count++;
    end
    return count;
  endfunction

  initial begin
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("check_cycles=%d", check_cycles));

    // From X, reset is unknown for two cycles to show that the outputs start X. From random
    // values, the netlist runs for two cycles out of reset first, as it may at power-up.
    random_start = $test$plusargs("init=random");
    rst_n = random_start ? 1'b1 : 1'bx;
    repeat (2) @(negedge clk);
    $display("before reset: %0d control outputs unknown", unknown_controls(1'b0));
    $display("before reset: %0d AXI valids high", idle_valids(1'b0));

    rst_n = 1'b0;
    repeat (reset_cycles) @(negedge clk);
    $display("in reset: %0d control outputs unknown", unknown_controls(1'b0));

    // Sample between edges, after the outputs have settled, from the release on
    rst_n = 1'b1;
    for (cycle = 0; cycle < check_cycles; cycle++) begin
      failures += unknown_controls(1'b1);
      failures += idle_valids(1'b1);
      @(negedge clk);
    end

    // A netlist that never clocks would pass the check above, so the run ends with a read of the
    // ID register.
    apb_req.paddr = RegId;
    apb_req.psel  = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #0.1;
    while (apb_rsp.pready !== 1'b1 && waited < 16) begin
      @(negedge clk);
      #0.1;
      waited++;
    end
    if (apb_rsp.pready !== 1'b1 || apb_rsp.prdata !== BlockId) begin
      $display("ERROR ID register read gave PREADY=%b PRDATA=%h", apb_rsp.pready, apb_rsp.prdata);
      failures++;
    end
    @(posedge clk);
    @(negedge clk);
    apb_req = '0;

    if (failures == 0) begin
      $display(
          "reset PASSED: control outputs known and AXI valids low for %0d cycles, ID read",
          check_cycles);
      $finish;
    end else begin
      $display("reset FAILED: %0d errors", failures);
      $fatal(1, "reset");
    end
  end

endmodule
