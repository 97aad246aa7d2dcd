# Hornshark-SUL block constraints (ASAP7, times in ps, loads in fF)

set period 3000
set io_max [expr {0.4 * $period}]

create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Data pins only. rst_ni is timed by hsk_top_reset.sdc, which synthesis reads after this file. A
# flow that times the block before the reset net is buffered can leave it out, because that net has
# tens of thousands of loads.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

# Port budgets
# Every port partner (fabric, HBM network, MAC, APB bridge) is on the same clock and gets 40% of
# the period on its side, so a path that crosses this block combinationally keeps 20%.
set_input_delay -max $io_max -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]

# The minimum input delay takes no credit for the partner's clock-to-output time, which is the
# pessimistic side for hold. The -20 ps minimum output delay stands for the partner's flop hold at
# the fast corner and the skew between the two clock trees.
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -min -20 -clock clk [all_outputs]

# Port electricals
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Electrical limit
# The platform's slew limit, which layout repairs to. Without it synthesis left nets of up to a
# hundred loads unbuffered, with slews near 450 ps, and which nets those were changed with every
# edit of the text, so the worst slack of untouched units moved by hundreds of picoseconds.
set_max_transition 320 [current_design]
