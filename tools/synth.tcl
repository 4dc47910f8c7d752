# ARGUMENTS AS KEY=VALUE WORDS
array set opt {defines {} units {} dont_use {} threads 8 paths 600 ends 6000}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set opt($key) $value
}
foreach key {out top list sdc libs} {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    error "synth.tcl: missing $key="
  }
}
file mkdir $opt(out)

# SOURCES FROM THE FILE LIST
set sources {}
set list_file [open $opt(list) r]
foreach line [split [read $list_file] "\n"] {
  regsub {#.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_file

# LIBRARIES
# The first Liberty file sets the time unit, so the caller puts the macro last.
read_liberty -dont_use $opt(dont_use) {*}$opt(libs)
set_thread_count $opt(threads)

# DESIGN
set read_options [list -top $opt(top) -define SYNTHESIS]
foreach name $opt(defines) {
  lappend read_options -define $name
}
read_rtl {*}$read_options {*}$sources
set_reset_inputs rst_ni
set_design_rules -same_polarity

# The unit run keeps each unit as its own module, for a cell count per unit.
if {[llength $opt(units)] > 0} {
  set_keep_hierarchy {*}$opt(units)
}

read_sdc $opt(sdc)

# BUILD
synthesize

# OUTPUTS
report_results > $opt(out)/results.txt
report_cell_usage > $opt(out)/cells.txt
report_cell_usage -flat > $opt(out)/cells_flat.txt
report_checks -path_count $opt(ends) -format end > $opt(out)/setup_ends.txt
report_checks -path_count $opt(paths) > $opt(out)/setup_paths.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt

# PATHS FROM INPUT PORTS TO OUTPUT PORTS
# One section per input bus, because the end format names only the worst start of an endpoint,
# so one bus could hide another. The reset exception is lifted here, after the timing reports,
# because a false path would also hide a combinational path from rst_ni.
unset_path_exceptions -from [get_ports rst_ni]
set buses {}
foreach port [all_inputs] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  dict lappend buses $bus $port
}
set port_paths $opt(out)/port_paths.txt
close [open $port_paths w]
dict for {bus ports} $buses {
  set handle [open $port_paths a]
  puts $handle "From $bus"
  close $handle
  report_checks -from $ports -to [all_outputs] -path_count $opt(ends) -format end >> $port_paths
}

# The netlist comes last, since make takes it as the sign of a finished run.
write_netlist $opt(out)/netlist.v
