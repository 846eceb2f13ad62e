Verification plan
=================

:Release: 1.1

Expected values come from references written from ``interface.rst`` by
engineers who did not read the RTL. The block has one transaction-level
reference model, ``dv/model/amu_model_pkg.sv``, which takes the link words of
each slot and the host's register traffic and predicts every frame bit for
bit, every register read and every commit outcome to the cycle. The hardest
units also have benches of their own with simpler references. Every bench
binds the units' checkers from ``dv/checkers/``, so their concurrent
assertions run in every test.

Benches
-------

.. list-table::
   :header-rows: 1

   * - Bench
     - Device under test
     - Reference
     - What it covers
   * - top
     - amu_top
     - reference model, with its CRC-32 in SystemVerilog
     - link transmitters with skew, faults and drop-outs, timing receiver, orbit markers that move the phase (cuts, two markers in one frame, a resync in the marker's cycle, the window of slot 0 under WINDOW 12 with transmitters that lead by up to 16 cycles), AXI4-Lite host, global-trigger sink, latency, throughput, commits (with writes in the cycle the drain ends), resync, reset, e/γ edges (wrap, hadronic code, thresholds, isolation, ET bins, η edges, saturation, bank switch), τ edges (ties across the wrap, strip sides, hadronic code, isolation, ET bins, a masked strip tower, η edges, the list limit, the cleared bank, bank switch, the commit check), sum limits (saturation, overflow, ranges, HT threshold, bank switch, an overflow without a saturated tower across a bank switch), and the debug plane (below)
   * - lnk
     - amu_lnk
     - link-state and event-count reference
     - lock, skew 0 to 16, every link fault, recovery after 16 frames, vote and reload, resync, WINDOW changes, registers (the phase never moves here, so the cut flag of the error record is only checked clear, and cuts are covered by the top-level orbit tests)
   * - cfg
     - amu_cfg
     - register and commit reference with fake units
     - every register and SLVERR case, read barrier, each refusal, tie sweep, drain, writes and commits that meet a retire, check end or switch, resync, timing and orbit checks
   * - jet
     - amu_jet
     - brute-force 80-neighbour seed finder, sums and strips
     - plateaus across the wrap and round the ring, ties, thresholds per bank, random grids
   * - lrj
     - amu_lrj
     - block sums, seed rule and candidate words of the specification
     - single deposits, equal blocks two and three block columns apart, plateaus across the wrap and round the ring, η edges and the short last block row, thresholds at their limits per bank, clamp, rounding and saturation, events at 14-cycle gaps, resync in and between events
   * - srt
     - amu_srt at 18, 36 and LRJ_SRT_SLOTS slots
     - plain sort of all candidates
     - ties, empty and full rows, ET 0 dropped, 14-cycle gaps, gaps between rows, events without a last row, reset in an event
   * - sum
     - amu_sum
     - sum functions of the reference model
     - both sides of every phase-bin edge, axes, tiny and full-scale vectors, each overflow flag and its boundary, all towers and jets at the maximum, ring ranges and HT threshold at their limits, bank switch at 14-cycle gaps, random events
   * - model
     - the reference model alone
     - worked examples from the specification, zlib through DPI-C
     - the model's CRC-32 against zlib (words of 1 to 8 bytes, bank images), calibration, the 1.25-slope jet example, the six-tower plateau, recovery and reload, the e/γ plateau across the wrap, trig table entries, cancelling vectors, missing ET against real arithmetic, the saturation bit of the CRC word, an event cut by a marker that moves the phase (marker in the tag cycle, the last-row cycle and the trailer cycle), slot 0 after such a marker, the first marker after the sweep and the restart marker after a resync
   * - common_tb
     - CRC and RAM wrappers, synchronizers
     - zlib and plain arrays
     - both RAM mappings, both CRC widths
   * - regs
     - the register map package of the top-level bench
     - ``sw/amu_regs.h`` through DPI-C
     - every register name the bench uses, every counter and link field of both copies, the banked tables at rows 0 to 63 and columns 0 to 15, an unknown name, and the segment word packing
   * - spy
     - amu_dbg_spy_frame
     - expected status from the stimulus, frames as sent
     - a freeze in the cycle a frame closes, the re-arm after it, and every word of 25 held entries read back

Tests
-----

Each bench lists its tests in ``dv/tb/<bench>/tests``, one line a test,
in the format given in ``tools/README.rst``. The tables below give the
fixed-start tests of each list, one row a name. A name with a line of its
own for each build is one row, and the Builds column counts its lines.
Lines that run one test body under another name, with another seed or
plusarg, have rows of their own. An expected failure runs, is reported as
XFAIL and does not fail the run. Its known issue is described in the README
under Known issues.

Every fixed-start test has a random-start line, named after it with
``_random_start``, with the same seed, builds, plusargs and expected
failure. model/model and top/dbg_models have no design to start from random
values and no such line, and neither have top/reset_midtraffic_seed110,
top/jtag_busy_passes, top/jtag_late_core_reset and top/jtag_host_w_apart.
The random-start lines of the top-level bench and of common_tb/sync_reset
add ``+random_start``, and those of top/accuracy and top/sum_accuracy write
their dumps to files of their own. The random-start lines that
``make test`` runs are given under Random start.

cfg
~~~

The host writes are driven at the AXI4-Lite port of amu_cfg, beside fake
units, timing inputs and event records, and every response and unit word is
compared with the bench's register and commit reference. Every test starts
with host requests held through reset and the bank-clear sweep, which must
not be taken, and an orbit marker inside the sweep.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - registers
     - both
     -
     - Every scalar and a sample of every table, written and read in both views.
   * - parameter_timing
     - both
     -
     - The registers test again, with seed 2.
   * - slverr
     - both
     -
     - Every SLVERR address, strobe, read-only, active-view and locked-shadow case.
   * - barrier
     - both
     -
     - Writes held by stalled unit queues before a read, then back-to-back writes beside reads.
   * - commit_refusals
     - both
     -
     - WRITE_PENDING, CRC_MISMATCH, BUSY while checking, armed and draining, then TOO_LATE.
   * - commit_tie
     - both
     -
     - Check end from three cycles before to three after the tag of the named event.
   * - commit_tagged
     - both
     -
     - A commit stays armed past predicted events and switches at the loaded count, then TOO_LATE.
   * - drain
     - both
     -
     - Shadow and BANK_CRC writes refused until the old bank's events have retired.
   * - lock_meet
     - both
     -
     - Writes and commits from two cycles before to two after a last retire, a refusing check end and a switch.
   * - resync
     - both
     -
     - Resync while checking and while armed, with no switch on predicted events.
   * - timing
     - both
     -
     - Orbit markers off the strobe, early and in place, a resync, accepts and snapshots.
   * - reset_midway
     - both
     -
     - Reset during host traffic, with a read raised at the release answered after the sweep.
   * - orbit_missing
     - both
     -
     - No marker for more than an orbit, so the crossing ID wraps by itself.
   * - commit_precedence
     - both
     -
     - Commits for events already entered, where CRC_MISMATCH and BUSY must win.

common_tb
~~~~~~~~~

Three tops share the bench: tb_crc32 compares amu_crc32 with zlib, tb_ram
runs the RAM wrappers against plain arrays and checks their flop or macro
mapping, and tb_sync checks the reset and data synchronizers.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - crc32_random
     - both
     -
     - Single steps from random states and whole streams, 32 and 64 bits, 4000 words.
   * - crc32_long
     - large
     -
     - crc32_random with 20000 words.
   * - ram_random
     - both
     -
     - Nine single-port and six one-read one-write shapes, 20000 cycles of random traffic.
   * - ram_random_seed2
     - both
     -
     - ram_random with seed 12.
   * - sync_reset
     - both
     -
     - Reset before the first edge, release after two edges, a mid-cycle assertion, data delay.

jet
~~~

The windows of each event are driven into amu_jet on a chosen bank, and
every output row is compared with the brute-force seed finder. Lines with
``+churn`` change the threshold of the bank not in use every cycle, as host
writes to the shadow would.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - jet_directed
     - both
     -
     - Wrap and ring plateaus, ties, saturation, η edges, a reset mid-event and per-bank thresholds.
   * - jet_ties
     - both
     -
     - 200 events of a few ET values, so that most towers have equal neighbours.
   * - jet_sparse
     - both
     -
     - 200 events of 5 to 204 scattered towers, with noise throughout the gaps.
   * - jet_random
     - both
     -
     - 100 events of random towers under random thresholds.
   * - jet_rings
     - both
     -
     - 150 events with rows closed round the ring by equal towers.
   * - jet_plateau
     - both
     -
     - 3000 plateaus checked in the reference for one seed each, then 150 plateau events.
   * - jet_mixed
     - both
     -
     - 300 events of every kind, with zero inputs between events.
   * - jet_plateau_claim
     - both
     - Both builds: a connected plateau inside a 9 × 9 box can seed twice
     - The reference alone, on 300 connected plateaus inside a 9 × 9 box.

lnk
~~~

The transmitter models drive the 36 links into amu_lnk with chosen skews and
faults, and every event record, row and error record is compared with the
link-state and event-count reference. Register reads go through the
configuration bus.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - skew_random
     - both
     -
     - Random skews from 0 to 16 over 60 events, registers read twice.
   * - skew_random_2
     - both
     -
     - skew_random with seed 2.
   * - skew_zero
     - both
     -
     - Every link at skew 0.
   * - skew_max
     - both
     -
     - Every link at skew 16.
   * - errors_random
     - both
     -
     - Random faults of every kind on 0.8 % of the frames over 200 events.
   * - errors_random_2
     - both
     -
     - errors_random with seed 6.
   * - crc_recovery
     - both
     -
     - CRC errors on link 5 fifteen frames apart, then recovery after 16 good frames.
   * - dropout
     - both
     -
     - Link 7 cut mid-frame and then silent, link 30 without its trailer.
   * - sof_missing
     - both
     -
     - Link 11 without its start-of-frame word, masked and unmasked after 16 frames.
   * - bcid_wrong
     - both
     -
     - The same with a wrong crossing ID.
   * - early_sof
     - both
     -
     - The same with a frame sent one cycle early.
   * - number_wrong
     - both
     -
     - A wrong event number on link 20 masks that link alone.
   * - link0_bit_error
     - both
     -
     - A bit error in the number word of link 0 masks link 0 alone.
   * - startup_solo
     - both
     -
     - Link 0 alone in the first slot with a wrong number, then the count reloads.
   * - predicted_start
     - both
     -
     - Timing runs four slots before the links send, so the first events are predicted.
   * - resync_midframe
     - both
     -
     - Resync in the middle of a frame, numbering restarts at 0 with the restart flag.
   * - reset_midtraffic
     - both
     -
     - Reset under traffic with bus accesses in its first cycle, then relock.
   * - window_change
     - both
     -
     - WINDOW raised by 20 while the links pause, then relock under it.
   * - window_zero
     - both
     -
     - Every link under WINDOW 0 for 40 events.
   * - window_last
     - both
     -
     - Every link under WINDOW at the last cycle of the slot for 40 events.
   * - first_marker_early
     - both
     -
     - WINDOW 8, links 0 to 17 sending the first run slot's start-of-frame word before its marker with the crossing ID of the free-running slot count, links 18 to 35 silent in it. None is seen, so the slot's number is predicted.
   * - first_marker_early_locked
     - both
     -
     - The same links locked two slots before the run. Links 0 to 17 are not checked in the first run slot and recover one slot after links 18 to 35.

lrj
~~~

Calibrated rows are driven into amu_lrj with gaps of 14 cycles, of the real
schedule and longer, and every output row is compared with the bench's
block-level reference: the candidate word of every slot, first, last and η,
and its cycle, which is LRJ_STEP_DLY after its block row r + 2 closes, so
the last row leaves LRJ_DLY after the event's last row. A test fails when no
jet was checked. Lines with ``+churn`` change the thresholds of the bank not
in use every cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - lrj_directed
     - both
     -
     - The first event after reset with a jet at η 1, seeds in block rows 0, 1 and the last two, equal blocks one, two and three block columns apart, plateaus across block column 23/0 and round the ring, thresholds at their limits and one below, clamp, rounding to 0xFFFF and to 0, saturated towers, small seeds after a full event, and banks alternating at 14-cycle gaps.
   * - lrj_dense
     - both
     -
     - 200 events of random towers at six scales, with thresholds next to a block and a jet sum of the event.
   * - lrj_sparse
     - both
     -
     - 300 events of 3 to 122 scattered towers, with noise throughout the gaps.
   * - lrj_ties
     - both
     -
     - 300 events of blocks at a few levels, so that equal blocks meet often.
   * - lrj_gap14
     - both
     -
     - 300 events of every kind, all at 14-cycle gaps, with noise throughout the gaps.
   * - lrj_resync
     - both
     -
     - Resync pulses with a middle row, an event's last input and output rows, right after and right before an event and with row 1, a reset inside an event, then 300 events with such pulses and resets at random. No row of a cut event may leave after the pulse, and the next event must be whole.
   * - lrj_mixed
     - both
     -
     - 400 events of every kind, with zero inputs between events.

model
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - model
     - both
     -
     - Every worked example of the specification through the reference model alone.

regs
~~~~

The top-level bench takes its register addresses from the SystemVerilog
package ``dv/tb/top/amu_regs_pkg.sv``, so that it needs no C file and the
simulator can keep its compiled design between tests. tb_regs compares
that package with the macros of ``sw/amu_regs.h``, called through
``dv/tb/regs/amu_regs_dpi.c``.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - register_map
     - large
     -
     - Every name of the package at every index it takes, and 2000 segment words with the corners of each field, against the header.

spy
~~~

The bench drives frames and freeze requests into amu_dbg_spy_frame and
checks its status outputs.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - spy_freeze_at_close
     - both
     -
     - A freeze as a frame closes stops on the frame before, then a re-arm. Then 24 more frames and a freeze on the last, and every word of every held entry is read from the RAM and compared with the frame sent.

srt
~~~

Five tops run amu_srt against a plain sort of all candidates: tb_srt (the
jet list), tb_srt_wide (the e/γ list), tb_srt_lrj (the large-radius list,
LRJ_SRT_SLOTS slots), tb_srt_short (six entries from 18 slots) and
tb_srt_row (one slot per tower of a row). Each test except
srt_jet_scramble first runs the directed cases (ties, empty and full lists,
ET 0 dropped, resets). Tests with ``+mid_reset`` reset the unit in the
middle of about one event in 32. With ``+row_gaps`` the rows of an event
come every third cycle, in bursts of up to three, or after a random gap of
up to four cycles. With ``+cut_events`` about one event in eight stops
before its last row, as a resync upstream of the sorter leaves it, and the
next event follows after the idle gap.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - srt_jet_random
     - both
     -
     - 3000 random events of the jet list, with resets mid-event.
   * - srt_jet_gap14
     - both
     -
     - 1500 events of the jet list, each after the minimum gap of 14 cycles.
   * - srt_jet_scramble
     - both
     -
     - 1500 events with positions out of the jet finder's order, no directed cases.
   * - srt_jet_quiet
     - both
     -
     - 800 events with zero candidates between events instead of noise.
   * - srt_eg_random
     - both
     -
     - 2500 random events of the e/γ list, with resets mid-event.
   * - srt_eg_gap14
     - both
     -
     - 1000 events of the e/γ list at 14-cycle gaps, 30 % with scrambled positions.
   * - srt_short_random
     - large
     -
     - 2500 random events of the six-entry list, with resets mid-event.
   * - srt_row_random
     - both
     -
     - 600 random events with one slot per tower, with resets mid-event.
   * - srt_lrj_gaps
     - large, small (2 lines)
     -
     - 2000 events of the large-radius list of LRJ_BLOCK_ROWS rows, with gaps between rows, events cut before their last row and resets mid-event.

sum
~~~

The tower and jet rows of each event are driven into amu_sum on a chosen
bank, and the four sum words are compared with the sum functions of the
reference model.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - sum_cordic
     - both
     -
     - Axes, both sides of every bin edge, tiny, cancelling and full-scale vectors, then 300 random.
   * - sum_overflow
     - both
     -
     - Each overflow flag at its boundary, and every tower and jet at the maximum.
   * - sum_ranges
     - both
     -
     - Eleven ring ranges with towers at their edges, and the HT threshold at its limits.
   * - sum_banks_gap14
     - both
     -
     - 400 events on alternate banks with other ranges and threshold, at 14-cycle gaps.
   * - sum_random
     - both
     -
     - 1500 random events on random banks and parameters.
   * - sum_random_gap14
     - both
     -
     - 800 random events at 14-cycle gaps.

top
~~~

Every top-level test except dbg_models compares each frame the sink receives
with the reference model bit for bit, and every host or bridge read with the
model, and checks a minimum count of frames at its end. The rows name only
what a test adds to that.

A COMMIT is refused WRITE_PENDING while a banked table write is in the
queue or not yet taken by its unit, and the cycle of that take is not seen
at the pins. The bench therefore watches the bus ports of amu_cal, amu_pus
and amu_eg (``dv/checkers/amu_table_mon.sv``) and tells the model of every
write a unit takes, from the cycle after the take. The same monitor counts
the reads that wait at a unit while the rows read the same ring word, within
one row, for top/bank_read_meet. It is not bound to the netlist, where the
model does not predict WRITE_PENDING.

The Builds column below gives the lines of ``dv/tb/top/tests``, and
``make test-full`` runs them all. In ``make test`` and CI a directed test of
both builds runs in one of them when its line carries ``ci=large`` or
``ci=small``, and the tests list is the record of which build that is. The
tests that measure a target (smoke, latency, throughput, reconfig, accuracy,
sum_accuracy), the reset tests and the tests of a figure that differs
between the builds (frame length, payload slots, spy entry, CRC words)
carry no such field and run in both, as do the two expected failures. The
other 70 directed tests are shared, 36 in the large build and 34 in the
small one, with about half of their CPU time on each side.

Data path and acceptance
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - smoke
     - both
     -
     - Bring-up on one bank, header fields of the last frame and every register read.
   * - latency
     - both
     -
     - Links at the largest skew, latency equal to the latency table and constant.
   * - throughput
     - both
     -
     - A random bank for 120 slots, one frame a slot.
   * - window_edges
     - both
     -
     - A link one cycle too early and one a cycle too late never lock.
   * - accuracy
     - both
     -
     - Three banks of fitted calibrations under link faults, dumped for ``make accuracy``.
   * - plateau_wrap
     - both
     -
     - Six towers at φ 71 to 4 and four across the wrap elsewhere, one jet each.
   * - plateau_ring
     - both
     -
     - A plateau round the whole ring gives one jet, at φ 71.
   * - saturated_masked
     - both
     -
     - A saturated seed beside a masked tower, listed at 0xFFFF with the saturation flag.
   * - subtract_zero
     - both
     -
     - A jet taken to zero by pile-up subtraction is dropped before the sorter.
   * - jet_cal_limit
     - both
     -
     - The steepest jet calibration and the largest offset clip every jet to the limit.

Commits and banks
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - reconfig
     - both
     -
     - Three commits at random times, some late, busy or with a bad CRC, under faults. Every committed image has large-radius thresholds that differ from those of the active bank.
   * - reconfig_dbg
     - both
     -
     - reconfig with the debugger, the spy master and the remote ports active.
   * - commit_too_late
     - both
     -
     - Commits for a tagged event, for one tagged during the check, and in time.
   * - commit_sweep
     - both
     -
     - Check end from two cycles before to two after the tag of the named event.
   * - commit_in_flight
     - both
     -
     - COMMIT taken in the tag cycle of the named event and three cycles later.
   * - commit_link_drop
     - both
     -
     - A switch while links drop mid-frame around the named event.
   * - resync_commit
     - both
     -
     - A resync after a commit, which still switches at the named event.
   * - resync_high_number
     - both
     -
     - Resync while a commit for a high number is armed, the switch still at that number.
   * - word1_error_armed
     - both
     -
     - Number errors on link 0 while armed, which mask link 0 alone.
   * - bank_switch_second
     - both
     -
     - The first commit names the second event, so the first runs on the cleared bank.
   * - host_slverr
     - both
     -
     - Every host-port SLVERR case, the shadow locked by a check and by a drain.
   * - shadow_unlock_meet
     - both
     -
     - BANK_CRC and COMMIT written in the cycle of the old bank's last CRC word.
   * - commit_write_pending
     - both
     -
     - COMMIT while a shadow table write waits behind a read of the active view held by the rows, refused WRITE_PENDING, then a commit after a barrier read.
   * - bank_read_meet
     - both
     -
     - Reads of the calibration and jet calibration words while the rows read that ring word, active view and just after a switch.

Links and orbit
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - startup_solo
     - both
     -
     - Link 0 alone after reset with a wrong number, the count reloaded at the third event.
   * - link0_dropout
     - both
     -
     - Link 0 off for 40 slots, masked, relocked and unmasked after 16 frames.
   * - header_states
     - both
     -
     - Links 0 to 8 each in another fault state in one event, header masks checked.
   * - orbit_early
     - both
     -
     - An orbit marker inside the bank-clear sweep starts no event.
   * - resync_in_frame
     - both
     -
     - A resync while a frame is on the links, which completes, the next event dropped.
   * - orbit_cut
     - both
     -
     - Markers that move the phase mid-event, at the last row and at the trailer.
   * - orbit_move_numbering
     - both
     -
     - A marker at tag + 10, slot 0 using up a number, and a commit for it.
   * - orbit_move_numbering_window14
     - both
     -
     - orbit_move_numbering under WINDOW 14, with the marker on a crossing strobe.
   * - sweep_first_marker
     - both
     -
     - Reset released at ten slot phases, the first event starting at the first marker.
   * - sweep_first_marker_window14
     - both
     -
     - sweep_first_marker under WINDOW 14.
   * - resync_then_phase_marker
     - both
     -
     - A resync, then a restart marker that moves the phase, restarting one slot later.
   * - resync_then_phase_marker_overlap
     - large, small (2 lines)
     -
     - resync_then_phase_marker with the resync and marker at tag + 8, no link errored by words after the marker.
   * - resync_then_phase_marker_truncate
     - both
     -
     - The overlap case with the transmitters ending the frame at the marker.
   * - orbit_two_markers
     - both
     -
     - A second marker 4 and 9 cycles after the first, the first cut standing.
   * - orbit_two_markers_after_tag
     - large, small (2 lines)
     -
     - A second marker after the tag of the first one's slot 0, inside the cut event's rows.
   * - orbit_move_window_early
     - both
     -
     - WINDOW 12 with links leading by up to 16, some returning or recovering across the marker.
   * - ispy_cut_record
     - both
     -
     - A marker at tag + 5, the cut flag read from the input spy record.
   * - cut_then_resync
     - both
     -
     - A resync drops a cut event, counted in DROPPED and not ROWS_CUT.
   * - marker_in_tag_cycle
     - both
     -
     - A marker in the tag cycle of an armed commit's event, rows 4 onwards cut.
   * - orbit_close_markers_gap1
     - both
     -
     - Two markers that move the phase one cycle apart, the first at tag + 5, its cut standing.
   * - orbit_close_markers_gap2
     - both
     -
     - The same two cycles apart.
   * - orbit_close_markers_gap3
     - both
     -
     - The same three cycles apart.
   * - first_marker_lead
     - both
     -
     - WINDOW 12, links leading by 14 and 16 alone in the slot of the first marker after the sweep. None is seen in slot 0, so the first event is predicted and the links are unmasked from the 17th frame after it.
   * - first_marker_lead_in_phase
     - both
     -
     - The same links back with a restart marker on the slot boundary after a resync.
   * - first_marker_lead_moving
     - both
     -
     - The same with a restart marker that moves the phase, the links locking in the slot after it.

Resets
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - reset_midtraffic
     - both
     -
     - Core reset under traffic, host requests raised with the release.
   * - reset_midtraffic_seed110
     - small
     -
     - reset_midtraffic with seed 110.
   * - reset_noclk
     - both
     -
     - Core reset with the clock stopped mid-frame, every output port at its reset value.
   * - jtag_core_reset
     - both
     -
     - Core reset during a bridge write, which is never performed after the reset.
   * - jtag_stopped_reset
     - both
     -
     - Core reset with TCK stopped after a bridge write was raised.
   * - jtag_tck_reset
     - both
     -
     - TRST in the middle of a bridge write, the next access gets its own outcome.
   * - jtag_answer_reset
     - both
     -
     - Core reset while the answer to a bridge read crosses to TCK.
   * - jtag_late_core_reset
     - both
     -
     - A short core reset seen late by TCK, and a second write raised meanwhile.
   * - jtag_wait_meet_reset
     - both
     -
     - Core reset from one TCK period before a bridge write's Update-DR to 17.5 ns after, TCK stopped.
   * - spy_reset
     - both
     -
     - Core reset in a long spy burst, a read raised with the release answered SLVERR.

JTAG, spies and cross-triggers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - dbg_models
     - both
     -
     - The debugger, the spy master and the trigger remotes against behavioural peers (tb_dbg_models).
   * - jtag_tap
     - both
     -
     - IDCODE, BYPASS under unassigned codes, TMS reset and TRST at TCK up to 50 MHz.
   * - jtag_pause
     - both
     -
     - Every TAP arc through Pause and Exit2, and zero-length IR and DR passes.
   * - jtag_csr
     - both
     -
     - Register reads and writes through the bridge, refused accesses ending FAILED.
   * - jtag_commit
     - both
     -
     - Shadow fill, CRC and two commits done over JTAG alone, under link faults.
   * - jtag_host_mix
     - both
     -
     - Host and bridge together, both writing BANK_CRC around the Update-DR edge.
   * - jtag_host_w_apart
     - both
     -
     - Host W and AW 16 to 100 cycles apart, with a bridge write between.
   * - jtag_busy_passes
     - both
     -
     - TRST while a bridge write waits behind a held host write, then busy passes.
   * - jtag_disable
     - both
     -
     - Debug disable before an access and rising during one, ending DISABLED.
   * - jtag_wait_meet_disable
     - both
     -
     - Debug disable from one TCK period before a bridge write's Update-DR to 17.5 ns after, and behind a held host write.
   * - spy_link_error
     - both
     -
     - A link error on its lane freezes the input spy, the entry checked.
   * - spy_commit
     - both
     -
     - A commit on its lane freezes the frame spy on the switching event.
   * - spy_freeze_between
     - both
     -
     - SPY_CTRL freezes taken between events, which name the next event.
   * - spy_slverr
     - both
     -
     - SLVERR beats of the spy port, burst lengths, IDs and write bursts.
   * - spy_burst_meet
     - both
     -
     - Beats of an empty spy entry, and a re-arm in the middle of a burst.
   * - xtrig_wire_or
     - both
     -
     - Accepts and saturation on wire-OR ports at four pulse lengths, checked to the cycle.
   * - xtrig_p2p
     - both
     -
     - Point-to-point ports, a slow remote that drops triggers, remote requests passed on.
   * - xtrig_irq
     - both
     -
     - The interrupt set by an accept, masked, enabled and cleared.
   * - xtrig_lanes
     - both
     -
     - Each input lane routed to all eight outputs, each target checked.

Sums and e/γ edges
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - eg_plateau_wrap
     - both
     -
     - Three equal towers across the wrap give one cluster, isolation at the table entry.
   * - eg_plateau_ring
     - both
     -
     - A plateau round the whole ring gives one cluster, at φ 71.
   * - eg_had_max
     - both
     -
     - Seed hadronic code at EG_HAD_MAX kept and one above vetoed, then EG_HAD_MAX 7.
   * - eg_thresholds
     - both
     -
     - Seed, cluster and isolation thresholds at their limit and one LSB off.
   * - eg_et_bins
     - both
     -
     - Cluster ET on both sides of each ET bin edge of the isolation table.
   * - eg_eta_edges
     - both
     -
     - Clusters in the first and last rows, the 7 × 7 reaching into the padding.
   * - eg_saturated_masked
     - both
     -
     - A saturated seed beside a masked saturated tower, and a masked one alone.
   * - eg_bank_switch
     - both
     -
     - Adjacent events under banks with other thresholds and isolation tables.
   * - sum_saturated
     - both
     -
     - Every tower saturated, the sums stopping at 0xFFFF with their overflow bits.
   * - sum_overflow
     - both
     -
     - Towers at 510, whose ET overflow sets CRC-word bit 32 and not header bit 61.
   * - sum_met_overflow
     - both
     -
     - Half the ring at 510 in every row, missing ET beyond 0xFFFF.
   * - sum_overflow_crc_flag
     - both
     -
     - ET overflow in every event across a bank switch, the CRC-word bit on each frame.
   * - sum_ranges
     - both
     -
     - One tower a ring, summed over full, single, empty and partial ring ranges.
   * - sum_ht_threshold
     - both
     -
     - Jets of ET 40 and 39 under HT thresholds of 40 and 39.
   * - sum_bank_switch
     - both
     -
     - Adjacent events under banks whose ring ranges differ.
   * - sum_accuracy
     - both
     -
     - Directed and random events under four banks, dumped for ``make accuracy``.

τ candidates
^^^^^^^^^^^^

Each τ test places a few cases in one grid, far enough apart that no case
reaches into another's 7 × 7, and runs it under an identity tower
calibration, so that integer ET is the raw ET. Besides the frame comparison
with the model, each test checks every τ slot of a chosen frame against the
candidates worked from the specification by hand and put in list order.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - tau_tie_wrap
     - both
     -
     - Two equal towers two columns apart, in a row and at φ 71 and 1, each give one τ at the higher φ; a tower of 40 with smaller maxima two towers away gives one τ of 46, in a row and with its E strip across the wrap.
   * - tau_strips
     - both
     -
     - The N, S, E and W strip each the largest in turn (strips of 9, 7, 5 and 3, so a wrong side changes ET), four equal strips and two equal largest strips.
   * - tau_had_min
     - both
     -
     - Seeds with hadronic codes 2, 3 and 7 under TAU_HAD_MIN 3, and a refused seed whose smaller neighbour two columns away still does not seed.
   * - tau_iso_bins
     - both
     -
     - Isolation at the TAU_ISO entry and one fraction LSB above it (a ring slope of 257), T of 239 and 240 on both sides of ET bin 15, T of 400 clamped to bin 15, and a saturated seed.
   * - tau_masked_edges
     - both
     -
     - A masked tower larger than the seed in its N strip, and seeds in rows 0, 1, NUM_ROWS − 2 and NUM_ROWS − 1 with strips and isolation reaching the padding.
   * - tau_top_n
     - both
     -
     - TOP_N + 3 single-tower τs, five of equal ET across the end of the list, placed out of raster order.
   * - tau_cleared_bank
     - both
     -
     - Raw 511 towers before the first commit give saturated τs, jets and one e/γ cluster (the other seed's hadronic code vetoes it), and a raw 100 tower gives nothing.
   * - tau_bank_switch
     - both
     -
     - Adjacent events under banks with other τ thresholds, hadronic code limit and TAU_ISO table, then TAU_ISO and the τ scalars read in the shadow and active views.
   * - tau_commit_crc
     - both
     -
     - Writes to TAU_ISO and TAU_THR of a shadow locked by a check answered SLVERR, a BANK_CRC that differs only in the last TAU_ISO word refused with CRC_MISMATCH, then the same bank committed with the CRC formed in the specification's word order.

Large-radius jets
^^^^^^^^^^^^^^^^^

The large-radius tests are written like the τ tests. Each places a few
cases in one grid, at least three block columns or block rows apart where
they must not meet in a seed comparison and five apart where they must not
share a 5 × 5, and runs them under an identity tower calibration. Each test
checks every large-radius slot of a chosen frame against the jets worked
from the specification by hand and put in list order. The block of a case
is named (block row, block column), and its jet lies at η 3r + 1, φ 3c + 1.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - lrj_one_deposit
     - both
     -
     - Four equal towers over the corner of blocks (1, 2) to (2, 3) give one jet of 40 at (2, 3), and a lone tower at the edge of its block gives the jet at the block's centre tower.
   * - lrj_tie_columns
     - both
     -
     - Equal blocks two block columns apart, in a row and in block columns 23 and 1, each give one jet at the higher column, and equal blocks three apart give two.
   * - lrj_plateau_wrap
     - both
     -
     - Two and three equal blocks across block column 23/0 seed at the last of them (columns 0 and 1), and equal blocks round a whole block row seed at column 23.
   * - lrj_eta_edges
     - both
     -
     - Seeds in block rows 0, 1, LRJ_BLOCK_ROWS − 2 and LRJ_BLOCK_ROWS − 1 with smaller blocks in their 5 × 5 and windows reaching outside the grid. The last seed block is filled from the last two tower rows (54 and 55 in the large build).
   * - lrj_first_event
     - both
     -
     - After a core reset every link is masked for 16 events, so the first event must list nothing, whatever the unit held before, and the first event with every link unmasked (the 17th) the jet at η 1. Blocks of 100 and 90 in the last two block rows of every event must not reach block row 0 of the next. The same checks follow a core reset in traffic.
   * - lrj_thresholds
     - both
     -
     - B of LRJ_SEED_THR × 256 seeds and one fraction LSB less does not, S of LRJ_THR × 256 lists and one LSB less does not (whose rounded ET would still reach LRJ_THR). A ring slope of 255 gives the LSB.
   * - lrj_saturation
     - both
     -
     - S of 67,590 with no saturated tower, clamped to 0xFFFF with the saturated bit and header bit 61 clear, then a saturated tower in a seed block and one beside a larger seed block, both listed at 0xFFFF with S below LRJ_THR.
   * - lrj_masked_cut
     - both
     -
     - A masked tower in a seed block, a link lost for one event through a jet's window (the seed moves one block column), and a marker that moves the phase cutting an event from the middle tower row of a seed block.
   * - lrj_top_n
     - both
     -
     - TOP_N + 3 single-block jets, five of equal ET across the end of the list, placed out of raster order.
   * - lrj_cleared_bank
     - both
     -
     - Raw 511 towers before the first commit give saturated jets at their blocks, and raw towers of 100 and 200 give nothing.
   * - lrj_bank_switch
     - both
     -
     - Adjacent events under three banks whose LRJ_SEED_THR and LRJ_THR let through one, three and another one of three seeds.
   * - lrj_scalar_views
     - both
     -
     - LRJ_SEED_THR and LRJ_THR read at 0x8030, 0x8034, 0xC030 and 0xC034, all ones and reserved bits alone written to the shadow, a write to the active view and a read of offset 0x38 answered SLVERR.
   * - lrj_commit_crc
     - both
     -
     - Writes to the large-radius scalars of a shadow locked by a check answered SLVERR, BANK_CRC values that differ only in LRJ_SEED_THR and then only in LRJ_THR refused with CRC_MISMATCH (CFG_CRC_WORDS of 1,974 and 854), then the bank committed with the CRC of the specification's word order.
   * - lrj_frame_spy
     - both
     -
     - A frozen frame spy entry read as one burst at 0x80000 + 0x200k, every word of every link against the frame the sink checked, then words OFM_FRAME_WORDS to 15 of the entry answered SLVERR with zero data, and the entry before it.

Acceptance figures
------------------

* Latency and its constancy are measured in top/latency on every frame, from
  the latest allowed trailer arrival and, with every link at the earliest
  arrival, from the actual last input word.
* Reconfiguration is measured by top/reconfig, with 3 commits in CI and 500
  in ``make reconfig-long``. Faults are injected on the links throughout, and
  the sink reports any frame lost, duplicated or shifted. Each image draws
  new large-radius thresholds, different from the active bank's, so the
  events on either side of a switch run under different ones. The result
  line counts the listed τs and large-radius jets.
* Every random bank of the top bench programs LRJ_SEED_THR and LRJ_THR, low
  in half the banks so that most seeds are listed. top/smoke fails when no
  large-radius jet is listed.
* Jet and sum accuracy are measured by ``make accuracy``, which reads the
  dumps of top/accuracy and top/sum_accuracy into a NumPy model in double
  precision. The model calibrates the towers, finds every jet by the seed
  rule and forms the sums with exact cosines and sines, independently of
  the bit-exact reference. It checks every non-saturated listed jet (within
  1 LSB), ET and HT exactly, and missing ET and missing HT against the
  acceptance figures (magnitude within 2 LSB or 0.5 %, phase within one of
  144 bins where the double-precision magnitude is at least 4 LSB, and
  magnitude 0 with bin 0 for a vector that cancels exactly). For large-radius
  jets it sums 3 × 3 blocks, finds the seeds by the block rule and compares
  the listed positions, and checks every listed ET within 1 LSB of S in
  double precision (limited to 0xFFFF), 0xFFFF with the flag where a tower
  of the 15 × 15 is saturated. It reports the count and the largest error,
  and fails when no large-radius jet was checked.
* top/sum_accuracy places directed events among random ones: a single
  column on every odd bin edge, equal neighbours on every even edge and on
  the four axes, neighbours one LSB apart, small and cancelling vectors, and
  full-scale vectors past the 0xFFFF limit, for the towers and for the
  jets.

Random start
------------

Every test also runs from a random start, on the ``_random_start`` line
of its ``tests`` file, with the test's own seed (the few without one are
named under Tests). The device under test and everything below it, RAM
models included, starts from random two-state values, while the bench stays
in four states.

``make test`` runs the random-start lines marked ``sample``, listed below,
and ``make test-random`` runs every random-start line.

.. list-table::
   :header-rows: 1

   * - Bench
     - Random-start tests
     - Marked ``sample``
   * - cfg
     - 14 (28 runs)
     - registers, commit_refusals, reset_midway
   * - common_tb
     - 5 (9 runs)
     - crc32_random, ram_random, sync_reset
   * - jet
     - 8 (16 runs)
     - jet_directed, jet_mixed
   * - lnk
     - 22 (44 runs)
     - errors_random, startup_solo, reset_midtraffic
   * - lrj
     - 7 (14 runs)
     - lrj_directed, lrj_resync
   * - model
     - none
     - none
   * - spy
     - 1 (2 runs)
     - none
   * - srt
     - 8 (15 runs)
     - srt_jet_random, srt_eg_random, srt_row_random
   * - sum
     - 6 (12 runs)
     - sum_overflow, sum_banks_gap14
   * - top
     - 97 (194 runs)
     - smoke, reset_noclk, jtag_tck_reset, spy_reset

Every reset pin (``rst_ni``, ``jtag_trst_ni`` and the reset of each unit
bench) starts high and falls 1 ns after time zero, before the first clock
edge, so the simulator sees a falling edge and the asynchronous reset acts
at once. From the four-state start the checks of reset values hold from the
cycle the reset is asserted: the host and spy port readies and valids of the
top-level bench at the first clock edge, TDO and its enable before the first
TCK edge, and the synchronizer outputs of common_tb before the first clock
edge.

A random start can draw the output of a reset synchronizer at its asserted
value. That net then has no edge when the pin falls, and the flops behind it
keep their random values until the first clock edge, as an edge-triggered
model of an asynchronous reset does. We saw this in 4 of 6 seeds of
top/smoke, where a host or spy ready was high at the first edge. The bench
cannot give that net an edge without a clock, so the random-start lines of
the top-level bench and of common_tb/sync_reset carry ``+random_start``,
which starts these checks one clock edge later (TDO at the first falling
edge of TCK). top/reset_noclk asserts the core reset while the clock is
stopped in the middle of traffic, where the synchronizer output is high, and
checks every output port at its reset value before the clock runs again. It
holds from the random start as well.

Verilator
---------

``make test-verilator`` builds every bench with Verilator (``--binary
--timing --assert``, the DPI-C files compiled by gcc, zlib) and runs its
tests with the same pass rule. A log with a ``TEST FAILED`` line or a
Verilator error also fails. Verilator cannot start one module alone from
random values, so the random-start lines run in the simulator only, and the
target lists their count. The builds are compiled without C++ optimization,
which cuts the build of the top-level bench to about a third.

Coverage
--------

``make coverage`` builds the benches again in Verilator with
``--coverage-line --coverage-user`` and runs the fixed-start tests listed in
``dv/coverage/runs``, each writing its own data file to
``build/coverage/data/``. The list holds top-level tests and short tests of
the cfg, lnk, lrj, sum and common_tb benches, all on the large build. A test is
in it where it hits points that the others leave. A run of the small build
added no point to those of the large build, so the figures are those of the
large build. A coverage run takes up to six times the simulator's CPU time
(the JTAG tests), and the top-level build about ten CPU-minutes, so the list
is kept short.
``dv/coverage/rtl_only.vlt`` turns line coverage off for everything under
``dv/``, so that the benches, checkers and RAM models carry no counters,
while their cover properties and covergroups are still counted. The target
then

* merges the data of every test with ``verilator_coverage --write`` into
  ``build/coverage/merged.dat``,
* annotates the sources into ``build/coverage/annotated/``, where a line
  whose points were not all hit is marked ``%000000``,
* writes the line and branch figures of every file of ``rtl/amu_large.f``
  and ``rtl/amu_small.f``, per unit and in total, to
  ``build/coverage/report.txt`` (``scripts/coverage_report.py``),
* checks the test plan's cover points with ``dv/scripts/cover_points.py``
  against ``dv/coverage/cover_points.txt``.

Verilator 5.052 gives three kinds of point here: line points (``v_line``),
each a block of statements, branch points (``v_branch``), each arm of an
``if`` or of a conditional operator, and user points (``v_user`` for cover
properties, ``v_covergroup`` for bins). A case item is a line point. The
report counts a point by its source position, so a point is covered when any
instance hit it. The line figure is the share of line points
hit, and the branch figure the share of branch points hit.

The target fails when the total line or branch figure of ``rtl/`` is below
90 %, when a build or a test fails (an expected failure does not), when a
file of either list was read by no coverage build, when a line of the data
cannot be read, when an exclusion names no point or a point that was hit,
or when the cover-point check fails or is missing. A test that fails writes no
coverage data, because Verilator stops at ``$fatal`` without writing it.

Exclusions
~~~~~~~~~~

Points that no test can reach are listed in ``dv/coverage/exclusions``, one
range a line, as ``FILE:LINE[-LINE] KIND REASON``. ``KIND`` is ``line``,
``branch`` (every arm) or ``branch:ARM`` with the arm's name as Verilator
gives it (``if``, ``else``, ``cond_then``, ``cond_else``). Every exclusion
carries its reason, for example an arm that a full case makes unreachable,
a parameter branch that neither build takes, or a constant function that
only sets a parameter and so runs at elaboration alone.

Figures
~~~~~~~

Measured by ``make coverage``, with the exclusions of
``dv/coverage/exclusions`` taken out of the counts. The required figure is
90 % of lines and 90 % of branches in total. The run took 30.7 CPU-minutes
(22.0 in the six builds, 8.6 in the 21 tests) and 15 minutes at ``JOBS=4``
on a machine shared with other work. It was made with the reference model
of twelve vectoring steps, which amu_sum still has. Against the model of ten
steps the top-level tests fail on the sum words and write no coverage data.
The cover-point check was not run, because ``dv/scripts/cover_points.py``
was not yet in the tree, so the target failed at that step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - cal
     - 21 of 23 (91.3 %)
     - 46 of 46 (100 %)
   * - cfg
     - 143 of 144 (99.3 %)
     - 145 of 146 (99.3 %)
   * - common (RAM wrappers, CRC, synchronizers)
     - 10 of 10 (100 %)
     - 30 of 30 (100 %)
   * - dbg
     - 149 of 159 (93.7 %)
     - 289 of 306 (94.4 %)
   * - eg
     - 25 of 25 (100 %)
     - 34 of 34 (100 %)
   * - jet
     - 14 of 14 (100 %)
     - 8 of 8 (100 %)
   * - lbf
     - 2 of 2 (100 %)
     - 4 of 4 (100 %)
   * - lnk
     - 71 of 73 (97.3 %)
     - 112 of 114 (98.2 %)
   * - ofm
     - 15 of 15 (100 %)
     - 36 of 36 (100 %)
   * - pus
     - 30 of 31 (96.8 %)
     - 34 of 38 (89.5 %)
   * - srt
     - 22 of 22 (100 %)
     - 19 of 19 (100 %)
   * - sum
     - 119 of 119 (100 %)
     - 60 of 60 (100 %)
   * - total
     - 621 of 637 (97.5 %)
     - 817 of 841 (97.1 %)

amu_top.v, amu_dbg.v, amu_dbg_access.v and
amu_dbg_cdc.v hold wires and instances alone and have no points. The points
left are these.

* amu_cal.v lines 167 and 185, amu_pus_table.v lines 172 to 193: the reread
  of a ring word when the pipeline takes the bank between the read and the
  merged write of a host write. The host writes only the shadow bank, so
  the pipeline would have to start reading that bank the cycle after the
  write was taken.
* amu_dbg_bridge_core.v, amu_dbg_bridge_tck.v: a request that meets the
  debug disable or a core reset while the bridge waits for the other
  domain, and a request withdrawn while its access is on the bus.
* amu_dbg_spy_ctl.v: a freeze for the next event requested before that
  event is tagged and resolved later, and a freeze that shows the previous
  entry.
* amu_cfg_axil.v line 277: a host write held by a full unit queue.
* amu_cfg_regs.v line 163, amu_lnk_regs.v lines 142 and 158,
  amu_dbg_port.v line 111: default arms of decodes and states.
* amu_dbg_axi.v line 159, amu_dbg_port.v line 108, amu_dbg_regs.v line
  203, amu_dbg_tap.v line 132, amu_lnk.v line 182, amu_lnk_rx.v line 417:
  single branches that no test of the list takes.

None of them is excluded, because none was shown unreachable.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``FORMAL_JOBS`` in the
Makefile, one make job each. Every task must report PASS, and any other
verdict, a time-out or a missing result fails the target. The harnesses,
the assumptions, the properties with their depths and the engines are
described in ``dv/formal/README.rst``. Every ``p_*`` property also runs in
simulation as a concurrent assertion of the same name.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tasks
     - Engine
     - Depth
   * - amu_srt
     - ``list2``, ``list3_2`` to ``list3_4``, ``free2_2`` to ``free2_4``, ``gaps2``
     - abc bmc3
     - 31, 24 (``free2_*``, ``gaps2``)
   * - amu_cfg_commit
     - ``wrap``, ``zero``
     - smtbmc yices, k-induction
     - 8
   * - amu_ofm
     - ``queue``
     - smtbmc yices, k-induction
     - 10
   * - amu_dbg_spy_ctl
     - ``ctl``, ``ctl_large``, ``reach`` (cover)
     - smtbmc yices
     - 8, 8, 20
   * - amu_dbg_access
     - six crossing proofs, ``cross_cover``, ``cross_cover_late``
     - abc pdr, smtbmc yices (covers)
     - unbounded, 50, 70
   * - amu_dbg_arb
     - ``arb``, ``arb_bound``
     - smtbmc yices, k-induction
     - 10, 20
   * - amu_sync model
     - ``sync_model``, ``sync_model_cover``
     - abc pdr, smtbmc yices
     - unbounded, 20
   * - amu_crc32
     - ``data32``, ``data64``
     - abc BDD collapse, then pdr
     - combinational

Run one at a time by ``make formal-job.<file>.<task>``, the tasks took
1,400 CPU-s in all, above the CI share of 20 CPU-minutes. The figure of
each task is in ``dv/formal/README.rst``.

The CRC-32 tasks replace the comparison of the XOR form with a chain of
one-bit steps that was made in simulation. The bench ``tb_crc32`` keeps the
same comparison as the concurrent assertion ``p_crc32_serial`` on every
step of ``crc32_random``.

The sorter task ``gaps2`` drives the rows of an event with up to two idle
cycles between them, the pattern in which the large-radius sorter gets its
rows from amu_lrj. It reaches the first event's list only. The second
event with gaps and events cut short by a resync are covered by
``srt_lrj_gaps`` of the sorter bench only.

Planted faults
--------------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each one
changes a single line and is applied only to a copy of ``rtl/`` by
``dv/mutants/run.sh``. The rows were drawn by ``dv/mutants/draw.sh``, first
across the units and later on single units, the latest on amu_lrj and
amu_seed_row. Each row runs against its unit's bench (the top bench for
units without one), and a survivor needs a new test or a proof of
equivalence (``dv/mutants/prove.sh``). A fault of the bridge's core side
can also be proved equivalent inside the crossing proof, where the copy
runs in lockstep with the design and every synchronizer may take two or
three edges per change (method ``crossing``).

