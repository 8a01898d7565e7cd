# ============================================================================
# pen_codemem_pins.tcl : pin edges kept clear of the SRAM tiles
# ============================================================================

# Metal2 to Metal4 are blocked over the tiles, so the wire of a pin beside
# a tile at the die edge must run along the strip of about 40 um between the
# tile and the edge until it reaches a channel or a street. That strip cannot
# carry the ports of the logic behind it, so the edge is closed to pins
# wherever a tile stands closer to it than STRIP_MIN.
set STRIP_MIN   200.0
set TILE_HALO   30.0

# A short opening between closed stretches faces the channel of a tile pair,
# whose data wires already fill it, so it is closed to the ports as well.
# The clock pin alone may still take one, because its single wire costs
# little there and a distant clock pin lengthens every input's hold repair.
set OPEN_MIN    300.0

# The clock pin is placed on the open stretch nearest the middle of its
# sinks, to keep the trunk of the clock tree short. Every input path must be
# delayed for hold by the insertion delay of the tree.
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
# Closed stretches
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

  set along_y [list [expr {$y0 - $TILE_HALO}] [expr {$y1 + $TILE_HALO}]]
  set along_x [list [expr {$x0 - $TILE_HALO}] [expr {$x1 + $TILE_HALO}]]
  if {$x0 - $die_x0 < $STRIP_MIN} { dict lappend closed left   $along_y }
  if {$die_x1 - $x1 < $STRIP_MIN} { dict lappend closed right  $along_y }
  if {$y0 - $die_y0 < $STRIP_MIN} { dict lappend closed bottom $along_x }
  if {$die_y1 - $y1 < $STRIP_MIN} { dict lappend closed top    $along_x }
}

# Stretches of one edge merged where they overlap or leave less than gap
# between them or to a corner
proc merge_spans {spans limit gap} {
  lassign $limit start end
  set merged {}
  foreach span [lsort -real -index 0 $spans] {
    lassign $span low high
    set low  [expr {max($low, $start)}]
    set high [expr {min($high, $end)}]
    if {$low - $start < $gap} {
      set low $start
    }
    if {$end - $high < $gap} {
      set high $end
    }
    if {[llength $merged] && $low <= [lindex $merged end 1] + $gap} {
      lset merged end 1 [expr {max($high, [lindex $merged end 1])}]
    } else {
      lappend merged [list $low $high]
    }
  }
  return $merged
}

# Open stretches between the closed ones
proc open_spans {merged limit} {
  lassign $limit start end
  set open {}
  foreach span $merged {
    if {[lindex $span 0] > $start} {
      lappend open [list $start [lindex $span 0]]
    }
    set start [lindex $span 1]
  }
  if {$start < $end} {
    lappend open [list $start $end]
  }
  return $open
}

set limits [dict create \
  left   [list $die_y0 $die_y1] \
  right  [list $die_y0 $die_y1] \
  bottom [list $die_x0 $die_x1] \
  top    [list $die_x0 $die_x1]]

set port_closed [dict create]
set clock_open  [dict create]
dict for {edge spans} $closed {
  set limit [dict get $limits $edge]
  dict set port_closed $edge [merge_spans $spans $limit $OPEN_MIN]
  dict set clock_open  $edge [open_spans [merge_spans $spans $limit 0.0] $limit]
}

# ============================================================================
# Clock pin
# ============================================================================

# Middle of the clock sinks as placed so far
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
  error "pen_codemem_pins: $CLOCK_PORT drives no cell"
}
set center_x [expr {$sum_x / $sinks}]
set center_y [expr {$sum_y / $sinks}]

# Nearest point of an open stretch, by wire length
set best {}
dict for {edge spans} $clock_open {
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
  error "pen_codemem_pins: no open stretch of edge for $CLOCK_PORT"
}

lassign $best length clock_edge point
set clock_low  [expr {$point - $CLOCK_SPAN}]
set clock_high [expr {$point + $CLOCK_SPAN}]
set region [format "%s:%.2f-%.2f" $clock_edge $clock_low $clock_high]
puts [format "pen_codemem_pins: %s at %s, %.0f um from the middle of %d sinks" \
  $CLOCK_PORT $region $length $sinks]
set_io_pin_constraint -pin_names $CLOCK_PORT -region $region

# ============================================================================
# Exclusions
# ============================================================================

# The clock's own stretch is cut out of the closed span that holds it
set exclude {}
dict for {edge spans} $port_closed {
  foreach span $spans {
    lassign $span low high
    if {$edge eq $clock_edge && $low < $clock_low && $clock_high < $high} {
      lappend exclude -exclude [format "%s:%.2f-%.2f" $edge $low $clock_low]
      lappend exclude -exclude [format "%s:%.2f-%.2f" $edge $clock_high $high]
    } else {
      lappend exclude -exclude [format "%s:%.2f-%.2f" $edge $low $high]
    }
  }
}

puts "pen_codemem_pins: [join $exclude]"
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $exclude]
