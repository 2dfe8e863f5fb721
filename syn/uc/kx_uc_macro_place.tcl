# ============================================================================
# kx_uc_macro_place.tcl : Data RAM macros of the kx_uc_ram layout
# ============================================================================

# Each macro has all 520 signal pins on its left edge, one on every M4 track.
# The two macros are stacked against the right edge of the core with those
# edges facing the free core on the left, so that every pin can be reached
# on its own track and the wires to the ports jog in open space. The rows
# between and beside the macros fall inside the row halo, so no short row
# is left without a tap cell.

set block  [ord::get_db_block]
set micron [[ord::get_db_tech] getDbUnitsPerMicron]
set core   [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
if {[llength $macros] != 2} {
  error "kx_uc_ram holds [llength $macros] macros, not 2"
}

# The lower word half goes at the bottom.
set macros [lsort -command {apply {{a b} {
  expr {[string match *u_low [$a getName]] ? -1 : 1}
}}} $macros]

set y [expr {double([$core yMin]) / $micron + $halo_y}]
foreach inst $macros {
  set master [$inst getMaster]
  set width  [expr {double([$master getWidth]) / $micron}]
  set height [expr {double([$master getHeight]) / $micron}]
  set x      [expr {double([$core xMax]) / $micron - $width}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set y [expr {$y + $height + 2 * $halo_y}]
}

if {$y - $halo_y > double([$core yMax]) / $micron} {
  error "the macro column is [format %.1f $y] um high, more than the core"
}
