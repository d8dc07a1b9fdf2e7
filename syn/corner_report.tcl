# Worst setup and hold slack per corner, after extraction

# The flow sources this at the end of its final report. Run alone, it loads the final layout.
if { [ord::get_db_block] == "NULL" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

# The report gives slack to the femtosecond, so the check decides its sign before any rounding.
# Port paths form a group of their own (port_clock), so the worst path is taken after sorting
# over both groups.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach name $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -corner $name -path_delay $delay -group_path_count 1 \
      -sort_by_slack]
    if { [llength $path_ends] == 0 } {
      error "no constrained $check path at corner $name"
    }
    set path_end [lindex $path_ends 0]
    puts $report [format "corner %s %s_slack_ps %.3f from %s to %s" $name $check \
      [get_property $path_end slack] [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

# The clocks that the layout was timed against, and whether every path start and end is constrained
foreach clock [all_clocks] {
  puts $report [format "clock %s period_ps %.3f" [get_name $clock] [get_property $clock period]]
}
set clean [check_setup -verbose > $::env(REPORTS_DIR)/6_check_setup.rpt]
puts $report "constraint_check [expr {$clean ? {clean} : {faulty}}]"
close $report
