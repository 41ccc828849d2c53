set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/6_figures.rpt w]

# TIMING PER CORNER
# Slacks come in seconds and are written in picoseconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $out [format "timing %s %s worst %.2f total %.2f" $corner $check $worst $total]
    report_checks -corner $corner -path_delay $min_max -group_path_count 5 \
      > $::env(REPORTS_DIR)/6_paths_${corner}_${check}.rpt
    report_checks -corner $corner -path_delay $min_max -format full_clock_expanded \
      -from [all_inputs -no_clocks] > $::env(REPORTS_DIR)/6_ports_${corner}_${check}.rpt
    report_checks -corner $corner -path_delay $min_max -format full_clock_expanded \
      -to [all_outputs] >> $::env(REPORTS_DIR)/6_ports_${corner}_${check}.rpt
  }
}

# AREA
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
set macro_area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $out [format "core_area %.1f" $core_area]
puts $out [format "cell_area %.1f" $cell_area]
puts $out [format "macro_area %.1f" $macro_area]
puts $out [format "utilization %.2f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $out "macros $macros"

# ROUTED NETS
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $nets unrouted $unrouted"
close $out
