# DESKEW BANKS
# The banks of half 0 sit in a row along the bottom of the core and those of
# half 1 along the top, five to a row. A bank has every pin on its left edge,
# so each bank is placed at the right end of its fifth of the row and its pins
# face a channel that no other bank uses.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $units}]
set core_right [expr {double([$core xMax]) / $units}]
set core_bottom [expr {double([$core yMin]) / $units}]
set core_top [expr {double([$core yMax]) / $units}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set banks_per_row 5
set slot [expr {($core_right - $core_left) / $banks_per_row}]

set placed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  # The database keeps the brackets of generate names escaped
  set name [string map {\\ ""} [$inst getName]]
  if {![regexp {^g_half\[([01])\]\.g_bank\[([0-4])\]\.} $name -> half bank]} {
    error "unexpected macro $name in the deskew"
  }
  set width [expr {double([$master getWidth]) / $units}]
  set height [expr {double([$master getHeight]) / $units}]
  set x [expr {$core_left + ($bank + 1) * $slot - $width - $halo_x}]
  if {$half == 0} {
    set y [expr {$core_bottom + $halo_y}]
  } else {
    set y [expr {$core_top - $halo_y - $height}]
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  incr placed
}
if {$placed != 2 * $banks_per_row} {
  error "placed $placed deskew banks, expected [expr {2 * $banks_per_row}]"
}
