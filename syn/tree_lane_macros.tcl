# PLACEMENT TABLE
# Every pin of the fakeram and fakeregfile macros is on M4 at the left edge,
# and the macros block M1 to M4. Each macro is therefore placed in R0 with a
# row channel of 22 to 25 um to its left, so the pin edge never faces another
# macro. The y origins are multiples of 2.16 um, which keeps every M4 pin on
# a track and every macro edge on the row grid. The core ends 28 nm past the
# leaf macro's right edge, because a 2 um strip of rows beside it had no
# power strap and failed the flow's VSS connectivity check.
# Keys are {level row col} of the level memories, or leaf. Locations are
# lower-left corners in um.
set lane_macro_sites {
  {5 0 0} {23.706 19.44}
  {5 1 0} {23.706 62.64}
  {5 2 0} {23.706 105.84}
  {5 3 0} {23.706 149.04}
  {5 4 0} {56.538 19.44}
  {5 5 0} {56.538 62.64}
  {5 6 0} {56.538 105.84}
  {5 7 0} {56.538 149.04}
  {4 0 0} {89.370 19.44}
  {4 1 0} {89.370 62.64}
  {4 2 0} {89.370 105.84}
  {4 3 0} {89.370 149.04}
  {2 0 0} {122.148 19.44}
  {3 0 0} {122.148 62.64}
  {3 1 0} {122.148 105.84}
  {1 0 0} {122.148 149.04}
  {1 0 1} {122.148 166.32}
  {0 0 0} {122.148 183.60}
  leaf    {168.588 6.48}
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
