# CLOCKS
set core_period 2500  ;# ps, 400 MHz
set tck_period 20000  ;# ps, 50 MHz

create_clock -name clk_i -period $core_period [get_ports clk_i]
set has_tck [expr {[llength [get_ports -quiet jtag_tck_i]] > 0}]
if {$has_tck} {
  create_clock -name jtag_tck_i -period $tck_period [get_ports jtag_tck_i]
}

# The registers of the neighbouring units are clocked by the same tree. Port
# delays are given on a virtual clock of each domain, which the layout gives
# the latency of this unit's tree once it is built.
create_clock -name clk_i_ports -period $core_period
set core_clocks [get_clocks {clk_i clk_i_ports}]
if {$has_tck} {
  create_clock -name jtag_tck_i_ports -period $tck_period
  set tck_clocks [get_clocks {jtag_tck_i jtag_tck_i_ports}]
}

# The clock tree and the wires are real after layout, so the setup
# uncertainty keeps room for jitter and for the skew between the trees of
# units that are laid out apart.
set_clock_uncertainty -setup 100 $core_clocks
set_clock_uncertainty -hold 30 $core_clocks
if {$has_tck} {
  set_clock_uncertainty -setup 1000 $tck_clocks
  set_clock_uncertainty -hold 30 $tck_clocks
}

# PORT GROUPS
# Every port but the clocks falls in exactly one group. The async group is
# timed in the core domain that samples it, so that no port goes without a
# delay, and its paths are cut below.
set tck_input_names {jtag_tms_i jtag_tdi_i jtag_trst_ni}
set tck_output_names {jtag_tdo_o jtag_tdo_oe_o}
set async_input_patterns {dbg_disable_i xtrig_req_i* xtrig_ack_i*}

set tck_inputs {}
set async_inputs {}
set core_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  set bit_name [regsub {\[[0-9]+\]$} $name ""]
  if {$name eq "clk_i" || $name eq "jtag_tck_i"} {
    continue
  } elseif {[lsearch -exact $tck_input_names $bit_name] >= 0} {
    lappend tck_inputs $port
  } elseif {[lsearch -glob $async_input_patterns $bit_name] >= 0} {
    lappend async_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set tck_outputs {}
set core_outputs {}
foreach port [all_outputs] {
  set bit_name [regsub {\[[0-9]+\]$} [get_name $port] ""]
  if {[lsearch -exact $tck_output_names $bit_name] >= 0} {
    lappend tck_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# PORT DELAYS
# A fifth of the period is spent outside the unit at each end. The core
# ports face registers of other units on the same tree, so the minimum
# delays are one budget seen from both sides: an output changes no earlier
# than 20 ps after the edge, which the hold check of the output holds every
# unit to, and an input may change that early. The TCK ports face the
# debugger, whose minimum input delay is the earliest it can change after
# the edge and whose hold time is the negative minimum output delay.
set core_in_max 500
set core_in_min 20
set core_out_max 500
set core_out_min -20
set tck_in_max 4000
set tck_in_min 500
set tck_out_max 4000
set tck_out_min -500

foreach port [concat $core_inputs $async_inputs] {
  set_input_delay -max $core_in_max -clock clk_i_ports $port
  set_input_delay -min $core_in_min -clock clk_i_ports $port
}
foreach port $core_outputs {
  set_output_delay -max $core_out_max -clock clk_i_ports $port
  set_output_delay -min $core_out_min -clock clk_i_ports $port
}
foreach port $tck_inputs {
  set_input_delay -max $tck_in_max -clock jtag_tck_i_ports $port
  set_input_delay -min $tck_in_min -clock jtag_tck_i_ports $port
}
foreach port $tck_outputs {
  set_output_delay -max $tck_out_max -clock jtag_tck_i_ports $port
  set_output_delay -min $tck_out_min -clock jtag_tck_i_ports $port
}

# EXCEPTIONS
# The debug disable and the cross-trigger inputs come from pads with no
# relation to either clock, and each enters through a two-flop synchronizer.
foreach port $async_inputs {
  set_false_path -from $port
}

if {$has_tck} {
  # TRST reaches only the reset synchronizer of the TCK side, which is
  # released in any phase by design, so paths from it are false.
  set_false_path -from [get_ports jtag_trst_ni]

  # TCK and the core clock have no phase relation. The request, the answer
  # and each side's reset state cross between them through two-flop
  # synchronizers, whose first stage may go metastable by design, so paths
  # to its data pins are false. The exception names the D pins alone
  # because a false path to the whole cell would also cut its reset pin,
  # whose recovery and removal must stay timed in its own domain.
  set crossing_sync_inputs [get_pins -quiet {u_cdc.*.chain_q[0]*/D}]
  if {[llength $crossing_sync_inputs] == 0} {
    error "amu_pnr.sdc: no crossing synchronizer found under u_cdc"
  }
  set_false_path -to $crossing_sync_inputs

  # The bridge payload (address, data, operation one way, answer the other)
  # is held stable from before its request or answer toggles until the
  # other side has taken it, at least two synchronizer cycles later. It is
  # timed against one core period, with clock latency ignored because the
  # two trees have no relation. Hold between unrelated clocks is not a
  # meaningful check, since the handshake keeps the payload still.
  set_max_delay $core_period -ignore_clock_latency -from $tck_clocks -to $core_clocks
  set_max_delay $core_period -ignore_clock_latency -from $core_clocks -to $tck_clocks
  set_false_path -hold -from $tck_clocks -to $core_clocks
  set_false_path -hold -from $core_clocks -to $tck_clocks
}

# Resets are asserted asynchronously and reach the register reset pins
# through nets that are buffered only in placement. Until then only data
# pins are timed. The layout drops this exception before the clock tree is
# built (time_resets.tcl), so recovery and removal are timed from there on.
set_false_path -to [all_registers -async_pins]
