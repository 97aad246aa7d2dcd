# Pins of rx that the pin placer must not choose alone (PRE_IO_PLACEMENT_TCL)

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {([$die yMin] + [$die yMax]) / 2.0 / $dbu}]

# In the tall core the macro columns take the left and right edges. The MAC RX inputs are block
# inputs at 0 ps of minimum delay, so their hold padding runs along whatever wire leads to the
# parser's input register, and pins spread over the whole outline left that wire hundreds of microns
# long. We keep them together on the top edge, which has no macro below it, so that the parser is
# placed right behind them. The ready and the reset go there too, because the ready is the reset.
set names {}
foreach term [$block getBTerms] {
  set name [$term getName]
  if {[string match {mac_rx_*} $name] || $name eq "rst_ni"} {
    lappend names $name
  }
}
set_io_pin_constraint -pin_names $names -region top:*

# The clock pin goes halfway up a side edge. In a corner it added the height of the core to the
# latency of every register, which the outputs' budgets and the hold padding of the block inputs
# both pay for.
set_io_pin_constraint -pin_names clk_i -region left:[expr {$middle - 10.0}]-[expr {$middle + 10.0}]
