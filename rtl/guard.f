rtl/hsk_guard.sv
