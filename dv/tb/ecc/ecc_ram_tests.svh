// TEST SUPPORT

// Cycles a flip placed now may wait for its write-back: two sweeps at the
// longest period, the busy cycles, and the pipeline.
function automatic int deadline(int period, int since_busy);
  return 2 * WORDS * period + (busy_cycles - since_busy) + SETTLE;
endfunction

task automatic wait_resolved(int period);
  int busy_start = busy_cycles;
  int limit = cycle + deadline(period, busy_start);
  while (flip_active && !flip_wiped && cycle < limit) @(negedge clk);
  if (flip_active && !flip_wiped) begin
    fail($sformatf("flip of RAM %0d word %0d not written back within %0d cycles", flip_ram,
                   flip_addr, deadline(period, busy_start)));
  end
  if (flip_active && flip_wiped) begin
    idle(SETTLE);
    flips_wiped++;
    flip_active = 1'b0;
  end
endtask

function automatic void clear_logs();
  reports.delete();
  writebacks.delete();
endfunction

// RANDOM TRAFFIC WITH FLIPS
// User traffic in phases of different load, one flip in flight at a time,
// and a new period now and then.
task automatic test_traffic();
  int period_max = 3;
  int density = 50;
  int busy_start = 0;
  int limit = 0;
  reset_core();
  fill();
  scrub_period <= ECC_PERIOD_W'($urandom_range(period_max));
  scrub_start <= 1'b1;
  for (int step = 0; step < cycles; step++) begin
    if (step % 500 == 0) density = (step / 500) % 5 == 4 ? 100 : 20 * ((step / 500) % 5);
    if (step % 300 == 150) scrub_period <= ECC_PERIOD_W'($urandom_range(period_max));
    for (int ram = 0; ram < RAMS; ram++) begin
      en[ram] <= $urandom_range(99) < density;
      we[ram] <= $urandom_range(2) == 0;
      addr[ram*ADDR_W+:ADDR_W] <= ADDR_W'($urandom_range(DEPTH - 1));
      wdata[ram*DATA_W+:DATA_W] <= random_data();
    end
    if (flip_active && flip_wiped && cycle - flip_wipe_cycle > SETTLE) begin
      flips_wiped++;
      flip_active = 1'b0;
    end
    if (flip_active && !flip_wiped && cycle > limit) begin
      fail($sformatf("flip of RAM %0d word %0d placed in cycle %0d not written back", flip_ram,
                     flip_addr, flip_cycle));
      flip_active = 1'b0;
    end
    if (!flip_active && $urandom_range(7) == 0) begin
      start_flip($urandom_range(RAMS - 1), $urandom_range(DEPTH - 1));
      busy_start = busy_cycles;
      limit = cycle + deadline(period_max, busy_start) + 500;
    end
    @(negedge clk);
  end
  idle();
  wait_resolved(period_max);
  check_storage("after traffic");
  if (flips_written_back == 0) fail("no write-back made");
endtask

// CANCELLED WRITE-BACKS
// One trial writes every word, flips one bit of one word, starts the
// scrubber and writes that word once, x cycles after the start. Without the
// write the scrub report comes in cycle report_at and the write-back in
// writeback_at. A write after writeback_at finds the write-back made, a
// write after report_at must cancel it, and an earlier write either comes
// before the scrub read or cancels.
localparam int CANCEL_PERIOD = 2;

task automatic cancel_trial(int x, int ram, int word, int position, output int report_at,
                            output int writeback_at, output int report_count);
  int start_cycle;
  int length = 2 * WORDS * CANCEL_PERIOD + 2 * SETTLE;
  reset_core();
  flip_active = 1'b0;
  fill();
  scrub_period <= ECC_PERIOD_W'(CANCEL_PERIOD);
  flip_active = 1'b1;
  flip_reported = 1'b0;
  flip_wiped = 1'b0;
  flip_ram = ram;
  flip_addr = word;
  flip_cycle = cycle;
  flips++;
  flip(ram, word, position);
  clear_logs();
  scrub_start <= 1'b1;
  start_cycle = cycle;
  for (int step = 0; step < length; step++) begin
    if (step == x) write_word(ram, word, random_data());
    else idle();
  end
  read_word(ram, word);
  idle(2);
  report_at = -1;
  writeback_at = -1;
  report_count = reports.size();
  if (reports.size() > 0) report_at = reports[0].cycle - start_cycle;
  if (writebacks.size() > 0) writeback_at = writebacks[0] - start_cycle;
  if (writebacks.size() > 1) fail($sformatf("%0d write-backs of one flip", writebacks.size()));
  if (report_count > 1) fail($sformatf("%0d scrub reports of one flip", report_count));
  if (flip_wiped) flips_wiped++;
  flip_active = 1'b0;
