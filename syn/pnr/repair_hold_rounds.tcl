# HOLD REPAIR IN ROUNDS
# The cap on hold buffers is a share of the cells that the design has when
# the repair starts. A unit whose every output and shift stage needs a
# string of buffers reaches it while ends still miss, so the repair is
# called again, each time from the larger design, until hold is met with
# the margin or a round adds no buffer.
set hold_margin $::env(HOLD_SLACK_MARGIN)
set hold_rounds 6

for {set round 1} {$round <= $hold_rounds} {incr round} {
  set worst [worst_slack -min]
  if {$worst >= $hold_margin} {
    break
  }
  set cells_before [llength [get_cells *]]
  puts "hold round $round: worst hold slack $worst, $cells_before cells"
  repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 -warn_on_max_buffer_count
  if {[llength [get_cells *]] == $cells_before} {
    puts "hold round $round: no buffer added, repair ends"
    break
  }
}
puts "hold after repair: worst hold slack [worst_slack -min], [llength [get_cells *]] cells"

detailed_placement
check_placement
