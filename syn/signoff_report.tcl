# Sign-off figures of the routed layout

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Routing: every signal net with two or more pins has wires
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
puts $out "== routing"
puts $out "signal nets $nets"
puts $out "unrouted nets $unrouted"

# Timing: worst setup and hold slack of each corner
puts $out "== timing"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -scenes [get_scenes $corner] -path_delay $delay \
      -sort_by_slack -group_path_count 1]
    if {[llength $ends] == 0} {
      puts $out "$corner $check no path"
    } else {
      puts $out "$corner $check [sta::format_time [[lindex $ends 0] slack] 2]"
    }
  }
}

# Cells: logic cells, macros, and the halo around each macro, kept free of logic. The final stage
# no longer sees MACRO_PLACE_HALO, so config.mk passes it on as SIGNOFF_MACRO_HALO.
set halo {0 0}
if {[info exists ::env(SIGNOFF_MACRO_HALO)]} {
  set halo $::env(SIGNOFF_MACRO_HALO)
}
set halo_x [expr {round([lindex $halo 0] * $dbu)}]
set halo_y [expr {round([lindex $halo 1] * $dbu)}]
set bucket [expr {10 * $dbu}]
set macros 0
set macros_placed 0
set cells 0
set cells_in_halo 0
set halo_boxes [dict create]
set logic_cells {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    if {[$inst isPlaced]} {
      incr macros_placed
    }
    set box [$inst getBBox]
    set x0 [expr {[$box xMin] - $halo_x}]
    set y0 [expr {[$box yMin] - $halo_y}]
    set x1 [expr {[$box xMax] + $halo_x}]
    set y1 [expr {[$box yMax] + $halo_y}]
    for {set bx [expr {$x0 / $bucket}]} {$bx <= $x1 / $bucket} {incr bx} {
      for {set by [expr {$y0 / $bucket}]} {$by <= $y1 / $bucket} {incr by} {
        dict lappend halo_boxes "$bx,$by" [list $x0 $y0 $x1 $y1]
      }
    }
  } elseif {[$master getType] ni {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP}} {
    incr cells
    lappend logic_cells $inst
  }
}
foreach inst $logic_cells {
  set box [$inst getBBox]
  set cx0 [$box xMin]
  set cy0 [$box yMin]
  set cx1 [$box xMax]
  set cy1 [$box yMax]
  set hit 0
  foreach key [lsort -unique [list "[expr {$cx0 / $bucket}],[expr {$cy0 / $bucket}]" \
    "[expr {$cx1 / $bucket}],[expr {$cy1 / $bucket}]" "[expr {$cx0 / $bucket}],[expr {$cy1 / $bucket}]" \
    "[expr {$cx1 / $bucket}],[expr {$cy0 / $bucket}]"]] {
    if {![dict exists $halo_boxes $key]} {
      continue
    }
    foreach halo_box [dict get $halo_boxes $key] {
      lassign $halo_box x0 y0 x1 y1
      if {$cx1 > $x0 && $cx0 < $x1 && $cy1 > $y0 && $cy0 < $y1} {
        set hit 1
      }
    }
  }
  incr cells_in_halo $hit
}
puts $out "== cells"
puts $out "logic cells $cells"
puts $out "macros $macros"
puts $out "macros placed $macros_placed"
puts $out "macro halo [lindex $halo 0] [lindex $halo 1] um"
puts $out "logic cells in macro halos $cells_in_halo"
close $out
puts "signoff_report: figures in $report_file"
