# Slow-corner timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/synth_timing.rpt
set setup_check_file $::env(REPORTS_DIR)/synth_check_setup.rpt
set summary_file $::env(REPORTS_DIR)/synth_summary.txt

# Unclocked or unconstrained points and loops, an empty file when there are none
check_setup -verbose > $setup_check_file

# Reset is a data input to thousands of flops and is buffered only at placement, so until then
# we leave it out of timing and check it after layout.
set_false_path -from [get_ports i_rst_n]

# Worst paths to distinct endpoints
report_checks -corner WC -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_file

# Cells and area
set block [ord::get_db_block]
set cells 0
set macros 0
set area_dbu 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area_dbu [expr {$area_dbu + double([$master getWidth]) * [$master getHeight]}]
}
set area [expr {$area_dbu / pow([$block getDbUnitsPerMicron], 2)}]

# Worst setup path overall and between registers
proc worst_path { args } {
  set path_ends [find_timing_paths -corner WC -path_delay max -group_path_count 1 -sort_by_slack \
    {*}$args]
  if { [llength $path_ends] == 0 } {
    error "no constrained path found"
  }
  return [lindex $path_ends 0]
}

set worst [worst_path]
set slack [get_property $worst slack]
set startpoint [get_full_name [get_property $worst startpoint]]
set endpoint [get_full_name [get_property $worst endpoint]]
set internal_slack [get_property [worst_path -from [all_registers] -to [all_registers]] slack]
set failing [sta::endpoint_violation_count max]

report_checks -corner WC -path_delay max -from [all_registers] -to [all_registers] \
  -group_path_count 20 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \
  > $::env(REPORTS_DIR)/synth_timing_reg2reg.rpt

set summary [open $summary_file w]
puts $summary [format "cells %d macros %d area_um2 %.1f wns_ps %.1f reg2reg_wns_ps %.1f\
  failing_endpoints %d start %s end %s" $cells $macros $area $slack $internal_slack $failing \
  $startpoint $endpoint]
close $summary
