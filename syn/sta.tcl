source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal checks are left out because rst_n is buffered only at
# placement, and an unbuffered reset net says nothing about the final timing.
set sta_recovery_removal_checks_enabled 0

# COUNTS
# all_registers also returns the clocked macros, so flops are counted from
# the masters instead.
set cells 0
set macros 0
set flops 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr flops
  }
}

# REPORTS
report_checks -path_delay max -corner WC -group_path_count 5 -format full \
  -fields {slew cap fanout} -digits 1
report_tns -digits 1
check_setup -unconstrained_endpoints

# SUMMARY
# Another search frees the path ends, so the total comes first.
set tns [total_negative_slack -corner WC -max]
set paths [find_timing_paths -path_delay max -corner WC -sort_by_slack -group_path_count 1]
if {[llength $paths] == 0} {
  puts "timing: no constrained path found"
  exit 1
}
set worst [lindex $paths 0]
set slack [get_property $worst slack]
set start [get_full_name [get_property $worst startpoint]]
set end [get_full_name [get_property $worst endpoint]]
puts [format "timing: %s cells %d flops %d macros %d worst_slack_ps %.1f tns_ps %.1f start %s end %s" \
  $::env(DESIGN_NICKNAME) $cells $flops $macros $slack $tns $start $end]
