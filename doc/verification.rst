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

Line and branch coverage in Verilator, the test plan's cover points, gate
level simulation and formal proofs in CI.
