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
     - link transmitters with skew, faults and drop-outs, timing receiver, AXI4-Lite host, global-trigger sink, latency, throughput, commits, resync, reset, and the debug plane (below)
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
   * - model
     - the reference model alone
     - worked examples from the specification
     - calibration, the 1.25-slope jet example, the six-tower plateau, recovery and reload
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
* Jet accuracy is measured by ``make accuracy``, which checks every
  non-saturated jet of top/accuracy against a NumPy model in double
  precision.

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

Cases for parts not built
-------------------------

These cases are specified and wait for their units.

* Energy sums: exactly cancelling vectors report bin 0, and the phase check
  applies from 4 LSB of magnitude.

Not yet run
-----------

Line and branch coverage in Verilator, the test plan's cover points, gate
level simulation and formal proofs in CI.
