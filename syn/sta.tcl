source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal checks are left out because rst_n is buffered only at
# placement, and an unbuffered reset net says nothing about the final timing.
set sta_recovery_removal_checks_enabled 0

# COUNTS AND AREA
# all_registers also returns the clocked macros, so flops are counted from
# the masters instead.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set flops 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  incr cells
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    set cell_area [expr {$cell_area + $area}]
    if {[$master isSequential]} {
      incr flops
    }
  }
}

# REPORTS
report_checks -path_delay max -corner WC -group_path_count 5 -format full \
  -fields {slew cap fanout} -digits 1
report_tns -digits 1
report_checks -path_delay max -corner BC -group_path_count 1 -format full \
  -fields {slew cap fanout} -digits 1
check_setup -unconstrained_endpoints

# SUMMARY
# Another search frees the path ends, so the totals come first.
set figures {}
foreach corner {WC BC} {
  set tns [total_negative_slack -corner $corner -max]
  set paths [find_timing_paths -path_delay max -corner $corner -sort_by_slack -group_path_count 1]
  if {[llength $paths] == 0} {
    puts "timing: no constrained path found at corner $corner"
    exit 1
  }
  lappend figures [get_property [lindex $paths 0] slack] $tns
}
set worst [lindex [find_timing_paths -path_delay max -corner WC -sort_by_slack -group_path_count 1] 0]
set start [get_full_name [get_property $worst startpoint]]
set end [get_full_name [get_property $worst endpoint]]
puts [format "timing: %s cells %d flops %d macros %d cell_area_um2 %.1f macro_area_um2 %.1f wc_slack_ps %.1f wc_tns_ps %.1f bc_slack_ps %.1f bc_tns_ps %.1f start %s end %s" \
  $::env(DESIGN_NICKNAME) $cells $flops $macros $cell_area $macro_area {*}$figures $start $end]