endtask

task automatic test_cancel();
  int ram = RAMS - 1;
  int word = DEPTH / 2;
  int position = $urandom_range(WORD_W - 1);
  int report_at;
  int writeback_at;
  int count;
  int first;
  int cancelled = 0;

  // calibration, without the user write
  cancel_trial(-1, ram, word, position, report_at, writeback_at, count);
  if (report_at < 0 || writeback_at < 0) begin
    fail($sformatf("calibration: report in cycle %0d, write-back in cycle %0d", report_at,
                   writeback_at));
    return;
  end
  $display("%0dx%0dx%0d cancel: report %0d and write-back %0d cycles after the start", RAMS,
           DEPTH, DATA_W, report_at, writeback_at);
  first = report_at > REPORT_LAG_MAX ? report_at - REPORT_LAG_MAX : 0;

  for (int x = first; x <= writeback_at + 2; x++) begin
    int report_x;
    int writeback_x;
    cancel_trial(x, ram, word, position, report_x, writeback_x, count);
    if (writeback_x >= 0 && writeback_x >= x) begin
      fail($sformatf("user write %0d cycles after the start: write-back in cycle %0d", x,
                     writeback_x));
    end else if (x > writeback_at && writeback_x != writeback_at) begin
      fail($sformatf("user write %0d cycles after the start: write-back in cycle %0d, %0d without it",
                     x, writeback_x, writeback_at));
    end else if (x > report_at && x <= writeback_at && (report_x != report_at || writeback_x >= 0)) begin
      fail($sformatf("user write %0d cycles after the start: report %0d, write-back %0d, expected the report and no write-back",
                     x, report_x, writeback_x));
    end else if (x <= report_at && writeback_x >= 0) begin
      fail($sformatf("user write %0d cycles after the start: write-back in cycle %0d", x,
                     writeback_x));
    end
    if (report_x >= 0 && writeback_x < 0) cancelled++;
  end
  if (cancelled == 0) fail("no trial cancelled a write-back");
  check_storage("after the cancel trials");
endtask

// RESET WITH A WRITE-BACK PENDING
// The flipped word's RAM is kept busy from the cycle after the report, so
// the write-back waits, and a core reset comes within that wait.
task automatic test_reset();
  int ram = 0;
  int word = DEPTH - 1;
  int position = $urandom_range(WORD_W - 1);
  int report_at;
  int writeback_at;
  int count;
  int start_cycle;
  int other = 0;
  cancel_trial(-1, ram, word, position, report_at, writeback_at, count);
  if (report_at < 0 || writeback_at < 0) begin
    fail("calibration: no report or no write-back");
    return;
  end

  reset_core();
  flip_active = 1'b0;
  fill();
  scrub_period <= ECC_PERIOD_W'(CANCEL_PERIOD);
  start_flip(ram, word);
  clear_logs();
  scrub_start <= 1'b1;
  start_cycle = cycle;
  while (cycle - start_cycle < report_at) idle();
  for (int step = 0; step < 4; step++) read_word(ram, other);
  en <= '0;
  if (writebacks.size() != 0 || !flip_reported) begin
    fail($sformatf("no write-back pending at the reset (report %0d, write-backs %0d)",
                   flip_reported, writebacks.size()));
  end
  // A reset drops the pending write-back, so the scrubber must report the
  // word again before it writes it.
  flip_reported = 1'b0;
  rst <= 1'b1;
  scrub_start <= 1'b0;
  repeat (2) @(negedge clk);
  rst <= 1'b0;
  idle(4);
  scrub_start <= 1'b1;
  wait_resolved(CANCEL_PERIOD);
  check_storage("after the reset");
endtask

// PERIOD, SWEEP AND ENABLE
// Every word holds a double error, so every scrub read is reported and no
// write-back is made.
task automatic collect(int count, int limit);
  int end_cycle = cycle + limit;
  while (reports.size() < count && cycle < end_cycle) @(negedge clk);
  if (reports.size() < count) begin
    fail($sformatf("%0d scrub reports in %0d cycles, expected %0d", reports.size(), limit, count));
  end
endtask

function automatic void check_gaps(int from, int period, string what, bit exact);
  for (int index = from + 1; index < reports.size(); index++) begin
    int gap = reports[index].cycle - reports[index-1].cycle;
    if (gap < period || (exact && gap != period)) begin
      fail($sformatf("%s: scrub reports %0d cycles apart, period %0d", what, gap, period));
      return;
    end
  end
endfunction

