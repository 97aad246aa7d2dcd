rtl/hsk_shaper.sv
