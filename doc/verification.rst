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
     - link transmitters with skew, faults and drop-outs, timing receiver, AXI4-Lite host, global-trigger sink, latency, throughput, commits, resync, reset, e/γ edges (wrap, hadronic code, thresholds, isolation, ET bins, η edges, saturation, bank switch), sum limits (saturation, overflow, ranges, HT threshold, bank switch, an overflow without a saturated tower across a bank switch), and the debug plane (below)
   * - lnk
     - amu_lnk
     - link-state and event-count reference
     - lock, skew 0 to 16, every link fault, recovery after 16 frames, vote and reload, resync, WINDOW changes, registers (the phase never moves here, so the cut flag of the error record is only checked clear, and cuts are covered by the top-level orbit tests)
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
unit bench and eight of the top-level bench: the reset tests
(reset_midtraffic, reset_midway, jtag_core_reset, jtag_stopped_reset,
jtag_tck_reset, spy_reset, sync_reset), smoke, startup_solo, reconfig, and
one or two random-traffic tests of each unit. ``make test-random`` runs every
random-start line.

Every bench asserts its reset from time zero. Such a reset gives the
simulator no edge, so a flop takes its reset value only at the first clock
edge, where the chip's asynchronous reset would act at once. The checks of
reset values start after that edge: the host readies of the top-level bench
from the second edge, the synchronizer outputs of common_tb one time unit
after the first. The synchronizer's asynchronous assertion is checked
between two edges.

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

Not yet run
-----------

Gate level simulation, and ``make coverage`` and ``make formal`` in CI.
