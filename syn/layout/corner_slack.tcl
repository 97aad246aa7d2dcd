# Worst setup and hold slack per corner, read by check_reports.py

set path $::env(REPORTS_DIR)/6_corner_slack.rpt
file delete -force $path

proc append_line {path text} {
  set out [open $path a]
  puts $out $text
  close $out
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    append_line $path "== $corner $check"
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1 >> $path
  }
}

# Earliest clock arrival at a register, for the minimum input delay credit
append_line $path "== BC latency"
report_clock_latency -corner BC -digits 1 >> $path

append_line $path "== routed [design_is_routed]"
