-f rtl/hsk.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/hsk_tb_pkg.sv
dv/tb/hsk_tb_fab_bfm.sv
dv/tb/hsk_tb_hbm.sv
dv/tb/hsk_tb_mac_tx.sv
dv/tb/hsk_tb_mac_rx.sv
dv/tb/hsk_tb_switch.sv
dv/tb/hsk_tb.sv
-f dv/tb/checks.f
