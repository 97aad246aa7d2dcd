# Unit constraints for layout (ASAP7, times in ps, loads in fF)

set period 3000
set io_max [expr {0.4 * $period}]
set input_credit 100

# Unit inputs that are inputs of the block
# Read off the connections in rtl/hsk_top.sv: each name below is wired straight from the block port
# of the same name, and every other unit input is driven by another unit. A unit missing here stops
# the constraints from loading.
set block_inputs {
  hsk_csr      {rst_ni apb_req_i}
  hsk_ingress  {rst_ni fab_req_i}
  hsk_shaper   {rst_ni}
  hsk_tx       {rst_ni mac_tx_rsp_i}
  hsk_rx       {rst_ni mac_rx_req_i}
  hsk_guard    {rst_ni}
  hsk_target   {rst_ni hbm_rsp_i}
  hsk_complete {rst_ni fab_req_i}
}

create_clock -name clk -period $period [get_ports clk_i]
# Jitter only. Hold compares an edge with itself, so it gets no uncertainty, and skew comes from
# the clock tree once it is built.
set_clock_uncertainty -setup 50 [get_clocks clk]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set port_inputs [get_ports [dict get $block_inputs $::env(LAYOUT_UNIT)]]
set unit_inputs {}
foreach input $inputs {
  if {[lsearch -exact $port_inputs $input] < 0} {
    lappend unit_inputs $input
  }
}

# Port budgets
# Each partner gets 40% of the period. rst_ni is timed like a data input from the start, as
# hsk_top_reset.sdc times it, because the flow buffers the reset net during placement and times
# recovery and removal after it.
set_input_delay -max $io_max -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]

# Link state round trip
# rx answers tx's link_peer with that peer's link state in the same cycle, so the round trip runs
# from tx's frame choice through rx's 64-way select back into tx's slot 0. The two partner budgets
# would give rx's select 550 ps of it, while tx's side of link_peer is a short select of its frame
# choice registers. We move 120 ps of that side to rx: tx must put the peer out 120 ps earlier
# than its other outputs, and rx takes it as arriving 120 ps earlier than its other inputs, so the
# round trip keeps the same total.
if {$::env(LAYOUT_UNIT) eq "hsk_rx"} {
  set_input_delay -max [expr {$io_max - 120}] -clock clk [get_ports {link_peer_i[*]}]
}
if {$::env(LAYOUT_UNIT) eq "hsk_tx"} {
  set_output_delay -max [expr {$io_max + 120}] -clock clk [get_ports {link_peer_o[*]}]
}

# Minimum input delay
# Block inputs, rst_ni among them, get 0 ps as in the block constraints, since we know nothing of
# the partner's launch. An input from another unit comes from one of its registers on the same
# clock tree, so it launches late by that tree's insertion delay. Port delays count from
# the ideal edge, while a unit's own registers see the clock only after its tree, so a minimum of 0
# would ask for hold padding as long as the whole tree on every such input. We credit the insertion
# delay that every register of the block is sure to have at the fast corner, with no clock-to-output
# time on top. A unit's own tree is a lower bound of what the block's tree gives it, so the credit
# stays at or below the earliest BC latency of every unit layout, which the report check reads from
# each layout (the CSR's tree is the smallest so far, 103.6 ps at its earliest register).
set_input_delay -min 0 -clock clk $port_inputs
set_input_delay -min $input_credit -clock clk $unit_inputs

# The -20 ps on outputs stands for the partner's flop hold at the fast corner and the skew between
# its leaf and ours. Our own launch is late by our tree, which needs no credit.
set_output_delay -min -20 -clock clk [all_outputs]

# Port electricals
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
