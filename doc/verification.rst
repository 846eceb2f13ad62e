Verification plan
=================

:Release: 1.2

Expected values come from references written from ``interface.rst`` by
engineers who did not read the RTL. The block has one transaction-level
reference model, ``dv/model/amu_model_pkg.sv``, which takes the link words of
each slot and the host's register traffic and predicts every frame bit for
bit, every register read and every commit outcome to the cycle. The hardest
units also have benches of their own with simpler references. Every bench
binds the units' checkers from ``dv/checkers/``, so their concurrent
assertions run in every test.

The model holds the build table's crossings per slot and slots per orbit as
figures of its own, and the top-level bench sends and expects crossing IDs
from them. top/orbit_crossing_ids also ties the slot length to the orbit of
3,564 crossings. The model and the benches read every other figure from
the design's include files (README, Known issues).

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
     - lock, skew 0 to 16, every link fault, recovery after 16 frames, vote and reload, resync, a resync before a marker in phase, WINDOW changes (also in the slot that restarts events after a resync), registers (the phase moves only in early_lock_closed_window, which checks its links by hand with the reference off, so the cut flag of the error record is only checked clear, and cuts are covered by the top-level orbit tests)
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
   * - dbg_access
     - amu_dbg_access
     - register-window model behind the configuration port, expected outcomes from the stimulus
     - TAP instructions and arcs, bridge reads and writes, OKAY and SLVERR answers, the arbiter with the host, debug disable, core reset and TCK reset each alone with an access in flight and an access raised at the release
   * - common_tb
     - CRC and RAM wrappers, synchronizers
     - zlib and plain arrays
     - both RAM mappings, both CRC widths
   * - ecc
     - amu_ecc_enc, amu_ecc_dec, amu_ecc_ram_sp
     - encoder and decoder written from ``interface.rst`` (Code) in ``dv/tb/ecc/ecc_ref_pkg.sv``, storage model with the flips the bench places
     - every single and double error at the five table widths, scrub reads beside user traffic, write-backs and their cancel, reset, period, sweep, enable and start
   * - regs
     - the register map package of the top-level bench
     - ``sw/amu_regs.h`` through DPI-C
     - every register name the bench uses, every counter and link field of both copies, the banked tables at rows 0 to 63 and columns 0 to 15, an unknown name, and the segment word packing
   * - spy
     - amu_dbg_spy_frame and amu_dbg_spy_in
     - expected status from the stimulus, frames and rows as sent
     - a freeze in the cycle a frame closes, the re-arm after it, every word of 25 held entries read back, and a read in the first frozen cycle of each spy while a row or frame write is staged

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

Every fixed-start line of a unit bench is in the CI list (``make test``) in
each build it names, unless the bench's section below says otherwise. The
CI lines of the top level are given under top.

Every fixed-start test has a random-start line, named after it with
``_random_start``, with the same seed, builds, plusargs and expected
failure. model/model, regs/register_map and top/dbg_models have no design
to start from random values and no such line (tb_regs checks a package
against ``sw/amu_regs.h``). Neither have top/reset_midtraffic_seed110,
top/jtag_busy_passes, top/jtag_late_core_reset, top/jtag_host_w_apart and
the five suite lines of the shared bring-up.
The random-start lines of the top-level bench, of dbg_access and of
common_tb/sync_reset add ``+random_start``, and those of top/accuracy and top/sum_accuracy write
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
   * - commit_reload
     - both
     -
     - Event numbers go back 50 across the 2^32 wrap, a commit below the most recent one is TOO_LATE, and one 26 above it is armed and switches while older numbers stand higher.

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

crc32_long and ram_random_seed2 run in ``make test-full`` only.

ecc
~~~

Two tops share the bench. tb_ecc_codec drives amu_ecc_enc and amu_ecc_dec
at 64, 40, 16, 320 and 360 data bits and compares them with the reference
code of ``ecc_ref_pkg.sv``. tb_ecc_ram runs four amu_ecc_ram_sp shapes at
once: two RAMs of 4 words of 8 bits and three RAMs of 16 words of 16 bits
in flops, one RAM of 8 words of 360 bits in flops, and two RAMs of 64 words
of 320 bits in macros. Flips are placed through the backdoor of
``dv/tb/common_tb/amu_ram_backdoor.sv``. The bench keeps the stored
codeword of every word and checks each user read against it bit for bit,
and every scrub report and write-back against the flip it placed. The port
checker ``amu_ecc_ram_port_chk.sv`` is bound to every wrapper.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - ecc_codec
     - both
     -
     - The stored layout of random words against the reference encoder, the zero word, clean words, every single error of 20 words and every double error in a granule of 2 words, flags, data and corrected word, and 2000 arbitrary stored words against the reference decoder.
   * - ecc_codec_long
     - large
     -
     - ecc_codec with 400, 20 and 100000 words.
   * - ecc_ram_traffic
     - both
     -
     - 20000 cycles of user reads and writes in phases of 0 to 100 % load, one flip in flight at a time, a new period (0 to 3) every 300 cycles. Each flip is written back and counted once, unless a user write to the word follows it, and then no write-back comes. Every word is compared with the model at the end.
   * - ecc_ram_traffic_long
     - large
     -
     - ecc_ram_traffic with 400000 cycles.
   * - ecc_ram_cancel
     - both
     -
     - A flip found by the scrubber, with one user write to the word in each cycle from eight cycles before the report to two after the write-back of a run without the write. A write after the write-back finds it made, a write after the report cancels it, an earlier write comes before the scrub read or cancels, and the written data stays.
   * - ecc_ram_reset
     - both
     -
     - A core reset while the flipped word's RAM is kept busy after the report, so a write-back is pending. The write-back is dropped, and the word is reported again before it is written back.
   * - ecc_ram_period
     - both
     -
     - A double error in every word. Periods 0, 1, 3 and 7 from reset, two sweeps each: scrub reads exactly max(period, 1) cycles apart, every word once a sweep in a fixed order. A new period from the next scrub read on, spacing and sweep length under user reads, a disable that stops the reports, and a report again after the enable. No write-back is made and the words are left as they were.
   * - ecc_ram_hold
     - both
     -
     - Scrub start low from reset over an unwritten RAM and over a written RAM with a flip: no report and no write-back. After the start the flip is written back.

ecc_codec_long and ecc_ram_traffic_long run in ``make test-full`` only. The
random-start lines of ecc_ram_traffic and ecc_ram_hold are in the CI list
in the large build.

In Verilator (``scripts/run_verilator.py ecc:large``) ecc_codec and the
six fixed-start tb_ecc_ram tests pass. The hold check of the port checker
compares with a registered copy of the read data, because ``$stable`` on a
slice of it saw another RAM's word in Verilator. The bench's access tasks
leave the port driven until the caller drives the next cycle, because a
clear at the end of one access followed by the next access in the same time
step lost the second access there. ecc_codec_long passed in an earlier
Verilator run. The small build was not run in Verilator.

Proposed cover points of the scrubber, not yet in
``dv/coverage/cover_points.txt``:

* ``ecc.writeback``: a scrubber write-back made (``writeback_o``);
* ``ecc.writeback_cancelled``: a corrected scrub report followed by a user
  write to its word before any write-back;
* ``ecc.scrub_uncorrectable``: a scrub read of an uncorrectable word
  (``scrub_uncorrectable_o``).

All three are reached by ecc_ram_cancel and ecc_ram_period.

dbg_access
~~~~~~~~~~

amu_dbg_access is driven at its own pins: the host AXI4-Lite port, the TAP
pins, ``dbg_disable_i`` and both resets. The core reset reaches it through
an ``amu_reset_sync``, as in amu_top, so a reset pulse of one cycle at the
bench is at least two cycles long at the unit. The debugger, the host master
and the test bodies are those of the top-level bench, so a TCK period costs
a few flops and not the whole block. The debug access checker
(``dv/checkers/amu_dbg_access_chk.sv``) is bound to the unit.

The configuration port answers like the CSR window of amu_cfg with random
ready and response delays. The window model answers as in the table below,
clears every word at the core reset, and takes a COMMIT by reporting
SWITCHED in COMMIT_STATUS 300 cycles later. The commit rules, the barrier
and the locked shadow stay with the cfg and top-level benches.

=======================================================  ==================  ======
Offsets                                                  Read                Write
=======================================================  ==================  ======
ID, BUILD, STATUS, COMMIT_STATUS                         OKAY, model value   SLVERR
COMMIT, BANK_CRC, SNAPSHOT, LNK_WINDOW                   OKAY, last write    OKAY
COMPUTED_CRC, INFLIGHT, LNK_LOCKED_LO to LNK_LAST_EVENT  OKAY, 0             SLVERR
live and snapshot counters                               OKAY, free-running  SLVERR
BANK_SHADOW view                                         OKAY, last write    OKAY
BANK_ACTIVE view                                         OKAY, 0             SLVERR
link registers, unaligned and unmapped offsets           SLVERR              SLVERR
=======================================================  ==================  ======

The model holds only the part of the map that the tests use, so the link
registers answer SLVERR here where amu_cfg answers OKAY.

The bench keeps its own list of the writes that the host and the debugger
have issued. A write that reaches the configuration port must be on that
list and is taken off it, so a write performed twice, with other data or
after the core reset that should have dropped it fails at once. A bridge
write that ends DONE, or a host write that has its response, must have
reached the port, and one that ends DISABLED must never reach it. Each read
is compared with every window state from its issue to its answer, and each
status with the window's answer for the offset. Tests that know the value
of a register, for example BANK_CRC after a reset, check it as well.

