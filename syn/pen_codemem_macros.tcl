# ============================================================================
# pen_codemem_macros.tcl : SRAM tile placement of pen_codemem
# ============================================================================

# Each edge RAM reads its eight tile rows through one row select into one
# output register. The tiles of each RAM are stacked in one column of four
# facing pairs, with the lower tile of a pair mirrored, so that the data pins
# of both tiles lie in their shared channel and the pins of a bit line up.
# The row RAM stands at the left, the column RAM in the middle and the
# pointer RAM at the right, with streets of logic between them. The halos
# keep cells out of the narrow gaps between pairs, where their wires could
# only cross over the macros.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set core_x0 [expr {double([$core xMin]) / $dbu}]
set core_y0 [expr {double([$core yMin]) / $dbu}]
set core_x1 [expr {double([$core xMax]) / $dbu}]
set core_y1 [expr {double([$core yMax]) / $dbu}]

# ============================================================================
# Grid
# ============================================================================

set SITE_WIDTH  0.48
set ROW_HEIGHT  3.78
set MACRO_W     1520.16
set MACRO_H     618.3

# Channel of a pair and gap between pairs, in rows
set PAIR_ROWS   213
set PITCH_ROWS  390
set EDGE_ROWS   4

# Pin-side and other-side halos, in um
set PIN_HALO    25.0
set SIDE_HALO   30.0

proc tile_name {ram row} {
  return "u_${ram}_ram.u_ram.g_macro.g_tile_row\\\[$row\\\].g_tile\\\[0\\\].g_m.u_macro"
}

# ============================================================================
# Slots
# ============================================================================

set column_a [expr {$core_x0 + 42 * $SITE_WIDTH}]
set column_p [expr {$core_x1 - $MACRO_W - 55 * $SITE_WIDTH}]
set column_b [expr {$core_x0 + round((($column_a + $column_p) / 2 - $core_x0) / $SITE_WIDTH) * $SITE_WIDTH}]

set pair_y {}
for {set pair 0} {$pair < 4} {incr pair} {
  lappend pair_y [expr {$core_y0 + ($EDGE_ROWS + $pair * $PITCH_ROWS) * $ROW_HEIGHT}]
}

set top_y [expr {[lindex $pair_y 3] + $PAIR_ROWS * $ROW_HEIGHT + $MACRO_H}]
if {$top_y > $core_y1 || $column_p < $column_b + $MACRO_W + 2 * $SIDE_HALO} {
  error "pen_codemem_macros: the tiles do not fit the core ($core_x1 x $core_y1 um)"
}

# Row RAM in column a, column RAM in column b, pointer RAM in column p on
# the middle two pairs
set slots {}
for {set tile 0} {$tile < 8} {incr tile} {
  lappend slots row $tile $column_a [expr {$tile / 2}] [expr {$tile % 2}]
  lappend slots col $tile $column_b [expr {$tile / 2}] [expr {$tile % 2}]
}
for {set tile 0} {$tile < 4} {incr tile} {
  lappend slots ptr $tile $column_p [expr {1 + $tile / 2}] [expr {$tile % 2}]
}

# ============================================================================
# Placement and halos
# ============================================================================

foreach {ram tile x pair upper} $slots {
  set name [tile_name $ram $tile]
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    error "pen_codemem_macros: no macro $name"
  }

  set y [lindex $pair_y $pair]
  if {$upper} {
    set y [expr {$y + $PAIR_ROWS * $ROW_HEIGHT}]
    set orient R0
    set halo [list $SIDE_HALO $PIN_HALO $SIDE_HALO $SIDE_HALO]
  } else {
    set orient MX
    set halo [list $SIDE_HALO $SIDE_HALO $SIDE_HALO $PIN_HALO]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orient

  set box [$inst getBBox]
  lassign [lmap side $halo { ord::microns_to_dbu $side }] left below right above
  [odb::dbBlockage_create $block [expr {[$box xMin] - $left}] [expr {[$box yMin] - $below}] \
    [expr {[$box xMax] + $right}] [expr {[$box yMax] + $above}] $inst] setSoft
}