The table holds 64 rows. Seven are proved equivalent in
``dv/mutants/equivalent`` and m33 is waived, and every other row names the
bench or test that kills it. Three rows of amu_lrj survive
every test of its bench and are proved instead:

* m63 changes the one-tower block column, which no build elaborates
  (NUM_PHI is 72 in the large and small builds and 8 in the layout build).
  Method ``elaborated`` elaborates amu_lrj from the design and from the copy
  in slang, in each named build, and compares the two netlists as text
  without their source attributes. They are the same in all three builds.
* m66 changes the two-tower block column. The netlists are the same in the
  large and small builds. The layout build elaborates the changed line and
  is never simulated, so there the row is neither killed nor proved.
* m67 counts the closes before the first centre down instead of up. The
  two-bit count then runs 0, 3, 2 instead of 0, 1, 2, and it is only ever
  compared with its full value, so both are full after the same closes.
  Method ``scorr`` proves a miter of the two copies at the ports of amu_lrj
  in the layout build. Both copies start from the all-zero state, and abc's
  signal correspondence reduces the miter output to a constant low, so pdr
  is not needed. The count, the sideband it feeds and the slot gate that
  reads it do not depend on NUM_PHI, so the proof carries to the shipped
  builds. Apart from the candidate word, which is rewritten every cycle,
  no unreset register reads the count, so the all-zero start of the data
  registers does not narrow the result.

