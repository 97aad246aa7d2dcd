rtl/hsk_target_pkg.sv
rtl/hsk_target_rdq.sv
rtl/hsk_target_hazard.sv
rtl/hsk_target_claim.sv
rtl/hsk_target_rd.sv
rtl/hsk_target_wr_slots.sv
rtl/hsk_target_wr_drain.sv
rtl/hsk_target_wr.sv
rtl/hsk_target_rsp_pool.sv
rtl/hsk_target_rsp_lists.sv
rtl/hsk_target_rsp_out.sv
rtl/hsk_target_rsp.sv
rtl/hsk_target_frames.sv
rtl/hsk_target_counts.sv
rtl/hsk_target.sv
