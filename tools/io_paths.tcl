# Input-to-output paths of one unit, synthesized alone at the slow corner
# gatesyn tools/io_paths.tcl OUT_DIR TOP (from the repository root, FLOW_HOME set)

lassign $argv out_dir top
set platform $::env(FLOW_HOME)/platforms/asap7

source tools/asap7_setup.tcl
read_asap7_slow $platform

set_thread_count 2
set_design_rules -same_polarity
read_rtl -top $top -define HSK_RAM_MACROS {*}[read_file_list rtl/hsk.f]
link_design $top
read_sdc syn/layout/hsk_layout.sdc

synthesize -effort low

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
puts "#### endpoints"
report_checks -from $inputs -to [all_outputs] -path_count 2000 -format end
puts "#### paths"
report_checks -from $inputs -to [all_outputs] -path_count 2000
puts "#### end"
