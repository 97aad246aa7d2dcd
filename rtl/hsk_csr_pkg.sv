// Register map of hsk_csr, shared by its decode, staging and read-out
package hsk_csr_pkg;
  import hsk_pkg::*;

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
  localparam word_addr_t GuardRowBase = word_addr_t'('h100 >> 2);
  localparam int unsigned GuardFieldW = 2;
  localparam int unsigned GuardWords = GuardWindows * 4;
  localparam logic [1:0] GuardFieldBase = 2'd0;
  localparam logic [1:0] GuardFieldLimit = 2'd1;
  localparam logic [1:0] GuardFieldReloc = 2'd2;
  localparam logic [1:0] GuardFieldCtrl = 2'd3;

  // readable words, one read select bit each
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

  typedef logic [NumReadRegs-1:0] read_sel_t;
  typedef logic [GuardWords-1:0] guard_sel_t;

  // implemented bits of the 16 and 24-bit registers
  localparam logic [ApbDataW-1:0] Bits16 = 32'h0000_FFFF;
  localparam logic [ApbDataW-1:0] Bits24 = 32'h00FF_FFFF;

  // register write with byte strobes, limited to the implemented bits in mask
  function automatic logic [ApbDataW-1:0] merge(input logic [ApbDataW-1:0] old_value,
                                                input logic [ApbDataW-1:0] new_value,
                                                input logic [ApbDataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // write select of one register
  function automatic logic write_to(input logic enable, input word_addr_t address,
                                    input word_addr_t target);
    return enable && (address == target);
  endfunction

endpackage