The tests carry the names of the top-level tests they replace. The
top-level lines stay in ``dv/tb/top/tests`` for ``make test-full``. Every
line of the bench runs in both builds, and the unit is the same in both, so
CI runs the small build alone. Its 16 CI runs took 14 to 16 CPU-seconds
in all over two runs of ``make test BENCH=dbg_access``, where top/jtag_csr
alone took 66 in the large build.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - jtag_tap
     - both
     -
     - IDCODE, BYPASS under unassigned codes, DBG_STATUS after reset, TMS reset and TRST at TCK from 2 to 50 MHz, TRST in a shift, a TMS reset four bits into an access pass.
   * - jtag_pause
     - both
     -
     - Every TAP arc through Pause and Exit2, and zero-length IR and DR passes.
   * - jtag_csr
     - both
     -
     - Register and shadow reads and writes through the bridge, a bridge write read by the host and the reverse, refused accesses ending FAILED, counters read while they change.
   * - jtag_commit
     - both
     -
     - Two rounds of shadow fill, BANK_CRC, COMMIT and COMMIT_STATUS polling over JTAG alone, the shadow read back.
   * - jtag_host_mix
     - both
     -
     - Host and bridge together on different words, then both writing BANK_CRC around the Update-DR edge, where either order is legal.
   * - jtag_host_w_apart
     - both
     -
     - Host W and AW 16 to 100 cycles apart in either order, with a bridge write between.
   * - jtag_busy_passes
     - both
     -
     - TRST while a bridge write waits behind a held host write, then passes of every instruction while the next write is busy.
   * - jtag_disable
     - both
     -
     - Debug disable before an access and rising during one, ending DISABLED with nothing performed or with the access's own outcome.
   * - jtag_core_reset
     - both
     -
     - Core reset during a bridge write, which is never performed after the reset, then a bridge write and a host read raised in the first cycle after the pin rises.
   * - jtag_answer_reset
     - both
     -
     - Core reset while the answer to a bridge read crosses to TCK, one cycle later each round.
   * - jtag_stopped_reset
     - both
     -
     - Core reset with TCK stopped after a bridge write was raised, and the next write taken.
   * - jtag_late_core_reset
     - both
     -
     - A short core reset seen late by TCK, and a second write raised behind a held host write.
   * - jtag_tck_reset
     - both
     -
     - TRST at a random point of a bridge write, then a read that waits for the cut write and gets its own outcome. TMS is high only at the two TCK edges that release TRST, the TAP enters Run-Test/Idle at the third and the read's IR scan starts at the fourth.
   * - jtag_wait_meet_disable
     - both
     -
     - Debug disable from one TCK period before a bridge write's Update-DR to 17.5 ns after, and behind a held host write.
   * - jtag_wait_meet_reset
     - both
     -
     - Core reset from one TCK period before a bridge write's Update-DR to 17.5 ns after, with TCK stopped.

The cover groups ``cg_tap`` and ``cg_bridge_meet`` of the top-level bench
are repeated in this bench with the same names and bins, sampled at the same
points, so the coverage check can count either bench for them.

Verilator fails with an internal error on a ``disable`` of a forked block
in this bench. jtag_tap and jtag_tck_reset therefore cut their scans by
clocking the steps of the scan one at a time up to a deadline, in place of
the top-level bench's disabled fork.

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

In CI jet_directed and jet_plateau_claim run in both builds, jet_ties,
jet_plateau and jet_mixed in the small build only, and jet_sparse,
jet_random and jet_rings in the large build only.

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
     - WINDOW raised by 20 while the links pause, then relock under it. Every record, row, error record and register is checked, also across the write.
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
   * - resync_tag_after_marker
     - both
     -
     - WINDOW SLOT_CYCLES − 2, so the tag cycle of a slot lies in the next one. A tmg_resync pulse at every offset of a slot from 1 to WINDOW + 1 (at most SLOT_CYCLES − 1), a marker in phase at the slot's end and the run raised at the next slot start, as amu_cfg drives them. The first record after each resync must be that of the next slot, with crossing ID 0, number 0 and the restart flag.
   * - resync_tag_after_marker_edge
     - both
     -
     - The same under WINDOW SLOT_CYCLES − 5, where the tag cycle falls in the cycle in which the run rises.
   * - resync_tag_after_marker_last
     - both
     -
     - The same under WINDOW SLOT_CYCLES − 1.
   * - early_lock_closed_window
     - both
     -
     - WINDOW 8, five links at skews 12 to 16 sending a lone start-of-frame word at the start of a window that a marker moving the phase closes before its slot start, then silent for two slots and good from the third. The reference cannot follow the marker, so it is off. LOCKED is read in every cycle up to the first good frame and must show the five links unlocked, no error record may error them, and at the end their loss and CRC counters are 0 and each is locked and unmasked at its skew. Every record of the new phase is checked for its crossing ID, number and mask of the five links.
   * - early_lock_closed_window_low
     - both
     -
     - The same under WINDOW 4.
   * - window_write_after_resync
     - both
     -
     - Links silent, so every link stays unlocked and masked and the events are predicted. A tmg_resync pulse 1 to 6 cycles before a marker in phase, the run raised at the next slot start A, and one WINDOW write from 16 in a cycle from A to the tag cycle of A, raising it to 39, 89 or SLOT_CYCLES − 1 (those below SLOT_CYCLES) or lowering it to 0. Each combination of offset, cycle and value is a separate restart. The record of A must leave in cycle A + 16 + LNK_DLY with crossing ID 0, number 0 and the restart flag, and no bound checker may fire. The write is undone in the cycle after that tag cycle, before a window opens under the new value, so no later window moves and the reference checks every record, row, error record and register.
   * - window_write_after_resync_low
     - both
     -
     - The same from WINDOW 4, where the window of A opens 12 cycles before A, ahead of the resync, and the record of A leaves in A + 4 + LNK_DLY. Writes between that opening and A are not made here; window_write_open covers a write in that span.
   * - window_write_after_resync_locked
     - both
     -
     - window_write_after_resync with every link locked and unmasked at random skews, the transmitters numbering from 0 at A, so the number of A is loaded from the vote.
   * - window_write_after_resync_keep
     - both
     -
     - window_write_after_resync with the new WINDOW left in force until the last cycle of the next slot. The reference is off. Only the record of A is checked, and no second record of slot A may follow. Rows, error records and registers are not checked.
   * - window_write_open
     - both
     -
     - WINDOW 8 raised to 12 after the window of slot s has opened and before s begins, with the senders on the new positions from s + 1. The record of s must leave in phase 13 of s, under the WINDOW its window opened with, and s + 1 must start its event under WINDOW 12 with the next number. Every record, row, error record and register is checked across the write.
   * - window_write_lower
     - both
     -
     - WINDOW 30 lowered to 20 (small build) or 60 to 35 (large build) in slot s, after the window of s has opened, with the senders on the new positions from s + 1. The tag cycle of s + 1 comes NUM_ROWS + 6 or NUM_ROWS + 9 cycles after that of s, so s + 1 uses up its number and starts no event, and its frame is checked in full. Link 9 sends a bad CRC in s + 1 and must be masked from s + 2 to s + 17. Every record, row, error record and register is checked.
   * - window_write_lower_record
     - both
     -
     - Links silent, so the events are predicted. WINDOW 25 lowered to 5 and 34 to 13 (small build), or 77 to 7 and 84 to 14 (large build), in each cycle from the opening of the window of slot s to the cycle before its tag, one restart per point. The record of s must leave in the tag cycle of the old value with number 2. The window of s + 1 would open by that tag cycle, so no record may follow until s + 2, which must leave under the new value with number 3. After each point a resync stops the events and the old value is written before the next restart. The reference is off, and every row 0 must follow a link record by LNK_REC_LEAD cycles.
   * - window_write_raise_bcid
     - both
     -
     - Links silent. WINDOW 13 raised to 27, and to 39 (small build) or 89 (large build), in each cycle from the opening of the window of slot s, three cycles before s, to the cycle before s. A marker in phase begins s, either while events run or as the restart after a resync in s − 5. While events run, the marker comes three slots after the restart and breaks the orbit spacing, which amu_lnk does not see. The record of s must leave in s + 13 + LNK_DLY with crossing ID 0 and number 3, or number 0 with the restart flag after the resync. Slot s + 1 must leave next under the new value with its own crossing ID and number 4 or 1. The reference is off, and every row 0 must follow a link record by LNK_REC_LEAD cycles.
   * - window_write_spacing_sof
     - both
     -
     - WINDOW 35 (small build) or 85 (large build) lowered in a random cycle from the opening of the window of slot s to the cycle before the new opening of s + 1, with the senders on the new positions from s + 1, so that the tag cycle of s + 1 comes NUM_ROWS + 3 cycles after that of s. The slot uses up its number and starts no event, and only its start-of-frame words are checked. In s + 1 one link sends a bad CRC, one a wrong number and one no start-of-frame word, one link locks there after a silent slot s, and one is in recovery from a CRC error in s − 6. Only the link without its start-of-frame word is masked in s + 2, and the recovering and relocking links count no frame in s + 1.
   * - window_write_spacing_framed
     - both
     -
     - The same at NUM_ROWS + 4, where the frame of s + 1 is checked in full. The CRC link is masked from s + 2 to s + 17, and the recovering and relocking links count s + 1 as a good frame.
   * - window_write_spacing_short
     - both
     -
     - The same at NUM_ROWS + 13, the last spacing without an event.
   * - window_write_spacing_event
     - both
     -
     - The same at NUM_ROWS + 14, where s + 1 starts its event. The wrong number and the missing start-of-frame word mask their links in s + 1.
   * - window_write_refused
     - both
     -
     - Every link locked and unmasked. WINDOW SLOT_CYCLES − 10 lowered to 5 in a random cycle after the window of slot s has opened and before the new opening of s + 1, which comes by the tag cycle of s. The senders skip s + 1. Slot s + 1 has no window and no number, so the event of s + 2 takes the count of s + 1 while the links send the number of s + 2. Every link is masked and errored there and counts one alignment loss, and the count reloads in s + 3 with no link masked.
   * - window_write_refused_high
     - both
     -
     - The same from WINDOW SLOT_CYCLES − 1 to 18, where the refused opening falls in slot s + 1.
   * - window_write_raise
     - both
     -
     - Every link locked. WINDOW raised from 0 to SLOT_CYCLES − 1 in steps of 1 to 5, one step in every second slot, each in a random cycle of the SLOT_CYCLES cycles from the opening of the window in force, with the senders on the new positions from the next slot. No event may be lost, and every slot from the first write on must send its own number with no link masked.
   * - window_write_random
     - both
     -
     - 300 points of one WINDOW write each, to a random value from 0 to SLOT_CYCLES − 1 at a random cycle while events run, biased to lowerings, to crossings of 16 and to the old value's opening and tag phases, with a marker in phase at about a third of the points, a marker that moves the phase at another third and a resync at half of them. Rounds of silent links alternate with rounds of locked links that follow the window each slot opened. The bench's own reference of the Arrival window rules (openings, refused openings, the NUM_ROWS + 14 spacing, slot 0 at markers, run state, event numbers) must match every link record in cycle, number, crossing ID and flags, and the bound checker stays on. Writes are kept out of the two cycles before any phase that opens a window under either value and out of five cycles either side of a marker that moves the phase, where the bench cannot tell when the unit takes the write. Seed 36 is in CI, and window_write_random_2 to _7 (seeds 37 to 43) run in ``make test-full``.
   * - window_write_at_marker
     - both
     -
     - Links silent, so the events are predicted, and every point starts from reset. WINDOW is written from 1 to 23, 23 to 1, 39 to 1, 3 to 12, 12 to 3, 15 to 16 and 16 to 15 (small build), or 1 to 79, 60 to 1, 79 to 1 and the same four below 17 (large build). The write is taken at the unit's bus in cycle m − 4, m − 2, m − 1, m, m + 1, m + 2 or m + 3, where m is the cycle before the new slot 0 begins, and the bench measures the handshake at the bus pins. The marker moves the phase SLOT_CYCLES / 2 + 3 cycles into a slot, either as the first marker after the sweep or three slots after a first marker in phase. Within two cycles of the first cycle under the new value either value is accepted as the one in force. Slot 0 must open under the old or the new value, or, for a lowering only, have no window. At the first marker it carries its event in the tag cycle of that value with crossing ID 0, number 0 and the restart flag, and at a later marker it starts no event and takes one number. Slots 1 and 2 follow under the new value by the Arrival window rules. Every record from reset to slot 3 must match one allowed outcome exactly, and every row 0 must follow a link record by LNK_REC_LEAD cycles. It runs in ``make test-full``.
   * - window_write_at_marker_near
     - both
     -
     - window_write_at_marker for 1 to 23, 23 to 1 and 3 to 12 (small build) or 1 to 79, 60 to 1 and 3 to 12 (large build), with the write taken in m − 1, m and m + 1.
   * - window_reserved_lock
     - both
     - Both builds: every link locks under WINDOW 50 (small build) or 100 (large build) on start-of-frame words at phase SLOT_CYCLES − 1 with skew 0, and links at skews 0 to 5 when the skews are spread
     - From reset under WINDOW 50 (small build) or 100 (large build), one reset per position, the links send at phase SLOT_CYCLES − 1 with skew 0, at SLOT_CYCLES − 1 less a skew of l mod 17 for link l, at phase 10 with skew 0, and at phases 26 and 16 less that skew, each with the crossing ID of its own slot. LOCKED must read 0 in every cycle while the links send. LINK_STATUS of every link, read halfway and at the end, must show it unlocked and masked with no good frame, its CRC and alignment-loss counters must read 0, and WINDOW must read back as written. WINDOW is then written to 16, and every link must lock at its skew.
   * - marker_closed_vote
     - both
     -
     - Links silent under WINDOW 0, 1 and 2, events running with predicted numbers from a marker in phase, and a marker that moves the phase one cycle after the start of an old slot c, before the tag cycle of c. Under WINDOW 0 the marker also comes at old phases 0, 2 and 3. Slot c must use up no number and slot 0 one, so slot 1 of the new phase carries the number of the last event before c plus two. The same marker also restarts events after a resync, where slot 0 takes 0 and slot 1 takes 1 with the restart flag. Under WINDOW 0 the links are also locked and unmasked with the count loaded, once all at skews 2 to 16 so that no link votes in slot 0, and once with links at skews 0 and 1 that vote there. In a last point under WINDOW 0 with silent links, the first marker after the sweep moves the phase one cycle after an old slot start, while the window of that slot, opened on the phase kept from reset, is open. Slot 0 of that marker is exempt and must carry number 0 with the predicted and restart flags, then 1 and 2. Each point starts from reset and the reference is off. Every link record must match the cycle, number, crossing ID, mask, predicted and restart flags worked from the Event number rules, and in the locked points no link may be errored.
   * - two_markers_slot0
     - both
     -
     - Links silent, so the events are predicted. One point from reset under each of WINDOW 16 (not written), 30 and 4, written before the first marker. Events run from a marker in phase, and pairs of markers that move the phase follow on one count. The first marker of a pair comes one cycle after the tag cycle of the last event, and the second comes 5, 10, 20 or SLOT_CYCLES − 5 cycles later, or one cycle before or in the tag cycle of slot 0 of the first marker. That slot 0 must use up a number only when its tag cycle is at or before the second marker. Slot 0 of the second marker must use up one, and its slot 1 must carry the next number with crossing ID SLOT_CROSSINGS. A last point under WINDOW 30 has every link locked and unmasked at random skews with the count loaded, and pairs 5, 36 and SLOT_CYCLES − 5 cycles apart, where the senders number only the slots that use a number. The reference is off. Every link record must match the cycle, number, crossing ID, mask, predicted and restart flags, every row 0 must follow a link record by LNK_REC_LEAD cycles, and in the locked point no link may be errored.