function automatic void check_sweeps(string what);
  bit seen[RAMS][DEPTH];
  foreach (seen[ram, word]) seen[ram][word] = 1'b0;
  for (int index = 0; index < reports.size(); index++) begin
    if (!reports[index].uncorrectable) fail($sformatf("%s: corrected report", what));
    if (index < WORDS) begin
      if (seen[reports[index].ram][reports[index].addr]) begin
        fail($sformatf("%s: RAM %0d word %0d read twice in one sweep", what, reports[index].ram,
                       reports[index].addr));
      end
      seen[reports[index].ram][reports[index].addr] = 1'b1;
    end else if (reports[index].ram != reports[index-WORDS].ram
                 || reports[index].addr != reports[index-WORDS].addr) begin
      fail($sformatf("%s: sweep order changed at report %0d", what, index));
      return;
    end
  end
endfunction

task automatic test_period();
  int periods[4] = '{0, 1, 3, 7};
  int change_at;
  int first_after;
  int busy_start;
  int span;
  reset_core();
  fill();
  expect_uncorrectable = 1'b1;
  for (int ram = 0; ram < RAMS; ram++) begin
    for (int word = 0; word < DEPTH; word++) begin
      flip(ram, word, 0);
      flip(ram, word, 1);
    end
  end

  // every period from a clean start, two sweeps each
  foreach (periods[index]) begin
    reset_core();
    scrub_period <= ECC_PERIOD_W'(periods[index]);
    scrub_en <= 1'b1;
    clear_logs();
    scrub_start <= 1'b1;
    collect(2 * WORDS + 1, (2 * WORDS + 2) * period_of(periods[index]) + SETTLE);
    check_gaps(0, period_of(periods[index]), $sformatf("period %0d", periods[index]), 1'b1);
    check_sweeps($sformatf("period %0d", periods[index]));
  end

  // a new period, taken from the next scrub read on
  clear_logs();
  collect(3, 3 * 7 + SETTLE);
  scrub_period <= ECC_PERIOD_W'(2);
  change_at = cycle;
  collect(WORDS + 3, (WORDS + 3) * 7 + SETTLE);
  first_after = 0;
  while (first_after < reports.size() && reports[first_after].cycle <= change_at) first_after++;
  check_gaps(first_after + 1, 2, "after the change to period 2", 1'b1);

  // user reads beside the scrubber
  clear_logs();
  busy_start = busy_cycles;
  for (int step = 0; step < WORDS * 6; step++) begin
    for (int ram = 0; ram < RAMS; ram++) begin
      en[ram] <= $urandom_range(1);
      we[ram] <= 1'b0;
      addr[ram*ADDR_W+:ADDR_W] <= ADDR_W'($urandom_range(DEPTH - 1));
    end
    @(negedge clk);
  end
  idle();
  check_gaps(0, 2, "period 2 under user reads", 1'b0);
  if (reports.size() > WORDS) begin
    span = reports[WORDS].cycle - reports[0].cycle;
    if (span > WORDS * 2 + (busy_cycles - busy_start)) begin
      fail($sformatf("a sweep under user reads took %0d cycles", span));
    end
  end else begin
    fail($sformatf("%0d scrub reports under user reads", reports.size()));
  end

  // disabled, then enabled again
  scrub_en <= 1'b0;
  change_at = cycle;
  idle(4 * WORDS + SETTLE);
  foreach (reports[index]) begin
    if (reports[index].cycle > change_at + 2 + REPORT_LAG_MAX) begin
      fail($sformatf("scrub report %0d cycles after the disable", reports[index].cycle - change_at));
      break;
    end
  end
  clear_logs();
  scrub_en <= 1'b1;
  collect(1, 2 + REPORT_LAG_MAX + 2);

  idle(SETTLE);
  if (writebacks.size() != 0) fail("write-back of an uncorrectable word");
  check_storage("uncorrectable words after the scrub");
endtask

// START HELD LOW
// The scrubber stays off while the sweep-done input is low, from an
// unwritten RAM on and after the RAM is written with a flip in it.
task automatic test_hold();
  int hold = 4 * WORDS + SETTLE;
  reset_core();
  scrub_period <= '0;
  scrub_en <= 1'b1;
  clear_logs();
  idle(hold);
  fill();
  start_flip(RAMS - 1, 0);
  idle(hold);
  if (reports.size() != 0 || writebacks.size() != 0) begin
    fail($sformatf("%0d scrub reports and %0d write-backs with the start input low",
                   reports.size(), writebacks.size()));
  end
  check_storage("with the start input low");
  scrub_start <= 1'b1;
  wait_resolved(1);
  check_storage("after the start");
endtask
