// One endpoint of the top-level testbench, as the synthesized netlist or as RTL
`timescale 1ns / 1ps

// The nodes that run as the netlist, one bit each
`ifndef HSK_GATE_NODES
`define HSK_GATE_NODES 7
`endif

module hsk_gate_node
  import hsk_pkg::*;
  import hsk_tb_pkg::*;
#(
    parameter int Node = 0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  fab_req_t  fab_req_i,
    output fab_rsp_t  fab_rsp_o,
    output hbm_req_t  hbm_req_o,
    input  hbm_rsp_t  hbm_rsp_i,
    output axis_req_t mac_tx_req_o,
    input  axis_rsp_t mac_tx_rsp_i,
    input  axis_req_t mac_rx_req_i,
    output axis_rsp_t mac_rx_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  localparam bit [NumNodes-1:0] GateNodes = `HSK_GATE_NODES;

  if (GateNodes[Node]) begin : g_netlist

    // The netlist is synthesized with the default configuration only.
    if (TbCfg != DefaultCfg) begin : g_cfg_mismatch
      $error("hsk_gate_node: the netlist needs the default configuration");
    end

    initial $display("node%0d runs the synthesized netlist", Node);

    gate_hsk_top u_top (
        .clk_i,
        .rst_ni,
        .fab_req_i,
        .fab_rsp_o,
        .hbm_req_o,
        .hbm_rsp_i,
        .mac_tx_req_o,
        .mac_tx_rsp_i,
        .mac_rx_req_i,
        .mac_rx_rsp_o,
        .apb_req_i,
        .apb_rsp_o,
        .irq_o
    );

  end else begin : g_rtl

    hsk_top #(
        .Cfg(TbCfg)
    ) u_top (
        .clk_i,
        .rst_ni,
        .fab_req_i,
        .fab_rsp_o,
        .hbm_req_o,
        .hbm_rsp_i,
        .mac_tx_req_o,
        .mac_tx_rsp_i,
        .mac_rx_req_i,
        .mac_rx_rsp_o,
        .apb_req_i,
        .apb_rsp_o,
        .irq_o
    );

  end

endmodule