skew_random_2, errors_random_2, window_write_at_marker and window_write_random_2 to _7 run in ``make test-full`` only.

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

The model test runs in CI in both builds, because the model's row count,
slot length and list lengths come from the build.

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
     - Every worked example of the specification through the reference model alone, and the Arrival window rules of WINDOW writes while events run: a lowering that refuses an opening, lowerings after a tag that leave the next slot its number only, with its frame checked in full and by its start-of-frame words only, and a raise from below 16 at a marker in phase, with and without a resync.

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

The bench drives frames into amu_dbg_spy_frame and events (tagged record,
rows and error record) into amu_dbg_spy_in, with freeze requests to each,
and checks their status outputs and the words read from their RAMs against
the frames and rows it sent. spy_read_meets_stage is in the CI list in the
small build only. Its large-build line runs in ``make test-full``.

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
   * - spy_read_meets_stage
     - both
     -
     - Each spy is frozen by a request that names an older event in a cycle that decides a RAM write, and a read is made in the next cycle, the first one frozen, while that write is staged. The input spy stops at row 0 of the event that reopens entry 0 after 32 events, then after a re-arm at the last row of an event. The frame spy stops at word 0 of the frame that reopens entry 0, then after a re-arm at word 3. Every read must return the word of the latest complete event as sent, the abandoned entry must be invalid, the status must name the latest complete entry and count the entries held, and the bound checker of each spy must count exactly two meetings.
   * - spy_older_after_abandon
     - both
     -
     - In each spy, events 100 and 101 complete in entries 0 and 1, and a request naming 101 while 102 is open stops the spy at once and abandons entry 2. A re-arm in the cycle 103 opens leaves 103 unrecorded, and 104 opens in entry 3. A request naming 103 while 104 is open names an older event, so the status must show frozen on entry 1 with event 101 and two entries held, and entries 1 and 0 must read back as 101 and 100.
   * - spy_previous_back_to_back
     - both
     -
     - In each spy, event 50 opens in the cycle after event 100 closes, as after a restart of the count, and a request naming 100 arrives while 50 is open. 100 is the event before the latest recorded one and has closed, so the spy must stop at once on entry 0 with event 100 and one entry held, although 100 is later than 50 in serial order.

The checker bound to each spy (``dv/checkers/amu_dbg_spy_chk.sv``) follows
the write stage to the RAM port:

* ``a_write_staged``: a row or frame write decided in one cycle is staged in
  the next.
* ``a_stage_reaches_ram``: a staged write that meets no read is at the RAM
  port in the next cycle with its address and data.
* ``a_read_takes_port``: a read is at the RAM port in the next cycle with its
  address, and no write is made with it.
* ``a_stage_meet_abandoned``: a staged write that meets a read, and is
  therefore dropped, belongs to an entry that is not valid while the spy is
  frozen. ``a_frozen_entries_kept`` then keeps that entry invalid until a
  re-arm.
* ``a_port_enable``: the RAM is enabled only for a read or a staged write.

Two more assertions of the checker follow the freeze decision. While the
spy is frozen and holds any complete event, ``a_stop_complete`` requires
the status entry to hold one, with the event number the checker recorded
for that entry when the event opened, and ``a_stop_latest`` requires that
entry to be the latest complete event or the one just before it.

The cover property ``c_stage_meets_read`` marks a read that meets a staged
write. The simulator's log gives no count of cover properties, so the
checker also counts these cycles, and spy_read_meets_stage reads the count.
In a Verilator coverage build (``scripts/run_verilator.py --coverage``) the
test hit the cover twice in each spy, in both builds. The test is not in
``dv/coverage/runs``, so ``make coverage`` does not count it.

We checked the assertions on broken copies of the spy writers placed in
``build/``, never in ``rtl/``. These are deliberate test bugs. Each one made
spy_read_meets_stage fail in both builds, with the assertions below firing
and the bench's own data or status checks failing as well.
spy_freeze_at_close, which drives the frame spy alone and never reads in
the first frozen cycle, passed on the first three.

.. list-table::
   :header-rows: 1

   * - Broken copy
     - Assertions that fired
   * - amu_dbg_spy_in.v, the staged write takes the port over a read
     - ``a_read_takes_port`` (input spy)
   * - amu_dbg_spy_frame.v, the staged write takes the port over a read
     - ``a_read_takes_port`` (frame spy)
   * - amu_dbg_spy_in.v, the port data taken from the input ports and not from the stage
     - ``a_stage_reaches_ram``
   * - amu_dbg_spy_ctl.v, an entry keeps its valid bit when an event opens into it
     - ``a_stage_meet_abandoned`` in both spies, with ``a_entry_complete`` and ``a_held_count``

These copies are not rows of ``dv/mutants/mutants.tsv``, so ``make test``
does not run them.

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

