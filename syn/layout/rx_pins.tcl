# MAC RX pins of rx on the top edge (PRE_IO_PLACEMENT_TCL)

# In the tall core the macro columns take the left and right edges. The MAC RX inputs are block
# inputs at 0 ps of minimum delay, so their hold padding runs along whatever wire leads to the
# parser's input register, and pins spread over the whole outline left that wire hundreds of microns
# long. We keep them together on the top edge, which has no macro below it, so that the parser is
# placed right behind them. The ready and the reset go there too, because the ready is the reset.
set block [ord::get_db_block]
set names {}
foreach term [$block getBTerms] {
  set name [$term getName]
  if {[string match {mac_rx_*} $name] || $name eq "rst_ni"} {
    lappend names $name
  }
}
set_io_pin_constraint -pin_names $names -region top:*
