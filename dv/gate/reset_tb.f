rtl/hsk_pkg.sv
dv/gate/fakeram7_models.sv
dv/gate/hsk_gate_reset_tb.sv
