# Pins of rx that the pin placer must not choose alone (PRE_IO_PLACEMENT_TCL)

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set middle [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]

proc ports_matching {block patterns} {
  set names {}
  foreach term [$block getBTerms] {
    set name [$term getName]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend names $name
        break
      }
    }
  }
  return $names
}

# Window in the left macro column, the widest gap between two of its macros
set spans {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set box [$inst getBBox]
    if {[$box xMin] / double($dbu) < $center_x} {
      lappend spans [list [expr {[$box yMin] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
    }
  }
}
set spans [lsort -real -index 0 $spans]
set window {}
set widest 0.0
for {set i 1} {$i < [llength $spans]} {incr i} {
  set low [lindex $spans [expr {$i - 1}] 1]
  set high [lindex $spans $i 0]
  if {$high - $low > $widest} {
    set widest [expr {$high - $low}]
    set window [list [expr {$low + 2.0}] [expr {$high - 2.0}]]
  }
}
if {$widest < 20.0} {
  set window [list [expr {$middle - 10.0}] [expr {$middle + 10.0}]]
}
set window_region left:[lindex $window 0]-[lindex $window 1]

# In the tall core the macro columns take the left and right edges. The MAC RX inputs are block
# inputs at 0 ps of minimum delay, so their hold padding runs along whatever wire leads to the
# parser's input register, and pins spread over the whole outline left that wire hundreds of microns
# long. We keep them together on the top edge, which has no macro below it, so that the parser is
# placed right behind them. The ready and the reset go there too, because the ready is the reset.
set_io_pin_constraint -pin_names [ports_matching $block {mac_rx_* rst_ni}] -region top:*

# The clock pin goes halfway up a side edge. In a corner it added the height of the core to the
# latency of every register, which the outputs' budgets and the hold padding of the block inputs
# both pay for.
set_io_pin_constraint -pin_names clk_i -region $window_region

# tx reads the link state of a peer in the cycle in which it names the peer, so the select of the
# link state has only the time between the two port budgets. Its pins stay together in the window
# of the left column, so that the select gathers towards one point next to them and no wire
# crosses a macro.
set link_pins [ports_matching $block {link_peer_i* link_state_o*}]
set_io_pin_constraint -pin_names $link_pins -region $window_region
set_io_pin_constraint -pin_names $link_pins -group
