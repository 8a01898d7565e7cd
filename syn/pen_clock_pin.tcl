# ============================================================================
# pen_clock_pin.tcl : clock pin nearest the middle of its sinks
# ============================================================================

# Every input is timed from the ideal clock edge, so hold repair delays each
# input path by the insertion delay of the tree. A clock pin left in a
# corner of a large die adds millimetres of trunk to that delay, so the pin
# is placed on the edge point nearest the middle of the clock sinks, away
# from the stretches of edge that a macro stands close to.
set STRIP_MIN   200.0
set MACRO_HALO  30.0
set CLOCK_PORT  i_clk
set CLOCK_SPAN  20.0

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]

set die_x0 [expr {double([$die xMin]) / $dbu}]
set die_y0 [expr {double([$die yMin]) / $dbu}]
set die_x1 [expr {double([$die xMax]) / $dbu}]
set die_y1 [expr {double([$die yMax]) / $dbu}]

# ============================================================================
# Stretches beside macros
# ============================================================================

set closed [dict create left {} right {} bottom {} top {}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set x0  [expr {double([$box xMin]) / $dbu}]
  set y0  [expr {double([$box yMin]) / $dbu}]
  set x1  [expr {double([$box xMax]) / $dbu}]
  set y1  [expr {double([$box yMax]) / $dbu}]

  set along_y [list [expr {$y0 - $MACRO_HALO}] [expr {$y1 + $MACRO_HALO}]]
  set along_x [list [expr {$x0 - $MACRO_HALO}] [expr {$x1 + $MACRO_HALO}]]
  if {$x0 - $die_x0 < $STRIP_MIN} { dict lappend closed left   $along_y }
  if {$die_x1 - $x1 < $STRIP_MIN} { dict lappend closed right  $along_y }
  if {$y0 - $die_y0 < $STRIP_MIN} { dict lappend closed bottom $along_x }
  if {$die_y1 - $y1 < $STRIP_MIN} { dict lappend closed top    $along_x }
}

# Open stretches of each edge
set open [dict create]
dict for {edge spans} $closed {
  if {$edge eq "left" || $edge eq "right"} {
    lassign [list $die_y0 $die_y1] start end
  } else {
    lassign [list $die_x0 $die_x1] start end
  }
  set merged {}
  foreach span [lsort -real -index 0 $spans] {
    lassign $span low high
    set low  [expr {max($low, $start)}]
    set high [expr {min($high, $end)}]
    if {[llength $merged] && $low <= [lindex $merged end 1]} {
      lset merged end 1 [expr {max($high, [lindex $merged end 1])}]
    } else {
      lappend merged [list $low $high]
    }
  }
  foreach span $merged {
    if {[lindex $span 0] > $start} {
      dict lappend open $edge [list $start [lindex $span 0]]
    }
    set start [lindex $span 1]
  }
  if {$start < $end} {
    dict lappend open $edge [list $start $end]
  }
}

# ============================================================================
# Clock pin
# ============================================================================

set sum_x 0.0
set sum_y 0.0
set sinks 0
foreach iterm [[$block findNet $CLOCK_PORT] getITerms] {
  set box [[$iterm getInst] getBBox]
  set sum_x [expr {$sum_x + ([$box xMin] + [$box xMax]) / 2.0 / $dbu}]
  set sum_y [expr {$sum_y + ([$box yMin] + [$box yMax]) / 2.0 / $dbu}]
  incr sinks
}
if {$sinks == 0} {
  error "pen_clock_pin: $CLOCK_PORT drives no cell"
}
set center_x [expr {$sum_x / $sinks}]
set center_y [expr {$sum_y / $sinks}]

set best {}
dict for {edge spans} $open {
  switch $edge {
    left    { set across [expr {$center_x - $die_x0}]; set along $center_y }
    right   { set across [expr {$die_x1 - $center_x}]; set along $center_y }
    bottom  { set across [expr {$center_y - $die_y0}]; set along $center_x }
    top     { set across [expr {$die_y1 - $center_y}]; set along $center_x }
  }
  foreach span $spans {
    lassign $span low high
    if {$high - $low < 2 * $CLOCK_SPAN} {
      continue
    }
    set point [expr {min(max($along, $low + $CLOCK_SPAN), $high - $CLOCK_SPAN)}]
    set length [expr {$across + abs($along - $point)}]
    if {![llength $best] || $length < [lindex $best 0]} {
      set best [list $length $edge $point]
    }
  }
}
if {![llength $best]} {
  error "pen_clock_pin: no open stretch of edge for $CLOCK_PORT"
}

lassign $best length edge point
set region [format "%s:%.2f-%.2f" $edge \
  [expr {$point - $CLOCK_SPAN}] [expr {$point + $CLOCK_SPAN}]]
puts [format "pen_clock_pin: %s at %s, %.0f um from the middle of %d sinks" \
  $CLOCK_PORT $region $length $sinks]
set_io_pin_constraint -pin_names $CLOCK_PORT -region $region
