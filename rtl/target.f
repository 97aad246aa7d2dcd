rtl/hsk_target.sv