We checked both methods against faults that do change the design. In the
layout build ``elaborated`` rejects m66 and m67, and ``scorr`` finds a
counterexample for m66 and for a count that steps by two.
``dv/mutants/run.sh -j 2 m63 m66 m67`` proves the three rows in 42 s and
46 s of wall time in two runs.

Debug plane
-----------

The top bench drives the debug pins with three models of its own, which
``tb_dbg_models`` first runs against plain behavioural peers.

* A debugger walks the IEEE 1149.1 state diagram and checks TDO and its
  enable at every TCK edge. TCK runs at up to 50 MHz, scaled by the bench's
  4 ns core period to keep the chip's 8:1 ratio, with a random phase to the
  core clock and random stopped gaps before and inside scans.
* An AXI4 master on the spy port with random AR, AW and W delays and random
  RREADY and BREADY. It checks every burst: beat count, ID, RLAST, held
  payloads, and a write response only after all of its data beats.
* The remote side of each trigger port, in wire-OR or four-phase mode, with
  a chosen acknowledge delay. It counts the chip's requests and checks the
  handshake from its side.

Bridge reads are compared with every model state between the issuing pass
and the pass that reports them. The model takes a bridge write a few cycles
after its Update-DR, and tests keep host reads of that register away until
the write has ended. Where the host and the bridge write one register
together, either order is accepted and the model then follows the value
read back. Input spy rows are compared with the words the transmitters sent
for the event, deskewed by the skew each link locked with, and frame spy
entries with the frames the sink received. Wire-OR ports are predicted to
the cycle from the accept and saturation lanes. Point-to-point ports are
checked by counts, because the remote's acknowledge is asynchronous.

