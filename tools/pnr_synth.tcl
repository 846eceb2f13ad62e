# Unit synthesis for layout, ASAP7 slow corner
# argv: top build_list sdc out_dir threads lef... -- lib... -- macro_lib... -- param...

proc take_until_split {name} {
  upvar $name rest
  set split [lsearch -exact $rest --]
  set taken [lrange $rest 0 [expr {$split - 1}]]
  set rest [lrange $rest [expr {$split + 1}] end]
  return $taken
}

set top [lindex $argv 0]
set list_file [lindex $argv 1]
set sdc_file [lindex $argv 2]
set out_dir [lindex $argv 3]
set threads [lindex $argv 4]
set rest [lrange $argv 5 end]
set lefs [take_until_split rest]
set cell_libs [take_until_split rest]
set macro_libs [take_until_split rest]
set params $rest

# LIBRARIES
# Cell libraries first, so that they set the time unit. The barred cells are
# those that the layout platform bars.
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}$macro_libs
read_lef -tech [lindex $lefs 0]
read_lef -library {*}[lrange $lefs 1 end]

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
# Registers keep their polarity, so that the routed netlist can be proved
# equal to the RTL register by register.
read_rtl -top $top {*}$includes {*}$defines {*}$parameter_options {*}$sources
set_design_rules -same_polarity
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
read_sdc $sdc_file
synthesize -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.txt
report_estimate > $out_dir/estimate.txt
report_checks > $out_dir/worst_path.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/netlist.v
