# Work RAM macro placement

# Place the macro in the top left corner of the core, pins facing down into the core
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

set macro [$block findInst u_wram.u_ram.u_macro]
set master [$macro getMaster]

# Stop on a netlist built with another work RAM macro than the one whose views are loaded
set expected RM_IHPSG13_1P_256x64_c2_bm_bist
if {[$master getName] ne $expected} {
  error "work RAM macro is [$master getName], expected $expected"
}

set macro_height [expr {double([$master getHeight]) / $dbu}]

# Snap the bottom edge to the middle of a row. A Metal1 rail just outside the grid's
# halo gets no via up to the straps, so the rails next to the macro are kept inside its
# halo or well clear of it.
set row [lindex [$block getRows] 0]
set row_bottom [expr {double([[$row getBBox] yMin]) / $dbu}]
set row_height [expr {double([[$row getSite] getHeight]) / $dbu}]

set margin 30.0
set x [expr {$core_left + $margin}]
set y [expr {$core_top - $margin - $macro_height}]
set y [expr {$row_bottom + (floor(($y - $row_bottom) / $row_height) + 0.5) * $row_height}]
place_macro -macro_name u_wram.u_ram.u_macro -location [list $x $y] -orientation R0
