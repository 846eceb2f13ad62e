# CLOCKS
set core_period 2500  ;# ps, 400 MHz
set tck_period 20000  ;# ps, 50 MHz

create_clock -name clk_i -period $core_period [get_ports clk_i]
create_clock -name jtag_tck_i -period $tck_period [get_ports jtag_tck_i]

# Room for clock skew, jitter and wires that layout adds, a tenth of each
# period. Synthesis builds every path to meet the clock with this margin.
set_clock_uncertainty -setup [expr {$core_period / 10}] [get_clocks clk_i]
set_clock_uncertainty -setup [expr {$tck_period / 10}] [get_clocks jtag_tck_i]
set_clock_uncertainty -hold 50 [get_clocks {clk_i jtag_tck_i}]

# PORT GROUPS
set tck_inputs [get_ports {jtag_tms_i jtag_tdi_i}]
set tck_outputs [get_ports {jtag_tdo_o jtag_tdo_oe_o}]
set async_inputs [get_ports {dbg_disable_i xtrig_req_i[*] xtrig_ack_i[*]}]
set core_inputs [get_ports {tmg_*_i lnk_*_i s_axil_*_i s_axi_*_i}]
set core_outputs [get_ports {ofm_*_o s_axil_*_o s_axi_*_o xtrig_*_o irq_o}]

# PORT DELAYS
# A fifth of the period is spent outside the chip at each end. The minimum
# input delay is the earliest the driver can change after the edge, and the
# negative minimum output delay is the hold time of the receiver.
set core_in_max 500
set core_in_min 100
set core_out_max 500
set core_out_min -100
set tck_in_max 4000
set tck_in_min 500
set tck_out_max 4000
set tck_out_min -500

set_input_delay -max $core_in_max -clock clk_i $core_inputs
set_input_delay -min $core_in_min -clock clk_i $core_inputs
set_output_delay -max $core_out_max -clock clk_i $core_outputs
set_output_delay -min $core_out_min -clock clk_i $core_outputs

set_input_delay -max $tck_in_max -clock jtag_tck_i $tck_inputs
set_input_delay -min $tck_in_min -clock jtag_tck_i $tck_inputs
set_output_delay -max $tck_out_max -clock jtag_tck_i $tck_outputs
set_output_delay -min $tck_out_min -clock jtag_tck_i $tck_outputs

# Resets and the asynchronous inputs carry delays on the clock that samples
# them, so that no port is left without one.
set_input_delay -max $core_in_max -clock clk_i [get_ports rst_ni]
set_input_delay -min $core_in_min -clock clk_i [get_ports rst_ni]
set_input_delay -max $tck_in_max -clock jtag_tck_i [get_ports jtag_trst_ni]
set_input_delay -min $tck_in_min -clock jtag_tck_i [get_ports jtag_trst_ni]
set_input_delay -max $core_in_max -clock clk_i $async_inputs
set_input_delay -min $core_in_min -clock clk_i $async_inputs

# EXCEPTIONS
# The debug disable and the cross-trigger inputs come from pads with no
# relation to either clock, and each enters through a two-flop synchronizer.
set_false_path -from $async_inputs

# TCK and the core clock have no phase relation. The request, the answer and
# each side's reset state cross between them through two-flop synchronizers,
# whose first stage may go metastable by design, so paths into it are false.
set crossing_syncs [get_cells {u_dbg_access.u_cdc.*.chain_q[0]*}]
set_false_path -to $crossing_syncs

# The bridge payload (address, data, operation one way, answer the other) is
# held stable from before its request or answer toggles until the other side
# has taken it, at least two synchronizer cycles later. It is timed against
# one core period, with clock latency ignored because the two trees have no
# relation. The tools here take -ignore_clock_latency where other tools spell
# the same bound -datapath_only. Hold between unrelated clocks is not a
# meaningful check, since the handshake keeps the payload still.
set_max_delay $core_period -ignore_clock_latency \
  -from [get_clocks jtag_tck_i] -to [get_clocks clk_i]
set_max_delay $core_period -ignore_clock_latency \
  -from [get_clocks clk_i] -to [get_clocks jtag_tck_i]
set_false_path -hold -from [get_clocks jtag_tck_i] -to [get_clocks clk_i]
set_false_path -hold -from [get_clocks clk_i] -to [get_clocks jtag_tck_i]

# Both resets are asserted asynchronously and reach the register reset pins
# through nets that are buffered only in layout. Before placement those nets
# have no buffers, so only data pins are timed. Set AMU_TIME_RESETS once the
# reset nets are buffered to time recovery and removal.
if {![info exists ::env(AMU_TIME_RESETS)]} {
  set_false_path -to [all_registers -async_pins]
}
