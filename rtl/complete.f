rtl/hsk_complete.sv
