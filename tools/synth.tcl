# Whole-block synthesis with gatesyn on ASAP7 at the slow corner
# Usage: gatesyn tools/synth.tcl OUT_DIR (from the repository root, FLOW_HOME set)

set out_dir [lindex $argv 0]
set platform $::env(FLOW_HOME)/platforms/asap7
set units {hsk_csr hsk_ingress hsk_shaper hsk_tx hsk_rx hsk_guard hsk_target hsk_complete}

source tools/asap7_setup.tcl
read_asap7_slow $platform

# Design
# The netlist is the same at any thread count, so the count only sets the run time
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
set_design_rules -same_polarity
set_keep_hierarchy {*}$units
read_rtl -top hsk_top -define HSK_RAM_MACROS {*}[read_file_list rtl/hsk.f]
link_design hsk_top
read_sdc -read_dir syn syn/hsk_top.sdc

synthesize -effort medium

# Reports
write_netlist $out_dir/hsk_top.v
puts "#### results"
report_results
puts "#### cells"
stat
puts "#### estimate"
report_estimate
puts "#### worst endpoints"
report_checks -path_count 40 -format end
foreach instance {u_csr u_ingress u_shaper u_tx u_rx u_guard u_target u_complete} {
  puts "#### worst path to $instance"
  report_checks -to "$instance/*"
}
puts "#### worst path to an output"
report_checks -to [all_outputs]
puts "#### end"
