# Unit synthesis with its inner stages, for the equivalence check
# argv: top build_list sdc out_dir threads lib... -- macro_lib... -- param...

# The settings must stay those of synth_unit.tcl, so that this run gives the
# same netlist and its stages fit the netlist under check.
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

# LIBRARIES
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

# SYNTHESIS
read_rtl -top $top {*}$includes {*}$defines {*}$parameter_options {*}$sources
set_design_rules -same_polarity
read_sdc $sdc_file
synthesize -stages $out_dir/stages

write_netlist $out_dir/netlist.v
report_cell_usage > $out_dir/cells.txt
