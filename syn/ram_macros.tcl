# The RAM macros of acg_dll_replay and acg_rob_bank go in rows of eight, row 0 along the bottom
# of the core and row 1 along the top, with their pin edges towards the logic between them.
# Row 1 is mirrored so that both rows have their clock and write-data pins next to that logic.
# acg_rob_bank has row 0 only, and its core stays at 40% utilization, because at 55% the gaps
# between its macros are too narrow for the power grid to reach the rows above them.
# Column COL of both rows holds the same data bits, so they are placed one above the other.
set block [ord::get_db_block]
set core [$block getCoreArea]
set left [expr {[$core xMin] / 1000.0}]
set bottom [expr {[$core yMin] / 1000.0}]
set right [expr {[$core xMax] / 1000.0}]
set top [expr {[$core yMax] / 1000.0}]

set width 16.72
set height 84.0
set halo 2.0
set columns 8
set pitch [expr {($right - $left) / $columns}]

# pins on the left edge, so the gap is left of each macro
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeram_256x128"} {
    continue
  }
  set name [$inst getName]
  # the database keeps the brackets of generate names escaped
  if {![regexp {g_row\\?\[([0-9]+)\\?\]\.g_col\\?\[([0-9]+)\\?\]} $name -> row col]} {
    error "ram_macros.tcl: no row and column in $name"
  }
  set x [expr {$left + ($col + 1) * $pitch - $width - $halo}]
  if {$row == 0} {
    place_macro -macro_name $name -location [list $x [expr {$bottom + $halo}]] -orientation R0
  } else {
    place_macro -macro_name $name -location [list $x [expr {$top - $halo - $height}]] \
      -orientation MX
  }
}
