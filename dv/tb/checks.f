-f formal/sim.f
dv/tb/hsk_tb_cover.sv
