# ============================================================================
# pen_signoff.tcl : per-corner sign-off figures of a routed layout
# ============================================================================

# Runs after the final report, on extracted wires and a propagated clock.
# The flow runs its hooks inside a procedure, so nothing here is global.
proc signoff_line {name value} {
  set channel [open $::env(REPORTS_DIR)/6_signoff.rpt a]
  puts $channel [format "%-18s %s" $name $value]
  close $channel
}

file delete -force $::env(REPORTS_DIR)/6_signoff.rpt

# ============================================================================
# Cells and area
# ============================================================================

set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set cells      0
set macros     0
set cell_area  0.0
set macro_area 0.0

# Fill, decap and tap cells are physical only and not counted
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" \
      || [string match {sg13g2_decap_*} [$master getName]] \
      || [string match {sg13g2_fill_*} [$master getName]]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die       [$block getDieArea]

signoff_line cells          $cells
signoff_line macros         $macros
signoff_line cell_area_um2  [format "%.0f" $cell_area]
signoff_line macro_area_um2 [format "%.0f" $macro_area]
signoff_line die_um         [format "%.1fx%.1f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
signoff_line core_area_um2  [format "%.0f" $core_area]
signoff_line utilization    [format "%.1f" \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line unrouted_nets $unrouted

# ============================================================================
# Timing by corner
# ============================================================================

foreach corner $::env(CORNERS) {
  foreach {check kind} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $kind]
    signoff_line ${check}_slack_$corner [format "%.3f" $slack]
  }
}
