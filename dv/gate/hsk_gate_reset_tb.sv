// Synthesized netlist from unknown or random state through reset, with every control output checked
`timescale 1ns / 1ps

module hsk_gate_reset_tb;
  import hsk_pkg::*;

  localparam int MaxReports = 20;
  localparam int ApbWaitLimit = 16;

  typedef struct {
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] value;
    string name;
  } reg_reset_t;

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
  bit random_start;
  reg_reset_t reset_values[$];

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

  // Reset values of every readable register, from the register map. Write-only registers are
  // left out.
  function automatic void fill_reset_values();
    reset_values = '{
        '{16'h000, 32'h48534B01, "ID"},
        '{16'h004, 32'h0, "CTRL"},
        '{16'h008, 32'h0, "OWN_PEER"},
        '{16'h00C, 32'h0, "MAC_LO"},
        '{16'h010, 32'h200, "MAC_HI"},
        '{16'h014, 32'h88B5, "ETYPE"},
        '{16'h018, 32'h0, "INCARNATION"},
        '{16'h01C, 32'd2048, "RTX_TIMEOUT"},
        '{16'h020, 32'd8, "RETRY_LIMIT"},
        '{16'h024, 32'd256, "BUSY_BACKOFF"},
        '{16'h028, 32'd1048576, "E2E_TIMEOUT"},
        '{16'h040, 32'h0, "IRQ_STATUS"},
        '{16'h044, 32'h0, "IRQ_ENABLE"},
        '{16'h050, 32'h0, "FAULT_STATUS"},
        '{16'h054, 32'h0, "FAULT_INFO"},
        '{16'h058, 32'h0, "FAULT_ADDR_LO"},
        '{16'h05C, 32'h0, "FAULT_ADDR_HI"},
        '{16'h080, 32'h0, "WIN_BASE_LO"},
        '{16'h084, 32'h0, "WIN_BASE_HI"},
        '{16'h088, 32'h0, "WIN_LIMIT_LO"},
        '{16'h08C, 32'h0, "WIN_LIMIT_HI"},
        '{16'h090, 32'h0, "WIN_REMOTE_LO"},
        '{16'h094, 32'h0, "WIN_REMOTE_HI"},
        '{16'h180, 32'h0, "GUARD_COMMIT"},
        '{16'h200, 32'h0, "SESS_UP_LO"},
        '{16'h204, 32'h0, "SESS_UP_HI"},
        '{16'h300, 32'hFFFFFFFF, "ACL_READ_LO"},
        '{16'h304, 32'hFFFFFFFF, "ACL_READ_HI"},
        '{16'h308, 32'hFFFFFFFF, "ACL_WRITE_LO"},
        '{16'h30C, 32'hFFFFFFFF, "ACL_WRITE_HI"},
        '{16'h310, 32'hFFFFFFFF, "ACL_ATOMIC_LO"},
        '{16'h314, 32'hFFFFFFFF, "ACL_ATOMIC_HI"},
        '{16'h340, 32'h00FFFFFF, "BUCKET_RATE"},
        '{16'h344, 32'd65536, "BUCKET_BURST"},
        '{16'h348, 32'd640, "DRR_QUANTUM"},
        '{16'h380, 32'd256, "TAG_CAP_RD"},
        '{16'h384, 32'd128, "TAG_CAP_WR"},
        '{16'h400, 32'h0, "CNT_PEER_SEL"},
        '{16'h410, 32'h0, "CNT_RTX_EXPIRE"},
        '{16'h414, 32'h0, "CNT_NAK_RX"},
        '{16'h418, 32'h0, "CNT_BUSY_RX"},
        '{16'h41C, 32'h0, "CNT_REPLAY"},
        '{16'h420, 32'h0, "CNT_NAK_TX"},
        '{16'h424, 32'h0, "CNT_BUSY_TX"},
        '{16'h440, 32'h0, "CNT_DISC_FCS"},
        '{16'h444, 32'h0, "CNT_DISC_HDR_CRC"},
        '{16'h448, 32'h0, "CNT_DISC_ELEM_CRC"},
        '{16'h44C, 32'h0, "CNT_DISC_TRUNC"},
        '{16'h450, 32'h0, "CNT_DISC_SEQ_GAP"},
        '{16'h454, 32'h0, "CNT_DISC_DUP"},
        '{16'h458, 32'h0, "CNT_DISC_REFUSED"},
        '{16'h45C, 32'h0, "CNT_DISC_SESSION"},
        '{16'h460, 32'h0, "HBM_STRAY"}
    };
    for (int window = 0; window < 8; window++) begin
      logic [ApbAddrW-1:0] base = ApbAddrW'(16'h100 + 16 * window);
      reset_values.push_back('{base, 32'h0, $sformatf("GUARD_BASE(%0d)", window)});
      reset_values.push_back('{base + 4, 32'h0, $sformatf("GUARD_LIMIT(%0d)", window)});
      reset_values.push_back('{base + 8, 32'h0, $sformatf("GUARD_RELOC(%0d)", window)});
      reset_values.push_back('{base + 12, 32'h0, $sformatf("GUARD_CTRL(%0d)", window)});
    end
  endfunction

  // One APB read, started and ended on a falling edge
  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                          output logic error, output bit ready);
    int waited = 0;
    apb_req.paddr = addr;
    apb_req.psel  = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #0.1;
    while (apb_rsp.pready !== 1'b1 && waited < ApbWaitLimit) begin
      @(negedge clk);
      #0.1;
      waited++;
    end
    ready = apb_rsp.pready === 1'b1;
    data  = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(posedge clk);
    @(negedge clk);
    apb_req = '0;
  endtask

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

    // Register reset values
    // A netlist that never clocks would also pass the checks above. The reads show that it runs
    // and that reset reached every register that software can see.
    fill_reset_values();
    foreach (reset_values[i]) begin
      logic [ApbDataW-1:0] data;
      logic error;
      bit ready;
      apb_read(reset_values[i].addr, data, error, ready);
      if (!ready || error !== 1'b0 || data !== reset_values[i].value) begin
        $display("ERROR %s (0x%03h) read PREADY=%b PSLVERR=%b PRDATA=%h, expected %h",
                 reset_values[i].name, reset_values[i].addr, ready, error, data,
                 reset_values[i].value);
        failures++;
      end
    end

    if (failures == 0) begin
      $display("reset PASSED: control outputs known and AXI valids low for %0d cycles, %0d %s",
               check_cycles, reset_values.size(), "registers read their reset values");
      $finish;
    end else begin
      $display("reset FAILED: %0d errors", failures);
      $fatal(1, "reset");
    end
  end

endmodule
