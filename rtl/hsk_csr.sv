// APB4 registers, table staging and the fault log.
// Every transfer completes in its access cycle. Window and guard entries are built in staging
// registers and leave as one registered pulse when software writes the commit register, so a unit
// never sees a half-written entry.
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
    // status
    input  logic           [MaxPeers-1:0] sess_up_i,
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

  // -------------------------------------------------------------------------
  // APB access
  // -------------------------------------------------------------------------

  logic ready_q;
  logic access;
  logic write;
  logic read;
  word_addr_t word_addr;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] wdata;

  // PREADY stays low in reset and rises on the first clock edge after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign write = access && apb_req_i.pwrite;
  assign read = access && !apb_req_i.pwrite;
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
        RegTagCapRd, RegTagCapWr:
        reg_access = AccessRw;
        RegId, RegFaultStatus, RegFaultInfo, RegFaultAddrLo, RegFaultAddrHi, RegSessUpLo,
        RegSessUpHi:
        reg_access = AccessRo;
        RegWinCommit, RegFaultPop, RegAclCommit, RegBucketCommit, RegTagCapCommit:
        reg_access = AccessWo;
        default: reg_access = AccessNone;
      endcase
    end
  end

  logic write_ok;
  logic slverr;

  assign write_ok = write && (reg_access inside {AccessRw, AccessWo});
  assign slverr = access && ((reg_access == AccessNone) ||
                             (apb_req_i.pwrite && (reg_access == AccessRo)) ||
                             (!apb_req_i.pwrite && (reg_access == AccessWo)));

  function automatic logic write_to(input logic enable, input word_addr_t address,
                                    input word_addr_t target);
    return enable && (address == target);
  endfunction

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
    end else if (write_ok) begin
      unique case (word_addr)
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
    end else if (write_ok && guard_row_hit) begin
      unique case (guard_field)
        GuardFieldBase:
        guard_base_q[guard_window] <= merge(
            guard_base_q[guard_window], apb_req_i.pwdata, byte_mask & GuardPageBits
        );
        GuardFieldLimit:
        guard_limit_q[guard_window] <= merge(
            guard_limit_q[guard_window], apb_req_i.pwdata, byte_mask & GuardPageBits
        );
        GuardFieldReloc:
        guard_reloc_q[guard_window] <= merge(
            guard_reloc_q[guard_window], apb_req_i.pwdata, byte_mask & GuardPageBits
        );
        default:
        guard_ctrl_q[guard_window] <= merge(
            guard_ctrl_q[guard_window], apb_req_i.pwdata, byte_mask & GuardCtrlBits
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
    end else if (write_ok) begin
      unique case (word_addr)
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

  assign win_commit = write_to(write_ok, word_addr, RegWinCommit);
  assign guard_commit = write_to(write_ok, word_addr, RegGuardCommit);
  assign acl_commit = write_to(write_ok, word_addr, RegAclCommit);
  assign bucket_commit = write_to(write_ok, word_addr, RegBucketCommit);
  assign cap_commit = write_to(write_ok, word_addr, RegTagCapCommit);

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
  // Fault log and interrupt
  // -------------------------------------------------------------------------

  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);

  logic fault_pop;
  logic fault_head_valid;
  fault_t fault_head;
  logic [FaultCountW-1:0] fault_count;
  logic [OverflowW-1:0] overflow_count;
  logic fault_overflow;

  assign fault_pop = write_to(write_ok, word_addr, RegFaultPop);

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

  assign irq_clear_fault = write_to(write_ok, word_addr, RegIrqStatus) && wdata[0];
  assign irq_clear_overflow = write_to(write_ok, word_addr, RegIrqStatus) && wdata[1];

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

  logic [ApbDataW-1:0] rdata;

  always_comb begin
    rdata = '0;
    if (guard_row_hit) begin
      unique case (guard_field)
        GuardFieldBase: rdata = guard_base_q[guard_window];
        GuardFieldLimit: rdata = guard_limit_q[guard_window];
        GuardFieldReloc: rdata = guard_reloc_q[guard_window];
        default: rdata = guard_ctrl_q[guard_window];
      endcase
    end else begin
      unique case (word_addr)
        RegId: rdata = IdValue;
        RegCtrl: rdata = ctrl_q;
        RegOwnPeer: rdata = own_peer_q;
        RegMacLo: rdata = mac_lo_q;
        RegMacHi: rdata = mac_hi_q;
        RegEtype: rdata = etype_q;
        RegIncarnation: rdata = incarnation_q;
        RegRtxTimeout: rdata = rtx_timeout_q;
        RegRetryLimit: rdata = retry_limit_q;
        RegBusyBackoff: rdata = busy_backoff_q;
        RegE2eTimeout: rdata = e2e_timeout_q;
        RegIrqStatus: rdata = {30'b0, irq_overflow_q, irq_fault_q};
        RegIrqEnable: rdata = irq_enable_q;
        RegFaultStatus: rdata = {overflow_count, 8'b0, 8'(fault_count)};
        RegFaultInfo: begin
          rdata[31] = fault_head_valid;
          rdata[27:24] = fault_head.code;
          rdata[21:16] = fault_head.peer;
          rdata[13:8] = fault_head.part;
        end
        RegFaultAddrLo: rdata = fault_head.addr[31:0];
        RegFaultAddrHi: rdata = {16'b0, fault_head.addr[FabAddrW-1:32]};
        RegWinBaseLo: rdata = win_base_lo_q;
        RegWinBaseHi: rdata = win_base_hi_q;
        RegWinLimitLo: rdata = win_limit_lo_q;
        RegWinLimitHi: rdata = win_limit_hi_q;
        RegWinRemoteLo: rdata = win_remote_lo_q;
        RegWinRemoteHi: rdata = win_remote_hi_q;
        RegGuardCommit: rdata = {18'b0, guard_last_part_q, 7'b0, guard_busy};
        RegAclReadLo: rdata = acl_read_q[0];
        RegAclReadHi: rdata = acl_read_q[1];
        RegAclWriteLo: rdata = acl_write_q[0];
        RegAclWriteHi: rdata = acl_write_q[1];
        RegAclAtomicLo: rdata = acl_atomic_q[0];
        RegAclAtomicHi: rdata = acl_atomic_q[1];
        RegBucketRate: rdata = bucket_rate_q;
        RegBucketBurst: rdata = bucket_burst_q;
        RegDrrQuantum: rdata = drr_quantum_q;
        RegTagCapRd: rdata = tag_cap_rd_q;
        RegTagCapWr: rdata = tag_cap_wr_q;
        RegSessUpLo: rdata = sess_up_i[31:0];
        RegSessUpHi: rdata = sess_up_i[63:32];
        default: ;
      endcase
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready_q;
    apb_rsp_o.pslverr = slverr;
    apb_rsp_o.prdata = (read && !slverr) ? rdata : '0;
  end

`ifndef SYNTHESIS
  logic setup_seen_q;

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
