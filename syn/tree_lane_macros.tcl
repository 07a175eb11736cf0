# PLACEMENT TABLE
# Every pin of the fakeram and fakeregfile macros is on M4 at the left edge,
# and the macros block M1 to M4. Each macro is therefore placed in R0 with a
# row channel of about 18 um to its left, so the pin edge never faces another
# macro. The y origins are multiples of 2.16 um, which keeps every M4 pin on
# a track and every macro edge on the row grid. The core ends 28 nm past the
# leaf macro's right edge, because a 2 um strip of rows beside it had no
# power strap and failed the flow's VSS connectivity check.
# Keys are {level row col} of the level memories, or leaf. Locations are
# lower-left corners in um.
set lane_macro_sites {
  {5 0 0} {19.008 17.28}
  {5 1 0} {19.008 56.16}
  {5 2 0} {19.008 95.04}
  {5 3 0} {19.008 133.92}
  {5 4 0} {45.360 17.28}
  {5 5 0} {45.360 56.16}
  {5 6 0} {45.360 95.04}
  {5 7 0} {45.360 133.92}
  {4 0 0} {71.712 17.28}
  {4 1 0} {71.712 56.16}
  {4 2 0} {71.712 95.04}
  {4 3 0} {71.712 133.92}
  {2 0 0} {98.064 17.28}
  {3 0 0} {98.064 56.16}
  {3 1 0} {98.064 95.04}
  {1 0 0} {98.064 133.92}
  {1 0 1} {98.064 149.04}
  {0 0 0} {98.064 164.16}
  leaf    {135.648 6.48}
}

# PLACE
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set placed 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {[regexp {^u_leaf\.} $name]} {
    set key leaf
  } elseif {[regexp {^g_level\[(\d+)\]\..*g_row\[(\d+)\]\.g_col\[(\d+)\]\.} $name -> level row col]} {
    set key [list $level $row $col]
  } else {
    error "tree lane macro $name has no place in the placement table"
  }
  if {![dict exists $lane_macro_sites $key]} {
    error "tree lane macro $name ($key) has no place in the placement table"
  }
  lassign [dict get $lane_macro_sites $key] x y
  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM
  incr placed
}

if {$placed != [dict size $lane_macro_sites]} {
  error "placed $placed tree lane macros, the table has [dict size $lane_macro_sites]"
}
