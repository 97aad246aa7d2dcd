rtl/hsk_pkg.sv
rtl/hsk_shaper_pkg.sv
rtl/hsk_fifo.sv
rtl/hsk_ram_1p.sv
rtl/hsk_ram_2p.sv
rtl/hsk_onehot_index.sv
-f rtl/csr.f
-f rtl/ingress.f
-f rtl/shaper.f
-f rtl/tx.f
-f rtl/rx.f
-f rtl/guard.f
-f rtl/target.f
-f rtl/complete.f
rtl/hsk_top.sv
