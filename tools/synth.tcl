# ============================================================================
# synth.tcl : gatesyn synthesis of one module at the slow corner
# ============================================================================

# Words: TOP FILE_LIST SDC OUT_DIR [NAME=VALUE ...]
if {[llength $argv] < 4} {
  puts stderr "synth.tcl: expected TOP FILE_LIST SDC OUT_DIR \[NAME=VALUE ...\]"
  exit 2
}
lassign $argv top file_list sdc out_dir
set params [lrange $argv 4 end]

# ============================================================================
# Libraries
# ============================================================================

set ref_dir      $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set stdcell_lib  $ref_dir/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set tech_lef     $ref_dir/sg13g2_stdcell/lef/sg13g2_tech.lef
set macro_libs   [lsort [glob $ref_dir/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]]

# Same exclusions as the layout platform
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

set threads 2
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads

# The standard cells come first, because the first library sets the units
read_liberty -dont_use $dont_use $stdcell_lib
foreach lib $macro_libs {
  read_liberty $lib
}
read_lef -tech $tech_lef

# ============================================================================
# Design
# ============================================================================

proc read_file_list {path} {
  set dir [file dirname [file normalize $path]]
  set files {}
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files [file join $dir $line]
  }
  close $channel
  return $files
}

set rtl_options [list -top $top]
foreach param $params {
  lappend rtl_options -parameter $param
}
# A module missing from the list is looked up by name in its folder
lappend rtl_options -library_dir [file dirname [file normalize $file_list]]
read_rtl {*}$rtl_options [read_file_list $file_list]

set_design_rules -same_polarity
read_sdc $sdc

# SYNTH_SDC_TARGET adds the constraints that synthesis alone builds for
# (syn/README.rst gives the reason); the reports are timed again at $sdc
set target_sdc ""
if {[info exists ::env(SYNTH_SDC_TARGET)] && $::env(SYNTH_SDC_TARGET) ne ""} {
  set target_sdc $::env(SYNTH_SDC_TARGET)
  read_sdc $target_sdc
}

# SYNTH_FIGURES replaces figures of the layout estimate
if {[info exists ::env(SYNTH_FIGURES)] && $::env(SYNTH_FIGURES) ne ""} {
  set_layout_estimate -figures $::env(SYNTH_FIGURES)
}

# ============================================================================
# Build and reports
# ============================================================================

# SYNTH_GOAL=speed frees the period to show how far a build can go; the
# reports stay at the period of the constraints
set goal balanced
if {[info exists ::env(SYNTH_GOAL)] && $::env(SYNTH_GOAL) ne ""} {
  set goal $::env(SYNTH_GOAL)
}
# SYNTH_STAGES names the folder of inner stages for the equivalence check
set synth_options [list -effort medium -goal $goal]
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
synthesize {*}$synth_options

if {$target_sdc ne ""} {
  read_sdc $sdc
}

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results                                       > $out_dir/results.rpt
report_checks -path_count 10 -as_given               > $out_dir/timing.rpt
report_checks -path_count 5000 -format end -as_given > $out_dir/endpoints.rpt
report_estimate -path_count 4                        > $out_dir/estimate.rpt
report_cell_usage -flat                              > $out_dir/cells.rpt
report_memories                                      > $out_dir/memories.rpt

# ============================================================================
# Summary
# ============================================================================

# The estimate of the layout is the slack that the run is judged by. The
# slack of report_checks takes wires by fan-out alone and is kept beside it.
proc worst_estimated_path {path} {
  set worst ""
  set rows {}
  set current {}
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)} $line -> from to slack]} {
      set current [list $from $to $slack]
      if {$worst eq "" || $slack < [lindex $worst 2]} {
        set worst $current
        set rows {}
      }
      continue
    }
    if {![string match {[ \t]*} $line]} {
      set current {}
      continue
    }
    if {$worst ne "" && $current eq $worst \
        && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+(\S+)} $line -> cell]} {
      lappend rows $cell
    }
  }
  close $channel
  if {$worst eq ""} {
    error "no timed path in $path"
  }
  return [list {*}$worst $rows]
}

lassign [worst_estimated_path $out_dir/estimate.rpt] path_from path_to estimate_slack path_cells

# Levels exclude the launching register, macro or port driver
set levels [expr {[llength $path_cells] - 1}]
set cell_counts [dict create]
foreach cell [lrange $path_cells 1 end] {
  regsub {_[0-9]+$} $cell {} kind
  dict incr cell_counts $kind
}
set main_cells {}
foreach {kind count} [lsort -stride 2 -index 1 -integer -decreasing $cell_counts] {
  lappend main_cells "$kind:$count"
}

set netlist_slack [worst_slack -max -as_given]
set netlist_tns   [total_negative_slack -max -as_given]
set area       0.0
set cells      0
set macros     0
set macro_area 0.0
foreach cell [get_cells *] {
  set cell_area [get_property $cell area]
  set area [expr {$area + $cell_area}]
  incr cells
  if {[get_property $cell is_macro]} {
    incr macros
    set macro_area [expr {$macro_area + $cell_area}]
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "top             %s" $top]
puts $summary [format "goal            %s" $goal]
puts $summary [format "estimate_slack  %.3f" $estimate_slack]
puts $summary [format "netlist_slack   %.3f" $netlist_slack]
puts $summary [format "netlist_tns     %.3f" $netlist_tns]
puts $summary [format "area            %.0f" $area]
puts $summary [format "macro_area      %.0f" $macro_area]
puts $summary [format "cells           %d" $cells]
puts $summary [format "macros          %d" $macros]
puts $summary [format "path_from       %s" $path_from]
puts $summary [format "path_to         %s" $path_to]
puts $summary [format "path_levels     %d" $levels]
puts $summary [format "path_cells      %s" [join [lrange $main_cells 0 4] " "]]
close $summary
