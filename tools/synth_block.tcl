# Usage: gatesyn tools/synth_block.tcl BUILD_DIR TOP PARAMETERS MACRO..
# Synthesis of one block for layout and the equivalence check. PARAMETERS is
# one word of NAME=VALUE pairs parted by commas, or "-" for the defaults.
# PNR_UNITS in the environment names modules that keep their hierarchy and
# ports, and the script then also writes TOP_units.v with them as modules.
# Run from the top of the repository.

if {[llength $argv] < 4} {
  puts stderr "usage: gatesyn tools/synth_block.tcl BUILD_DIR TOP PARAMETERS MACRO.."
  exit 2
}
set build_dir [lindex $argv 0]
set top [lindex $argv 1]
set parameters [lindex $argv 2]
set macros [lrange $argv 3 end]

set file_list rtl/hm_psfp.f
set sdc_file syn/hm_psfp.sdc

set pdk $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner slow_1p08V_125C

source tools/synth_inputs.tcl

# LIBRARIES
read_libraries $pdk $corner $macros

# SOURCES
set sources [read_file_list $file_list]

set parameter_words {}
if {$parameters ne "-"} {
  foreach pair [split $parameters ","] {
    lappend parameter_words -parameter $pair
  }
}

# Each unit is built where it stands, with the times of the whole design,
# and keeps the ports of its text, so that the netlist of each unit can be
# checked on its own against the RTL
set units {}
if {[info exists env(PNR_UNITS)]} {
  set units $env(PNR_UNITS)
}
if {[llength $units] > 0} {
  set_keep_hierarchy -in_place $units
}

read_rtl -top $top -ignore_assertions {*}$parameter_words {*}$sources

# SETTINGS
set_design_rules -same_polarity
set_reset_inputs i_rst_n
set_thread_count 4

# The constraints take the unit budgets unless the design is the top level
set ::env(DESIGN_NAME) $top
read_sdc $sdc_file

# BUILD
file mkdir $build_dir
file delete -force $build_dir/stages
synthesize -stages $build_dir/stages

# NETLIST AND REPORTS
# Layout takes the flat netlist, in which the names of the unit cells begin
# with their instance path
if {[llength $units] > 0} {
  write_netlist -flat -paths $build_dir/$top.v
  write_netlist $build_dir/${top}_units.v
} else {
  write_netlist $build_dir/$top.v
}
report_results > $build_dir/results.txt
report_estimate -path_count 4 > $build_dir/estimate.txt
report_cell_usage > $build_dir/cells.txt

set macro_cells [get_cells -filter "is_macro==true"]
set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
puts "synth: $top cells [llength $cells], macros [llength $macro_cells],\
  area [format %.0f $area] um^2"
