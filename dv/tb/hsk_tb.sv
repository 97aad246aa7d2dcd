// Top-level testbench: three endpoints joined by the switch model
`timescale 1ns / 1ps

// The gate-level run defines its own node module, which puts the netlist in place of some nodes.
`ifndef HSK_TB_NODE
`define HSK_TB_NODE hsk_top #(.Cfg(TbCfg))
`endif

module hsk_tb;
  import hsk_pkg::*;
  import hsk_tb_pkg::*;

  logic clk;
  logic rst_n[NumNodes];

  fab_req_t fab_req[NumNodes];
  fab_rsp_t fab_rsp[NumNodes];
  hbm_req_t hbm_req[NumNodes];
  hbm_rsp_t hbm_rsp[NumNodes];
  axis_req_t mac_tx_req[NumNodes];
  axis_rsp_t mac_tx_rsp[NumNodes];
  axis_req_t mac_rx_req[NumNodes];
  axis_rsp_t mac_rx_rsp[NumNodes];
  apb_req_t apb_req[NumNodes];
  apb_rsp_t apb_rsp[NumNodes];
  logic irq[NumNodes];

  // what the design sees: the models' signals, or every valid and ready forced high while the
  // node is held in reset
  logic poke[NumNodes];
  // a test can turn the HBM model's read status into SLVERR on its way into a node
  logic hbm_read_slverr[NumNodes];
  fab_req_t fab_req_dut[NumNodes];
  hbm_rsp_t hbm_rsp_dut[NumNodes];
  axis_rsp_t mac_tx_rsp_dut[NumNodes];
  axis_req_t mac_rx_req_dut[NumNodes];
  apb_req_t apb_req_dut[NumNodes];

  // 333 MHz
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // cycle count advances between sampling edges, so every model reads the same value
  always @(negedge clk) begin
    env.cycle++;
    env.tick();
  end

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    initial poke[n] = 1'b0;
    initial hbm_read_slverr[n] = 1'b0;

    always @* begin
      fab_req_dut[n] = fab_req[n];
      hbm_rsp_dut[n] = hbm_rsp[n];
      if (hbm_read_slverr[n]) hbm_rsp_dut[n].r.resp = RespSlvErr;
      mac_tx_rsp_dut[n] = mac_tx_rsp[n];
      mac_rx_req_dut[n] = mac_rx_req[n];
      apb_req_dut[n] = apb_req[n];
      if (poke[n]) begin
        fab_req_dut[n].aw_valid = 1'b1;
        fab_req_dut[n].w_valid = 1'b1;
        fab_req_dut[n].ar_valid = 1'b1;
        fab_req_dut[n].r_ready = 1'b1;
        fab_req_dut[n].b_ready = 1'b1;
        hbm_rsp_dut[n].aw_ready = 1'b1;
        hbm_rsp_dut[n].w_ready = 1'b1;
        hbm_rsp_dut[n].ar_ready = 1'b1;
        hbm_rsp_dut[n].r_valid = 1'b1;
        hbm_rsp_dut[n].b_valid = 1'b1;
        mac_tx_rsp_dut[n].tready = 1'b1;
        mac_rx_req_dut[n].tvalid = 1'b1;
        apb_req_dut[n].psel = 1'b1;
        apb_req_dut[n].penable = 1'b1;
      end
    end

    // no port takes or offers a transfer while its node is in reset
    always @(posedge clk) begin
      if (rst_n[n] === 1'b0) begin
        if (fab_rsp[n].aw_ready !== 1'b0 || fab_rsp[n].w_ready !== 1'b0
            || fab_rsp[n].ar_ready !== 1'b0 || fab_rsp[n].r_valid !== 1'b0
            || fab_rsp[n].b_valid !== 1'b0) begin
          env.error($sformatf("node%0d fabric port active in reset", n));
        end
        if (hbm_req[n].aw_valid !== 1'b0 || hbm_req[n].w_valid !== 1'b0
            || hbm_req[n].ar_valid !== 1'b0 || hbm_req[n].r_ready !== 1'b0
            || hbm_req[n].b_ready !== 1'b0) begin
          env.error($sformatf("node%0d HBM port active in reset", n));
        end
        if (mac_tx_req[n].tvalid !== 1'b0) env.error($sformatf("node%0d TX TVALID in reset", n));
        if (mac_rx_rsp[n].tready !== 1'b0) env.error($sformatf("node%0d RX TREADY in reset", n));
        if (apb_rsp[n].pready !== 1'b0) env.error($sformatf("node%0d PREADY in reset", n));
      end
    end

    `HSK_TB_NODE u_dut (
        .clk_i(clk),
        .rst_ni(rst_n[n]),
        .fab_req_i(fab_req_dut[n]),
        .fab_rsp_o(fab_rsp[n]),
        .hbm_req_o(hbm_req[n]),
        .hbm_rsp_i(hbm_rsp_dut[n]),
        .mac_tx_req_o(mac_tx_req[n]),
        .mac_tx_rsp_i(mac_tx_rsp_dut[n]),
        .mac_rx_req_i(mac_rx_req_dut[n]),
        .mac_rx_rsp_o(mac_rx_rsp[n]),
        .apb_req_i(apb_req_dut[n]),
        .apb_rsp_o(apb_rsp[n]),
        .irq_o(irq[n])
    );

    hsk_tb_fab_bfm #(
        .Node(n)
    ) u_fab (
        .clk_i(clk),
        .rst_ni(rst_n[n]),
        .fab_req_o(fab_req[n]),
        .fab_rsp_i(fab_rsp[n])
    );

    hsk_tb_hbm #(
        .Node(n)
    ) u_hbm (
        .clk_i(clk),
        .rst_ni(rst_n[n]),
        .hbm_req_i(hbm_req[n]),
        .hbm_rsp_o(hbm_rsp[n])
    );

    hsk_tb_mac_tx #(
        .Node(n)
    ) u_mac_tx (
        .clk_i(clk),
        .rst_ni(rst_n[n]),
        .tx_req_i(mac_tx_req[n]),
        .tx_rsp_o(mac_tx_rsp[n])
    );

    hsk_tb_mac_rx #(
        .Node(n)
    ) u_mac_rx (
        .clk_i(clk),
        .rst_ni(rst_n[n]),
        .rx_req_o(mac_rx_req[n]),
        .rx_rsp_i(mac_rx_rsp[n])
    );
  end

  hsk_tb_switch u_switch (.clk_i(clk));

  // -------------------------------------------------------------------------
  // APB driver
  // -------------------------------------------------------------------------

  initial begin
    for (int n = 0; n < NumNodes; n++) apb_req[n] = '0;
  end

  task automatic apb_access(input int node, input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                            output logic err, input logic [ApbDataW/8-1:0] strb = '1);
    apb_req_t req;
    int waited = 0;
    @(posedge clk);
    req = '0;
    req.paddr = addr;
    req.pwrite = write;
    req.pwdata = wdata;
    req.pstrb = write ? strb : '0;
    req.psel = 1'b1;
    apb_req[node] <= req;
    @(posedge clk);
    req.penable = 1'b1;
    apb_req[node] <= req;
    do begin
      @(posedge clk);
      waited++;
    end while (apb_rsp[node].pready !== 1'b1 && waited < 16);
    if (waited > 1)
      env.error($sformatf("node%0d APB %04h took %0d wait states", node, addr, waited - 1));
    rdata = apb_rsp[node].prdata;
    err   = apb_rsp[node].pslverr;
    apb_req[node] <= '0;
  endtask

  task automatic apb_write(input int node, input logic [ApbAddrW-1:0] addr,
                           input logic [ApbDataW-1:0] data, input bit expect_err = 0);
    logic [ApbDataW-1:0] rdata;
    logic err;
    apb_access(node, 1'b1, addr, data, rdata, err);
    if (err !== expect_err) begin
      env.error($sformatf(
                "node%0d APB write %04h: PSLVERR=%b, expected %b", node, addr, err, expect_err));
    end
  endtask

  task automatic apb_read(input int node, input logic [ApbAddrW-1:0] addr,
                          output logic [ApbDataW-1:0] data, input bit expect_err = 0);
    logic err;
    apb_access(node, 1'b0, addr, '0, data, err);
    if (err !== expect_err) begin
      env.error($sformatf(
                "node%0d APB read %04h: PSLVERR=%b, expected %b", node, addr, err, expect_err));
    end
  endtask

  `include "hsk_tb_tests.svh"

endmodule
