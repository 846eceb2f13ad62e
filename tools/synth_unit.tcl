# Unit synthesis at the ASAP7 slow corner
# argv: top build_list sdc out_dir threads lib... -- macro_lib... -- param...

set top [lindex $argv 0]
set list_file [lindex $argv 1]
set sdc_file [lindex $argv 2]
set out_dir [lindex $argv 3]
set threads [lindex $argv 4]
set rest [lrange $argv 5 end]
set split [lsearch -exact $rest --]
set cell_libs [lrange $rest 0 [expr {$split - 1}]]
set rest [lrange $rest [expr {$split + 1}] end]
set split [lsearch -exact $rest --]
set macro_libs [lrange $rest 0 [expr {$split - 1}]]
set params [lrange $rest [expr {$split + 1}] end]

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

set parameter_options {}
foreach param $params {
  lappend parameter_options -parameter $param
}

read_rtl -top $top {*}$includes {*}$defines {*}$parameter_options {*}$sources
set_design_rules -same_polarity
read_sdc $sdc_file
# The equivalence check asks for the inner stages through SYNTH_STAGES
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

report_results > $out_dir/results.txt
report_checks > $out_dir/worst_path.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/netlist.v

set slack [worst_slack]
set summary [open $out_dir/summary.txt w]
puts $summary "unit $top"
puts $summary "worst_setup_slack_ps [format %.1f $slack]"
puts $summary "cells [llength [get_cells *]]"
close $summary
