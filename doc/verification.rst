Verification plan
=================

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
     - reference model, zlib through DPI-C
     - link transmitters with skew, faults and drop-outs, timing receiver, orbit markers that move the phase (cuts, two markers in one frame, a resync in the marker's cycle, the window of slot 0 under WINDOW 12 with transmitters that lead by up to 16 cycles), AXI4-Lite host, global-trigger sink, latency, throughput, commits (with writes in the cycle the drain ends), resync, reset, e/γ edges (wrap, hadronic code, thresholds, isolation, ET bins, η edges, saturation, bank switch), sum limits (saturation, overflow, ranges, HT threshold, bank switch, an overflow without a saturated tower across a bank switch), and the debug plane (below)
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
   * - srt
     - amu_srt at 18 and 36 slots
     - plain sort of all candidates
     - ties, empty and full rows, ET 0 dropped, 14-cycle gaps, reset in an event
   * - sum
     - amu_sum
     - sum functions of the reference model
     - both sides of every phase-bin edge, axes, tiny and full-scale vectors, each overflow flag and its boundary, all towers and jets at the maximum, ring ranges and HT threshold at their limits, bank switch at 14-cycle gaps, random events
   * - model
     - the reference model alone
     - worked examples from the specification
     - calibration, the 1.25-slope jet example, the six-tower plateau, recovery and reload, the e/γ plateau across the wrap, trig table entries, cancelling vectors, missing ET against real arithmetic, the saturation bit of the CRC word, an event cut by a marker that moves the phase (marker in the tag cycle, the last-row cycle and the trailer cycle), slot 0 after such a marker, the first marker after the sweep and the restart marker after a resync
   * - common_tb
     - CRC and RAM wrappers, synchronizers
     - zlib and plain arrays
     - both RAM mappings, both CRC widths

Acceptance figures
------------------

* Latency and its constancy are measured in top/latency on every frame, from
  the latest allowed trailer arrival and, with every link at the earliest
  arrival, from the actual last input word.
* Reconfiguration is measured by top/reconfig, with 3 commits in CI and 500
  in ``make reconfig-long``. Faults are injected on the links throughout, and
  the sink reports any frame lost, duplicated or shifted.
* Jet and sum accuracy are measured by ``make accuracy``, which reads the
  dumps of top/accuracy and top/sum_accuracy into a NumPy model in double
  precision. The model calibrates the towers, finds every jet by the seed
  rule and forms the sums with exact cosines and sines, independently of
  the bit-exact reference. It checks every non-saturated listed jet (within
  1 LSB), ET and HT exactly, and missing ET and missing HT against the
  acceptance figures (magnitude within 2 LSB or 0.5 %, phase within one of
  144 bins where the double-precision magnitude is at least 4 LSB, and
  magnitude 0 with bin 0 for a vector that cancels exactly).
* top/sum_accuracy places directed events among random ones: a single
  column on every odd bin edge, equal neighbours on every even edge and on
  the four axes, neighbours one LSB apart, small and cancelling vectors, and
  full-scale vectors past the 0xFFFF limit, for the towers and for the
  jets.

Random start
------------

Every test of the top-level and unit benches also runs from a random start
(the ``_random_start`` lines of each ``tests`` file, with the test's own
seed). The device under test and everything below it, RAM models included,
starts from random two-state values, while the bench stays in four states.
The model bench has no design and no such run.

``make test`` runs the random-start lines marked ``sample``, two or three a
unit bench and nine of the top-level bench: the reset tests
(reset_midtraffic, reset_noclk, reset_midway, jtag_core_reset,
jtag_stopped_reset, jtag_tck_reset, spy_reset, sync_reset), smoke,
startup_solo, reconfig, and
one or two random-traffic tests of each unit. ``make test-random`` runs every
random-start line.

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
``build/coverage/data/``. The list holds eight top-level tests on the large
build, smoke on the small build, and short tests of the cfg, lnk, sum and
common_tb benches on the large build. It was chosen from coverage runs of
every unit test on the large build, 36 of the 58 top-level tests on the
large build and five on the small build, keeping a test where it hit points
that the cheaper tests left. A coverage run takes up to six times the
simulator's CPU time (the JTAG tests), and each top-level build took 8 to 10
CPU-minutes on a loaded machine, so the list is kept short.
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
instance in either build hit it. The line figure is the share of line points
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
  203, amu_dbg_tap.v line 132, amu_lnk.v line 182, amu_lnk_rx.v line 333:
  single branches that no test of the list takes.

None of them is excluded, because none was shown unreachable.

Planted faults
--------------

Thirty one-line faults were drawn across the units by
``dv/mutants/draw.sh``. Each is run against its unit's bench (the top bench
for units without one), and a survivor needs a new test or a proof of
equivalence (``dv/mutants/prove.sh``).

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

   * - Covergroup
     - What its bins cover
     - Where it is sampled
   * - ``cg_corner``
     - the corner cases of the requirements: an equal-energy plateau at
       φ 71 and 0 with a listed candidate at the wrap, a saturated listed
       seed beside a masked tower that carries ET, a COMMIT named for an
       event already tagged and refused TOO_LATE, a link cut mid-frame in an
       event tagged while a commit was checking or armed, a resync while a
       commit is checking and while one is armed
     - ``tb_top_cover.svh``: sink frames, host monitor, timing inputs
   * - ``cg_commit_status``
     - each outcome read from COMMIT_STATUS: CHECKING, ARMED, SWITCHED,
       WRITE_PENDING, BUSY, TOO_LATE, CRC_MISMATCH
     - ``amu_cover_cfg.sv``: R channel of the amu_cfg host port
   * - ``cg_host_slverr``
     - every SLVERR of the host port: reads outside the map, of a banked
       offset not built and of a debug block gap, writes to each of these,
       a write with a byte strobe clear, to a read-only register, to a
       read-only debug register, to the active view, and a shadow or
       BANK_CRC write while the shadow is locked
     - ``amu_cover_cfg.sv``: B and R channels of the amu_cfg host port
   * - ``cg_bank_switch``
     - consecutive frames on different banks, and a switch between the first
       and second events after a restart
     - sink frames
   * - ``cg_link_return``
     - a link unmasked after 16 masked frames, from its lock and after an
       error
     - sink frames (header word 1)
   * - ``cg_pileup``
     - jets listed in pile-up mode 0 and in mode 1
     - sink frames and the event's bank
   * - ``cg_eg``
     - an isolated and a non-isolated cluster listed, and a seed above the
       cluster threshold vetoed by its hadronic code
     - sink frames; the veto by the reference model's seed rule over the
       event's towers, searched until its first hit
   * - ``cg_sum_overflow``
     - the overflow bit (bit 24) of the ET, HT, missing ET and missing HT
       words
     - sink frames
   * - ``cg_xtrig_route``
     - each input lane acting on each output lane (64 bins)
     - top/xtrig_lanes, at each target it checks
   * - ``cg_xtrig_port``
     - a trigger sent and a trigger received in wire-OR and in
       point-to-point mode
     - the cross-trigger tests, from the remote's counts
   * - ``cg_spy_freeze``
     - each spy frozen by its lane and by SPY_CTRL, and each armed again
       after it was frozen
     - status reads of the host and the bridge
   * - ``cg_tap``
     - IDCODE, DBG_ACCESS, DBG_STATUS, BYPASS and an unassigned code shifted
       into the IR
     - the debugger's IR scans
   * - ``cg_bridge_meet``
     - a host handshake, a core reset, a TCK reset and debug disable rising
       while a bridge access is in progress
     - every cycle, from the debugger's open access
   * - ``cg_spy_slverr``
     - every SLVERR beat of the spy port: a spy not frozen, an entry that
       held no event, a beat after a re-arm in a burst, the gaps after a
       row, beyond the rows, after the record and after the frame words,
       above the frame spy, and a write burst
     - the spy port's R and B channels, with the spy state from the latest
       status read

