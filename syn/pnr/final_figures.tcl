# FIGURES FILE
# One figure a line, in the form that scripts/pnr_report.py reads
set ::figures_file [open $::env(REPORTS_DIR)/6_figures.rpt w]

proc figure {args} {
  puts $::figures_file [join $args " "]
}

# CELLS
# Fillers and taps are left out, as in the routed netlist.
set physical_only [find_physical_only_masters]
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
figure cells $cells
figure macros $macros
figure registers [llength [all_registers -cells]]

# AREA
# Cell area over core area, as the flow's own design area line gives it
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
figure area_um2 [format %.1f $cell_area]
figure core_um2 [format %.1f $core_area]
figure utilisation_pct [format %.1f [expr {100.0 * $cell_area / $core_area}]]

# TIMING
# Worst slack and total negative slack of the paths that each clock
# captures, at each corner. Recovery and removal count as setup and hold.
proc clock_slack {corner clock delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -to [get_clocks $clock] \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return "none 0.0"
  }
  set worst [get_property [lindex $paths 0] slack]
  set total 0.0
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  return [list [format %.1f $worst] [format %.1f $total]]
}

foreach corner $::env(CORNERS) {
  foreach clock [get_clocks *] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      lassign [clock_slack $corner $name $delay] worst total
      figure timing $corner $name $check $worst $total
    }
  }
}

# RESETS
# Recovery and removal alone, with the count of reset pins that a path
# reaches. A unit whose reset pins have no path writes none, which the check
# fails, so async_pins tells such a unit from one without reset pins. Every
# register of the library has both a set and a reset pin, and the one that
# a register does not use is tied off, so no path can reach it.
proc tied_off {pin} {
  set net [[sta::sta_to_db_pin $pin] getNet]
  if {$net eq "NULL"} {
    return 0
  }
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal] && [string match TIE* [[[$iterm getInst] getMaster] getName]]} {
      return 1
    }
  }
  return 0
}

set reset_pins [all_registers -async_pins]
set tied 0
foreach pin $reset_pins {
  incr tied [tied_off $pin]
}
figure async_pins [llength $reset_pins] tied $tied
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set paths {}
    if {[llength $reset_pins] > 0} {
      set paths [find_timing_paths -path_delay $delay -scenes $corner -to $reset_pins \
        -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    }
    if {[llength $paths] == 0} {
      figure resets $corner $check none 0
    } else {
      set reached {}
      foreach path $paths {
        dict set reached [get_full_name [get_property $path endpoint]] 1
      }
      set worst [format %.1f [get_property [lindex $paths 0] slack]]
      figure resets $corner $check $worst [dict size $reached]
    }
  }
}

# ROUTING
# A signal net with more than one pin needs a wire.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
figure nets routed $routed unrouted $unrouted

close $::figures_file
