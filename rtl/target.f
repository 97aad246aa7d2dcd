rtl/hsk_target_pkg.sv
rtl/hsk_target_rdq.sv
rtl/hsk_target_hazard.sv
rtl/hsk_target_claim.sv
rtl/hsk_target_rd.sv
rtl/hsk_target_wr.sv
rtl/hsk_target_rsp.sv
rtl/hsk_target.sv
