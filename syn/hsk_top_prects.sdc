# Reset before the reset tree is built

# rst_ni reaches every control flop through one unbuffered net until placement buffers it, so its
# recovery and removal are timed only after the tree is in. The reset is released synchronously to
# clk_i outside the block.
set_false_path -from [get_ports rst_ni]
