# Whole-design synthesis at the ASAP7 slow corner
# argv: top build_list sdc out_dir threads clocks lib... -- macro_lib...

set top [lindex $argv 0]
set list_file [lindex $argv 1]
set sdc_file [lindex $argv 2]
set out_dir [lindex $argv 3]
set threads [lindex $argv 4]
set clocks [lindex $argv 5]
set rest [lrange $argv 6 end]
set split [lsearch -exact $rest --]
set cell_libs [lrange $rest 0 [expr {$split - 1}]]
set macro_libs [lrange $rest [expr {$split + 1}] end]

# LIBRARIES
# Cell libraries first, so that they set the time unit
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}$macro_libs

# FILE LIST
set includes {}
set defines {}
set sources {}
set list_channel [open $list_file]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq ""} {
    continue
  } elseif {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } elseif {[string match "+define+*" $line]} {
    lappend defines -define [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $list_channel

# SYNTHESIS
read_rtl -top $top {*}$includes {*}$defines {*}$sources
set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $sdc_file
synthesize

# REPORTS
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/worst_endpoints.txt
report_checks -path_count 5 > $out_dir/worst_paths.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/netlist.v

# Worst setup slack of each clock, from the paths that it captures
foreach clock $clocks {
  report_checks -to [get_clocks $clock] -format end -path_count 1 > $out_dir/clock.$clock.txt
  report_checks -to [get_clocks $clock] -path_count 1 >> $out_dir/clock.$clock.txt
}

# Worst setup slack at the register inputs of each top-level instance
array set unit_ends {}
foreach pin [all_registers -data_pins] {
  set unit [lindex [split [get_full_name $pin] .] 0]
  lappend unit_ends($unit) $pin
}
set units [open $out_dir/units.txt w]
foreach unit [lsort [array names unit_ends]] {
  report_checks -to $unit_ends($unit) -format end -path_count 1 > $out_dir/unit.txt
  set channel [open $out_dir/unit.txt]
  set report [read $channel]
  close $channel
  if {![regexp {slack (-?[0-9.]+)} $report -> slack]} {
    set slack none
  }
  puts $units "$unit [llength $unit_ends($unit)] $slack"
}
close $units
file delete $out_dir/unit.txt

set summary [open $out_dir/figures.txt w]
puts $summary "design $top"
puts $summary "cells [llength [get_cells *]]"
puts $summary "registers [llength [all_registers -cells]]"
puts $summary "worst_setup_slack_ps [format %.1f [worst_slack]]"
close $summary
