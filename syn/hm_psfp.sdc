set clk_period 10.417
set clk_port i_clk

# CLOCK
create_clock -name core_clk -period $clk_period [get_ports $clk_port]

# Jitter and the skew left after the clock tree is built. Synthesis adds no
# margin of its own, so this is the only one.
set clk_setup_uncertainty 0.25
set clk_hold_uncertainty 0.10
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks core_clk]

# DESIGN
# The layout flow and the synthesis scripts name the design in DESIGN_NAME.
# The top level is assumed when it is not set.
set design hm_psfp
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}

# CHIP PORTS
# Ports of a unit that are chip ports in the top level. Every other port of
# a unit faces another unit. The unit resets (i_rst_n, and i_rst_next_n of
# the ingress and the control unit) come from registers of the reset
# synchronizer in the top level, so they are unit inputs like any other. The
# synchronizer itself takes the chip reset.
set chip_ports(hm_ingress) {i_desc* i_ptp_* o_desc_ready* o_disp_*}
set chip_ports(hm_csr) {i_axi_* o_axi_* o_irq}
set chip_ports(hm_action) {o_result*}
set chip_ports(hm_reset) {i_rst_n}

# Unit outputs with logic behind their registers, and the inputs they drive.
# The pass bit after ATS is the action unit's registered verdict gated by the
# ATS drop of the same cycle, and recovery registers it within one mux. The
# envelope sets a mark-all-red latch in the excess stage of the red frame, so
# that the meter holds it from the next cycle. The meter passes the gate
# verdict of the same cycle on to the envelope as the colored flag, which
# the envelope registers behind a few gates.
set grant_outputs(hm_ingress) {o_host_gnt o_sweep_gnt o_scrub_gnt}
set grant_outputs(hm_action) {o_ats_pass}
set grant_outputs(hm_envelope) {o_latch_set*}
set grant_outputs(hm_meter) {o_colored}
set grant_inputs(hm_csr) {i_host_gnt}
set grant_inputs(hm_sweep) {i_gnt}
set grant_inputs(hm_seqrec) {i_ats_pass}
set grant_inputs(hm_meter) {i_env_latch_set*}
set grant_inputs(hm_envelope) {i_colored}

# Unit inputs behind logic of the top level (the interrupt cause OR)
set glue_inputs(hm_csr) {i_irq_evt*}

# PORT BUDGETS
# The bridge logic on the far side of each chip port is given 30% of the
# period and the design keeps the rest. The minimum of 0 stands for a
# neighbouring register on the same clock tree with no logic in between.
set io_max [expr {0.30 * $clk_period}]
set io_min 0.0

# Inside the design a unit port is driven or read by a register of another
# unit on the same clock tree. Its delays therefore count from the clock at
# one of our own registers (-reference_pin), which follows the tree at each
# corner, and they split the period between the driving unit, the wire
# between the units and the reading unit.
set reg_out_share 1.5
set unit_wire 1.0
set glue_delay 1.0
set grant_in_share 2.5
set unit_in_min 0.1
set unit_out_min 0.0

set usable [expr {$clk_period - $clk_setup_uncertainty}]
set unit_in_max [expr {$reg_out_share + $unit_wire}]
set glue_in_max [expr {$reg_out_share + $glue_delay + $unit_wire}]
set grant_in_max [expr {$usable - $grant_in_share}]
set unit_out_max [expr {$usable - $reg_out_share}]
set grant_out_max [expr {$unit_wire + $grant_in_share}]

proc class_ports {table design} {
  upvar 1 $table classes
  set ports {}
  if {[info exists classes($design)]} {
    foreach pattern $classes($design) {
      foreach port [get_ports -quiet $pattern] {
        lappend ports [get_full_name $port]
      }
    }
  }
  return $ports
}

proc port_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

