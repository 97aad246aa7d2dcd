# Whole-block synthesis with gatesyn on ASAP7 at the slow corner
# Usage: gatesyn tools/synth.tcl OUT_DIR [TOP] (from the repository root, FLOW_HOME set)
# A unit given as TOP is synthesized alone, under the same constraints and options.

set out_dir [lindex $argv 0]
set top [expr {[llength $argv] > 1 ? [lindex $argv 1] : "hsk_top"}]
set platform $::env(FLOW_HOME)/platforms/asap7
set units {hsk_csr hsk_ingress hsk_shaper hsk_tx hsk_rx hsk_guard hsk_target hsk_complete}

source tools/asap7_setup.tcl
read_asap7_slow $platform

# Design
# The netlist is the same at any thread count, so the count only sets the run time
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
set_design_rules -same_polarity
if {$top eq "hsk_top"} {
  set_keep_hierarchy {*}$units
}
read_rtl -top $top -define HSK_RAM_MACROS {*}[read_file_list rtl/hsk.f]
link_design $top
read_sdc -read_dir syn syn/hsk_top.sdc
read_sdc -read_dir syn syn/hsk_top_reset.sdc

synthesize -effort medium

# Reports
write_netlist $out_dir/$top.v
puts "#### results"
report_results
puts "#### cells"
stat
puts "#### estimate"
report_estimate
puts "#### worst endpoints"
report_checks -path_count 40 -format end
if {$top eq "hsk_top"} {
  foreach instance {u_csr u_ingress u_shaper u_tx u_rx u_guard u_target u_complete} {
    puts "#### worst path to $instance"
    report_checks -to "$instance/*"
  }
}
puts "#### worst path from rst_ni"
report_checks -from [get_ports rst_ni]
puts "#### worst path to an output"
report_checks -to [all_outputs]
puts "#### input to output paths"
report_checks -from [all_inputs] -to [all_outputs] -path_count 20 -format end
puts "#### end"