The debug tests of ``dv/tb/top/tests`` are the ``jtag_*``, ``spy_*`` and
``xtrig_*`` tests and ``reconfig_dbg``, which runs the reconfiguration test
with the debugger, the spy master and the remote ports active beside the
host. ``make reconfig-long`` runs it with 500 commits.

The debug block's status, interrupt and spy registers are not predicted by
the reference model. Reads of them pass the host monitor, and the tests that
drive them check their values.

Cover points
------------

The cover points of the test plan are covergroup bins, which the simulator
runs and Verilator counts with ``--coverage-user``. Verilator names a bin by
its covergroup type, coverpoint or cross and bin, so a point has the same
name in every bench and instance, and the runs of several benches merge
into one count. Most points are sampled in the top-level bench from what it
has checked at the pins: frames the sink compared with the reference model,
host and bridge reads that matched it, the debugger's IR scans, the beats of
the spy port and the targets that top/xtrig_lanes checks. The commit
outcomes and the refusals of the host port are sampled at the host port of
amu_cfg, by a module bound to every amu_cfg, so the configuration bench
counts them as well.

.. list-table::
   :header-rows: 1
   :widths: 16 32 32 20

   * - Covergroup
     - What its bins cover
     - Points
     - Where it is sampled
   * - ``cg_corner``
     - the corner cases of the requirements: an equal-energy plateau at
       φ 71 and 0 with a listed candidate at the wrap, a saturated listed
       seed beside a masked tower that carries ET, a COMMIT named for an
       event already tagged and refused TOO_LATE, a link cut mid-frame in an
       event tagged while a commit was checking or armed, a resync while a
       commit is checking and while one is armed
     - ``corner.plateau_wrap``, ``corner.saturated_beside_masked``,
       ``corner.commit_in_flight``, ``corner.link_drop_in_commit``,
       ``corner.resync_commit_checking``,
       ``corner.resync_commit_armed``
     - ``tb_top_cover.svh``: sink frames, host monitor, timing inputs
   * - ``cg_commit_status``
     - each outcome read from COMMIT_STATUS: CHECKING, ARMED, SWITCHED,
       WRITE_PENDING, BUSY, TOO_LATE, CRC_MISMATCH
     - ``outcome.checking``, ``outcome.armed``, ``outcome.switched``,
       ``outcome.write_pending``, ``outcome.busy``,
       ``outcome.too_late``, ``outcome.crc_mismatch``
     - ``amu_cover_cfg.sv``: R channel of the amu_cfg host port
   * - ``cg_host_slverr``
     - every SLVERR of the host port: reads outside the map, of a banked
       offset not built and of a debug block gap, writes to each of these,
       a write with a byte strobe clear, to a read-only register, to a
       read-only debug register, to the active view, and a shadow or
       BANK_CRC write while the shadow is locked
     - ``refusal.read_unmapped``, ``refusal.read_banked_gap``,
       ``refusal.read_debug_unmapped``, ``refusal.write_unmapped``,
       ``refusal.write_banked_gap``,
       ``refusal.write_debug_unmapped``, ``refusal.write_strobe``,
       ``refusal.write_read_only``,
       ``refusal.write_debug_read_only``,
       ``refusal.write_active_view``,
       ``refusal.write_shadow_locked``,
       ``refusal.write_bank_crc_locked``
     - ``amu_cover_cfg.sv``: B and R channels of the amu_cfg host port
   * - ``cg_bank_switch``
     - consecutive frames on different banks, and a switch between the first
       and second events after a restart
     - ``switch_at.adjacent``, ``switch_at.second_event``
     - sink frames
   * - ``cg_link_return``
     - a link unmasked after 16 masked frames, from its lock and after an
       error
     - ``returned.after_lock``, ``returned.after_error``
     - sink frames (header word 1)
   * - ``cg_pileup``
     - jets listed in pile-up mode 0 and in mode 1
     - ``mode_used.none``, ``mode_used.strips``
     - sink frames and the event's bank
   * - ``cg_eg``
     - an isolated and a non-isolated cluster listed, and a seed above the
       cluster threshold vetoed by its hadronic code
     - ``cluster.isolated``, ``cluster.not_isolated``,
       ``cluster.vetoed``
     - sink frames; the veto by the reference model's seed rule over the
       event's towers, searched until its first hit
   * - ``cg_tau``
     - an isolated, a non-isolated and a saturated τ listed, a list of TOP_N
       τs, a listed τ with a core or strip tower across the φ 71/0 wrap, a
       seed refused by TAU_HAD_MIN, and consecutive frames on different
       banks whose TAU_ISO tables differ
     - ``tau.isolated``, ``tau.not_isolated``, ``tau.saturated``,
       ``tau.full_list``, ``tau.across_wrap``, ``tau.hadronic_cut``,
       ``tau.table_switch``
     - sink frames, from the reference model's τ list and towers; the cut by
       the model's seed rule over the event's towers, searched until its
       first hit
   * - ``cg_lrj``
     - a listed large-radius jet seeded in block row 0 and in the last block
       row, equal blocks in block columns 23 and 0 with a listed jet within
       three block columns of the wrap, a jet at 0xFFFF with no saturated
       tower in its 15 × 15, a saturated jet with a saturated tower there, a
       list of TOP_N jets, and consecutive frames on different banks whose
       LRJ_SEED_THR or LRJ_THR differ
     - ``lrj.first_block_row``, ``lrj.last_block_row``,
       ``lrj.plateau_wrap``, ``lrj.clamp``, ``lrj.saturated``,
       ``lrj.full_list``, ``lrj.threshold_switch``
     - sink frames, the blocks and windows summed from the model's
       calibrated towers; the thresholds read from the model's bank at the
       event's tag
   * - ``cg_tau_strip``
     - a listed τ whose N, S, E or W strip is larger than the other three
     - ``largest.north``, ``largest.south``, ``largest.east``,
       ``largest.west``
     - sink frames, the strips summed from the model's calibrated towers
   * - ``cg_sum_overflow``
     - the overflow bit (bit 24) of the ET, HT, missing ET and missing HT
       words
     - ``overflow.et``, ``overflow.ht``, ``overflow.missing_et``,
       ``overflow.missing_ht``
     - sink frames
   * - ``cg_xtrig_route``
     - each input lane acting on each output lane (64 bins)
     - ``route.lane[I]_x_target[J]`` for I and J from 0 to 7
     - top/xtrig_lanes, at each target it checks
   * - ``cg_xtrig_port``
     - a trigger sent and a trigger received in wire-OR and in
       point-to-point mode
     - ``port_use.wire_or_x_send``, ``port_use.wire_or_x_receive``,
       ``port_use.point_to_point_x_send``,
       ``port_use.point_to_point_x_receive``
     - the cross-trigger tests, from the remote's counts
   * - ``cg_spy_freeze``
     - each spy frozen by its lane and by SPY_CTRL, and each armed again
       after it was frozen
     - ``spy_stop.input_by_lane``, ``spy_stop.input_by_spy_ctrl``,
       ``spy_stop.frame_by_lane``, ``spy_stop.frame_by_spy_ctrl``,
       ``spy_stop.input_rearm``, ``spy_stop.frame_rearm``
     - status reads of the host and the bridge
   * - ``cg_tap``
     - IDCODE, DBG_ACCESS, DBG_STATUS, BYPASS and an unassigned code shifted
       into the IR
     - ``selected.idcode``, ``selected.dbg_access``,
       ``selected.dbg_status``, ``selected.bypass``,
       ``selected.other``
     - the debugger's IR scans
   * - ``cg_bridge_meet``
     - a host handshake, a core reset, a TCK reset and debug disable rising
       while a bridge access is in progress
     - ``meeting.host_access``, ``meeting.core_reset``,
       ``meeting.tck_reset``, ``meeting.debug_disable``
     - every cycle, from the debugger's open access
   * - ``cg_spy_slverr``
     - every SLVERR beat of the spy port: a spy not frozen, an entry that
       held no event, a beat after a re-arm in a burst, the gaps after a
       row, beyond the rows, after the record and after the frame words,
       above the frame spy, and a write burst
     - ``beat.not_frozen``, ``beat.empty_entry``,
       ``beat.after_rearm``, ``beat.row_gap``, ``beat.beyond_rows``,
       ``beat.record_gap``, ``beat.frame_gap``, ``beat.outside_map``,
       ``beat.write_burst``
     - the spy port's R and B channels, with the spy state from the latest
       status read

