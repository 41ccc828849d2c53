proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synthesis setting $name is not given"
  }
  return [string trim $::env($name)]
}

proc optional {name} {
  if {[info exists ::env($name)]} {
    return [string trim $::env($name)]
  }
  return ""
}

set top        [setting SYNTH_TOP]
set out_dir    [setting SYNTH_OUT]
set units_file [setting SYNTH_UNITS]
set start_time [clock seconds]
file mkdir $out_dir

# LIBRARIES
# The standard cells go first, because the first library sets the time unit.
read_liberty {*}[setting SYNTH_LIBS]
read_liberty {*}[setting SYNTH_MACRO_LIBS]
set_dont_use [setting SYNTH_DONT_USE]

# UNITS
set units {}
set shares {}
set srams {}
set repeated {}
set proofs {}
set kept {}
set fh [open $units_file]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set words [regexp -all -inline {\S+} $line]
  lassign $words kind name instance detail
  if {[llength $words] < 4 || ([llength $words] > 4 && $kind ne "proof")} {
    error "$units_file: cannot read the line '$line'"
  }
  switch -- $kind {
    unit {
      lappend units [list $name $instance]
      lappend kept $detail
    }
    share {
      lappend shares [list $name $instance]
      lappend kept $detail
    }
    sram {
      lappend srams [list $name $instance $detail]
    }
    repeated {
      lappend repeated [list $name $instance $detail]
    }
    proof {
      lappend proofs [list $name $instance $detail]
    }
    default {
      error "$units_file: unknown kind '$kind'"
    }
  }
}
close $fh
if {[llength $units] == 0 || [llength $shares] == 0 || [llength $srams] == 0} {
  error "$units_file: it needs unit, share and sram lines"
}

# Every kept module is built apart with the ports of its text, so that each can be proved alone
# against its RTL, and a repeated one is built once for all its places. Modules of proof lines are
# kept for equivalence only and count in the area and slack of the unit around them.
set_keep_hierarchy -ports {*}[lsort -unique [concat $kept [lmap entry [concat $repeated $proofs] {lindex $entry 2}]]]

# DESIGN
set parameters {}
foreach assignment [optional SYNTH_PARAMS] {
  lappend parameters -parameter $assignment
}
read_rtl -top $top -ignore_assertions {*}$parameters {*}[setting SYNTH_FILES]
set threads [optional SYNTH_THREADS]
if {$threads ne ""} {
  set_thread_count $threads
}
# The layout's constraints, then the ones that hold before placement only
foreach sdc [setting SYNTH_SDC] {
  read_sdc $sdc
}

synthesize

write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cell_usage.txt
report_checks -path_count 20 -format end > $out_dir/worst_endpoints.txt
report_checks > $out_dir/worst_path.txt
report_estimate > $out_dir/estimate.txt

# NAMES
# Kept modules are joined by a slash and flattened ones by a dot, so both count as one
# separator when a cell is placed in its unit.
proc cell_path {name} {
  return [string map {/ .} $name]
}

proc instance_of {pin_name} {
  set cut [string last "/" $pin_name]
  if {$cut < 0} {
    return ""
  }
  return [cell_path [string range $pin_name 0 [expr {$cut - 1}]]]
}

proc owner {path entries} {
  foreach entry $entries {
    set instance [lindex $entry 1]
    if {[string equal -length [expr {[string length $instance] + 1}] "$instance." $path]} {
      return [lindex $entry 0]
    }
  }
  return ""
}

# SLACK PER UNIT
# Every timed end counts: register data pins, macro inputs and output ports.
set ends [all_registers -data_pins]
set macros [get_cells -hierarchical * -filter "is_macro==true"]
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction==input"] {
    lappend ends $pin
  }
}

