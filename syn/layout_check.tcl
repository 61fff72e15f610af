# =============================================================================
# layout_check.tcl : routed layout sign-off figures and pass or fail
# =============================================================================

# Run by the flow's run target, which provides the target's environment.

source $::env(SCRIPTS_DIR)/load.tcl

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set summary $reports/layout_check.txt
set problems {}

proc need_file {path} {
  if {![file exists $path]} {
    puts "Error: missing $path"
    exit 1
  }
}

foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  need_file $results/$name
}
need_file $reports/5_route_drc.rpt

load_design 6_final.odb 6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------

# Taps, fillers and decaps are left out, so the count compares with synthesis.
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {![regexp {^(TAPCELL|FILLER|DECAP)} $master]} {
    incr cells
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}

# The router's report holds one "violation type" line per violation, and its
# metrics file gives the total of the last iteration. The two must agree.
set drc 0
set handle [open $reports/5_route_drc.rpt r]
foreach line [split [read $handle] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc
  }
}
close $handle

need_file $::env(LOG_DIR)/5_2_route.json
set drc_log ""
set handle [open $::env(LOG_DIR)/5_2_route.json r]
foreach line [split [read $handle] "\n"] {
  regexp {"detailedroute__route__drc_errors": ([0-9]+)} $line -> drc_log
}
close $handle
if {$drc_log == "" || $drc_log != $drc} {
  puts "Error: router DRC report counts $drc, route metrics '$drc_log'"
  exit 1
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

proc slack {corner min_max} {
  set value [sta::worst_slack -$min_max -corner $corner]
  if {![string is double -strict $value] || abs($value) >= 1e29} {
    puts "Error: no $min_max slack figure at corner $corner ($value)"
    exit 1
  }
  return $value
}

set figures [dict create]
foreach corner {WC BC} {
  if {[lsearch $::env(CORNERS) $corner] < 0} {
    puts "Error: corner $corner is not defined"
    exit 1
  }
  foreach min_max {max min} {
    set value [slack $corner $min_max]
    dict set figures $corner $min_max $value
    if {$value < 0} {
      lappend problems "negative [expr {$min_max == "max" ? "setup" : "hold"}] slack at $corner"
    }
  }
}

if {$unrouted > 0} {
  lappend problems "$unrouted unrouted nets"
}
if {$drc > 0} {
  lappend problems "$drc router DRC violations"
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set line [format "%-28s cells %7d  setup WC %7.1f BC %7.1f  hold WC %6.1f BC %6.1f  drc %d  unrouted %d  %s" \
            $::env(DESIGN_NICKNAME) $cells \
            [dict get $figures WC max] [dict get $figures BC max] \
            [dict get $figures WC min] [dict get $figures BC min] \
            $drc $unrouted [expr {[llength $problems] ? "FAIL" : "pass"}]]

set out [open $summary w]
puts $out $line
foreach problem $problems {
  puts $out "  $problem"
}
close $out

puts [exec cat $summary]
if {[llength $problems]} {
  exit 1
}
exit 0
