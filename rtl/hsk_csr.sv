// APB4 registers, table staging and the fault log.
// Every transfer completes in its access cycle. The address is decoded in the setup phase, and the
// read select, PSLVERR and the write select are registered there, so the port and every write enable
// start at flops. Window and guard entries are built in staging registers and leave as one registered
// pulse when software writes the commit register, so a unit never sees a half-written entry.
module hsk_csr
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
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

  // word offsets (byte offset / 4)
  localparam int unsigned WordW = ApbAddrW - 2;
  typedef logic [WordW-1:0] word_addr_t;

  localparam word_addr_t RegId = word_addr_t'('h000 >> 2);
  localparam word_addr_t RegCtrl = word_addr_t'('h004 >> 2);
  localparam word_addr_t RegOwnPeer = word_addr_t'('h008 >> 2);
  localparam word_addr_t RegMacLo = word_addr_t'('h00C >> 2);
  localparam word_addr_t RegMacHi = word_addr_t'('h010 >> 2);
  localparam word_addr_t RegEtype = word_addr_t'('h014 >> 2);
  localparam word_addr_t RegIncarnation = word_addr_t'('h018 >> 2);
  localparam word_addr_t RegRtxTimeout = word_addr_t'('h01C >> 2);
  localparam word_addr_t RegRetryLimit = word_addr_t'('h020 >> 2);
  localparam word_addr_t RegBusyBackoff = word_addr_t'('h024 >> 2);
  localparam word_addr_t RegE2eTimeout = word_addr_t'('h028 >> 2);
  localparam word_addr_t RegPeerRestart = word_addr_t'('h030 >> 2);
  localparam word_addr_t RegIrqStatus = word_addr_t'('h040 >> 2);
  localparam word_addr_t RegIrqEnable = word_addr_t'('h044 >> 2);
  localparam word_addr_t RegFaultStatus = word_addr_t'('h050 >> 2);
  localparam word_addr_t RegFaultInfo = word_addr_t'('h054 >> 2);
  localparam word_addr_t RegFaultAddrLo = word_addr_t'('h058 >> 2);
  localparam word_addr_t RegFaultAddrHi = word_addr_t'('h05C >> 2);
  localparam word_addr_t RegFaultPop = word_addr_t'('h060 >> 2);
  localparam word_addr_t RegWinBaseLo = word_addr_t'('h080 >> 2);
  localparam word_addr_t RegWinBaseHi = word_addr_t'('h084 >> 2);
  localparam word_addr_t RegWinLimitLo = word_addr_t'('h088 >> 2);
  localparam word_addr_t RegWinLimitHi = word_addr_t'('h08C >> 2);
  localparam word_addr_t RegWinRemoteLo = word_addr_t'('h090 >> 2);
  localparam word_addr_t RegWinRemoteHi = word_addr_t'('h094 >> 2);
  localparam word_addr_t RegWinCommit = word_addr_t'('h098 >> 2);
  localparam word_addr_t RegGuardCommit = word_addr_t'('h180 >> 2);
  localparam word_addr_t RegSessUpLo = word_addr_t'('h200 >> 2);
  localparam word_addr_t RegSessUpHi = word_addr_t'('h204 >> 2);
  localparam word_addr_t RegAclReadLo = word_addr_t'('h300 >> 2);
  localparam word_addr_t RegAclReadHi = word_addr_t'('h304 >> 2);
  localparam word_addr_t RegAclWriteLo = word_addr_t'('h308 >> 2);
  localparam word_addr_t RegAclWriteHi = word_addr_t'('h30C >> 2);
  localparam word_addr_t RegAclAtomicLo = word_addr_t'('h310 >> 2);
  localparam word_addr_t RegAclAtomicHi = word_addr_t'('h314 >> 2);
  localparam word_addr_t RegAclCommit = word_addr_t'('h318 >> 2);
  localparam word_addr_t RegBucketRate = word_addr_t'('h340 >> 2);
  localparam word_addr_t RegBucketBurst = word_addr_t'('h344 >> 2);
  localparam word_addr_t RegDrrQuantum = word_addr_t'('h348 >> 2);
  localparam word_addr_t RegBucketCommit = word_addr_t'('h34C >> 2);
  localparam word_addr_t RegTagCapRd = word_addr_t'('h380 >> 2);
  localparam word_addr_t RegTagCapWr = word_addr_t'('h384 >> 2);
  localparam word_addr_t RegTagCapCommit = word_addr_t'('h388 >> 2);
  localparam word_addr_t RegCntPeerSel = word_addr_t'('h400 >> 2);
  localparam word_addr_t RegCntClear = word_addr_t'('h404 >> 2);
  localparam word_addr_t RegCntRtxExpire = word_addr_t'('h410 >> 2);
  localparam word_addr_t RegCntNakRx = word_addr_t'('h414 >> 2);
  localparam word_addr_t RegCntBusyRx = word_addr_t'('h418 >> 2);
  localparam word_addr_t RegCntReplay = word_addr_t'('h41C >> 2);
  localparam word_addr_t RegCntNakTx = word_addr_t'('h420 >> 2);
  localparam word_addr_t RegCntBusyTx = word_addr_t'('h424 >> 2);
  localparam word_addr_t RegCntDiscFcs = word_addr_t'('h440 >> 2);
  localparam word_addr_t RegCntDiscHdrCrc = word_addr_t'('h444 >> 2);
  localparam word_addr_t RegCntDiscElemCrc = word_addr_t'('h448 >> 2);
  localparam word_addr_t RegCntDiscTrunc = word_addr_t'('h44C >> 2);
  localparam word_addr_t RegCntDiscSeqGap = word_addr_t'('h450 >> 2);
  localparam word_addr_t RegCntDiscDup = word_addr_t'('h454 >> 2);
  localparam word_addr_t RegCntDiscRefused = word_addr_t'('h458 >> 2);
  localparam word_addr_t RegCntDiscSession = word_addr_t'('h45C >> 2);
  localparam word_addr_t RegHbmStray = word_addr_t'('h460 >> 2);

  // guard staging row: 0x100 + 16 * window + 4 * field
  localparam logic [WordW-1:0] GuardRowBase = WordW'('h100 >> 2);
  localparam int unsigned GuardFieldW = 2;
  localparam int unsigned GuardRowWords = GuardWindows * 4;
  localparam logic [1:0] GuardFieldBase = 2'd0;
  localparam logic [1:0] GuardFieldLimit = 2'd1;
  localparam logic [1:0] GuardFieldReloc = 2'd2;
  localparam logic [1:0] GuardFieldCtrl = 2'd3;

  localparam logic [ApbDataW-1:0] IdValue = 32'h48534B01;
  localparam int unsigned PageW = HbmAddrW - WinShift;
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

  logic ready_q;
  logic setup;
  word_addr_t word_addr;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] wdata;

  // PREADY stays low in reset and rises on the first clock edge after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // A transfer is decoded in the cycle before it completes: its setup phase, or the access that
  // PREADY held in the first cycle after reset.
  assign setup = apb_req_i.psel && !(apb_req_i.penable && ready_q);
  assign word_addr = apb_req_i.paddr[ApbAddrW-1:2];

  for (genvar b = 0; b < ApbDataW / 8; b++) begin : gen_byte_mask
    assign byte_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
  end

  // lanes without a strobe read as zero for commands
  assign wdata = apb_req_i.pwdata & byte_mask;

  // PPROT and the command bits that no register defines are ignored
  logic unused_bits;

  assign unused_bits = ^{apb_req_i.pprot, wdata[31:17], wdata[15:14], wdata[7:6]};

  function automatic logic [ApbDataW-1:0] merge(input logic [ApbDataW-1:0] old_value,
                                                input logic [ApbDataW-1:0] new_value,
                                                input logic [ApbDataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // -------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------

  typedef enum logic [1:0] {
    AccessRw   = 2'd0,
    AccessRo   = 2'd1,
    AccessWo   = 2'd2,
    AccessNone = 2'd3
  } access_e;

  logic guard_row_hit;
  logic [GuardWinIdxW-1:0] guard_window;
  logic [1:0] guard_field;
  access_e reg_access;

  assign guard_row_hit = (word_addr >= GuardRowBase) &&
      (word_addr < GuardRowBase + WordW'(GuardRowWords));
  assign guard_window = word_addr[GuardFieldW+:GuardWinIdxW];
  assign guard_field = word_addr[GuardFieldW-1:0];

  always_comb begin
    if (guard_row_hit) begin
      reg_access = AccessRw;
    end else begin
      unique case (word_addr)
        RegCtrl, RegOwnPeer, RegMacLo, RegMacHi, RegEtype, RegIncarnation, RegRtxTimeout,
        RegRetryLimit, RegBusyBackoff, RegE2eTimeout, RegIrqStatus, RegIrqEnable,
        RegWinBaseLo, RegWinBaseHi, RegWinLimitLo, RegWinLimitHi, RegWinRemoteLo,
        RegWinRemoteHi, RegGuardCommit, RegAclReadLo, RegAclReadHi, RegAclWriteLo, RegAclWriteHi,
        RegAclAtomicLo, RegAclAtomicHi, RegBucketRate, RegBucketBurst, RegDrrQuantum,
        RegTagCapRd, RegTagCapWr, RegCntPeerSel:
        reg_access = AccessRw;
        RegId, RegFaultStatus, RegFaultInfo, RegFaultAddrLo, RegFaultAddrHi, RegSessUpLo,
        RegSessUpHi, RegCntRtxExpire, RegCntNakRx, RegCntBusyRx, RegCntReplay, RegCntNakTx,
        RegCntBusyTx, RegCntDiscFcs, RegCntDiscHdrCrc, RegCntDiscElemCrc, RegCntDiscTrunc,
        RegCntDiscSeqGap, RegCntDiscDup, RegCntDiscRefused, RegCntDiscSession, RegHbmStray:
        reg_access = AccessRo;
        RegWinCommit, RegFaultPop, RegAclCommit, RegBucketCommit, RegTagCapCommit,
        RegPeerRestart, RegCntClear:
        reg_access = AccessWo;
        default: reg_access = AccessNone;
      endcase
    end
  end

  logic setup_error;

  assign setup_error = (reg_access == AccessNone) ||
      (apb_req_i.pwrite && (reg_access == AccessRo)) ||
      (!apb_req_i.pwrite && (reg_access == AccessWo));

  function automatic logic write_to(input logic enable, input word_addr_t address,
                                    input word_addr_t target);
    return enable && (address == target);
  endfunction

  // Write select
  // PREADY is high once out of reset, so the cycle after a setup phase is always its access, with
  // the same address. The write is therefore decoded in the setup phase and only its data is taken
  // from the access phase.
  logic write_q;
  word_addr_t write_addr_q;
  logic write_guard_row_q;
  logic [GuardWinIdxW-1:0] write_window;
  logic [1:0] write_field;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_addr_q <= '0;
      write_guard_row_q <= 1'b0;
    end else begin
      write_q <= setup && apb_req_i.pwrite && (reg_access inside {AccessRw, AccessWo});
      if (setup) begin
        write_addr_q <= word_addr;
        write_guard_row_q <= guard_row_hit;
      end
    end
  end

  assign write_window = write_addr_q[GuardFieldW+:GuardWinIdxW];
  assign write_field  = write_addr_q[GuardFieldW-1:0];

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
  logic [ApbDataW-1:0] win_base_lo_q;
  logic [ApbDataW-1:0] win_base_hi_q;
  logic [ApbDataW-1:0] win_limit_lo_q;
  logic [ApbDataW-1:0] win_limit_hi_q;
  logic [ApbDataW-1:0] win_remote_lo_q;
  logic [ApbDataW-1:0] win_remote_hi_q;
  logic [ApbDataW-1:0] cnt_peer_sel_q;

  // implemented bits of each register
  localparam logic [ApbDataW-1:0] CtrlBits = 32'h0000_0001;
  localparam logic [ApbDataW-1:0] PeerBits = 32'h0000_003F;
  localparam logic [ApbDataW-1:0] MacLoBits = 32'hFFFF_FFC0;
  localparam logic [ApbDataW-1:0] Bits16 = 32'h0000_FFFF;
  localparam logic [ApbDataW-1:0] Bits24 = 32'h00FF_FFFF;
  localparam logic [ApbDataW-1:0] RetryBits = 32'h0000_000F;
  localparam logic [ApbDataW-1:0] IrqBits = 32'h0000_0003;
  localparam logic [ApbDataW-1:0] PageLoBits = 32'hFFFF_F000;
  localparam logic [ApbDataW-1:0] RemoteHiBits = 32'h0000_00FF;
  localparam logic [ApbDataW-1:0] GuardPageBits = 32'h0FFF_FFFF;
  localparam logic [ApbDataW-1:0] GuardCtrlBits = 32'h0000_000F;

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
      win_base_lo_q <= '0;
      win_base_hi_q <= '0;
      win_limit_lo_q <= '0;
      win_limit_hi_q <= '0;
      win_remote_lo_q <= '0;
      win_remote_hi_q <= '0;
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
        RegWinBaseLo:
        win_base_lo_q <= merge(win_base_lo_q, apb_req_i.pwdata, byte_mask & PageLoBits);
        RegWinBaseHi: win_base_hi_q <= merge(win_base_hi_q, apb_req_i.pwdata, byte_mask & Bits16);
        RegWinLimitLo:
        win_limit_lo_q <= merge(win_limit_lo_q, apb_req_i.pwdata, byte_mask & PageLoBits);
        RegWinLimitHi:
        win_limit_hi_q <= merge(win_limit_hi_q, apb_req_i.pwdata, byte_mask & Bits16);
        RegWinRemoteLo:
        win_remote_lo_q <= merge(win_remote_lo_q, apb_req_i.pwdata, byte_mask & PageLoBits);
        RegWinRemoteHi:
        win_remote_hi_q <= merge(win_remote_hi_q, apb_req_i.pwdata, byte_mask & RemoteHiBits);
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
  // Guard staging row
  // -------------------------------------------------------------------------

  logic [GuardWindows-1:0][ApbDataW-1:0] guard_base_q;
  logic [GuardWindows-1:0][ApbDataW-1:0] guard_limit_q;
  logic [GuardWindows-1:0][ApbDataW-1:0] guard_reloc_q;
  logic [GuardWindows-1:0][ApbDataW-1:0] guard_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_base_q  <= '0;
      guard_limit_q <= '0;
      guard_reloc_q <= '0;
      guard_ctrl_q  <= '0;
    end else if (write_q && write_guard_row_q) begin
      unique case (write_field)
        GuardFieldBase:
        guard_base_q[write_window] <= merge(
            guard_base_q[write_window], apb_req_i.pwdata, byte_mask & GuardPageBits
        );
        GuardFieldLimit:
        guard_limit_q[write_window] <= merge(
            guard_limit_q[write_window], apb_req_i.pwdata, byte_mask & GuardPageBits
        );
        GuardFieldReloc:
        guard_reloc_q[write_window] <= merge(
            guard_reloc_q[write_window], apb_req_i.pwdata, byte_mask & GuardPageBits
        );
        GuardFieldCtrl:
        guard_ctrl_q[write_window] <= merge(
            guard_ctrl_q[write_window], apb_req_i.pwdata, byte_mask & GuardCtrlBits
        );
      endcase
    end
  end

  guard_win_t [GuardWindows-1:0] guard_row;

  for (genvar w = 0; w < GuardWindows; w++) begin : gen_guard_row
    assign guard_row[w].valid = guard_ctrl_q[w][0];
    assign guard_row[w].perm_read = guard_ctrl_q[w][1];
    assign guard_row[w].perm_write = guard_ctrl_q[w][2];
    assign guard_row[w].perm_atomic = guard_ctrl_q[w][3];
    assign guard_row[w].base = guard_base_q[w][PageW-1:0];
    assign guard_row[w].limit = guard_limit_q[w][PageW-1:0];
    assign guard_row[w].reloc = guard_reloc_q[w][PageW-1:0];
  end

  // -------------------------------------------------------------------------
  // Shaping staging registers
  // -------------------------------------------------------------------------

  localparam logic [ApbDataW-1:0] AllBits = '1;
  localparam logic [ApbDataW-1:0] BurstBits = 32'h0001_FFFF;
  localparam logic [ApbDataW-1:0] QuantumBits = 32'h0000_0FFF;
  localparam logic [ApbDataW-1:0] RdCapBits = 32'h0000_01FF;
  localparam logic [ApbDataW-1:0] WrCapBits = 32'h0000_00FF;

  logic [1:0][ApbDataW-1:0] acl_read_q;
  logic [1:0][ApbDataW-1:0] acl_write_q;
  logic [1:0][ApbDataW-1:0] acl_atomic_q;
  logic [ApbDataW-1:0] bucket_rate_q;
  logic [ApbDataW-1:0] bucket_burst_q;
  logic [ApbDataW-1:0] drr_quantum_q;
  logic [ApbDataW-1:0] tag_cap_rd_q;
  logic [ApbDataW-1:0] tag_cap_wr_q;

  // The ACL staging row resets to all ones and the bucket staging to the reset settings, so a
  // commit of untouched staging changes nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acl_read_q <= '1;
      acl_write_q <= '1;
      acl_atomic_q <= '1;
      bucket_rate_q <= ApbDataW'(ResetRate);
      bucket_burst_q <= ApbDataW'(ResetBurst);
      drr_quantum_q <= ApbDataW'(ResetQuantum);
      tag_cap_rd_q <= ApbDataW'(Cfg.NumRdTags);
      tag_cap_wr_q <= ApbDataW'(Cfg.NumWrTags);
    end else if (write_q) begin
      unique case (write_addr_q)
        RegAclReadLo: acl_read_q[0] <= merge(acl_read_q[0], apb_req_i.pwdata, byte_mask & AllBits);
        RegAclReadHi: acl_read_q[1] <= merge(acl_read_q[1], apb_req_i.pwdata, byte_mask & AllBits);
        RegAclWriteLo:
        acl_write_q[0] <= merge(acl_write_q[0], apb_req_i.pwdata, byte_mask & AllBits);
        RegAclWriteHi:
        acl_write_q[1] <= merge(acl_write_q[1], apb_req_i.pwdata, byte_mask & AllBits);
        RegAclAtomicLo:
        acl_atomic_q[0] <= merge(acl_atomic_q[0], apb_req_i.pwdata, byte_mask & AllBits);
        RegAclAtomicHi:
        acl_atomic_q[1] <= merge(acl_atomic_q[1], apb_req_i.pwdata, byte_mask & AllBits);
        RegBucketRate: bucket_rate_q <= merge(bucket_rate_q, apb_req_i.pwdata, byte_mask & Bits24);
        RegBucketBurst:
        bucket_burst_q <= merge(bucket_burst_q, apb_req_i.pwdata, byte_mask & BurstBits);
        RegDrrQuantum:
        drr_quantum_q <= merge(drr_quantum_q, apb_req_i.pwdata, byte_mask & QuantumBits);
        RegTagCapRd: tag_cap_rd_q <= merge(tag_cap_rd_q, apb_req_i.pwdata, byte_mask & RdCapBits);
        RegTagCapWr: tag_cap_wr_q <= merge(tag_cap_wr_q, apb_req_i.pwdata, byte_mask & WrCapBits);
        default: ;
      endcase
    end
  end

  // bursts above 64 KiB are taken as 64 KiB
  logic [BurstW-1:0] burst_clamped;

  assign burst_clamped = (bucket_burst_q[BurstW-1:0] > ResetBurst) ?
      ResetBurst : bucket_burst_q[BurstW-1:0];

  // -------------------------------------------------------------------------
  // Commits
  // -------------------------------------------------------------------------

  logic win_commit;
  logic guard_commit;
  logic [PartW-1:0] guard_last_part_q;
  logic guard_commit_seen_q;

  logic acl_commit;
  logic bucket_commit;
  logic cap_commit;

  assign win_commit = write_to(write_q, write_addr_q, RegWinCommit);
  assign guard_commit = write_to(write_q, write_addr_q, RegGuardCommit);
  assign acl_commit = write_to(write_q, write_addr_q, RegAclCommit);
  assign bucket_commit = write_to(write_q, write_addr_q, RegBucketCommit);
  assign cap_commit = write_to(write_q, write_addr_q, RegTagCapCommit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acl_commit_o <= '0;
      bucket_commit_o <= '0;
      cap_commit_o <= '0;
    end else begin
      acl_commit_o.valid <= acl_commit;
      if (acl_commit) begin
        acl_commit_o.part   <= wdata[PartW-1:0];
        acl_commit_o.read   <= acl_read_q;
        acl_commit_o.write  <= acl_write_q;
        acl_commit_o.atomic <= acl_atomic_q;
      end

      bucket_commit_o.valid <= bucket_commit;
      if (bucket_commit) begin
        bucket_commit_o.part <= wdata[PartW-1:0];
        bucket_commit_o.enable <= wdata[16];
        bucket_commit_o.rate <= bucket_rate_q[RateW-1:0];
        bucket_commit_o.burst <= burst_clamped;
        bucket_commit_o.quantum <= drr_quantum_q[QuantumW-1:0];
      end

      cap_commit_o.valid <= cap_commit;
      if (cap_commit) begin
        cap_commit_o.part   <= wdata[PartW-1:0];
        cap_commit_o.rd_cap <= tag_cap_rd_q[RdCapW-1:0];
        cap_commit_o.wr_cap <= tag_cap_wr_q[WrCapW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_wr_o <= '0;
      guard_commit_o <= '0;
      guard_last_part_q <= '0;
      guard_commit_seen_q <= 1'b0;
    end else begin
      win_wr_o.valid <= win_commit;
      if (win_commit) begin
        win_wr_o.idx <= wdata[FabWinIdxW-1:0];
        win_wr_o.win.valid <= wdata[16];
        win_wr_o.win.peer <= wdata[8+:PeerW];
        win_wr_o.win.base <= {win_base_hi_q[15:0], win_base_lo_q[31:WinShift]};
        win_wr_o.win.limit <= {win_limit_hi_q[15:0], win_limit_lo_q[31:WinShift]};
        win_wr_o.win.remote <= {win_remote_hi_q[7:0], win_remote_lo_q[31:WinShift]};
      end

      guard_commit_o.valid <= guard_commit;
      if (guard_commit) begin
        guard_commit_o.part <= wdata[PartW-1:0];
        guard_commit_o.row  <= guard_row;
        guard_last_part_q   <= wdata[PartW-1:0];
      end
      guard_commit_seen_q <= guard_commit_o.valid;
    end
  end

  // The guard raises its busy flag a cycle or two after the commit pulse, so BUSY also covers
  // those cycles. A read right after the commit write must not see the old table as done.
  logic guard_busy;

  assign guard_busy = guard_busy_i || guard_commit_o.valid || guard_commit_seen_q;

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

  // The read is split over the two phases. The setup phase decodes the address into one select bit
  // per readable word, and the access phase ORs the selected word onto PRDATA, so the port sees a
  // flat AND-OR behind flops and the registers are read in the access cycle.
  typedef enum logic [5:0] {
    ReadId,
    ReadCtrl,
    ReadOwnPeer,
    ReadMacLo,
    ReadMacHi,
    ReadEtype,
    ReadIncarnation,
    ReadRtxTimeout,
    ReadRetryLimit,
    ReadBusyBackoff,
    ReadE2eTimeout,
    ReadIrqStatus,
    ReadIrqEnable,
    ReadFaultStatus,
    ReadFaultInfo,
    ReadFaultAddrLo,
    ReadFaultAddrHi,
    ReadWinBaseLo,
    ReadWinBaseHi,
    ReadWinLimitLo,
    ReadWinLimitHi,
    ReadWinRemoteLo,
    ReadWinRemoteHi,
    ReadGuardCommit,
    ReadAclReadLo,
    ReadAclReadHi,
    ReadAclWriteLo,
    ReadAclWriteHi,
    ReadAclAtomicLo,
    ReadAclAtomicHi,
    ReadBucketRate,
    ReadBucketBurst,
    ReadDrrQuantum,
    ReadTagCapRd,
    ReadTagCapWr,
    ReadSessUpLo,
    ReadSessUpHi,
    ReadCntPeerSel,
    ReadCntRtxExpire,
    ReadCntNakRx,
    ReadCntBusyRx,
    ReadCntReplay,
    ReadCntNakTx,
    ReadCntBusyTx,
    ReadCntDiscFcs,
    ReadCntDiscHdrCrc,
    ReadCntDiscElemCrc,
    ReadCntDiscTrunc,
    ReadCntDiscSeqGap,
    ReadCntDiscDup,
    ReadCntDiscRefused,
    ReadCntDiscSession,
    ReadHbmStray,
    ReadNone
  } read_reg_e;

  localparam int unsigned NumReadRegs = 53;
  localparam int unsigned GuardWords = GuardWindows * 4;

  read_reg_e read_reg;
  logic [NumReadRegs-1:0] read_sel_q;
  logic [GuardWords-1:0] guard_sel_q;
  logic [NumReadRegs-1:0][ApbDataW-1:0] read_value;
  logic [GuardWords-1:0][ApbDataW-1:0] guard_value;
  logic [ApbDataW-1:0] fault_info;
  logic [ApbDataW-1:0] prdata;
  logic pslverr_q;

  always_comb begin
    unique case (word_addr)
      RegId: read_reg = ReadId;
      RegCtrl: read_reg = ReadCtrl;
      RegOwnPeer: read_reg = ReadOwnPeer;
      RegMacLo: read_reg = ReadMacLo;
      RegMacHi: read_reg = ReadMacHi;
      RegEtype: read_reg = ReadEtype;
      RegIncarnation: read_reg = ReadIncarnation;
      RegRtxTimeout: read_reg = ReadRtxTimeout;
      RegRetryLimit: read_reg = ReadRetryLimit;
      RegBusyBackoff: read_reg = ReadBusyBackoff;
      RegE2eTimeout: read_reg = ReadE2eTimeout;
      RegIrqStatus: read_reg = ReadIrqStatus;
      RegIrqEnable: read_reg = ReadIrqEnable;
      RegFaultStatus: read_reg = ReadFaultStatus;
      RegFaultInfo: read_reg = ReadFaultInfo;
      RegFaultAddrLo: read_reg = ReadFaultAddrLo;
      RegFaultAddrHi: read_reg = ReadFaultAddrHi;
      RegWinBaseLo: read_reg = ReadWinBaseLo;
      RegWinBaseHi: read_reg = ReadWinBaseHi;
      RegWinLimitLo: read_reg = ReadWinLimitLo;
      RegWinLimitHi: read_reg = ReadWinLimitHi;
      RegWinRemoteLo: read_reg = ReadWinRemoteLo;
      RegWinRemoteHi: read_reg = ReadWinRemoteHi;
      RegGuardCommit: read_reg = ReadGuardCommit;
      RegAclReadLo: read_reg = ReadAclReadLo;
      RegAclReadHi: read_reg = ReadAclReadHi;
      RegAclWriteLo: read_reg = ReadAclWriteLo;
      RegAclWriteHi: read_reg = ReadAclWriteHi;
      RegAclAtomicLo: read_reg = ReadAclAtomicLo;
      RegAclAtomicHi: read_reg = ReadAclAtomicHi;
      RegBucketRate: read_reg = ReadBucketRate;
      RegBucketBurst: read_reg = ReadBucketBurst;
      RegDrrQuantum: read_reg = ReadDrrQuantum;
      RegTagCapRd: read_reg = ReadTagCapRd;
      RegTagCapWr: read_reg = ReadTagCapWr;
      RegSessUpLo: read_reg = ReadSessUpLo;
      RegSessUpHi: read_reg = ReadSessUpHi;
      RegCntPeerSel: read_reg = ReadCntPeerSel;
      RegCntRtxExpire: read_reg = ReadCntRtxExpire;
      RegCntNakRx: read_reg = ReadCntNakRx;
      RegCntBusyRx: read_reg = ReadCntBusyRx;
      RegCntReplay: read_reg = ReadCntReplay;
      RegCntNakTx: read_reg = ReadCntNakTx;
      RegCntBusyTx: read_reg = ReadCntBusyTx;
      RegCntDiscFcs: read_reg = ReadCntDiscFcs;
      RegCntDiscHdrCrc: read_reg = ReadCntDiscHdrCrc;
      RegCntDiscElemCrc: read_reg = ReadCntDiscElemCrc;
      RegCntDiscTrunc: read_reg = ReadCntDiscTrunc;
      RegCntDiscSeqGap: read_reg = ReadCntDiscSeqGap;
      RegCntDiscDup: read_reg = ReadCntDiscDup;
      RegCntDiscRefused: read_reg = ReadCntDiscRefused;
      RegCntDiscSession: read_reg = ReadCntDiscSession;
      RegHbmStray: read_reg = ReadHbmStray;
      default: read_reg = ReadNone;
    endcase
  end

  // Select
  // The select is cleared in every cycle that is not a read setup phase, so it is set only in the
  // access cycle of a read. Write-only and unmapped words select nothing and read as zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sel_q  <= '0;
      guard_sel_q <= '0;
      pslverr_q   <= 1'b0;
    end else begin
      read_sel_q  <= '0;
      guard_sel_q <= '0;
      pslverr_q   <= setup && setup_error;
      if (setup && !apb_req_i.pwrite) begin
        if (guard_row_hit) guard_sel_q[{guard_window, guard_field}] <= 1'b1;
        else if (read_reg != ReadNone) read_sel_q[read_reg] <= 1'b1;
      end
    end
  end

  // Values
  always_comb begin
    fault_info = '0;
    fault_info[31] = fault_head_valid;
    fault_info[27:24] = fault_head.code;
    fault_info[21:16] = fault_head.peer;
    fault_info[13:8] = fault_head.part;
  end

  always_comb begin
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
    read_value[ReadWinBaseLo] = win_base_lo_q;
    read_value[ReadWinBaseHi] = win_base_hi_q;
    read_value[ReadWinLimitLo] = win_limit_lo_q;
    read_value[ReadWinLimitHi] = win_limit_hi_q;
    read_value[ReadWinRemoteLo] = win_remote_lo_q;
    read_value[ReadWinRemoteHi] = win_remote_hi_q;
    read_value[ReadGuardCommit] = {18'b0, guard_last_part_q, 7'b0, guard_busy};
    read_value[ReadAclReadLo] = acl_read_q[0];
    read_value[ReadAclReadHi] = acl_read_q[1];
    read_value[ReadAclWriteLo] = acl_write_q[0];
    read_value[ReadAclWriteHi] = acl_write_q[1];
    read_value[ReadAclAtomicLo] = acl_atomic_q[0];
    read_value[ReadAclAtomicHi] = acl_atomic_q[1];
    read_value[ReadBucketRate] = bucket_rate_q;
    read_value[ReadBucketBurst] = bucket_burst_q;
    read_value[ReadDrrQuantum] = drr_quantum_q;
    read_value[ReadTagCapRd] = tag_cap_rd_q;
    read_value[ReadTagCapWr] = tag_cap_wr_q;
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

  for (genvar w = 0; w < GuardWindows; w++) begin : gen_guard_value
    assign guard_value[4*w+int'(GuardFieldBase)]  = guard_base_q[w];
    assign guard_value[4*w+int'(GuardFieldLimit)] = guard_limit_q[w];
    assign guard_value[4*w+int'(GuardFieldReloc)] = guard_reloc_q[w];
    assign guard_value[4*w+int'(GuardFieldCtrl)]  = guard_ctrl_q[w];
  end

  always_comb begin
    prdata = '0;
    for (int i = 0; i < NumReadRegs; i++) prdata |= {ApbDataW{read_sel_q[i]}} & read_value[i];
    for (int i = 0; i < GuardWords; i++) prdata |= {ApbDataW{guard_sel_q[i]}} & guard_value[i];
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata = prdata;
  end

`ifndef SYNTHESIS
  logic access;
  logic setup_seen_q;

  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;

  // last cycle was a setup phase or a stalled access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) setup_seen_q <= 1'b0;
    else setup_seen_q <= apb_req_i.psel && (!apb_req_i.penable || !apb_rsp_o.pready);
  end

  a_apb_enable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable |-> setup_seen_q);
  a_apb_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable && $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata, apb_req_i.pstrb}
  ));
  a_response_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pslverr_q || (read_sel_q != '0) || (guard_sel_q != '0) |-> access);
  a_select_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_sel_q != '0) || (guard_sel_q != '0) |-> !apb_req_i.pwrite && !pslverr_q);
  a_one_read_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({read_sel_q, guard_sel_q}));
  a_write_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q |-> access && apb_req_i.pwrite && (word_addr == write_addr_q));
  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);
  a_win_commit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_wr_o.valid |-> $past(win_commit));
  a_shaping_commit_pulses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acl_commit_o.valid -> $past(
      acl_commit
  )) && (bucket_commit_o.valid -> $past(
      bucket_commit
  )) && (cap_commit_o.valid -> $past(
      cap_commit
  )));
  a_guard_commit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_commit_o.valid |-> $past(
      guard_commit
  ));
  a_fault_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_count <= FaultCountW'(FaultDepth));
  a_fault_status_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_head_valid |=> irq_fault_q);
`endif

endmodule
