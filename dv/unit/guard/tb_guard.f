rtl/hsk_pkg.sv
rtl/hsk_fifo.sv
rtl/hsk_ram_1p.sv
-f rtl/guard.f
dv/unit/guard/tb_guard.sv
