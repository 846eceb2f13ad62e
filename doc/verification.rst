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
     - link transmitters with skew, faults and drop-outs, timing receiver, AXI4-Lite host, global-trigger sink, latency, throughput, commits, resync, reset, e/γ edges (wrap, hadronic code, thresholds, isolation, ET bins, η edges, saturation, bank switch), sum limits (saturation, overflow, ranges, HT threshold, bank switch), and the debug plane (below)
   * - lnk
     - amu_lnk
     - link-state and event-count reference
     - lock, skew 0 to 16, every link fault, recovery after 16 frames, vote and reload, resync, WINDOW changes, registers
   * - cfg
     - amu_cfg
     - register and commit reference with fake units
     - every register and SLVERR case, read barrier, each refusal, tie sweep, drain, resync, timing and orbit checks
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
     - calibration, the 1.25-slope jet example, the six-tower plateau, recovery and reload, the e/γ plateau across the wrap, trig table entries, cancelling vectors, missing ET against real arithmetic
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

Line and branch coverage in Verilator, a run of every bench that counts the
cover points (see Cover points for the trial), gate level simulation and
formal proofs in CI.
