// Staging registers and commit pulses of hsk_csr.
// Fabric window, guard, ACL, bucket and tag cap entries are wider than one register, so software
// builds them here and then writes a commit register. The commit copies the staging registers into
// a registered pulse, so the owning unit sees one whole entry in one cycle, and the staging keeps
// its values for the next commit.
module hsk_csr_staging
  import hsk_pkg::*;
  import hsk_shaper_pkg::*;
  import hsk_csr_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // write in its access phase
    input  logic                                           write_i,
    input  word_addr_t                                     write_addr_i,
    input  logic                                           write_guard_row_i,
    input  logic           [   ApbDataW-1:0]               wdata_i,
    input  logic           [   ApbDataW-1:0]               byte_mask_i,
    // commits
    output fab_win_wr_t                                    win_wr_o,
    output guard_commit_t                                  guard_commit_o,
    input  logic                                           guard_busy_i,
    output acl_commit_t                                    acl_commit_o,
    output bucket_commit_t                                 bucket_commit_o,
    output cap_commit_t                                    cap_commit_o,
    // staging words for the read mux, zero for every other register
    output logic           [NumReadRegs-1:0][ApbDataW-1:0] read_value_o,
    output logic           [ GuardWords-1:0][ApbDataW-1:0] guard_value_o
);

  localparam int unsigned PageW = HbmAddrW - WinShift;

  // implemented bits of each register
  localparam logic [ApbDataW-1:0] AllBits = '1;
  localparam logic [ApbDataW-1:0] PageLoBits = 32'hFFFF_F000;
  localparam logic [ApbDataW-1:0] RemoteHiBits = 32'h0000_00FF;
  localparam logic [ApbDataW-1:0] GuardPageBits = 32'h0FFF_FFFF;
  localparam logic [ApbDataW-1:0] GuardCtrlBits = 32'h0000_000F;
  localparam logic [ApbDataW-1:0] BurstBits = 32'h0001_FFFF;
  localparam logic [ApbDataW-1:0] QuantumBits = 32'h0000_0FFF;
  localparam logic [ApbDataW-1:0] RdCapBits = 32'h0000_01FF;
  localparam logic [ApbDataW-1:0] WrCapBits = 32'h0000_00FF;

  logic [GuardWinIdxW-1:0] write_window;
  logic [1:0] write_field;

  assign write_window = write_addr_i[GuardFieldW+:GuardWinIdxW];
  assign write_field  = write_addr_i[GuardFieldW-1:0];

  // -------------------------------------------------------------------------
  // Fabric window and shaping staging
  // -------------------------------------------------------------------------

  logic [ApbDataW-1:0] win_base_lo_q;
  logic [ApbDataW-1:0] win_base_hi_q;
  logic [ApbDataW-1:0] win_limit_lo_q;
  logic [ApbDataW-1:0] win_limit_hi_q;
  logic [ApbDataW-1:0] win_remote_lo_q;
  logic [ApbDataW-1:0] win_remote_hi_q;
  logic [1:0][ApbDataW-1:0] acl_read_q;
  logic [1:0][ApbDataW-1:0] acl_write_q;
  logic [1:0][ApbDataW-1:0] acl_atomic_q;
  logic [ApbDataW-1:0] bucket_rate_q;
  logic [ApbDataW-1:0] bucket_burst_q;
  logic [ApbDataW-1:0] drr_quantum_q;
  logic [ApbDataW-1:0] tag_cap_rd_q;
  logic [ApbDataW-1:0] tag_cap_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_base_lo_q   <= '0;
      win_base_hi_q   <= '0;
      win_limit_lo_q  <= '0;
      win_limit_hi_q  <= '0;
      win_remote_lo_q <= '0;
      win_remote_hi_q <= '0;
    end else if (write_i) begin
      unique case (write_addr_i)
        RegWinBaseLo: win_base_lo_q <= merge(win_base_lo_q, wdata_i, byte_mask_i & PageLoBits);
        RegWinBaseHi: win_base_hi_q <= merge(win_base_hi_q, wdata_i, byte_mask_i & Bits16);
        RegWinLimitLo: win_limit_lo_q <= merge(win_limit_lo_q, wdata_i, byte_mask_i & PageLoBits);
        RegWinLimitHi: win_limit_hi_q <= merge(win_limit_hi_q, wdata_i, byte_mask_i & Bits16);
        RegWinRemoteLo:
        win_remote_lo_q <= merge(win_remote_lo_q, wdata_i, byte_mask_i & PageLoBits);
        RegWinRemoteHi:
        win_remote_hi_q <= merge(win_remote_hi_q, wdata_i, byte_mask_i & RemoteHiBits);
        default: ;
      endcase
    end
  end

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
    end else if (write_i) begin
      unique case (write_addr_i)
        RegAclReadLo: acl_read_q[0] <= merge(acl_read_q[0], wdata_i, byte_mask_i & AllBits);
        RegAclReadHi: acl_read_q[1] <= merge(acl_read_q[1], wdata_i, byte_mask_i & AllBits);
        RegAclWriteLo: acl_write_q[0] <= merge(acl_write_q[0], wdata_i, byte_mask_i & AllBits);
        RegAclWriteHi: acl_write_q[1] <= merge(acl_write_q[1], wdata_i, byte_mask_i & AllBits);
        RegAclAtomicLo: acl_atomic_q[0] <= merge(acl_atomic_q[0], wdata_i, byte_mask_i & AllBits);
        RegAclAtomicHi: acl_atomic_q[1] <= merge(acl_atomic_q[1], wdata_i, byte_mask_i & AllBits);
        RegBucketRate: bucket_rate_q <= merge(bucket_rate_q, wdata_i, byte_mask_i & Bits24);
        RegBucketBurst: bucket_burst_q <= merge(bucket_burst_q, wdata_i, byte_mask_i & BurstBits);
        RegDrrQuantum: drr_quantum_q <= merge(drr_quantum_q, wdata_i, byte_mask_i & QuantumBits);
        RegTagCapRd: tag_cap_rd_q <= merge(tag_cap_rd_q, wdata_i, byte_mask_i & RdCapBits);
        RegTagCapWr: tag_cap_wr_q <= merge(tag_cap_wr_q, wdata_i, byte_mask_i & WrCapBits);
        default: ;
      endcase
    end
  end

  // bursts above 64 KiB are taken as 64 KiB
  logic [BurstW-1:0] burst_clamped;

  assign burst_clamped = (bucket_burst_q[BurstW-1:0] > ResetBurst) ?
      ResetBurst : bucket_burst_q[BurstW-1:0];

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
    end else if (write_i && write_guard_row_i) begin
      unique case (write_field)
        GuardFieldBase:
        guard_base_q[write_window] <= merge(
            guard_base_q[write_window], wdata_i, byte_mask_i & GuardPageBits
        );
        GuardFieldLimit:
        guard_limit_q[write_window] <= merge(
            guard_limit_q[write_window], wdata_i, byte_mask_i & GuardPageBits
        );
        GuardFieldReloc:
        guard_reloc_q[write_window] <= merge(
            guard_reloc_q[write_window], wdata_i, byte_mask_i & GuardPageBits
        );
        GuardFieldCtrl:
        guard_ctrl_q[write_window] <= merge(
            guard_ctrl_q[write_window], wdata_i, byte_mask_i & GuardCtrlBits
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
  // Commits
  // -------------------------------------------------------------------------

  logic win_commit;
  logic guard_commit;
  logic acl_commit;
  logic bucket_commit;
  logic cap_commit;
  logic [PartW-1:0] guard_last_part_q;
  logic guard_commit_seen_q;

  assign win_commit = write_to(write_i, write_addr_i, RegWinCommit);
  assign guard_commit = write_to(write_i, write_addr_i, RegGuardCommit);
  assign acl_commit = write_to(write_i, write_addr_i, RegAclCommit);
  assign bucket_commit = write_to(write_i, write_addr_i, RegBucketCommit);
  assign cap_commit = write_to(write_i, write_addr_i, RegTagCapCommit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acl_commit_o <= '0;
      bucket_commit_o <= '0;
      cap_commit_o <= '0;
    end else begin
      acl_commit_o.valid <= acl_commit;
      if (acl_commit) begin
        acl_commit_o.part   <= wdata_i[PartW-1:0];
        acl_commit_o.read   <= acl_read_q;
        acl_commit_o.write  <= acl_write_q;
        acl_commit_o.atomic <= acl_atomic_q;
      end

      bucket_commit_o.valid <= bucket_commit;
      if (bucket_commit) begin
        bucket_commit_o.part <= wdata_i[PartW-1:0];
        bucket_commit_o.enable <= wdata_i[16];
        bucket_commit_o.rate <= bucket_rate_q[RateW-1:0];
        bucket_commit_o.burst <= burst_clamped;
        bucket_commit_o.quantum <= drr_quantum_q[QuantumW-1:0];
      end

      cap_commit_o.valid <= cap_commit;
      if (cap_commit) begin
        cap_commit_o.part   <= wdata_i[PartW-1:0];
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
        win_wr_o.idx <= wdata_i[FabWinIdxW-1:0];
        win_wr_o.win.valid <= wdata_i[16];
        win_wr_o.win.peer <= wdata_i[8+:PeerW];
        win_wr_o.win.base <= {win_base_hi_q[15:0], win_base_lo_q[31:WinShift]};
        win_wr_o.win.limit <= {win_limit_hi_q[15:0], win_limit_lo_q[31:WinShift]};
        win_wr_o.win.remote <= {win_remote_hi_q[7:0], win_remote_lo_q[31:WinShift]};
      end

      guard_commit_o.valid <= guard_commit;
      if (guard_commit) begin
        guard_commit_o.part <= wdata_i[PartW-1:0];
        guard_commit_o.row  <= guard_row;
        guard_last_part_q   <= wdata_i[PartW-1:0];
      end
      guard_commit_seen_q <= guard_commit_o.valid;
    end
  end

  // The guard raises its busy flag a cycle or two after the commit pulse, so BUSY also covers
  // those cycles. A read right after the commit write must not see the old table as done.
  logic guard_busy;

  assign guard_busy = guard_busy_i || guard_commit_o.valid || guard_commit_seen_q;

  // -------------------------------------------------------------------------
  // Read-out
  // -------------------------------------------------------------------------

  logic [NumReadRegs-1:0][ApbDataW-1:0] read_value;
  logic [ GuardWords-1:0][ApbDataW-1:0] guard_value;

  always_comb begin
    read_value = '0;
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
  end

  for (genvar w = 0; w < GuardWindows; w++) begin : gen_guard_value
    assign guard_value[4*w+int'(GuardFieldBase)]  = guard_base_q[w];
    assign guard_value[4*w+int'(GuardFieldLimit)] = guard_limit_q[w];
    assign guard_value[4*w+int'(GuardFieldReloc)] = guard_reloc_q[w];
    assign guard_value[4*w+int'(GuardFieldCtrl)]  = guard_ctrl_q[w];
  end

  assign read_value_o  = read_value;
  assign guard_value_o = guard_value;

`ifndef SYNTHESIS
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
  a_busy_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_commit_o.valid |=> guard_busy);
`endif

endmodule
