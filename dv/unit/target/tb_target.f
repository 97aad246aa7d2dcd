rtl/hsk_pkg.sv
rtl/hsk_fifo.sv
rtl/hsk_ram_1p.sv
-f rtl/target.f
dv/unit/target/tb_target.sv