# Each port falls in exactly one class, so no two budgets meet on a port
set input_names [port_names [all_inputs -no_clocks]]
set output_names [port_names [all_outputs]]
foreach class {chip_in chip_out unit_in unit_out glue_in grant_in grant_out} {
  set ports($class) {}
}
if {$design eq "hm_psfp"} {
  set ports(chip_in) $input_names
  set ports(chip_out) $output_names
} else {
  set chip [class_ports chip_ports $design]
  set glue [class_ports glue_inputs $design]
  set grant_in [class_ports grant_inputs $design]
  set grant_out [class_ports grant_outputs $design]
  foreach name $input_names {
    if {[lsearch -exact $chip $name] >= 0} {
      lappend ports(chip_in) $name
    } elseif {[lsearch -exact $glue $name] >= 0} {
      lappend ports(glue_in) $name
    } elseif {[lsearch -exact $grant_in $name] >= 0} {
      lappend ports(grant_in) $name
    } else {
      lappend ports(unit_in) $name
    }
  }
  foreach name $output_names {
    if {[lsearch -exact $chip $name] >= 0} {
      lappend ports(chip_out) $name
    } elseif {[lsearch -exact $grant_out $name] >= 0} {
      lappend ports(grant_out) $name
    } else {
      lappend ports(unit_out) $name
    }
  }
}

# BUDGET REFERENCE
# A unit port counts its budget from the clock at its own flip-flop, the
# first by name of those that drive an output or that an input reaches. A
# single reference elsewhere in the tree put the skew to that flip-flop into
# every port window, and each step of the flow estimated that skew
# differently, so hold repair stacked delay cells on registered outputs that
# the routed tree did not need. A macro clock pin is never the reference,
# because the macro's setup and hold times hold its inner clock delay and
# the register of the neighbouring unit is a flip-flop. A port that reaches
# no flip-flop takes the first flip-flop clock pin by name.
proc pin_cell {name} {
  return [string range $name 0 [expr {[string last / $name] - 1}]]
}

set default_reference {}
set register_clocks [dict create]
if {$design ne "hm_psfp"} {
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if {[string match "*/CLK" $name]} {
      lappend clock_pins $name
      dict set register_clocks [pin_cell $name] $name
    }
  }
  set default_reference [lindex [lsort $clock_pins] 0]
}

proc output_reference {port clocks fallback} {
  set pins {}
  foreach pin [get_fanin -to [get_ports $port] -startpoints_only] {
    set name [get_full_name $pin]
    set cell [pin_cell $name]
    if {[dict exists $clocks $cell] && [dict get $clocks $cell] eq $name} {
      lappend pins $name
    }
  }
  if {[llength $pins] == 0} {
    return $fallback
  }
  return [lindex [lsort $pins] 0]
}

proc input_reference {port clocks fallback} {
  set pins {}
  foreach pin [get_fanout -from [get_ports $port] -endpoints_only] {
    set cell [pin_cell [get_full_name $pin]]
    if {[dict exists $clocks $cell]} {
      lappend pins [dict get $clocks $cell]
    }
  }
  if {[llength $pins] == 0} {
    return $fallback
  }
  return [lindex [lsort $pins] 0]
}

# Ports of one class grouped by their reference pin
proc by_reference {direction names clocks fallback} {
  set groups [dict create]
  foreach name $names {
    dict lappend groups [${direction}_reference $name $clocks $fallback] $name
  }
  return $groups
}

if {[llength $ports(chip_in)] > 0} {
  set_input_delay -max $io_max -clock core_clk [get_ports $ports(chip_in)]
  set_input_delay -min $io_min -clock core_clk [get_ports $ports(chip_in)]
}
if {[llength $ports(chip_out)] > 0} {
  set_output_delay -max $io_max -clock core_clk [get_ports $ports(chip_out)]
  set_output_delay -min $io_min -clock core_clk [get_ports $ports(chip_out)]
}
foreach {class max} [list unit_in $unit_in_max glue_in $glue_in_max grant_in $grant_in_max] {
  dict for {reference names} [by_reference input $ports($class) $register_clocks $default_reference] {
    set_input_delay -max $max -clock core_clk -reference_pin [get_pins $reference] [get_ports $names]
    set_input_delay -min $unit_in_min -clock core_clk -reference_pin [get_pins $reference] [get_ports $names]
  }
}
foreach {class max} [list unit_out $unit_out_max grant_out $grant_out_max] {
  dict for {reference names} [by_reference output $ports($class) $register_clocks $default_reference] {
    set_output_delay -max $max -clock core_clk -reference_pin [get_pins $reference] [get_ports $names]
    set_output_delay -min $unit_out_min -clock core_clk -reference_pin [get_pins $reference] [get_ports $names]
  }
}

# PORT ELECTRICAL
set_input_transition 0.15 [all_inputs -no_clocks]
set_load 0.01 [all_outputs]
