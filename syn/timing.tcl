# =============================================================================
# timing.tcl : post-synthesis area and slow-corner setup report
# =============================================================================

# Run by the flow's run target, which provides the target's environment.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are unbuffered before placement, so only data pins are timed here.
# Recovery and removal are checked by the layout flow.
set sta_recovery_removal_checks_enabled 0

set corner      WC
set path_limit  2000
set list_limit  40
set report_name $::env(REPORTS_DIR)/synth_timing.rpt
set summary     $::env(REPORTS_DIR)/synth_summary.txt

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------

# cells passed from start to end point, without the launching register and
# without buffers
proc logic_levels {path_end} {
  set levels 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      set first 0
      continue
    }
    if {[get_property $pin direction] == "output"} {
      set cell [get_property [get_cells -of_objects $pin] ref_name]
      if {$first} {
        set first 0
      } elseif {![string match BUF* $cell]} {
        incr levels
      }
    }
  }
  return $levels
}

proc point_name {pin} {
  if {[get_property $pin is_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [get_cells -of_objects $pin]]
}

proc path_row {path_end} {
  set start [point_name [get_property $path_end startpoint]]
  set end [point_name [get_property $path_end endpoint]]
  return [format "%9.1f %6d  %s -> %s" [get_property $path_end slack] \
            [logic_levels $path_end] $start $end]
}

# register bus name without bit index or flop suffix
proc bus_name {name} {
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  regsub {_[0-9]+$} $name {} name
  return $name
}

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set flops 0
set macros 0
set area 0.0
set macro_area 0.0

# Kept modules appear as instance path prefixes up to the last '/'. Every
# count is added to the module and to each module above it.
set scopes [dict create "" {0 0 0}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set is_flop [regexp {^(DFF|SDF|DHL|DLL|ASYNC_DFF)} [$master getName]]
  set is_macro [$master isBlock]
  incr cells
  incr flops $is_flop
  set area [expr {$area + $inst_area}]
  if {$is_macro} {
    incr macros
    set macro_area [expr {$macro_area + $inst_area}]
  }
  set path [split [$inst getName] /]
  for {set depth 0} {$depth < [llength $path]} {incr depth} {
    set scope [join [lrange $path 0 [expr {$depth - 1}]] /]
    if {![dict exists $scopes $scope]} {
      dict set scopes $scope {0 0 0}
    }
    lassign [dict get $scopes $scope] scope_cells scope_flops scope_macros
    dict set scopes $scope [list [incr scope_cells] [incr scope_flops $is_flop] \
                              [incr scope_macros $is_macro]]
  }
}

# Synthesis leaves high-fanout nets, such as macro address buses, unbuffered.
# Ports are buffered as in global placement, then gain-based buffering is
# applied, so that wire loads are zero but drive strengths are realistic.
# Both act on the design in memory only. The netlist on disk is left as it is.
buffer_ports
repair_design -pre_placement
set buffers [expr {[llength [$block getInsts]] - $cells}]

# -----------------------------------------------------------------------------
# Setup at the slow corner
# -----------------------------------------------------------------------------

# Each search frees the paths of the one before, so every list is used up
# before the next search.
set worst [find_timing_paths -path_delay max -corner $corner -group_path_count 1]
if {[llength $worst] > 0} {
  set wns [get_property [lindex $worst 0] slack]
  set worst_row [path_row [lindex $worst 0]]
} else {
  set wns inf
  set worst_row "no constrained path"
}

set internal [find_timing_paths -path_delay max -corner $corner \
                -from [all_registers] -to [all_registers] -group_path_count 1]
if {[llength $internal] > 0} {
  set internal_row [path_row [lindex $internal 0]]
} else {
  set internal_row "no register to register path"
}

set from_inputs [find_timing_paths -path_delay max -corner $corner \
                   -from [all_inputs -no_clocks] -group_path_count 1]
if {[llength $from_inputs] > 0} {
  set input_row [path_row [lindex $from_inputs 0]]
} else {
  set input_row "no path from an input port"
}

set through [find_timing_paths -path_delay max -corner $corner \
               -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 1]
if {[llength $through] > 0} {
  set through_row [path_row [lindex $through 0]]
} else {
  set through_row "no port to port path"
}

# hold at the fast corner, for information only before clock tree synthesis
set hold [find_timing_paths -path_delay min -corner BC -group_path_count 1]
if {[llength $hold] > 0} {
  set hold_row [path_row [lindex $hold 0]]
} else {
  set hold_row "no constrained path"
}

# Between units of the top: the worst path from the registers of one unit to
# those of another, searched unit by unit, because the worst path into an
# endpoint is often one from inside its own unit.
set unit_row ""
set unit_path ""
if {$::env(DESIGN_NAME) == "sbq_top"} {
  set unit_regs [dict create]
  foreach reg [all_registers] {
    set name [get_full_name $reg]
    if {[string first / $name] > 0} {
      dict lappend unit_regs [lindex [split $name /] 0] $reg
    }
  }
  set unit_slack inf
  foreach unit [dict keys $unit_regs] {
    set others {}
    foreach other [dict keys $unit_regs] {
      if {$other != $unit} {
        lappend others {*}[dict get $unit_regs $other]
      }
    }
    set found [find_timing_paths -path_delay max -corner $corner \
                 -from [dict get $unit_regs $unit] -to $others -group_path_count 1]
    if {[llength $found] > 0} {
      set path_end [lindex $found 0]
      if {$unit_slack == "inf" || [get_property $path_end slack] < $unit_slack} {
        set unit_slack [get_property $path_end slack]
        set unit_row [path_row $path_end]
        set unit_path [list [get_property $path_end startpoint] [get_property $path_end endpoint]]
      }
    }
  }
  if {$unit_row == ""} {
    set unit_row "no path between units"
  }
}

# -----------------------------------------------------------------------------
# Input ports that reach a macro through logic
# -----------------------------------------------------------------------------

# Hold repair delays each input port by about the clock insertion of the
# macros it reaches, and those buffers are three times slower at the setup
# corner. A port that reaches a macro pin through logic, such as a RAM
# wrapper's read address with its compare against the write stage, loses
# that setup margin, so every such port is listed. The compare's sinks are
# the wrapper's read selects, overlay select and buffer flag. In an engine
# unit no input may reach a macro that way.
set engine_units {sbq_engine_syn sbq_grow_syn sbq_fuse_syn sbq_peel_syn sbq_engine_load_syn
  sbq_engine_ctrl_syn sbq_engine_corr_syn}

set macro_pins {}
set compare_pins {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {[[$inst getMaster] isBlock]} {
    set targets macro_pins
  } elseif {[regexp {(^|[./])g_(buffer\.(overlay_select_q|buffer_valid_q)|macro\..*lane_select_q)} \
               $name]} {
    set targets compare_pins
  } else {
    continue
  }
  foreach pin [get_pins -of_objects [get_cells $name]] {
    if {[get_property $pin direction] == "input" && ![get_property $pin is_register_clock]} {
      lappend $targets $pin
    }
  }
}

# worst slack to a macro pin and to a compare sink per port bus, searched
# port by port only where some port reaches a macro
set exposed [dict create]
set any_exposed {}
if {[llength $macro_pins] > 0} {
  set any_exposed [find_timing_paths -path_delay max -corner $corner \
                     -from [all_inputs -no_clocks] -to $macro_pins -group_path_count 1]
}
if {[llength $any_exposed] > 0} {
  foreach port [all_inputs -no_clocks] {
    set found [find_timing_paths -path_delay max -corner $corner -from $port -to $macro_pins \
                 -group_path_count 1]
    if {[llength $found] == 0} {
      continue
    }
    set path_end [lindex $found 0]
    set slack [get_property $path_end slack]
    set end [point_name [get_property $path_end endpoint]]
    set compare_slack -
    if {[llength $compare_pins] > 0} {
      set compare [find_timing_paths -path_delay max -corner $corner -from $port \
                     -to $compare_pins -group_path_count 1]
      if {[llength $compare] > 0} {
        set compare_slack [get_property [lindex $compare 0] slack]
      }
    }
    set bus [bus_name [get_full_name $port]]
    set bits 1
    if {[dict exists $exposed $bus]} {
      lassign [dict get $exposed $bus] worst worst_compare bits worst_end
      incr bits
      if {$worst < $slack} {
        set slack $worst
        set end $worst_end
      }
      if {$compare_slack == "-" || ($worst_compare != "-" && $worst_compare < $compare_slack)} {
        set compare_slack $worst_compare
      }
    }
    dict set exposed $bus [list $slack $compare_slack $bits $end]
  }
}

set failing [find_timing_paths -path_delay max -corner $corner \
               -group_path_count $path_limit -endpoint_path_count 1 \
               -slack_max 0 -sort_by_slack]

# failing endpoints merged by start and end register bus
set groups [dict create]
foreach path_end $failing {
  set start [bus_name [point_name [get_property $path_end startpoint]]]
  set end [bus_name [point_name [get_property $path_end endpoint]]]
  set key "$start -> $end"
  if {![dict exists $groups $key]} {
    dict set groups $key [list [get_property $path_end slack] [logic_levels $path_end] 0]
  }
  set entry [dict get $groups $key]
  dict set groups $key [lreplace $entry 2 2 [expr {[lindex $entry 2] + 1}]]
}

set tns 0.0
foreach path_end $failing {
  set tns [expr {$tns + [get_property $path_end slack]}]
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set out [open $summary w]
puts $out "design         $::env(DESIGN_NICKNAME)"
puts $out "corner         $corner"
puts $out [format "cells          %d" $cells]
puts $out [format "flops          %d" $flops]
puts $out [format "macros         %d" $macros]
puts $out [format "buffers_added  %d" $buffers]
puts $out [format "area_um2       %.1f" $area]
puts $out [format "macro_area_um2 %.1f" $macro_area]
if {$wns == "inf"} {
  puts $out "wns_ps         none"
} else {
  puts $out [format "wns_ps         %.1f" $wns]
}
puts $out [format "tns_ps         %.1f" $tns]
puts $out [format "failing_ends   %d" [llength $failing]]
puts $out "worst_path     $worst_row"
puts $out "worst_internal $internal_row"
puts $out "worst_input    $input_row"
puts $out "worst_port     $through_row"
puts $out "worst_hold_bc  $hold_row"
if {$unit_row != ""} {
  puts $out "worst_units    $unit_row"
}
puts $out [format "exposed_inputs %d" [dict size $exposed]]
puts $out ""
puts $out "input ports reaching a macro pin through logic: worst slack to the macro,"
puts $out "to a RAM wrapper's read compare, bits, port -> macro pin"
foreach bus [lsort [dict keys $exposed]] {
  lassign [dict get $exposed $bus] slack compare_slack bits end
  if {$compare_slack != "-"} {
    set compare_slack [format "%.1f" $compare_slack]
  }
  puts $out [format "%9.1f %9s %6d  %s -> %s" $slack $compare_slack $bits $bus $end]
}
puts $out ""
puts $out "failing groups: worst slack, levels, endpoints, start -> end"
set shown 0
foreach key [dict keys $groups] {
  if {$shown >= $list_limit} {
    break
  }
  lassign [dict get $groups $key] slack levels count
  puts $out [format "%9.1f %6d %6d  %s" $slack $levels $count $key]
  incr shown
}
puts $out ""
puts $out "cells per kept module, each including the modules below it"
puts $out [format "%9s %9s %7s  %s" cells flops macros module]
foreach scope [lsort [dict keys $scopes]] {
  lassign [dict get $scopes $scope] scope_cells scope_flops scope_macros
  if {$scope == ""} {
    set scope $::env(DESIGN_NAME)
  }
  puts $out [format "%9d %9d %7d  %s" $scope_cells $scope_flops $scope_macros \
               [string map {\\ {}} $scope]]
}
close $out

# -----------------------------------------------------------------------------
# Detailed paths
# -----------------------------------------------------------------------------

report_checks -path_delay max -corner $corner -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout slew cap input_pins} -digits 1 \
  > $report_name
if {$unit_path != ""} {
  lassign $unit_path from_pin to_pin
  report_checks -path_delay max -corner $corner -from $from_pin -to $to_pin \
    -fields {fanout slew cap input_pins} -digits 1 >> $report_name
}

puts [exec cat $summary]

set status 0
if {$wns != "inf" && $wns < 0} {
  puts "Error: negative setup slack at the $corner corner"
  set status 1
}
if {[lsearch -exact $engine_units $::env(DESIGN_NAME)] >= 0 && [dict size $exposed] > 0} {
  puts "Error: [dict size $exposed] input ports reach a macro through logic"
  set status 1
}
exit $status
