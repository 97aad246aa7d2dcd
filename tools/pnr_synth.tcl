# Synthesis of one unit for the layout flow
# gatesyn tools/pnr_synth.tcl OUT_DIR TOP SDC (from the repository root, FLOW_HOME set)

lassign $argv out_dir top sdc_file
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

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

# Slow corner libraries, cells first for the time unit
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
