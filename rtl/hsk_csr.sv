// APB4 registers, link counters, the restart command and the fault log.
// Every transfer completes in its access cycle. The address is decoded in the setup phase, so the
// port and every write enable start at flops, and the registers are read in the access cycle as a
// flat AND-OR of the selected word. Table entries are built in the staging registers and leave as
// one registered commit pulse.
module hsk_csr
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
  import hsk_csr_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = hsk_pkg::apb_req_t,
    parameter type apb_rsp_t = hsk_pkg::apb_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // APB4 slave
    input  apb_req_t                      apb_req_i,
    output apb_rsp_t                      apb_rsp_o,
    output logic                          irq_o,
    // configuration
    output csr_cfg_t                      cfg_o,
    output fab_win_wr_t                   win_wr_o,
    output guard_commit_t                 guard_commit_o,
    input  logic                          guard_busy_i,
    // status and link counter events
    input  logic           [MaxPeers-1:0] sess_up_i,
    input  tx_count_t                     tx_count_i,
    input  rx_count_t                     rx_count_i,
    input  tgt_count_t                    tgt_count_i,
    // restart command to tx
    output peer_event_t                   restart_o,
    // fault reports
    input  logic                          ingress_fault_valid_i,
    input  fault_t                        ingress_fault_i,
    input  logic                          shaper_fault_valid_i,
    input  fault_t                        shaper_fault_i,
    input  logic                          guard_fault_valid_i,
    input  fault_t                        guard_fault_i,
    input  logic                          complete_fault_valid_i,
    input  fault_t                        complete_fault_i,
    input  logic                          tx_fault_valid_i,
    input  fault_t                        tx_fault_i,
    // shaping settings
    output acl_commit_t                   acl_commit_o,
    output bucket_commit_t                bucket_commit_o,
    output cap_commit_t                   cap_commit_o
);

  localparam logic [ApbDataW-1:0] IdValue = 32'h48534B01;
  localparam int unsigned OverflowW = 16;
  localparam int unsigned FaultDepth = 16;
  localparam int unsigned NumFaultSources = 5;
  localparam int unsigned PeerCountW = 16;
  localparam int unsigned NodeCountW = 32;
  localparam int unsigned NumPeerCounters = 6;
  localparam int unsigned NumNodeCounters = 9;

  // -------------------------------------------------------------------------
  // APB access
  // -------------------------------------------------------------------------

  logic ready;
  logic write_q;
  word_addr_t write_addr_q;
  logic write_guard_row_q;
  read_sel_t read_sel_q;
  guard_sel_t guard_sel_q;
  logic pslverr_q;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] wdata;

  hsk_csr_decode u_decode (
      .clk_i,
      .rst_ni,
      .psel_i           (apb_req_i.psel),
      .penable_i        (apb_req_i.penable),
      .pwrite_i         (apb_req_i.pwrite),
      .paddr_i          (apb_req_i.paddr),
      .ready_o          (ready),
      .write_o          (write_q),
      .write_addr_o     (write_addr_q),
      .write_guard_row_o(write_guard_row_q),
      .read_sel_o       (read_sel_q),
      .guard_sel_o      (guard_sel_q),
      .error_o          (pslverr_q)
  );

  for (genvar b = 0; b < ApbDataW / 8; b++) begin : gen_byte_mask
    assign byte_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
  end

  // lanes without a strobe read as zero for commands
  assign wdata = apb_req_i.pwdata & byte_mask;

  // PPROT is ignored, and the staging takes the upper command bits
  logic unused_bits;

  assign unused_bits = ^{apb_req_i.pprot, wdata[31:6]};

  // -------------------------------------------------------------------------
  // Configuration registers
  // -------------------------------------------------------------------------

  logic [ApbDataW-1:0] ctrl_q;
  logic [ApbDataW-1:0] own_peer_q;
  logic [ApbDataW-1:0] mac_lo_q;
  logic [ApbDataW-1:0] mac_hi_q;
  logic [ApbDataW-1:0] etype_q;
  logic [ApbDataW-1:0] incarnation_q;
  logic [ApbDataW-1:0] rtx_timeout_q;
  logic [ApbDataW-1:0] retry_limit_q;
  logic [ApbDataW-1:0] busy_backoff_q;
  logic [ApbDataW-1:0] e2e_timeout_q;
  logic [ApbDataW-1:0] irq_enable_q;
  logic [ApbDataW-1:0] cnt_peer_sel_q;

  // implemented bits of each register
  localparam logic [ApbDataW-1:0] CtrlBits = 32'h0000_0001;
  localparam logic [ApbDataW-1:0] PeerBits = 32'h0000_003F;
  localparam logic [ApbDataW-1:0] MacLoBits = 32'hFFFF_FFC0;
  localparam logic [ApbDataW-1:0] RetryBits = 32'h0000_000F;
  localparam logic [ApbDataW-1:0] IrqBits = 32'h0000_0003;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      own_peer_q <= '0;
      mac_lo_q <= '0;
      mac_hi_q <= 32'h0000_0200;
      etype_q <= 32'h0000_88B5;
      incarnation_q <= '0;
      rtx_timeout_q <= 32'd2048;
      retry_limit_q <= 32'd8;
      busy_backoff_q <= 32'd256;
      e2e_timeout_q <= 32'd1048576;
      irq_enable_q <= '0;
      cnt_peer_sel_q <= '0;
    end else if (write_q) begin
      unique case (write_addr_q)
        RegCtrl: ctrl_q <= merge(ctrl_q, apb_req_i.pwdata, byte_mask & CtrlBits);
        RegOwnPeer: own_peer_q <= merge(own_peer_q, apb_req_i.pwdata, byte_mask & PeerBits);
        RegMacLo: mac_lo_q <= merge(mac_lo_q, apb_req_i.pwdata, byte_mask & MacLoBits);
        RegMacHi: mac_hi_q <= merge(mac_hi_q, apb_req_i.pwdata, byte_mask & Bits16);
        RegEtype: etype_q <= merge(etype_q, apb_req_i.pwdata, byte_mask & Bits16);
        RegIncarnation: incarnation_q <= merge(incarnation_q, apb_req_i.pwdata, byte_mask & Bits16);
        RegRtxTimeout: rtx_timeout_q <= merge(rtx_timeout_q, apb_req_i.pwdata, byte_mask & Bits24);
        RegRetryLimit:
        retry_limit_q <= merge(retry_limit_q, apb_req_i.pwdata, byte_mask & RetryBits);
        RegBusyBackoff:
        busy_backoff_q <= merge(busy_backoff_q, apb_req_i.pwdata, byte_mask & Bits24);
        RegE2eTimeout: e2e_timeout_q <= merge(e2e_timeout_q, apb_req_i.pwdata, byte_mask & Bits24);
        RegIrqEnable: irq_enable_q <= merge(irq_enable_q, apb_req_i.pwdata, byte_mask & IrqBits);
        RegCntPeerSel:
        cnt_peer_sel_q <= merge(cnt_peer_sel_q, apb_req_i.pwdata, byte_mask & PeerBits);
        default: ;
      endcase
    end
  end

  always_comb begin
    cfg_o = '0;
    cfg_o.link_en = ctrl_q[0];
    cfg_o.own_peer = own_peer_q[PeerW-1:0];
    cfg_o.mac_prefix = {mac_hi_q[15:0], mac_lo_q[31:PeerW]};
    cfg_o.etype = etype_q[15:0];
    cfg_o.incarnation = incarnation_q[IncW-1:0];
    cfg_o.rtx_timeout = rtx_timeout_q[TimerW-1:0];
    cfg_o.retry_limit = retry_limit_q[RetryW-1:0];
    cfg_o.busy_backoff = busy_backoff_q[TimerW-1:0];
    cfg_o.e2e_timeout = e2e_timeout_q[TimerW-1:0];
  end

  // -------------------------------------------------------------------------
  // Staging registers and commits
  // -------------------------------------------------------------------------

  logic [NumReadRegs-1:0][ApbDataW-1:0] staging_value;
  logic [ GuardWords-1:0][ApbDataW-1:0] guard_value;

  hsk_csr_staging #(
      .Cfg(Cfg)
  ) u_staging (
      .clk_i,
      .rst_ni,
      .write_i          (write_q),
      .write_addr_i     (write_addr_q),
      .write_guard_row_i(write_guard_row_q),
      .wdata_i          (wdata),
      .byte_mask_i      (byte_mask),
      .win_wr_o,
      .guard_commit_o,
      .guard_busy_i,
      .acl_commit_o,
      .bucket_commit_o,
      .cap_commit_o,
      .read_value_o     (staging_value),
      .guard_value_o    (guard_value)
  );

  // -------------------------------------------------------------------------
  // Restart command and link counters
  // -------------------------------------------------------------------------

  logic peer_restart;
  logic cnt_clear;
  logic [NumPeerCounters-1:0][PeerCountW-1:0] peer_count;
  logic [NumNodeCounters-1:0][NodeCountW-1:0] node_count;

  assign peer_restart = write_to(write_q, write_addr_q, RegPeerRestart);
  assign cnt_clear = write_to(write_q, write_addr_q, RegCntClear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_o <= '0;
    end else begin
      restart_o.valid <= peer_restart;
      if (peer_restart) restart_o.peer <= wdata[PeerW-1:0];
    end
  end

  hsk_csr_counters #(
      .PeerCountW(PeerCountW),
      .NodeCountW(NodeCountW)
  ) u_counters (
      .clk_i,
      .rst_ni,
      .tx_count_i,
      .rx_count_i,
      .tgt_count_i,
      .clear_i     (cnt_clear),
      .peer_sel_i  (cnt_peer_sel_q[PeerW-1:0]),
      .peer_count_o(peer_count),
      .node_count_o(node_count)
  );

  // -------------------------------------------------------------------------
  // Fault log and interrupt
  // -------------------------------------------------------------------------

  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);

  logic fault_pop;
  logic fault_head_valid;
  fault_t fault_head;
  logic [FaultCountW-1:0] fault_count;
  logic [OverflowW-1:0] overflow_count;
  logic fault_overflow;

  assign fault_pop = write_to(write_q, write_addr_q, RegFaultPop);

  hsk_csr_fault_log #(
      .NumSources(NumFaultSources),
      .Depth(FaultDepth),
      .OverflowW(OverflowW)
  ) u_fault_log (
      .clk_i,
      .rst_ni,
      .report_valid_i({
        tx_fault_valid_i,
        complete_fault_valid_i,
        guard_fault_valid_i,
        shaper_fault_valid_i,
        ingress_fault_valid_i
      }),
      .report_i({tx_fault_i, complete_fault_i, guard_fault_i, shaper_fault_i, ingress_fault_i}),
      .pop_i(fault_pop),
      .head_valid_o(fault_head_valid),
      .head_o(fault_head),
      .count_o(fault_count),
      .overflow_count_o(overflow_count),
      .overflow_o(fault_overflow)
  );

  logic irq_fault_q;
  logic irq_overflow_q;
  logic irq_clear_fault;
  logic irq_clear_overflow;

  assign irq_clear_fault = write_to(write_q, write_addr_q, RegIrqStatus) && wdata[0];
  assign irq_clear_overflow = write_to(write_q, write_addr_q, RegIrqStatus) && wdata[1];

  // FAULT stays set while the log holds entries, so a clear only takes once it is empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_fault_q <= 1'b0;
      irq_overflow_q <= 1'b0;
    end else begin
      irq_fault_q <= fault_head_valid || (irq_fault_q && !irq_clear_fault);
      irq_overflow_q <= fault_overflow || (irq_overflow_q && !irq_clear_overflow);
    end
  end

  assign irq_o = (irq_fault_q && irq_enable_q[0]) || (irq_overflow_q && irq_enable_q[1]);

  // -------------------------------------------------------------------------
  // Read data
  // -------------------------------------------------------------------------

  logic [NumReadRegs-1:0][ApbDataW-1:0] read_value;
  logic [ApbDataW-1:0] fault_info;
  logic [ApbDataW-1:0] prdata;

  // Values
  always_comb begin
    fault_info = '0;
    fault_info[31] = fault_head_valid;
    fault_info[27:24] = fault_head.code;
    fault_info[21:16] = fault_head.peer;
    fault_info[13:8] = fault_head.part;
  end

  // the staging words come from u_staging
  always_comb begin
    read_value = staging_value;
    read_value[ReadId] = IdValue;
    read_value[ReadCtrl] = ctrl_q;
    read_value[ReadOwnPeer] = own_peer_q;
    read_value[ReadMacLo] = mac_lo_q;
    read_value[ReadMacHi] = mac_hi_q;
    read_value[ReadEtype] = etype_q;
    read_value[ReadIncarnation] = incarnation_q;
    read_value[ReadRtxTimeout] = rtx_timeout_q;
    read_value[ReadRetryLimit] = retry_limit_q;
    read_value[ReadBusyBackoff] = busy_backoff_q;
    read_value[ReadE2eTimeout] = e2e_timeout_q;
    read_value[ReadIrqStatus] = {30'b0, irq_overflow_q, irq_fault_q};
    read_value[ReadIrqEnable] = irq_enable_q;
    read_value[ReadFaultStatus] = {overflow_count, 8'b0, 8'(fault_count)};
    read_value[ReadFaultInfo] = fault_info;
    read_value[ReadFaultAddrLo] = fault_head.addr[31:0];
    read_value[ReadFaultAddrHi] = {16'b0, fault_head.addr[FabAddrW-1:32]};
    read_value[ReadSessUpLo] = sess_up_i[31:0];
    read_value[ReadSessUpHi] = sess_up_i[63:32];
    read_value[ReadCntPeerSel] = cnt_peer_sel_q;
    for (int k = 0; k < NumPeerCounters; k++) begin
      read_value[int'(ReadCntRtxExpire)+k] = ApbDataW'(peer_count[k]);
    end
    for (int k = 0; k < NumNodeCounters; k++) begin
      read_value[int'(ReadCntDiscFcs)+k] = node_count[k];
    end
  end

  always_comb begin
    prdata = '0;
    for (int i = 0; i < NumReadRegs; i++) prdata |= {ApbDataW{read_sel_q[i]}} & read_value[i];
    for (int i = 0; i < GuardWords; i++) prdata |= {ApbDataW{guard_sel_q[i]}} & guard_value[i];
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata = prdata;
  end

`ifndef SYNTHESIS
  a_apb_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable && $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata, apb_req_i.pstrb}
  ));
  a_fault_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_count <= FaultCountW'(FaultDepth));
  a_fault_status_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_head_valid |=> irq_fault_q);
`endif

endmodule
