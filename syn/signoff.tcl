# Sign-off figures of one routed block, read from the final database and the
# router's violation report. Run through the flow's run target.

source $::env(SCRIPTS_DIR)/load.tcl

# A layout stopped before the GDS merge has no 6_final.sdc. The flow copies
# the routed constraints to 6_1_fill.sdc as well, so that copy is read then.
set sdc 6_final.sdc
if {![file exists $::env(RESULTS_DIR)/$sdc]} {
  set sdc 6_1_fill.sdc
}
load_design 6_final.odb $sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/signoff.rpt w]

# CELLS AND AREA
# Fill and tap cells are physical only and stay out of the count.
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set die [$block getDieArea]
set die_w [expr {double([$die dx]) / $dbu}]
set die_h [expr {double([$die dy]) / $dbu}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" $area]
puts $out [format "die_um %.1f x %.1f" $die_w $die_h]

# TIMING
foreach corner $::env(CORNERS) {
  puts $out [format "setup_slack_ns %s %.3f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "hold_slack_ns %s %.3f" $corner [worst_slack -min -corner $corner]]
}

# CLOCKS
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  if {[llength $sources] == 0} {
    set sources none
  }
  set tree ideal
  if {[get_property $clock is_propagated]} {
    set tree propagated
  }
  puts $out [format "clock %s %.4f %s %s" [get_full_name $clock] [get_property $clock period] \
    $tree [join $sources ,]]
}

# CONSTRAINT GAPS
# A register without a clock or a port without a delay drops out of the
# slacks above rather than failing them. With -verbose, check_setup lists
# each port or pin of a gap on an indented line.
foreach {gap flag} {
  inputs_without_delay -no_input_delay
  outputs_without_delay -no_output_delay
  unclocked_register_pins -no_clock
  unconstrained_endpoints -unconstrained_endpoints
  multiple_clock_pins -multiple_clock
  timing_loops -loops
  unattached_generated_clocks -generated_clocks
} {
  set gap_file $::env(REPORTS_DIR)/signoff_gap_$gap.rpt
  check_setup -verbose $flag > $gap_file
  set gap_channel [open $gap_file r]
  set text [string trim [read $gap_channel]]
  close $gap_channel
  set count [regexp -all -line {^\s+\S} $text]
  if {$count == 0 && $text ne ""} {
    set count [llength [split $text \n]]
  }
  puts $out "constraint_gap $gap $count"
}

# EXCEPTIONS AND UNCERTAINTY
# Besides the path exceptions, a constant set on a pin or a clock relation
# takes paths out of timing too, so each counts as an exception.
set sdc_channel [open $::env(RESULTS_DIR)/$sdc r]
set sdc_text [read $sdc_channel]
close $sdc_channel
set exceptions [regexp -all -line \
  {^\s*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_case_analysis|set_logic_zero|set_logic_one|set_logic_dc|set_clock_groups|set_clock_sense|set_sense|set_data_check)\M} \
  $sdc_text]
puts $out "timing_exceptions $exceptions"
foreach {check pattern} {setup {-setup\s+([0-9.]+)} hold {-hold\s+([0-9.]+)}} {
  set values {}
  foreach line [split $sdc_text \n] {
    if {[regexp {^\s*set_clock_uncertainty\M} $line] && [regexp -- $pattern $line -> value]} {
      lappend values $value
    }
  }
  if {[llength $values] == 0} {
    puts $out "clock_uncertainty_ns $check none"
  } else {
    puts $out [format "clock_uncertainty_ns %s %.4f" $check [tcl::mathfunc::min {*}$values]]
  }
}

# Worst path and failing endpoints of each check
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [lindex [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] 0]
    if {$worst eq ""} {
      puts $out "worst_path $check $corner none none"
    } else {
      set start [get_full_name [get_property $worst startpoint]]
      set end [get_full_name [get_property $worst endpoint]]
      puts $out "worst_path $check $corner $start $end"
    }
    set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]
    puts $out "failing_endpoints $check $corner [llength $failing]"
  }
}

# SRAM OUTPUTS
# Worst setup slack of the paths from macro outputs, which have little of the
# cycle left after the macro's own delay
set macro_pins {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "direction==output"] {
      lappend macro_pins $pin
    }
  }
}
foreach corner $::env(CORNERS) {
  if {[llength $macro_pins] == 0} {
    puts $out "macro_output_slack_ns $corner none"
    continue
  }
  set worst [lindex [find_timing_paths -from $macro_pins -path_delay max -corner $corner \
    -group_path_count 1] 0]
  puts $out [format "macro_output_slack_ns %s %.3f" $corner [get_property $worst slack]]
}

# ROUTING
# A net with two or more pins and no wire is unrouted. The clock tree
# counts, and the supply nets, which the grid draws as special wires, do not.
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
puts $out "unrouted_nets $unrouted"

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts stderr "signoff: no router violation report $drc_file"
  exit 1
}
set drc_channel [open $drc_file r]
set violations [regexp -all -line {^\s*violation type:} [read $drc_channel]]
close $drc_channel
puts $out "drc_violations $violations"

# POWER GRID
# Every standard cell and every macro supply pin must reach the grid.
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net}]} {
    puts $out "power_grid $net open"
  } else {
    puts $out "power_grid $net connected"
  }
}

close $out
exit
