# Corner slack and routing summary of the finished layout

set summary_path $::env(REPORTS_DIR)/6_final_checks.rpt
set handle [open $summary_path w]
close $handle

# Report the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $summary_path a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -scenes $corner -path_delay $delay -format end -group_path_count 1 -digits 3 \
      >> $summary_path
  }
}

# Count signal nets and the ones without wires
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}
set handle [open $summary_path a]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted_nets"
close $handle