The JTAG, bridge, arbiter, debug-disable and TCK-reset cases run in CI in
the dbg_access bench, under the same names. Of them the top level keeps in
CI jtag_csr, for one bridge access through amu_cfg, and jtag_core_reset and
jtag_tck_reset, each reset alone in traffic with an access raised as soon as
the reset ends, all three in the small build. The other JTAG
lines of the top level run in ``make test-full``.
The test body of jtag_pause also runs in CI, as a scenario of
scenarios_large in the large build.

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
``make test-full`` runs them all. The CI list (``make test``) takes the
lines marked ``ci`` or ``ci=<build>``, and the tests list is the record of
which build each line takes there:

* latency, throughput and reconfig in both builds, because they measure a
  target or carry random traffic;
* orbit_crossing_ids in both builds, because it is the test that ties the
  crossing IDs, the slot length and the orbit length to the build table;
* the seven scenario suites below, suite_orbit, suite_top_n, suite_link and
  suite_spy_commit in both builds;
* one build of every directed test that runs alone, of every reset test
  (reset_midtraffic, reset_noclk, spy_reset, jtag_core_reset,
  jtag_tck_reset) and of sum_accuracy, whose directed sum events have no
  other line, except lrj_frame_spy and the link tests that resync or run
  under another WINDOW (resync_marker_mask, early_window_marker,
  resync_tag_after_marker, early_lock_closed_window, begun_slot_marker_lock,
  window_write_after_resync, window_write_open, window_write_lower_gap,
  window_write_lower_record and window_write_raise_bcid), which run in both;
* lrj_first_event from a random start in the small build, the one
  random-start run of the bench;
* smoke in the small build, because it kills seven planted faults.

accuracy, the other build of each line, the standalone lines of
the scenarios, the JTAG tests that moved to the debug access bench and the
random-start twins are left to ``make test-full``.

Scenario suites
^^^^^^^^^^^^^^^

A directed test checks a handful of events, and its bring-up (reset, bank
sweep, first commit and the 16 frames that unmask the links) often costs
more than its checks. A directed test that needs no reset of its own can
therefore also run as a scenario of a suite, ``+test=suite
+scenarios=a,b,...``. The suite brings the block up once, with the links at
random skews and the towers cleared, and then runs the named tests one after
the other on the same run of events.

* A scenario starts with every link locked and unmasked, no fault scheduled,
  accept strobes at 20 per mille, the towers cleared and the model in step.
* It sets its own towers. Its bank is committed only where it differs from
  the active bank in more than CONFIG_ID, because CONFIG_ID changes no
  result. It then waits only until the frames carry its towers and bank.
* It never resets or resyncs. A test that resets the block or ends the run
  fails when it is named as a scenario. A scenario may move the slot phase
  with an orbit marker (suite_orbit below).
* A check of the bank index is made against the bank active before the
  scenario's own commit, because the active bank of a suite alternates.
* At its end the suite waits for its faults to pass and for every masked
  link to recover. The scenario must have checked at least
  ``SUITE_SETTLE_SLOTS`` frames of its own (``tb_top.sv``).

Every error carries the name of its scenario, and the suite fails when any
scenario fails. The same test run standalone does its own bring-up and
finish as before, and its line stays in the list for ``make test-full``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Suite line (CI build)
     - Scenarios
   * - scenarios_large (large)
     - plateau_wrap, subtract_zero, commit_too_late, commit_link_drop, word1_error_armed, link0_dropout, header_states, eg_et_bins, eg_saturated_masked, sum_ranges, sum_bank_switch, jtag_pause, commit_in_flight, host_slverr, sum_met_overflow, shadow_unlock_meet, sum_overflow_crc_flag
   * - scenarios_small (small)
     - plateau_ring, saturated_masked, commit_sweep, header_states, eg_plateau_wrap, eg_plateau_ring, eg_had_max, eg_thresholds, eg_eta_edges, eg_bank_switch, sum_saturated, sum_overflow, sum_ht_threshold, jet_cal_limit, sum_overflow_crc_flag

Each scenario keeps the build it had in CI as a standalone test, and those
that ran in both builds are in both suites. ``make test-full`` runs both
suites in both builds, and from a random start. The directed tests that
stay standalone are those that measure a target (smoke, latency,
throughput, reconfig, accuracy, sum_accuracy), those that reset or resync
the block on purpose, window_edges, whose links must never have locked
since the reset, and spy_burst_meet, which needs an empty frame-spy entry
that only a fresh bring-up leaves. startup_solo, orbit_early and
bank_switch_second check the first events after their own reset (link 0
alone in the first slot, a marker inside the bank-clear sweep, a first
commit that names the second event). reconfig_dbg runs the body of
reconfig, which brings the block up itself, and dbg_models runs on its own
top, tb_dbg_models, without amu_top.

Shared bring-up
^^^^^^^^^^^^^^^

A top-level run spends 10 to 15 CPU seconds on reset, the bank sweep, the
first commit and the 16 events that unmask the links before its first
checked frame. The directed τ, large-radius, bank, orbit and top-N tests
below need no reset of their own, so ``make test`` runs them as scenarios of
five suite lines (``+test=suite``), which bring the block up once and play the
scenarios one after the other. Each scenario sets its towers, commits its
bank where it differs from the active one in more than CONFIG_ID, and is
checked against the model as in its own test. Its errors carry its name.
The bank checks of tau_bank_switch and lrj_bank_switch take the
configuration ID of the bank active before the switch from the model, and
orbit_cut checks ROWS_CUT at zero before the first cut only when it runs
alone. Every test keeps its own line, which ``make test-full`` runs.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Suite
     - CI build
     - Scenarios
   * - suite_tau
     - small
     - tau_tie_wrap, tau_strips, tau_had_min, tau_iso_bins, tau_masked_edges, tau_top_n, tau_bank_switch, tau_commit_crc
   * - suite_lrj
     - large
     - lrj_one_deposit, lrj_tie_columns, lrj_plateau_wrap, lrj_eta_edges, lrj_thresholds, lrj_saturation, lrj_masked_cut, lrj_top_n, lrj_bank_switch, lrj_scalar_views, lrj_commit_crc
   * - suite_bank
     - small
     - commit_write_pending, bank_read_meet
   * - suite_orbit
     - both
     - orbit_close_markers_gap1, orbit_close_markers_gap2, orbit_close_markers_gap3, orbit_cut, orbit_two_markers, orbit_two_markers_after_tag
   * - suite_top_n
     - both
     - top_n_jets, top_n_eg, top_n_tau, top_n_lrj
   * - suite_link
     - both
     - relock_recovery_count
   * - suite_ecc
     - small
     - ecc_single, ecc_cal_double, ecc_double_tables, ecc_host_reads, ecc_commit, ecc_field_write, ecc_iso_pair, ecc_scrub_ctrl, ecc_irq, ecc_snapshot, ecc_trst_scrub (Protected tables below)
   * - suite_spy_commit
     - both
     - spy_freeze_older_abandoned, frame_spy_freeze_older_abandoned, commit_after_reload

The orbit scenarios move the slot phase, which the links follow without
losing lock, and they restore the transmitters before they end. suite_orbit
runs in both builds because the second marker of orbit_two_markers_after_tag
falls inside the cut event's rows only in the large build. suite_top_n runs
in both because the lists differ in length (TOP_N of 12 and 6), and a block
row holds more large-radius jets than the list only in the small build. One
run cost 14.2 CPU-seconds in the large build and 11.3 in the small build
(``tools/run_tests.py --only suite_top_n top``). The tests
of these groups that reset or resync on purpose run alone:
tau_cleared_bank and lrj_cleared_bank (the first events on the cleared
bank), lrj_first_event, first_marker_lead, orbit_move_numbering,
sweep_first_marker, orbit_move_window_early, resync_then_phase_marker and
cut_then_resync, and resync_marker_mask, early_window_marker,
resync_tag_after_marker, early_lock_closed_window, begun_slot_marker_lock,
window_write_after_resync, window_write_open and the three window_write
tests of WINDOW writes while events run, which resync or run under another
WINDOW. So do
lrj_frame_spy, ispy_cut_record and marker_in_tag_cycle, which freeze a spy
or route a cross-trigger lane, and
the spy and cross-trigger tests, whose spy references start at the reset.
suite_tau, suite_lrj, suite_bank, suite_orbit and suite_top_n have no
random-start line, because each scenario's own test has one.
scenarios_large, scenarios_small and suite_ecc have one each, and
suite_spy_commit has none for the same reason as the first five.

The scenarios of suite_spy_commit freeze and re-arm a spy and keep the
bench's entry pointers in step with it, so they can share a bring-up. They
run first after it, with spies that have been armed since the reset, and
each waits until its spy has recorded 34 events, so that every entry holds
one. frame_spy_freeze_older_abandoned and commit_after_reload change the
transmitters' numbering and raise it above every number used before they
end. The suite runs in both builds because only the large build has an
input event open at the CRC word of a frame.

In Verilator the three tests and the suite were built in two parts of each
build (``scripts/run_verilator.py --only <names> top:small`` and
``top:large``) and gave the same outcomes as in the simulator.

