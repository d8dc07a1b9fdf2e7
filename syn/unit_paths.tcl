# Worst setup path into each unit top from the flops and macros of the other units

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set_false_path -from [get_ports i_rst_n]

# Group the sequential cells by the unit top their name starts with
set units [dict create]
foreach cell [all_registers -cells] {
  set unit [lindex [split [get_full_name $cell] /] 0]
  dict lappend units $unit $cell
}

set report [open $::env(REPORTS_DIR)/synth_unit_paths.rpt w]
dict for {unit cells} $units {
  set others {}
  dict for {other other_cells} $units {
    if { $other ne $unit } {
      lappend others {*}$other_cells
    }
  }
  set path_ends [find_timing_paths -corner WC -path_delay max -from $others -to $cells \
    -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    puts $report "$unit none"
    continue
  }
  set worst [lindex $path_ends 0]
  puts $report [format "%s slack_ps %.1f start %s end %s" $unit [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
}
close $report
