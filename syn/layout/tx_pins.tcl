# Pins of the tx front end (PRE_IO_PLACEMENT_TCL)

set block [ord::get_db_block]

# Every input that reaches a ready is timed straight through to it, with 550 ps inside the unit for
# logic and wire together. Spread over the outline, the port buffers and the wires to and from the
# front end took over 180 ps of the worst path. We keep those inputs and the readies in one group
# on the top edge, the readies in the middle, so that the front end is placed right behind them.
# The inputs are read from the timing graph, because only some bits of the grant and the response
# take part.
set outputs {grant_ready_o rsp_ready_o desc_rd_valid_o}
foreach term [$block getBTerms] {
  if {[string match {desc_rd_qid_o*} [$term getName]]} {
    lappend outputs [$term getName]
  }
}

set inputs {}
foreach pin [get_fanin -to [get_ports $outputs] -startpoints_only] {
  if {[get_property $pin is_port] && [get_property $pin direction] eq "input"} {
    lappend inputs [get_full_name $pin]
  }
}
set inputs [lsort -dictionary $inputs]

set half [expr {[llength $inputs] / 2}]
set names [concat [lrange $inputs 0 [expr {$half - 1}]] $outputs [lrange $inputs $half end]]
set_io_pin_constraint -pin_names $names -region top:*
set_io_pin_constraint -pin_names $names -group -order
