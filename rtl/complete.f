rtl/hsk_complete_pkg.sv
rtl/hsk_complete_order.sv
rtl/hsk_complete_pending.sv
rtl/hsk_complete_match.sv
rtl/hsk_complete_tags.sv
rtl/hsk_complete_sweep.sv
rtl/hsk_complete_rseq.sv
rtl/hsk_complete_rdb.sv
rtl/hsk_complete_deadline.sv
rtl/hsk_complete.sv
