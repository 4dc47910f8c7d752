# WORST PATH AT EACH CORNER
# The flow's own report gives the worst slack over all corners only. Recovery and removal form
# the path group asynchronous, so each check names its group. An unknown group is only a warning
# and reports every group, which check.py then refuses.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set checks {
  setup max clk_i
  hold min clk_i
  recovery max asynchronous
  removal min asynchronous
}
close [open $corner_report w]
foreach corner $::env(CORNERS) {
  foreach {check delay group} $checks {
    set file [open $corner_report a]
    puts $file "=== corner $corner $check"
    close $file
    report_checks -path_delay $delay -path_group $group -corner $corner -digits 2 >> $corner_report
  }
}

# NETS WITHOUT WIRES
# Power nets and nets with fewer than two pins carry no signal wire, so they are not counted.
set routed 0
set open_nets {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend open_nets [$net getName]
  } else {
    incr routed
  }
}
set file [open $::env(REPORTS_DIR)/6_wires.rpt w]
puts $file "routed nets $routed"
puts $file "open nets [llength $open_nets]"
foreach name $open_nets {
  puts $file "open $name"
}
close $file
