# LANES
# Lower-left corners in um and orientations of the four lanes.
set lane_sites {
  0 {4.320 30.240 R0}
  1 {4.320 194.400 R0}
  2 {228.936 30.240 MY}
  3 {228.936 194.400 MY}
}

# QUEUE
# The 18 register files of the token queue stand in three columns of six in
# the lower half of the middle, each with a 13 um row channel in front of
# its left pin edge. The y origins are multiples of 2.16 um, which keeps
# every M4 pin on a track, and the channel between the lanes at mid height
# stays clear.
set queue_columns {155.520 174.528 193.536}
set queue_rows {38.88 60.48 82.08 103.68 125.28 146.88}

# PLACE
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set lanes 0
set queue 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {[regexp {^g_lane\[(\d+)\]\.u_lane$} $name -> lane] && [dict exists $lane_sites $lane]} {
    lassign [dict get $lane_sites $lane] x y orientation
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
    incr lanes
  } elseif {[regexp {^u_queue\..*g_row\[0\]\.g_col\[(\d+)\]\.} $name -> col] && $col < 18} {
    set x [lindex $queue_columns [expr {$col / 6}]]
    set y [lindex $queue_rows [expr {$col % 6}]]
    $inst setOrient R0
    $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
    incr queue
  } else {
    error "scorer macro $name has no place in the placement table"
  }
  $inst setPlacementStatus FIRM
}

if {$lanes != [dict size $lane_sites] || $queue != 18} {
  error "placed $lanes lanes and $queue queue macros, the table has 4 and 18"
}