set unit_slack [dict create]
set unit_ends [dict create]
foreach entry $units {
  dict set unit_slack [lindex $entry 0] 1e30
  dict set unit_ends [lindex $entry 0] {}
}
dict set unit_slack top_level 1e30
dict set unit_ends top_level {}
foreach pin $ends {
  set slack [get_property $pin slack_max]
  set unit [owner [instance_of [get_full_name $pin]] $units]
  if {$unit eq ""} {
    set unit top_level
  }
  dict lappend unit_ends $unit $pin
  if {$slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  dict lappend unit_ends top_level $port
  if {$slack < [dict get $unit_slack top_level]} {
    dict set unit_slack top_level $slack
  }
}

# The same ends timed by the cells alone, without the wire loads that reports take from the
# area of the whole design
proc read_text {file} {
  set fh [open $file]
  set text [read $fh]
  close $fh
  return $text
}

set cells_slack [dict create]
set unit_path [dict create]
foreach name [dict keys $unit_ends] {
  set file $out_dir/cells_only_$name.txt
  report_checks -to [dict get $unit_ends $name] -no_wires -format end > $file
  if {![regexp -line {^Endpoint .*, slack (-?[0-9.]+)} [read_text $file] -> slack]} {
    error "$file: no endpoint with a slack"
  }
  dict set cells_slack $name $slack

  # Start and end of the path behind the slack column
  set file $out_dir/worst_path_$name.txt
  report_checks -to [dict get $unit_ends $name] > $file
  set text [read_text $file]
  if {![regexp -line {^Endpoint (.+?), slack (-?[0-9.]+)$} $text -> end_point path_slack]
      || ![regexp -line {^Startpoint (.+?),} $text -> start_point]} {
    error "$file: no start point, end point and slack"
  }
  if {abs($path_slack - [dict get $unit_slack $name]) > 0.5} {
    error "$file: slack $path_slack, not that of the unit's worst end ([dict get $unit_slack $name])"
  }
  dict set unit_path $name [list $start_point $end_point]
}

# AREA
set logic_area 0.0
set macro_area 0.0
set unit_area [dict create]
set share_area [dict create]
foreach entry $units {
  dict set unit_area [lindex $entry 0] 0.0
}
dict set unit_area top_level 0.0
foreach entry $shares {
  dict set share_area [lindex $entry 0] 0.0
}
set places [dict create]
foreach cell [get_cells -hierarchical *] {
  set area [get_property $cell area]
  if {[get_property $cell is_macro]} {
    set macro_area [expr {$macro_area + $area}]
    continue
  }
  set name [get_full_name $cell]
  set path [cell_path $name]
  set place [instance_of $name]
  if {![dict exists $places $place]} {
    dict set places $place 1
  }
  set logic_area [expr {$logic_area + $area}]
  set unit [owner $path $units]
  if {$unit eq ""} {
    set unit top_level
  }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $area}]
  set share [owner $path $shares]
  if {$share ne ""} {
    dict set share_area $share [expr {[dict get $share_area $share] + $area}]
  }
}
if {$logic_area <= 0.0} {
  error "no logic cells in the netlist"
}
foreach entry [concat $units $shares] {
  lassign $entry name instance
  set area [expr {[dict exists $unit_area $name] ? [dict get $unit_area $name] : [dict get $share_area $name]}]
  if {$area <= 0.0} {
    error "no cells found under $instance ($name)"
  }
}
foreach entry $units {
  if {[dict get $unit_slack [lindex $entry 0]] >= 1e29} {
    error "no timed end found under [lindex $entry 1]"
  }
}

# REPEATED MODULES
# Cells are listed by their path, so the places of a repeated module are the kept instances whose
# path matches its pattern.
set repeated_count [dict create]
foreach entry $repeated {
  lassign $entry name pattern module
  set count 0
  foreach place [dict keys $places] {
    if {[string match $pattern $place]} {
      incr count
    }
  }
  if {$count == 0} {
    error "no instance of the repeated module $module ($name) matches $pattern"
  }
  dict set repeated_count $name [list $module $count]
}

# ON-CHIP SRAM
set macro_count [dict create]
set macro_bits 0
foreach macro $macros {
  set ref [get_property $macro ref_name]
  if {![regexp {(\d+)x(\d+)$} $ref -> words width]} {
    error "macro $ref does not name its words and width"
  }
  dict incr macro_count $ref
  incr macro_bits [expr {$words * $width}]
}
if {$macro_bits == 0} {
  error "no SRAM macros in the netlist"
}

# KEPT FOR PROOF
# Each proof line needs a kept instance, or equivalence would find nothing to prove.
foreach entry $proofs {
  lassign $entry name pattern module
  set count 0
  foreach place [dict keys $places] {
    if {[string match $pattern $place]} {
      incr count
    }
  }
  if {$count == 0} {
    error "no kept instance of $module ($name) matches $pattern"
  }
}