Each spy and cross-trigger feature runs in CI in one build. The input spy
entry is read whole in the large build by spy_link_error and in the small
build by ispy_cut_record, and the frame spy entry, whose length differs
between the builds, by lrj_frame_spy in both. spy_commit and
marker_in_tag_cycle freeze the frame spy from the commit lane, one in each
build. spy_reset runs in the small build as a reset test. The freezes that
name an older event run in both builds in suite_spy_commit.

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
   * - commit_after_reload
     - both
     -
     - The transmitters number 50 lower and the count reloads. A commit for the count + 26 must start checking (COMMIT_STATUS 1, commit state 1), arm and switch at its event, with REFUSED_TOO_LATE unchanged.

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
   * - orbit_crossing_ids
     - both
     -
     - Two orbits from the first marker with zero towers, the second marker exactly one orbit on and the third left out. Every frame's crossing ID against the build table (s × crossings per slot, 3,564 less that in the last slot, 0 after the marker and after the wrap without one), no cut, no moved frame, ORBIT_ERRORS and link counters unchanged.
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
   * - first_marker_lead_cut
     - both
     -
     - WINDOW 12, the first marker after the sweep two or three cycles before a slot start of the phase kept from reset, closing that slot's window while links 0 to 17 have start-of-frame words with its crossing ID in the early part. The words are dropped, so every link locks in slot 0 of the marker and is unmasked from the 17th frame. The phase before the marker is read from the timing unit, because the ports do not show it.
   * - early_lock_closed_window
     - both
     -
     - WINDOW 8 (markers 2, 3 and 7 cycles before the slot start), WINDOW 0 (3 and 12) and WINDOW 13 (2), link l at skew l mod 17. The links whose lock position in the closed window falls at or before the marker are off from three slots before it, send one start-of-frame word with the old slot's crossing ID into that window, nothing in slots 0 and 1 and good frames from slot 2 on. LOCKED_LO is read back to back from that word to the window of slot 2 and must not show them locked. They lock in slot 2 at their skew, count no alignment loss beyond the dropout, are errored in no event and are unmasked from slot 18, while the other links stay locked and unmasked.
   * - begun_slot_marker_lock
     - both
     -
     - WINDOW 16 (markers 14 and 20 cycles after the slot start) and WINDOW 30 (28 and 34), link l at skew l mod 17, each marker before the tag of its slot. Links 2, 9 and 16 are off for three slots and send the frame of that slot, whose start-of-frame word comes at or before the marker, so they lock on it. Link 12 recovers from a CRC error two slots before, and link 6 misses its word before the marker. Under WINDOW 30 LOCKED_LO is read between the marker and the window of slot 0. Under WINDOW 16 links 2, 9 and 16 send nothing in slot 0 and count the alignment loss there. The skews, good-frame counts and masks follow the reference model, in which the closed frame moves no recovery count.
   * - relock_recovery_count
     - both
     -
     - Link 16 at skew 16 misses its start-of-frame word at a slot start, and a marker 2 to 4 cycles later moves the phase. The link locks again in slot 0 at the same skew. Its good-frame count reads 0 in slot 0 and 1 in slot 1, and it stays masked up to slot 15, because the frame of the slot before the loss is not good.
   * - resync_marker_mask
     - both
     -
     - A resync and a marker that moves the phase in one cycle, 1 to 4 cycles after a tag, with transmitters that keep their slots. The mask of the dropped event holds over its rows (a_mask_held), every link loses alignment once in slot 0 and recovers after the restart.
   * - early_window_marker
     - both
     -
     - WINDOW 8, link l at skew l mod 17, and a marker 2 to 8 cycles before a slot start whose window has opened. The closed window checks no link, so none loses alignment or is masked.
   * - resync_tag_after_marker
     - both
     -
     - WINDOW 38, SLOT_CYCLES − 1 and SLOT_CYCLES − 5, a resync 1, 18 or SLOT_CYCLES − 2 cycles after the start S of slot s, and a restart marker in phase at S + SLOT_CYCLES − 1, so that the tag cycle of slot s follows the marker (WINDOW 38 in the large build tags it inside slot s). Taken at the output ports, no frame may begin between the resync and the frame of slot s + 1, which carries the restart flag and the links' number, and DROPPED and EVENTS must move as the Resync rules give.
   * - window_write_after_resync
     - both
     -
     - WINDOW 16 with every link silent, so the events run predicted, a resync 3, 4 or 5 cycles before a restart marker in phase, and a write of SLOT_CYCLES − 1 to WINDOW accepted two cycles after the start A of the restart slot, whose window opened in A. The event of slot A keeps WINDOW 16, so its frame is sent at the time of a tag in A + 21 with number 0 and the restart and predicted flags, and every link record of that slot must pass the resync assertion of the link unit's checker. The write is read back before the next slot begins, so no later window is open across it and the frames after it are compared with the reference model as well, together with every counter. The case the specification leaves open, a write that moves a window already open in a later slot, is not driven, and no link sends, so locking at the new position is not checked.
   * - window_write_open
     - both
     -
     - WINDOW 8 with link l at skew l mod 17, and a write of 12 to WINDOW accepted six cycles before the start S of slot s, two cycles after the window of s opened. The write is posted, so it cannot reach the link unit before that opening. The event of s keeps WINDOW 8, and its frame must be sent clean at the time of a tag in S + 8 + LNK_DLY and match the reference model. The window of s + 1 opens under WINDOW 12 long after the write, so its frame and every later one are compared with the model at the new times, and every link must stay locked and unmasked.
   * - window_write_lower_gap
     - both
     -
     - Every link locked under WINDOW 22 (small build) or 59 (large build) at skew l mod 17. WINDOW is lowered to 19 or 37 by a write accepted two cycles before the tag of slot s, and from s + 1 the transmitters send at the new positions. The tag cycle of s + 1 then comes fewer than NUM_ROWS + 14 cycles after that of s, so s + 1 uses up its number and sends no frame. The frames of s and s + 2 to s + 5 must carry their numbers and crossing IDs with no link masked or errored, the loss and CRC counters, LOCKED and MASKED stay as they were, the frames and counters match the reference model, and the bound checkers of amu_lnk and amu_cal must not fire.
   * - window_write_lower_record
     - both
     -
     - Links silent under WINDOW 21 (small build) or 75 (large build), events restarted at a marker in phase. WINDOW is lowered to 1 or 5 by a write accepted in S + 14 or S + 67 inside the window of slot s, the third slot from the restart. Slot s keeps its old timing and number 2, s + 1 has no window, no frame and no number, s + 2 and s + 3 carry numbers 3 and 4 under the new WINDOW, the frames and counters match the reference model, and no row may pass without its record.
   * - window_write_raise_bcid
     - both
     -
     - Links silent under WINDOW 1 and a marker in phase in cycle m, once after a resync in m − 3 and once while events run. WINDOW is raised to 23 (small build) or 45 (large build) by a write accepted in m − 10, after the window of slot A = m + 1 opened. A is tagged under WINDOW 1 and its frame carries crossing ID 0 with its number and the restart and predicted flags, A + 1 carries crossing ID SLOT_CROSSINGS, and the frames and counters match the reference model.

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
     - Core reset with the clock stopped mid-frame, every output port at its reset value, then a spy read whose AR is valid from the first cycle after the release.
   * - jtag_core_reset
     - both
     -
     - Core reset during a bridge write, which is never performed after the reset, then a second reset with a bridge write and a host read raised in the first cycle after its pin rises.
   * - jtag_stopped_reset
     - both
     -
     - Core reset with TCK stopped after a bridge write was raised.
   * - jtag_tck_reset
     - both
     -
     - TRST in the middle of a bridge write, then a read started as in dbg_access/jtag_tck_reset, which gets its own outcome.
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
     - Core reset in a long spy burst, then a read whose AR is valid from the first cycle after the release and first seen at the third edge after the pin rises. Every beat answers SLVERR.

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
   * - spy_freeze_older_abandoned
     - both
     -
     - Saturation routed to the input spy freeze for the CRC word of event n alone, so the spy stops at once on n (in the large build n + 1 is open and abandoned). A re-arm taken one cycle before the tagged record of event m, then the same freeze at m's CRC word. The spy must stop on the latest complete event (n in the large build, m + 1 in the small one), and the beats of the held and abandoned entries are read.
   * - frame_spy_freeze_older_abandoned
     - both
     -
     - Two reloads of the count to lower numbers, each followed by a SPY_CTRL freeze of the frame spy that names the reloaded event while a frame is open, with a re-arm between them that misses one frame. Both freezes must stop on the frame before the first open one.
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

Top-N limit
^^^^^^^^^^^

Each top-N test fills one list past its limit in one event, with equal ET
at the list's last place, so that the position rule decides which
candidates are kept. The candidates are single towers (for large-radius
jets, one tower at the centre of its block) placed far enough apart that
they share no seed comparison and no sum, so that each tower gives exactly
one candidate of its own raw ET. One bank serves all four tests. It has an
identity tower and jet calibration, pile-up mode 0, seed thresholds of one
count, the other thresholds at zero and isolation limits of 0xFFFF, so
every e/γ cluster and τ is isolated.

Every layout has three rows, and every place of a row holds a candidate.
The spacing, rows and places are these:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - List
     - Place i of a row
     - Rows (tower or block row)
     - Candidates a row
   * - jets
     - φ 5i + 1
     - 2, NUM_ROWS / 2, NUM_ROWS − 3
     - 14
   * - e/γ
     - φ 2i + 1
     - 2, NUM_ROWS / 2, NUM_ROWS − 3
     - 36
   * - τ
     - φ 3i + 2
     - 2, NUM_ROWS / 2, NUM_ROWS − 3
     - 24
   * - large-radius jets
     - block column 3i + 1
     - 1, LRJ_BLOCK_ROWS / 2, LRJ_BLOCK_ROWS − 1
     - 8

The TOP_N − 3 high candidates (ET 30 and above, distinct and out of raster
order) take the first free places of the first two rows. The tied ET is
20:

* the last place of the first row is tied, and is kept, because its η is
  lower than that of every other tie;
* places 2, 4 and 6 of the middle row are tied, and so is every place after
  place 6, so the middle row alone holds more candidates than the list in
  the jet, e/γ and τ tests;
* place 0 of the last row is tied, and place 3 holds the displacer at ET 21.

Before the last row the list is full, with place 4 of the middle row at its
end. The displacer enters above the ties and pushes place 4 out, so place 2
of the middle row ends at the list's last place. The later ties of the
middle row stay out on φ, and the tie of the last row stays out on η
although its φ is the lowest. Every other place holds a candidate of ET 3
to 7.

Besides the comparison of every frame with the model, each test takes the
model's event and checks that the model found at least TOP_N + 3
candidates of the list, as many as towers were placed, with five or more
tied, that its list equals the layout sorted by the list order, and that
each named tie and the displacer are kept or left out as above. The e/γ
clusters and τs are found again from the event's rows with the model's
finder, and that list must equal the model's own. The design's list of the
event must equal the model's.
Protected tables
^^^^^^^^^^^^^^^^

