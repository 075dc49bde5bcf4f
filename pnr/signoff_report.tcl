# ============================================================================
# signoff_report.tcl : per-corner slack, area and routing figures
# ============================================================================
# Runs after the final report, with the extracted parasitics loaded. Every
# line is a name and a value, read by pnr/check_layout.py.

set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

# ----------------------------------------------------------------------------
# Cells and macros
# ----------------------------------------------------------------------------
# Fill, decap, tap and end cells are left out of the count and the area.
set cell_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || [string match CORE_SPACER $type] \
      || [string match CORE_WELLTAP $type] || [string match ENDCAP* $type] \
      || [string match -nocase DECAP* [$master getName]]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[string match BLOCK* $type]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]

puts $report_file [format "cells %d" $cell_count]
puts $report_file [format "macros %d" $macro_count]
puts $report_file [format "cell_area %.1f" $cell_area]
puts $report_file [format "macro_area %.1f" $macro_area]
puts $report_file [format "area %.1f" [expr {$cell_area + $macro_area}]]
puts $report_file [format "die_area %.1f" $die_area]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins must carry wire.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report_file [format "nets_routed %d" $routed]
puts $report_file [format "nets_unrouted %d" $unrouted]

# ----------------------------------------------------------------------------
# Timing by corner
# ----------------------------------------------------------------------------
# Slacks are in picoseconds. Setup and hold are given at both corners.
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup -max hold -min} {
    set worst [worst_slack $path_delay -corner $corner]
    set total [total_negative_slack $path_delay -corner $corner]
    puts $report_file [format "%s_wns_%s %.1f" $check $corner $worst]
    puts $report_file [format "%s_tns_%s %.1f" $check $corner $total]
  }
}

close $report_file

# Worst paths by corner, for the reader
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}
