rtl/hsk_pkg.sv
rtl/hsk_fifo.sv
rtl/hsk_ram_1p.sv
rtl/hsk_onehot_index.sv
-f rtl/complete.f
dv/unit/complete/tb_complete.sv