``dv/coverage/cover_points.txt`` lists every bin, one a line: its name as the
``h`` field of Verilator's coverage data (covergroup, coverpoint or cross,
and bin, joined by dots, such as ``cg_tap.selected.idcode``), then a short
description. Blank lines and lines starting with ``#`` are skipped. The
list holds 148 points, and the Points column of the table above gives each
of them once, its name following the covergroup and a dot.
``dv/scripts/cover_points.py MERGED_DAT LIST`` reads a coverage file written
by a Verilator model or merged by ``verilator_coverage``, takes its user and
covergroup points, and prints a line per listed point with its count. It
exits 1 when a listed point is missing or has a count of 0, when either file
cannot be read, or when a line of either cannot be parsed.

top/reset_noclk, top/commit_in_flight, top/bank_switch_second,
top/host_slverr, top/spy_burst_meet and top/sum_met_overflow reach points
that no earlier test reached. The first five keep every tower at zero, so
their frames carry no jets, clusters or sums.

The τ points are reached by five short directed tests in the list, so that
none of them rests on random traffic: top/tau_strips (each strip side, and
isolated τs), top/tau_tie_wrap (strips across the wrap), top/tau_top_n (a full
list), top/tau_cleared_bank (saturated τs) and top/tau_bank_switch (a
non-isolated τ, the hadronic cut and a TAU_ISO table switch).