The table code tests place errors in the stored words through the bench
backdoor (``ecc_flip`` and ``ecc_peek`` of
``dv/tb/common_tb/amu_ecc_backdoor.svh``). The bench calls it through
``ecc_place``, which hands every flip to the reference model as well. The
model keeps the flipped bits of each word of each group and physical bank,
decodes them per granule (no flip clean, one corrected, two uncorrectable)
and predicts from them the frames, header word 1 bit 46, SLVERR on host and
JTAG reads, the UNCORRECTABLE refusal with its COMPUTED_CRC over zero
words, the merge of a field write into an uncorrectable CAL or JCAL word,
ECC_STATUS, ECC_ERROR_ADDR and the counters. Its encoder is written from the
specification, and every flip test compares the stored codeword with it.

* Every cycle the bench peeks each word that has held a flip and compares
  it with the model's codeword and flips. A word found clean while the
  model holds one corrected flip, with scrubbing enabled or disabled less
  than 2,000 cycles before, is taken as the scrubber's write-back, which
  clears the flip in the model and counts ECC_CORRECTED(g). Any other
  difference that lasts 8 cycles with no change of the expected word is an
  error.
* A table write changes its word in the model only when the bench reports
  that its unit took it. While writes are queued, the bench compares a word
  only to find a write-back, against the data the RAM holds without the
  queued writes, and it looks once more just before each take. A write-back
  made between the acceptance of a write and its take is counted, as the
  specification requires.
* The model places each uncorrectable read in an interval of cycles: an
  event's reads between its tag and its CRC word, a bus read between its
  address and its answer, the commit check over its whole run. A read of
  ECC_UNCORRECTABLE(g) is compared exactly when no interval is open, and
  otherwise checked by the test to lie between the reads ended and the
  reads begun. An event in flight when a flip changes its word may read
  either value, so its frame is accepted in either form, and its count is
  carried as a margin of one read for a CAL or JCAL word and four for an
  EG_ISO or TAU_ISO word, one for each ring of the η bin still to come. The
  margin stays for the rest of the run, and a SNAPSHOT copy of the count is
  checked against the same range. A scrub read of an uncorrectable word has no known
  cycle, so the tests that count turn scrubbing off (ECC_CTRL 0x100) before
  they place a double error.
* A commit check reads one register word a cycle, so the model counts an
  uncorrectable CAL word 11 times (8 CAL_SEG, 3 TOWER_MASK) and a JCAL word
  16 times. A field write reads its word first, and the model lets that
  read count or not. ECC_STATUS bits and the address fields that depend on
  such reads are not compared until a read the model can place sets them.

The tests run as scenarios of suite_ecc (``+test=suite``), which is in the
CI list in the small build. ``make test-full`` runs it in the large build,
from a random start, and every test alone in both builds. A scenario ends
with every flipped word rewritten or scrubbed, ECC_CTRL at its reset value
and ECC_STATUS and ECC_ERROR_ADDR cleared. A double error in the active
bank is removed by committing a copy of the bank to the other bank, waiting
for the drain and rewriting the word field by field.

.. list-table::
   :header-rows: 1
   :widths: 24 12 22 42

   * - Test
     - Builds
     - Expected failure
     - What it drives and checks
   * - top_n_jets
     - both
     -
     - 42 jets in three rows, the middle row with 10 ties.
   * - top_n_eg
     - both
     -
     - 108 e/γ clusters in three rows, the middle row with 32 ties.
   * - top_n_tau
     - both
     -
     - 72 τs in three rows, the middle row with 20 ties.
   * - top_n_lrj
     - both
     -
     - 24 large-radius jets in three block rows, the middle row with 4 ties.
   * - ecc_single
     - both
     -
     - One flip in a word of the active bank of each group in turn under random towers, scrubbing at one read a cycle: frames unchanged, the write-back seen in the RAM within a sweep, ECC_CORRECTED(g) and ECC_STATUS bit 2g.
   * - ecc_cal_double
     - both
     -
     - Two flips in one granule of the active CAL word of a ring whose masked tower is at raw 511: the ring reads as zero with every tower masked, no saturation, bit 46 in every frame, the count, ECC_STATUS bit 1 and ECC_ERROR_ADDR.
   * - ecc_double_tables
     - both
     -
     - Double errors in a JCAL, an EG_ISO and a TAU_ISO word of the active bank in turn: flagged frames with the word read as zero, the count and status of each group, then the repair.
   * - ecc_host_reads
     - both
     -
     - Host and JTAG reads of a shadow CAL word with one flip (OKAY, corrected data) and of a shadow JCAL word with two (SLVERR or FAILED with zero data), the active view of that word, the count, ECC_STATUS, ECC_ERROR_ADDR with a write of 0 and then 1 to bit 31, and a clear of one status bit.
   * - ecc_commit
     - both
     -
     - A commit over one flip in the shadow is switched, one over two flips in a granule is refused UNCORRECTABLE with REFUSED_UNCORRECTABLE and COMPUTED_CRC from the model, and the commit after the word is rewritten is switched.
   * - ecc_field_write
     - both
     -
     - A field write into an uncorrectable CAL and JCAL shadow word leaves every other field of the word zero and a valid code, and one into a corrected CAL word keeps the other fields.
   * - ecc_iso_pair
     - both
     -
     - Double errors in two EG_ISO words of one η bin: the count rises by eight for every event, four for each word.
   * - ecc_scrub_ctrl
     - both
     -
     - No write-back with scrubbing off over two sweeps, a write-back within a sweep at SCRUB_PERIOD 4, 1 and 0 (taken as 1), and ECC_CTRL read back with its reserved bits zero.
   * - ecc_irq
     - both
     -
     - IRQ_STATUS bit 1 from an uncorrectable host read, ``irq_o`` following IRQ_ENABLE bit 1 and not bit 0, and the clear once the word is rewritten.
   * - ecc_snapshot
     - both
     -
     - Each new counter and its snapshot after two uncorrectable host reads, and the snapshot unchanged by a third. In a suite the snapshot of ECC_UNCORRECTABLE(3) is checked against the model's range, because earlier scenarios leave a margin.
   * - ecc_trst_scrub
     - both
     -
     - TRST while the scrubber sweeps with a corrected word in the shadow, and a JTAG read of that word at the first access after it: the read is answered, the core keeps scrubbing and the write-back is counted.
   * - ecc_reset_clean
     - both
     -
     - ECC_CTRL, ECC_STATUS, ECC_ERROR_ADDR and the eight new counters at their reset values after the bank-clear sweep and after 24 slots of traffic.
   * - ecc_core_reset_scrub
     - both
     -
     - A core reset while the scrubber may hold a write-back for a CAL word of the active bank, with a host read and a write raised at the release: both banks read as zero, the ECC registers at reset, and frames after a new bring-up.

The tests check only the fields the specification fixes. When more than one
uncorrectable word may have been read first, only the valid bit of
ECC_ERROR_ADDR is compared.

The cover points of the table code are wired as follows. The bins of
``cg_ecc`` sit in ``dv/checkers/amu_cover_ecc.sv``, bound to amu_cfg, and
sample the reports that amu_cfg takes from the four units, so a corrected or
uncorrectable read counts whichever reader made it. top/suite_ecc in the
small build is in the coverage list for them. The table below gives the
points as first planned.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Point
     - Bin
     - Where it would be sampled
   * - ``ecc.corrected_cal``, ``ecc.corrected_jcal``, ``ecc.corrected_eg_iso``, ``ecc.corrected_tau_iso``
     - a write-back of the group seen in the RAM by the bench
     - ``tb_top_ecc_tests.svh``: the RAM watch
   * - ``ecc.uncorrectable_cal``, ``ecc.uncorrectable_jcal``, ``ecc.uncorrectable_eg_iso``, ``ecc.uncorrectable_tau_iso``
     - a checked frame with bit 46 set whose bank holds an uncorrectable word of the group
     - ``tb_top_cover.svh``: sink frames
   * - ``ecc.irq``
     - IRQ_STATUS bit 1 read as set, and ``irq_o`` high with IRQ_ENABLE bit 1 alone
     - ``tb_top_ecc_tests.svh``: ecc_irq
   * - ``outcome.uncorrectable``
     - COMMIT_STATUS read as 8
     - ``amu_cover_cfg.sv``: R channel of the amu_cfg host port

Acceptance figures
------------------

* Latency and its constancy are measured in top/latency on every frame, from
  the latest allowed trailer arrival and, with every link at the earliest
  arrival, from the actual last input word.
* Reconfiguration is measured by top/reconfig with 3 commits in CI, and by
  top/reconfig_500 of ``dv/tb/top/tests_long``, which runs the reconfig_dbg
  body with 500 commits. ``make reconfig-long`` runs that line, and so does
  ``make test-full``. Faults are injected on the links throughout, and
  the sink reports any frame lost, duplicated or shifted. Each image draws
  new large-radius thresholds, different from the active bank's, so the
  events on either side of a switch run under different ones. The result
  line counts the listed τs and large-radius jets.
* The same line places upsets in the protected tables (``+upsets``). The
  bench enables scrubbing with SCRUB_PERIOD 16 and flips one stored bit, on
  average every 1,000 cycles (``+upset_gap``), in a random word and bit of
  a random table group and physical bank. Each flip goes to the RAM and to
  the model together. A flip is placed only in a word that the model and
  the RAM both hold clean, and only after the table writes have been idle
  for 32 cycles, so no granule ever holds two errors and no field merge
  overwrites a flip unseen. Every frame is compared with the model as
  before.
* We take one sweep of group g as W(g) × (SCRUB_PERIOD + SLOT_CYCLES) +
  4 × SLOT_CYCLES cycles, where W(g) is the number of words of the group in
  both banks, on the assumption that no reader holds a table RAM for a whole
  slot. Every flip must be gone within one sweep, written back by the
  scrubber or overwritten by the host. After the last commit the bench
  waits for the longest sweep, compares every word that was ever flipped
  (read with ``ecc_peek``) with the code of the model's value, and reads
  ECC_CORRECTED(g), which the model predicts from the write-backs the bench
  has seen. The result lines give the flips, write-backs and longest
  flip-to-clean time per group.
