# Synthesis of one unit for the layout flow
# gatesyn tools/pnr_synth.tcl OUT_DIR TOP SDC (from the repository root, FLOW_HOME set)

lassign $argv out_dir top sdc_file
set platform $::env(FLOW_HOME)/platforms/asap7

source tools/asap7_setup.tcl
read_asap7_slow $platform

# Unit alone, flattened, at its full size
set_thread_count 4
set_design_rules -same_polarity
# Registers keep the names of the RTL, so that the proof of the routed netlist can pair them through
# the hints instead of searching for the pairs. Without this the proofs of rx and target gave no
# answer within their budget.
set_register_policy keep
read_rtl -top $top -define HSK_RAM_MACROS {*}[read_file_list rtl/hsk.f]
link_design $top
read_sdc $sdc_file

synthesize -effort medium -stages $out_dir/stages
write_hints $out_dir/hints

write_netlist -flat $out_dir/$top.v
puts "#### results"
report_results
puts "#### cells"
stat
puts "#### worst path"
report_checks
puts "#### end"
