# PLACEMENT TABLE
# The small-build lane has ten macros. Each is placed in R0 with a row
# channel of about 18 um to its left, where all of its M4 pins are. The
# y origins are multiples of 2.16 um, which keeps every pin on an M4 track.
# Strips of about 10 um stay free of macros along the top and bottom edges,
# and the region right of the third column has none, so the nets of the
# lane's pins can run on M2 and M4 along every pin edge.
# Keys are {level row col} of the level memories, or {leaf row col}.
# Locations are lower-left corners in um.
set lane_macro_sites {
  {leaf 0 0} {19.008 12.96}
  {leaf 1 0} {19.008 54.00}
  {leaf 2 0} {19.008 95.04}
  {leaf 3 0} {45.360 12.96}
  {3 0 0}    {45.360 54.00}
  {3 1 0}    {45.360 95.04}
  {2 0 0}    {71.712 12.96}
  {1 0 0}    {71.712 51.84}
  {1 0 1}    {71.712 69.12}
  {0 0 0}    {71.712 86.40}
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
  if {[regexp {^u_leaf\..*g_row\[(\d+)\]\.g_col\[(\d+)\]\.} $name -> row col]} {
    set key [list leaf $row $col]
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
