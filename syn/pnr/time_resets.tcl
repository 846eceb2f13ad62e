# Placement has buffered the reset nets, so recovery and removal are timed
# from the clock tree on.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
