// APB4 access decode of hsk_csr.
// PREADY is high once out of reset, so the cycle after a setup phase is always its access, with
// the same address, direction and strobes. The address is therefore decoded in the setup phase
// into a registered write select, a one-hot read select and PSLVERR, and the access cycle only
// takes its data from the bus.
module hsk_csr_decode
  import hsk_pkg::*;
  import hsk_csr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // APB request
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic       [ApbAddrW-1:0] paddr_i,
    // access phase
    output logic                      ready_o,
    output logic                      write_o,
    output word_addr_t                write_addr_o,
    output logic                      write_guard_row_o,
    output read_sel_t                 read_sel_o,
    output guard_sel_t                guard_sel_o,
    output logic                      error_o
);

  typedef enum logic [1:0] {
    AccessRw   = 2'd0,
    AccessRo   = 2'd1,
    AccessWo   = 2'd2,
    AccessNone = 2'd3
  } access_e;

  logic ready_q;
  logic setup;
  word_addr_t word_addr;
  logic guard_row_hit;
  logic [GuardWinIdxW-1:0] guard_window;
  logic [1:0] guard_field;
  access_e reg_access;
  logic setup_error;
  read_reg_e read_reg;

  logic write_q;
  word_addr_t write_addr_q;
  logic write_guard_row_q;
  read_sel_t read_sel_q;
  guard_sel_t guard_sel_q;
  logic error_q;

  // PREADY stays low in reset and rises on the first clock edge after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // A transfer is decoded in the cycle before it completes: its setup phase, or the access that
  // PREADY held in the first cycle after reset.
  assign setup = psel_i && !(penable_i && ready_q);
  assign word_addr = paddr_i[ApbAddrW-1:2];

  // Access kind
  assign guard_row_hit = (word_addr >= GuardRowBase) &&
      (word_addr < GuardRowBase + WordW'(GuardWords));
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

  assign setup_error = (reg_access == AccessNone) ||
      (pwrite_i && (reg_access == AccessRo)) ||
      (!pwrite_i && (reg_access == AccessWo));

  // Readable word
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

  // Write select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_addr_q <= '0;
      write_guard_row_q <= 1'b0;
    end else begin
      write_q <= setup && pwrite_i && (reg_access inside {AccessRw, AccessWo});
      if (setup) begin
        write_addr_q <= word_addr;
        write_guard_row_q <= guard_row_hit;
      end
    end
  end

  // Read select and response
  // The select is cleared in every cycle that is not a read setup phase, so it is set only in the
  // access cycle of a read. Write-only and unmapped words select nothing and read as zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sel_q  <= '0;
      guard_sel_q <= '0;
      error_q     <= 1'b0;
    end else begin
      read_sel_q  <= '0;
      guard_sel_q <= '0;
      error_q     <= setup && setup_error;
      if (setup && !pwrite_i) begin
        if (guard_row_hit) guard_sel_q[{guard_window, guard_field}] <= 1'b1;
        else if (read_reg != ReadNone) read_sel_q[read_reg] <= 1'b1;
      end
    end
  end

  assign ready_o = ready_q;
  assign write_o = write_q;
  assign write_addr_o = write_addr_q;
  assign write_guard_row_o = write_guard_row_q;
  assign read_sel_o = read_sel_q;
  assign guard_sel_o = guard_sel_q;
  assign error_o = error_q;

  logic unused_byte_addr;
  assign unused_byte_addr = ^paddr_i[1:0];

`ifndef SYNTHESIS
  logic access;
  logic setup_seen_q;

  assign access = psel_i && penable_i && ready_q;

  // last cycle was a setup phase or a stalled access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) setup_seen_q <= 1'b0;
    else setup_seen_q <= psel_i && (!penable_i || !ready_q);
  end

  a_apb_enable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> setup_seen_q);
  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  a_response_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      error_q || (read_sel_q != '0) || (guard_sel_q != '0) |-> access);
  a_select_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_sel_q != '0) || (guard_sel_q != '0) |-> !pwrite_i && !error_q);
  a_one_read_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({read_sel_q, guard_sel_q}));
  a_write_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q |-> access && pwrite_i && (word_addr == write_addr_q));
`endif

endmodule