``dv/coverage/cover_points.txt`` lists every bin, one a line: its name as the
``h`` field of Verilator's coverage data (covergroup, coverpoint or cross,
and bin, joined by dots, such as ``cg_tap.selected.idcode``), then a short
description. Blank lines and lines starting with ``#`` are skipped.
``dv/scripts/cover_points.py MERGED_DAT LIST`` reads a coverage file written
by a Verilator model or merged by ``verilator_coverage``, takes its user and
covergroup points, and prints a line per listed point with its count. It
exits 1 when a listed point is missing or has a count of 0, when either file
cannot be read, or when a line of either cannot be parsed.

top/reset_noclk, top/commit_in_flight, top/bank_switch_second,
top/host_slverr, top/spy_burst_meet and top/sum_met_overflow reach points
that no earlier test reached. The first five keep every tower at zero, so
their frames carry no jets, clusters or sums.

The points were tried in Verilator on the small build, with
``--coverage-user`` added to a copy of ``scripts/run_verilator.py`` and each
run writing its own file (``+verilator+coverage+file+``), and merged by
``verilator_coverage``: top/smoke and 22 more top-level tests (the first
five above, plateau_wrap, saturated_masked, commit_link_drop, resync_commit,
resync_high_number, sum_overflow, the three ``xtrig_*`` and five ``spy_*``
tests, jtag_tap, jtag_tck_reset, jtag_disable and jtag_core_reset) and
cfg/registers, cfg/slverr and cfg/commit_refusals. The script found 127 of
the 130 points. The overflow of missing ET was not reached, and
top/sum_met_overflow was written for it after the trial. The bridge meeting
a core reset was missed because the bench cleared the open access on the
reset, which is now fixed, and the meeting with a host access is made by
top/jtag_host_mix, which was not run to its end. The trial ran with the
reference model as it was before the sum reduction took ten vectoring steps,
because the sum RTL of this tree still takes twelve and frames with nonzero
missing ET or HT then differ from the model. A model built with Verilator
writes no coverage file when a test ends in ``$fatal``, so a failing test
adds no counts, and a run that does not name its file writes
``coverage.dat`` in the working folder, where the next run overwrites it.

Some points are narrower than their names suggest.

* WRITE_PENDING is reached only in the configuration bench, because the
  reference model of the top-level bench does not predict that refusal.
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

Not yet run
-----------

Gate level simulation.