set flop_bits [dict create]
set registers [all_registers -cells]
foreach entry $srams {
  lassign $entry name instance pattern
  set count 0
  foreach cell $registers {
    if {[string match "$instance.$pattern" [cell_path [get_full_name $cell]]]} {
      incr count
    }
  }
  if {$count == 0} {
    error "no flops of $name match $instance.$pattern"
  }
  dict set flop_bits $name $count
}

# RUN FIGURES
set fh [open $out_dir/results.txt]
set results [read $fh]
close $fh
if {![regexp -line {^peak memory\s+(\d+)\s*MB} $results -> peak_mb]} {
  error "results.txt: no peak memory line"
}
if {![regexp -line {^cpu\s+([0-9.]+)\s*s} $results -> cpu_s]} {
  error "results.txt: no cpu line"
}

# The worst path by the estimate after layout, which counts repair buffers and placed wires
set fh [open $out_dir/estimate.txt]
set estimate [read $fh]
close $fh
set estimate_slack ""
foreach {match slack} [regexp -all -inline -line {^Path from .* slack (-?[0-9.]+)$} $estimate] {
  if {$estimate_slack eq "" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
if {$estimate_slack eq ""} {
  error "estimate.txt: no path with a slack"
}

# REPORT
proc kib {bits} {
  return [format "%.1f" [expr {$bits / 8192.0}]]
}

set lines {}
lappend lines "design                      $top [optional SYNTH_PARAMS]"
lappend lines "clock                       [get_property [lindex [all_clocks] 0] period] ps"
lappend lines ""
lappend lines [format "%-27s %12s %12s %14s" unit "slack (ps)" "cells only" "area (um2)"]
foreach name [concat [lmap entry $units {lindex $entry 0}] top_level] {
  set slack [dict get $unit_slack $name]
  set shown [expr {$slack >= 1e29 ? "untimed" : [format "%.0f" $slack]}]
  set cells [format "%.0f" [dict get $cells_slack $name]]
  lappend lines [format "%-27s %12s %12s %14.1f" $name $shown $cells [dict get $unit_area $name]]
}
lappend lines [format "%-27s %12.0f" "whole design, estimate" $estimate_slack]
lappend lines ""
lappend lines [format "%-27s %s" unit "worst path with wire loads, start and end"]
foreach name [concat [lmap entry $units {lindex $entry 0}] top_level] {
  lassign [dict get $unit_path $name] start_point end_point
  lappend lines [format "%-27s from %s" $name $start_point]
  lappend lines [format "%-27s to   %s" "" $end_point]
}
lappend lines ""
lappend lines [format "%-27s %.1f um2" "logic area without macros" $logic_area]
lappend lines [format "%-27s %.1f um2" "macro area" $macro_area]
foreach ref [lsort [dict keys $macro_count]] {
  lappend lines [format "%-27s %d" $ref [dict get $macro_count $ref]]
}
set sram_bits $macro_bits
lappend lines [format "%-27s %s KiB" "SRAM in macros" [kib $macro_bits]]
foreach name [dict keys $flop_bits] {
  set bits [dict get $flop_bits $name]
  incr sram_bits $bits
  lappend lines [format "%-27s %s KiB (%d flops)" "SRAM in flops, $name" [kib $bits] $bits]
}
lappend lines [format "%-27s %s KiB" "on-chip SRAM total" [kib $sram_bits]]
lappend lines ""
dict for {name entry} $repeated_count {
  lappend lines [format "%-27s %s, built once, %d instances" "repeated, $name" {*}$entry]
}
lappend lines ""
set share_total 0.0
foreach name [dict keys $share_area] {
  set area [dict get $share_area $name]
  set share_total [expr {$share_total + $area}]
  lappend lines [format "%-27s %.1f um2, %.2f %%" "share, $name" $area [expr {100.0 * $area / $logic_area}]]
}
lappend lines [format "%-27s %.2f %% of the logic area" "share total" [expr {100.0 * $share_total / $logic_area}]]
lappend lines ""
lappend lines [format "%-27s %d s" "run time" [expr {[clock seconds] - $start_time}]]
lappend lines [format "%-27s %.0f s" "cpu time of synthesis" $cpu_s]
lappend lines [format "%-27s %d MB" "peak memory" $peak_mb]

set fh [open $out_dir/synth_report.txt w]
puts $fh [join $lines "\n"]
close $fh
puts [join $lines "\n"]