* The model drops a flip when the host write that replaces its word is
  accepted, but the design may still write the corrected word back until
  the unit takes that write, which the specification allows. ECC_CORRECTED(g)
  can then read one above the model's count. The small build of
  top/reconfig_500 fails on this (ECC_CORRECTED(2) 178 against 177), and
  the line stays failing until the model keeps such a write-back open.
  The same run also fails one bridge read of LNK_LOCKED_LO (0x7FFFFBFF
  against the model's 0xFFFFFFFF). During that read the model's lock
  state had links 9, 10 and 31 unlocked and relocked within a slot, so the
  design's value lies between two model states. The flips only move the
  random traffic there, and the cause is not resolved.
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

``make test`` runs the random-start lines in the CI list, listed below, one
run a bench except common_tb, whose three tops each keep one in both builds
at under a CPU-second a run. ``make test-full`` and ``make test-random`` run
every random-start line.

.. list-table::
   :header-rows: 1

   * - Bench
     - Random-start tests
     - In the CI list
   * - cfg
     - 14 (28 runs)
     - reset_midway (small)
   * - common_tb
     - 5 (9 runs)
     - crc32_random, ram_random, sync_reset (both builds)
   * - dbg_access
     - 15 (30 runs)
     - jtag_tck_reset (small)
   * - jet
     - 8 (16 runs)
     - jet_mixed (small)
   * - lnk
     - 35 (70 runs)
     - reset_midtraffic (small)
   * - lrj
     - 7 (14 runs)
     - lrj_resync (small)
   * - model
     - none
     - none
   * - regs
     - none
     - none
   * - spy
     - 4 (8 runs)
     - spy_freeze_at_close (small)
   * - srt
     - 9 (17 runs)
     - srt_row_random (small)
   * - sum
     - 6 (12 runs)
     - sum_banks_gap14 (small)
   * - top
     - 127 (254 runs)
     - lrj_first_event (small)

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

Lint
----

``make lint`` runs Verilator (``--lint-only -Wall``) and slang
(``-Werror``) on the large, small and layout builds with ``amu_top`` as the
top, and on the RAM wrapper shapes of ``WRAPPER_SHAPES`` in the Makefile. A
Verilator waiver in ``rtl/`` is a ``lint_off`` and ``lint_on`` pair around
the lines it covers, with its reason in the comment above it. ``make elab``
elaborates the three builds in synthesis and fails on latches,
combinational loops and undriven or multiply driven nets.

The Verilator read of every bench top in both builds (``--lint-only
--timing``) runs in ``make test-full`` (``scripts/lint.sh --extra``). It
catches a bench construct that Verilator refuses before ``make
test-verilator`` builds the bench. ``make coverage`` builds in Verilator,
in CI, the top-level bench of the small build and, for top/lrj_top_n, of
the large build, the debug access bench of the small build, and the cfg,
lnk and RAM (common_tb/tb_ram) benches of the large build, so a construct
of those benches that Verilator refuses still fails CI there. The other
bench tops and builds, the sum and lrj benches among them, are read only
in ``make test-full``.

Each check line of ``scripts/lint.sh`` gives its CPU time. The bench reads
took 379 of the 453 CPU-seconds of the former ``make lint`` (``scripts/lint.sh
--all``, one job), the two reads of tb_top 189 of them. ``make lint JOBS=2``
took 75 CPU-seconds (38 s wall) and ``make elab`` 9 CPU-seconds in the
two-core run of ``.ci/run`` on an otherwise idle machine.

Verilator
---------

``make test-verilator`` builds every bench with Verilator (``--binary
--timing --assert``, the DPI-C files compiled by gcc, zlib) and runs its
tests with the same pass rule. A log with a ``TEST FAILED`` line or a
Verilator error also fails. Verilator cannot start one module alone from
random values, so the random-start lines run in the simulator only, and the
target lists their count. The builds are compiled without C++ optimization,
which cuts the build of the top-level bench to about a third. ``make
test-full`` runs the target after the simulator's lines.

A Verilator build of the top-level bench holds only the tests of its own
lines. Verilator copies every call of a task that waits into the one
coroutine of the test, so the bench with every test compiled to about
79 MB of C++. ``scripts/run_verilator.py`` therefore writes the dispatch of
each tb_top build itself, as ``selected_tests.svh`` in the build folder
with one case item for each ``+test=`` name and each scenario of a suite
line, and builds with ``+define+SELECTED_TESTS``, which makes
``run_named`` take that file. The simulator's builds never set the define
and keep the whole dispatch. A test that is not in the build stops with
``$fatal``. run_suite calls ``run_named`` a second time, which would copy
the dispatch twice, so a build of suite lines gets
``+define+SELECTED_SUITES_ONLY`` and calls run_suite alone, and a build
without one gets ``+define+SELECTED_NO_SUITE`` and leaves run_suite out.

With every line of the top-level bench in one build, the C++ did not finish
compiling within the runner's limit of 3,600 s (small build, one C++ file
of 219 MB). The runner therefore builds the lines of each tb_top build in
parts:

* The lines without a suite are taken in list order, and a part is closed
  before a line that would bring it past 40 test names (``PART_NAMES`` in
  ``scripts/run_verilator.py``).
* The suite lines follow in parts of their own under the same limit, the
  scenarios of a suite counted as names.
* A tb_top line without ``+test=`` belongs to no part and fails the run.

A part is built in ``build/verilator/top/<build>/tb_top.part<N>`` and runs
its own lines. A part that does not build within the limit fails every line
it holds. New lines and test files need no change to the runner, and a
single line of more than 40 names is built alone.

The parts below were built by ``make test-verilator BENCH=top JOBS=2``,
one C++ job a build, beside the builds and runs of other work that kept the
load of the eight cores between 8 and 63, so the wall times are long
against the CPU times. Every part built. The largest C++ file of a part is
13 to 36 MB, against 219 MB for the whole bench in one build.

=====  ======  =====  =====  ===========  ===========  =================
Build  Part    Lines  Names  Wall (s)     CPU (s)      Largest C++ file
=====  ======  =====  =====  ===========  ===========  =================
large  1       40     40     532          317          23 MB
large  2       45     40     584          342          25 MB
large  3       31     26     294          209          13 MB
large  4       3      38     486          433          25 MB
large  5       3      19     251          246          18 MB
small  1       40     40     307          297          33 MB
small  2       45     40     333          324          36 MB
small  3       32     27     180          176          15 MB
small  4       3      38     458          452          27 MB
small  5       3      19     235          231          22 MB
=====  ======  =====  =====  ===========  ===========  =================

Parts 4 and 5 hold the suite lines (scenarios_large, scenarios_small and
suite_tau, then suite_lrj, suite_bank and suite_orbit), and their names are
the scenarios. The ten parts took 3,027 CPU-seconds together, and the two
tb_dbg_models builds 69 more.

The same run was stopped after 57 minutes (6,184 CPU-seconds), when the
builds were done and 37 of the 247 lines had run, all in the large build.
35 passed. dbg_models failed on a race of its bench, which queued its AXI
bursts at the edge that releases reset, and passes in both builds in
Verilator and the simulator since it waits one more edge. jtag_commit ran
into the runner's limit of 900 s a test. It checks 11,210 frames, ten
times as many as jtag_csr, which took 212 CPU-seconds here. The other 210
lines were not run by the target. One line of each part was then run from
the binaries of that build, outside the runner, and all ten passed
(xtrig_lanes, eg_had_max, lrj_one_deposit, suite_tau and suite_bank in the
large build, smoke, eg_thresholds, lrj_one_deposit, suite_tau and
suite_bank in the small one, 9 to 154 CPU-seconds each). jtag_commit run
the same way passed in the small build after 1,124 CPU-seconds, past the
runner's limit, and had not ended in the large build after 2,075 s when it
was stopped, so the line fails ``make test-verilator`` in both builds.

Coverage
--------

``make coverage`` builds the benches again in Verilator with
``--coverage-line --coverage-user`` and runs the fixed-start tests listed in
``dv/coverage/runs``, each writing its own data file to
``build/coverage/data/``. CI gives coverage 25 CPU-minutes, and a Verilator
build costs more than most runs, so the list is kept to the tests that reach
points the others leave, on as few builds as we can:

* The directed top-level tests run on the small build. The two builds differ
  only in parameters, so both compile the same source lines, and the report
  merges the points of both by source position. A small-build run has
  40-cycle slots and 24 rows, and costs less than its large-build twin
  (top/lrj_top_n 9.4 CPU-seconds against 22.2).
* One short top-level test runs on the large build (top/lrj_top_n, with
  full lists of 12), for the generate branches and widths that only the
  large build has.
* The JTAG, arbiter, debug-disable and reset cases run on the debug access
  bench (``dv/tb/dbg_access``), which drives amu_dbg_access at the pins that
  amu_top gives it and samples ``cg_tap`` and ``cg_bridge_meet`` under the
  same names. In Verilator the top-level JTAG tests took 127 to 260
  CPU-seconds each on the small build, because TCK runs at eight core
  cycles a bit.
* Short tests of the cfg, lnk and common_tb benches run on the large build,
  for points of their units that the top-level tests leave.

The list was chosen from the data files of a run of 51 tests: the former
list with its top-level tests on the small build, top/tau_top_n and
top/lrj_top_n on the large build, and every test of the debug access bench
in place of the top-level JTAG tests. Runs were taken in order of new
points for their CPU cost, cover points first, until the lines and branches
of the whole set were reached. Two exceptions were made. The
five τ and five large-radius directed tests stay in, so that their cover
points do not rest on random traffic. top/xtrig_p2p left the list, because
it cost 120 CPU-seconds for one branch point, the relaunch arm of
``amu_dbg_port.v`` line 108, which it alone reaches. The test still runs in
``make test``. The sum and lrj unit benches and top/tau_top_n on the large
build added no point to the others and left the list as well.

A top-level coverage build holds only the tests of its own run, as every
Verilator build of tb_top does (Verilator, above). The RTL alone is still
more than 50 MB of C++ in either build (58 MB for the large build with
top/lrj_top_n only), so a top-level coverage build costs about four to five
CPU-minutes however few tests it holds, and the list keeps two of them.
Neither build of the list reaches the 40 names of a part, so each is built
once, as before the top-level bench was split.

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

