# Reset timing, read after hsk_top.sdc

# The reset is released synchronously to clk_i by a synchronizer outside the block, with the same
# budget as a data input.
set_input_delay -max [expr {0.4 * 3000}] -clock clk [get_ports rst_ni]
set_input_delay -min 0 -clock clk [get_ports rst_ni]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_ni]
