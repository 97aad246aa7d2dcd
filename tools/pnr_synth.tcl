# Synthesis of one unit for the layout flow
# gatesyn tools/pnr_synth.tcl OUT_DIR TOP SDC (from the repository root, FLOW_HOME set)

lassign $argv out_dir top sdc_file
set platform $::env(FLOW_HOME)/platforms/asap7

source tools/asap7_setup.tcl
read_asap7_slow $platform

# Unit alone, flattened, at its full size
set_thread_count 4
set_design_rules -same_polarity
read_rtl -top $top -define HSK_RAM_MACROS {*}[read_file_list rtl/hsk.f]
link_design $top
read_sdc $sdc_file

synthesize -effort medium -stages $out_dir/stages

write_netlist -flat $out_dir/$top.v
puts "#### results"
report_results
puts "#### cells"
stat
puts "#### worst path"
report_checks
puts "#### end"