Measured by ``make coverage JOBS=2`` with the list above, with the
exclusions of ``dv/coverage/exclusions`` taken out of the counts. The
required figures are 90 % of lines and 90 % of branches in total, every
cover point hit, and at most 25 CPU-minutes. On this tree, in the run of
``.ci/run`` pinned to two cores while the other six ran layout runs, it
reached 801 of 842 lines (95.1 %) and 1,074 of 1,099 branches (97.7 %), hit
all 163 cover points and took 19.0 CPU-minutes (1,139 CPU-seconds) and
651 s of wall time. The lines of the table code counted as not hit are its
width and mask functions, which run only at elaboration. The figures that
follow, and the unit table and the points left below it, are from the tree
before the table code and were not taken again. In the two-core run of
``.ci/run`` on an otherwise idle machine that tree reached 726 of 751 lines
(96.7 %) and 964 of 983 branches (98.1 %), hit all 148 cover points and
took 23.4 CPU-minutes (1,405 CPU-seconds) and 716 s of wall time (20.3
CPU-minutes in an idle run of the tree before two later bench changes). An
earlier run, at a load of about 10, took 21.9 CPU-minutes (12.4 in the six
builds, 9.5 in the 36 tests, the rest in the merge and the reports), and
beside other work on the machine's other cores the same list took 26.7
CPU-minutes, so the margin to 25 CPU-minutes is small.

The 51 runs from which the list was chosen reached 726 of 751 lines and
965 of 983 branches in 32.2 CPU-minutes. The one branch point lost is the
one top/xtrig_p2p alone reached.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - cal
     - 21 of 23 (91.3 %)
     - 46 of 46 (100 %)
   * - cfg
     - 148 of 149 (99.3 %)
     - 150 of 152 (98.7 %)
   * - common (RAM wrappers, CRC, synchronizers)
     - 8 of 11 (72.7 %)
     - 30 of 30 (100 %)
   * - dbg
     - 154 of 160 (96.2 %)
     - 304 of 308 (98.7 %)
   * - eg
     - 34 of 34 (100 %)
     - 36 of 36 (100 %)
   * - jet
     - 15 of 15 (100 %)
     - 8 of 8 (100 %)
   * - lbf
     - 2 of 2 (100 %)
     - 4 of 4 (100 %)
   * - lnk
     - 93 of 104 (89.4 %)
     - 157 of 164 (95.7 %)
   * - lrj
     - 30 of 30 (100 %)
     - 40 of 40 (100 %)
   * - ofm
     - 15 of 15 (100 %)
     - 37 of 38 (97.4 %)
   * - pus
     - 30 of 31 (96.8 %)
     - 34 of 38 (89.5 %)
   * - srt
     - 22 of 22 (100 %)
     - 19 of 19 (100 %)
   * - sum
     - 146 of 147 (99.3 %)
     - 91 of 92 (98.9 %)
   * - tau
     - 7 of 7 (100 %)
     - 8 of 8 (100 %)
   * - total
     - 726 of 751 (96.7 %)
     - 964 of 983 (98.1 %)

amu_top.v, amu_dbg.v, amu_dbg_access.v and
amu_dbg_cdc.v hold wires and instances alone and have no points. The points
left (line, kind, arm) are these, as ``build/coverage/report.txt`` lists
them.

* ``amu_crc32.v``: 20 line:block, 28 line:block, 32 line:block
* ``amu_cal.v``: 170 line:if, 188 line:if
* ``amu_cfg_axil.v``: 277 branch:else, 403 branch:else
* ``amu_cfg_regs.v``: 193 line:case
* ``amu_dbg_axi.v``: 161 branch:else
* ``amu_dbg_bridge_tck.v``: 133 line:elsif, 135 line:if, 143 line:case, 144 line:elsif, 147 line:elsif, 150 branch:else, 150 branch:if
* ``amu_dbg_port.v``: 108 branch:cond_then, 111 line:case
* ``amu_lnk.v``: 210 branch:cond_then, 291 line:elsif, 317 line:elsif, 321 line:elsif, 553 line:if
* ``amu_lnk_count.v``: 230 branch:else
* ``amu_lnk_regs.v``: 142 line:case, 158 line:case
* ``amu_lnk_rx.v``: 158 branch:cond_then, 213 line:elsif, 266 line:elsif, 269 line:if, 285 line:elsif, 286 branch:cond_else, 286 branch:cond_then, 434 line:elsif, 436 branch:else, 436 branch:if
* ``amu_ofm.v``: 171 branch:if
* ``amu_pus_table.v``: 172 branch:else, 186 branch:if, 192 line:case, 193 branch:else, 193 branch:if
* ``amu_sum_cordic.v``: 274 line:elsif
* ``amu_sum_towers.v``: 134 branch:if

The reasons given for the holes of earlier lists (the bank re-read in
amu_cal and amu_pus, bridge requests that meet the debug disable or a
reset while waiting on the other domain, default arms) were not checked
again against these line numbers.

None of them is excluded, because none was shown unreachable.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``FORMAL_JOBS`` in the
Makefile, one make job each. Every task must report PASS, and any other
verdict, a time-out or a missing result fails the target. The harnesses,
the assumptions, the properties with their depths and the engines are
described in ``dv/formal/README.rst``. Every ``p_*`` property also runs in
simulation, as the concurrent assertion named in the Twin column of
``dv/formal/README.rst``. The sorter, commit, framer and spy twins are named
``a_*``, and those of the debug access path and the CRC-32 keep the
property's name. The properties
of the synchronizer model (``p_follow_within_three``, ``p_not_before_two``
and ``p_pulse_over_two_seen``) check the proof's abstraction and have no
twin, and neither has ``p_twin_same``, which only the planted-fault proofs
use.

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
     - abc ``scorr; dc2; pdr`` (five crossing proofs), abc pdr (``cross_outcome``), smtbmc yices (covers)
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
   * - amu_ecc_enc, amu_ecc_dec
     - ``codec64``, ``codec64_double_low``, ``codec64_double_high``
     - abc pdr
     - combinational
   * - amu_ecc_ram_sp
     - ``scrub``, ``scrub_data``
     - abc pdr, abc bmc3
     - unbounded, 10

In the two-core run of ``.ci/run`` on an otherwise idle machine the 28
tasks passed in 1,643 CPU-seconds (27.4 CPU-minutes, 860 s of wall time),
above the CI share of 20 CPU-minutes, which the total allows. An idle run
of the tree before two later bench changes, which touch no proof, took
1,066 CPU-seconds, cross_outcome 90 of them against 318. Run one at a time by ``make
formal-job.<file>.<task>`` beside other work they took 1,513 CPU-seconds,
and a run of the whole target beside other work 1,558, above the share.
The figure of each task is in ``dv/formal/README.rst``. The time of a
single task moves between runs of the same tree, so the shares of the
tasks may trade while the total holds.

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

In ``make test`` every row that is not waived runs on the one test that
kills it, named in its last column, and that test ends at its first error.
The test must be a line of the CI list in the build the row runs it in, so
that it also passes on the design itself in ``make test``. A kill by any
other line is reported as NOTCI and counts as not killed. A copy that slang
elaborates but the simulator refuses to compile is reported as NOBUILD, also
not a kill. Where a unit bench kills the row, the unit bench is named. The
top-level rows name the small build (``top/small/<test>``) wherever their test kills
there too, because its 40-cycle slot reaches the first frame and the first
debug access in fewer and cheaper cycles. The eleven rows of the TAP, the
bridge and the arbiter run on the debug access bench (m39 to m42, m47,
m49, m52 and m53 on jtag_tap, m48 on jtag_busy_passes, m50 on
jtag_answer_reset and m54 on jtag_host_w_apart), where each is killed in
about 5 CPU-seconds. m45 moved to spy_freeze_between, which meets its fault
sooner than the test it had before.

Rows whose test ran only in ``make test-full`` moved to a CI line of the
small build. The seven rows of smoke (m03, m05, m07, m15, m18, m22 and
m59) keep it, and smoke is in the CI list in the small build. m32 and m34
run on scenarios_small, which holds their former tests as scenarios, and
m57, m58 and m61 on suite_tau for the same reason. m55 and m56 pass
tau_iso_bins and tau_top_n in the small build, but the tau_had_min scenario
of suite_tau kills both there (a τ slot word at cycle 7,323). m20 passes
smoke and jet_cal_limit in the small build, and reconfig_dbg kills it there
on a frame word at cycle 7,193, where accuracy in the large build needed
16,315 cycles and a line of its own in the CI list. spy_slverr, the test of
m46, moved to the small build in the CI list.

m13 is proved by elaboration in place of the signal-by-signal match, at a
twentieth of its CPU time. Its compare feeds only a bound checker, so
amu_cfg drops it and elaborates as the design in both shipped builds. The
waived row m33 is left to ``make test-full``.

``dv/mutants/run.sh -j 2 --joined --no-waived``, the planted-fault part
of ``make test``, took 1,142 CPU-seconds on the test column of release 1.2,
on a machine shared with other work. In the two-core run of ``.ci/run`` on
the tree that carries the cheaper tests above it took 520 CPU-seconds, 63
rows (56 killed, 7 proved), inside its share of 12 CPU-minutes. With the
rows on CI lines as above, ``dv/mutants/run.sh -j 4 --joined --no-waived``
on six cores of a machine loaded with other work took 814 CPU-seconds for
the same 63 rows (56 killed, 7 proved). In the two-core run of ``.ci/run``
on an otherwise idle machine the rows took 432 CPU-seconds in all, 56
killed and 7 proved, inside the share of 12 CPU-minutes.

The accuracy test writes its dump to ``build/test/top/<build>/``. On a
clean tree the folder was missing, the test failed at cycle 0 and m20 read
as killed without its fault being seen. ``run.sh`` makes the folder before
it runs a test, because sum_accuracy writes its dump there as well, and a
row may name it or the whole bench.

The table holds 71 rows. m31, on the end of amu_eg_table's clearing
sweep, left it when that line was rewritten. Seven are proved equivalent in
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
host. ``make reconfig-long`` runs it with 500 commits and the table upsets.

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

top/commit_in_flight, top/bank_switch_second, top/host_slverr,
top/spy_burst_meet and top/sum_met_overflow reach points that no earlier
test reached. The first four keep every tower at zero, so their frames
carry no jets, clusters or sums.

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
