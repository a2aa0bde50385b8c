set top $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)

set_thread_count $::env(SYNTH_THREADS)

# standard cells first, they set the time unit
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# sources from the file list
set sources {}
set includes {}
set list_file [open $::env(SYNTH_FILES)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  } elseif {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $list_file

set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach assignment $::env(SYNTH_PARAMS) {
    lappend read_args -parameter $assignment
  }
}
read_rtl {*}$read_args $sources
set_design_rules -same_polarity
set_memory_limit $::env(SYNTH_MEMORY_MAX_BITS)
link_design $top
read_sdc $::env(SYNTH_SDC)

# stages guide the equivalence check of the layout
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

write_netlist $out_dir/$top.v
report_checks -path_count 20 > $out_dir/timing.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_estimate > $out_dir/estimate.rpt
