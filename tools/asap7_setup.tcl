# File lists and ASAP7 slow-corner libraries, shared by the synthesis scripts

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

# Standard cells first, since the first library sets the time unit, then the RAM macros
proc read_asap7_slow {platform} {
  set lib_dir $platform/lib/NLDM
  set cell_libs {}
  foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
                 OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
                 SEQ_RVT_SS_nldm_220123.lib} {
    lappend cell_libs $lib_dir/asap7sc7p5t_$group
  }
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
  read_liberty {*}[lsort [glob $lib_dir/fakeram7_*.lib]] $lib_dir/fakeregfile_128x64.lib
  read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
  read_lef {*}[lsort [glob $platform/lef/fakeram7_*.lef]] $platform/lef/fakeregfile_128x64.lef
}
