rtl/hsk_pkg.sv
rtl/hsk_fifo.sv
rtl/hsk_ram_1p.sv
rtl/hsk_ram_2p.sv
-f rtl/rx.f
dv/unit/rx/tb_rx.sv
