# Unit constraints for layout (ASAP7, times in ps, loads in fF)

set period 3000
set io_max [expr {0.4 * $period}]

create_clock -name clk -period $period [get_ports clk_i]
# Jitter only. Hold compares an edge with itself, so it gets no uncertainty, and skew comes from
# the clock tree once it is built.
set_clock_uncertainty -setup 50 [get_clocks clk]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# Port budgets
# Each partner gets 40% of the period. rst_ni is timed like a data input from the start, because
# the flow buffers the reset net during placement and times recovery and removal after it.
set_input_delay -max $io_max -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]

# No credit for the partner's clock-to-output on inputs. The -20 ps on outputs stands for the
# partner's flop hold at the fast corner and the skew between the two clock trees.
set_input_delay -min 0 -clock clk $inputs
set_output_delay -min -20 -clock clk [all_outputs]

# Port electricals
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