The large-radius points are reached in the same way by top/lrj_eta_edges
(both edge block rows), top/lrj_plateau_wrap, top/lrj_saturation (the clamp
and saturated jets), top/lrj_top_n and top/lrj_bank_switch.

Some points are narrower than their names suggest.

* WRITE_PENDING is reached in the configuration bench and in
  top/commit_write_pending, which is not in ``dv/coverage/runs``, so only the
  configuration bench counts it.
* ``cg_xtrig_route`` is sampled only by top/xtrig_lanes, and
  ``cg_xtrig_port`` only by the cross-trigger tests, where the bench checks
  each target. A route used in another test is not counted.
* The locked-shadow refusals do not tell a running check from a draining
  shadow, since the bound module sees only the host port.
* The spy state behind an SLVERR beat in the map is taken from the latest
  status read and the SPY_CTRL writes the bench has seen, so a beat after a
  spy changed state unseen is not counted.
* A host handshake counts as meeting a bridge access when it falls anywhere
  in the access, not only when both request one channel in the same cycle.
* A strip side is counted only for a τ that is not saturated and whose
  largest strip is larger than each of the other three. Equal largest
  strips count no side.
* ``tau.table_switch`` looks at the TAU_ISO table alone. A switch that
  changes only the τ scalars is not counted.
* ``lrj.clamp`` and ``lrj.saturated`` tell the two apart by the model's
  calibrated towers in the 15 × 15 around the listed jet. A jet at 0xFFFF
  from rounding alone counts as a clamp.
* ``lrj.threshold_switch`` compares the two scalars only, as the model's
  bank held them at each event's tag.

Gate level
----------

``make gls`` runs the small build's netlist from ``make synth`` in the
simulator with the ASAP7 cell models and no timing. The top-level bench
without its bound checkers (``dv/tb/gls/bench.f``) runs top/smoke against
the reference model, and ``dv/tb/gls/tb_gls_xstart.sv`` starts the netlist
from X and checks that every control output of amu_top is known from the
first clock edge after the resets are released, for 600 cycles. The data
outputs are checked only while their valid or enable is high. The target
is not part of CI.
