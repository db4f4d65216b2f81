set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]

# A macro this close to the die edge leaves too narrow a strip for the wires
# of the pins behind it, which then run along the edge to the next channel.
# Its stretch of the edge, widened by its halo, is closed to pins, and so is
# a gap between two such stretches that is narrower than a channel needs.
set reach_um 100.0
set margin_um 20.0
set gap_um 200.0

# STRETCHES BEHIND MACROS
set die_lx [expr {[$die xMin] / double($dbu)}]
set die_ly [expr {[$die yMin] / double($dbu)}]
set die_ux [expr {[$die xMax] / double($dbu)}]
set die_uy [expr {[$die yMax] / double($dbu)}]
array set stretches {bottom {} top {} left {} right {}}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set lx [expr {[$box xMin] / double($dbu)}]
  set ly [expr {[$box yMin] / double($dbu)}]
  set ux [expr {[$box xMax] / double($dbu)}]
  set uy [expr {[$box yMax] / double($dbu)}]
  if {$ly - $die_ly < $reach_um} {
    lappend stretches(bottom) [list [expr {$lx - $margin_um}] [expr {$ux + $margin_um}]]
  }
  if {$die_uy - $uy < $reach_um} {
    lappend stretches(top) [list [expr {$lx - $margin_um}] [expr {$ux + $margin_um}]]
  }
  if {$lx - $die_lx < $reach_um} {
    lappend stretches(left) [list [expr {$ly - $margin_um}] [expr {$uy + $margin_um}]]
  }
  if {$die_ux - $ux < $reach_um} {
    lappend stretches(right) [list [expr {$ly - $margin_um}] [expr {$uy + $margin_um}]]
  }
}

# MERGED STRETCHES
set excludes {}
set closed_um 0.0
foreach edge {bottom top left right} {
  if {$edge eq "bottom" || $edge eq "top"} {
    set low $die_lx
    set high $die_ux
  } else {
    set low $die_ly
    set high $die_uy
  }
  set merged {}
  foreach stretch [lsort -real -index 0 $stretches($edge)] {
    lassign $stretch begin end
    set begin [expr {max($low, $begin)}]
    set end [expr {min($high, $end)}]
    if {[llength $merged] > 0 && $begin - [lindex $merged end 1] < $gap_um} {
      lset merged end 1 [expr {max([lindex $merged end 1], $end)}]
    } else {
      lappend merged [list $begin $end]
    }
  }
  foreach stretch $merged {
    lassign $stretch begin end
    if {$begin - $low < $gap_um} {
      set begin $low
    }
    if {$high - $end < $gap_um} {
      set end $high
    }
    lappend excludes -exclude [format "%s:%.2f-%.2f" $edge $begin $end]
    set closed_um [expr {$closed_um + $end - $begin}]
  }
}

# Leave the edges open where the pins would not fit at 2 um each
set open_um [expr {2 * ($die_ux - $die_lx) + 2 * ($die_uy - $die_ly) - $closed_um}]
set pins [llength [$block getBTerms]]
if {$open_um < 2.0 * $pins} {
  puts "pin_edges: [format %.0f $open_um] um of edge would be left for $pins pins, none closed"
} else {
  puts "pin_edges: closed [format %.0f $closed_um] um of the die edge behind macros: $excludes"
  set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]
}
