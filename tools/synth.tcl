# Whole-block synthesis with gatesyn on ASAP7 at the slow corner
# Usage: gatesyn tools/synth.tcl OUT_DIR (from the repository root, FLOW_HOME set)

set out_dir [lindex $argv 0]
set platform $::env(FLOW_HOME)/platforms/asap7
set units {hsk_csr hsk_ingress hsk_shaper hsk_tx hsk_rx hsk_guard hsk_target hsk_complete}

proc read_file_list {path} {
  set files {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} continue
    if {[string match "-f *" $line]} {
      lappend files {*}[read_file_list [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $fh
  return $files
}

# Libraries: standard cells first, since the first sets the time unit
set lib_dir $platform/lib/NLDM
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}[lsort [glob $lib_dir/fakeram7_*.lib]]
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}[lsort [glob $platform/lef/fakeram7_*.lef]]

# Design
set_thread_count 8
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
