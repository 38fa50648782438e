# Macro placement of tnb_npt_buf: the completion buffer's eight macros in two columns at the
# core's left and right edges, each with its pin edge toward the middle of the core.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# The halo keeps cells off the pin edge, and the outer edge only needs room for the power grid
set edge 2

# COLUMNS
# Tile 0 of every bank on the left, mirrored so that its pins face right, tile 1 on the right
foreach tile {0 1} orientation {MY R0} {
  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock] && [regexp {g_tile\\?\[(\d+)} [$inst getName] -> index]
        && $index == $tile} {
      lappend macros $inst
    }
  }
  set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
  set count [llength $macros]
  if {$count == 0} {
    error "pnr_macros: no macro of tile $tile"
  }

  set master [[lindex $macros 0] getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  set gap [expr {($core_uy - $core_ly - $count * $height) / ($count + 1)}]
  if {$gap < 2 * $halo_y} {
    error "pnr_macros: the core is too short for $count macros of tile $tile"
  }
  set x [expr {$tile == 0 ? $core_lx + $edge : $core_ux - $edge - $width}]

  set row 0
  foreach inst $macros {
    set y [expr {$core_ly + $gap + $row * ($height + $gap)}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    incr row
  }
}
