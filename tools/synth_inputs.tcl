# Libraries, LEFs and the source list, shared by the synthesis scripts.

# The standard cells go first because the first library sets the units.
# The cells that the layout platform bars stay out here too.
proc read_libraries {pdk corner macros} {
  read_liberty -dont_use {sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_sighold sg13g2_dfrbp_2} \
    $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
  foreach macro $macros {
    read_liberty $pdk/sg13g2_sram/lib/${macro}_$corner.lib
  }

  read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
  read_lef -library $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
  foreach macro $macros {
    read_lef -library $pdk/sg13g2_sram/lef/$macro.lef
  }
}

proc read_file_list {file_list} {
  set sources {}
  set list_channel [open $file_list r]
  foreach line [split [read $list_channel] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
      lappend sources $line
    }
  }
  close $list_channel
  return $sources
}
