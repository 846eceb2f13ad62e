set clock_period 2500  ;# ps, 400 MHz
set port_delay 500  ;# a fifth of the period outside the unit

if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk_i -period $clock_period [get_ports clk_i]
} else {
  # Combinational unit: its ports are timed against a virtual clock
  create_clock -name clk_i -period $clock_period
}

set_input_delay $port_delay -clock clk_i [all_inputs -no_clocks]
set_output_delay $port_delay -clock clk_i [all_outputs]
