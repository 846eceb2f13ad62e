# Amudarya-L1Calo

Amudarya-L1Calo is a time-multiplexed level-1 calorimeter trigger processor
in Verilog-2005. It takes one event per slot on 36 input links, finds jets,
e/γ clusters and energy sums over a 72-column tower grid, and sends one frame
per event on four output links at a constant latency. Every run-time
parameter is held in two configuration banks, and every frame names the bank
its event ran under.

```
 lnk_data_i ─► amu_lnk ─► amu_cal ─┬─► amu_lbf ─┬─► amu_jet ─► amu_pus ─┬─► amu_srt ────────┐
  36 × 32      deskew,    tower    │   15-row   │   9×9 sums,  pile-up,  │   jet top-N       │
               lock,      calib-   │   window   │   seed rule  jet cal.  │                   ▼
               CRC,       ration   │            └─► amu_eg ──► amu_srt ──┼───────────────► amu_ofm ─► ofm_data_o
               masking             │                3×3 seeds, e/γ top-N │   ┌──────────► header,    4 × 64
                 │  raw rows       └──────────────► amu_sum ◄────────────┘   │ sum words  payload,
                 │                                  ET, HT, missing ET/HT ───┘            CRC-32
                 ▼                                  by CORDIC                              │
 s_axil_* ─► amu_dbg_access ─► amu_cfg: CSR decode, banks, commit check, tag point, timing ◄┘ retire
 jtag_*  ──► TAP, JTAG bridge   │  config bus to lnk, cal, pus, eg, dbg
 tmg_*   ──────────────────────►│
 s_axi_* ─► amu_dbg: cross-trigger matrix, trigger ports, interrupt, input and frame spies ◄─ rows, frames
 xtrig_* ◄─►
```

## Features

- Two builds from one source: large (56 rows, 90-cycle slot, top-12 lists)
  and small (24 rows, 40-cycle slot, top-6 lists), chosen by the file list
  (`rtl/amu_large.f`, `rtl/amu_small.f`).
- Per-link CRC-32 check, deskew of up to 16 cycles, lock and alignment to the
  slot, masking at event boundaries and recovery after 16 good frames.
- The event number is the chip's own count, loaded by majority vote of the
  links and reloaded when the links agree on another sequence.
- Eight-segment tower calibration per η ring with eight fraction bits carried
  through the jet, cluster and energy sums, banked tower masks.
- 9×9 jet sums at every position, a tie rule that gives one seed per plateau
  across the φ wrap, pile-up subtraction from the three lowest strips, and
  eight-segment jet calibration per ring.
- e/γ clusters on 3×3 local maxima with a hadronic-fraction veto and a banked
  7×7 isolation table indexed by η and ET.
- Scalar ET and HT, and missing ET and HT from generated cosine and sine
  tables with magnitude and phase (144 bins) by a pipelined CORDIC. Every sum
  saturates and flags its overflow, which also sets the saturation bit of
  the frame's CRC word.
- Streaming top-N of jets and of e/γ clusters by rank selection and rank
  merge.
- Hitless bank switching: the host fills the shadow bank over AXI4-Lite,
  writes its CRC and commits it for a named event. The commit is refused
  with a status code if the CRC differs, a write is pending, a commit is in
  progress or the event has already entered.
- Resync drops the events whose frame has not begun and restarts at the next
  orbit marker, keeping an armed commit.
- An orbit marker that moves the slot phase cuts the event in progress at
  the marker: its later rows read as zero, its frame is sent on time with a
  rows cut flag and counted in ROWS_CUT, and the slot that begins at the
  marker uses up one event number without an event.
- Debug plane after the pattern of the debug block in "DTP debug and
  cross-trigger overview" (sections 1 to 3): an IEEE 1149.1 TAP with a
  JTAG-to-AXI4-Lite bridge that reaches the host's register window through a
  round-robin arbiter, gated by a synchronized debug-disable input; an 8 × 8
  cross-trigger matrix joining link errors, commits, saturation and accepts
  to spy freeze, counter snapshot, the interrupt and four trigger ports in
  wire-OR or point-to-point signalling; input and frame spies of the last 32
  events, read over a 64-bit AXI4 port.

The ports and registers are specified in [doc/interface.rst](doc/interface.rst),
the unit interfaces in [doc/microarchitecture.rst](doc/microarchitecture.rst),
the verification plan in [doc/verification.rst](doc/verification.rst) and the
review findings in [doc/design_review.rst](doc/design_review.rst). The C
register header is [sw/amu_regs.h](sw/amu_regs.h).

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both builds, `test` runs every
testbench in `dv/tb/` on both builds with assertions on and fixed seeds, each
top-level and unit test also from a random initial state of the design, and
the planted faults of the units whose tests pass. `elab` checks the whole design in
synthesis for latches, loops and undriven or multiply driven nets.
`make test BENCH=<bench>` runs one bench. The team tools behind these
targets, their versions and the testbench conventions are described in
[tools/README.rst](tools/README.rst).

Other targets:

| Target | What it does |
|---|---|
| `make reconfig-long` | 500 commits at random times under traffic with link faults and the debug plane active, both builds |
| `make accuracy` | jets, missing ET and missing HT of top-level runs against a double-precision NumPy model |
| `make synth` | synthesis of the whole of amu_top at 400 MHz at the ASAP7 slow corner, `BUILD=large` or `small` |
| `make synth-unit UNIT=<module>` | synthesis of one module at 400 MHz at the ASAP7 slow corner |
| `make mutants` | every planted fault of `dv/mutants/mutants.tsv` against its tests |
| `make formal` | bounded and inductive proofs of the sorter, the commit logic and the debug access path at small sizes |
| `make test-verilator` | every bench built and run in Verilator, the base for coverage |

## Measured results

The targets are those of the requirements.

| Figure | Target | Large | Small | Measured by |
|---|---|---|---|---|
| Latency from the latest allowed trailer arrival | at most 48 cycles, constant | 42 | 42 | `make test` (top/latency) |
| Latency from the actual last input word, links at the earliest arrival | at most 64 cycles, constant | 58 | 58 | `make test` (top/latency) |
| Throughput at full link occupancy | one event per slot | one frame per slot | one frame per slot | `make test` (top/throughput) |
| Commits at random times under traffic with link faults | 500, every frame bit-exact with the model | 500 commits (354 switched, 105 too late, 41 CRC mismatch), 24,859 frames, no error | 500 commits (326, 110, 64), 28,596 frames, no error | `make reconfig-long` |
| Calibrated jet ET against a double-precision model | within 1 LSB | 7,245 jets, largest error 0.50 LSB | 3,747 jets, largest error 0.50 LSB | `make accuracy` |
| Missing ET magnitude | within 2 LSB or 0.5% | 1,283 events, largest error 0.51 LSB, 0.12% | 1,283 events, largest error 0.50 LSB, 0.12% | `make accuracy` |
| Missing HT magnitude | within 2 LSB or 0.5% | 1,002 events, largest error 0.50 LSB, 0.11% | 1,090 events, largest error 0.50 LSB, 0.10% | `make accuracy` |
| Missing ET and HT phase, magnitude at least 4 LSB | within one of 144 bins | at most 1 bin (26 events below 4 LSB not counted) | at most 1 bin (20 events below 4 LSB not counted) | `make accuracy` |
| Planted faults | 30 killed or proved equivalent, at most two waived | 45 rows: 40 killed by their tests, 3 proved equivalent, 2 waived (argued, not proved) | not run (the faults run on the large build) | `make mutants` |

The planted faults are the 29 rows of the first draw that still find their
line (one left the table when its line was rewritten) and 16 rows drawn on
the e/γ finder, the sums and the debug plane. The two waivers are in
`dv/mutants/waived` with their reasons.

The relative errors of missing ET and HT are taken over magnitudes of at
least 400 LSB. The 500-commit runs have the debugger, the spy-port master
and the remote trigger ports active beside the host (1,294 bridge accesses
and 295 spy entries checked in the large build, 740 and 174 in the small).

The commit proofs of `make formal` pass at the longer check of the e/γ
table. The sorter proofs, whose RTL is unchanged, passed before and were not
rerun. The sorter is proved at 4 slots with top 2 and top
3, bounded at 31 cycles (two whole events) and at 24 cycles with any legal
schedule. The commit and tag logic (amu_cfg_commit alone) is proved by
k-induction, with the CRC verdict left free and the port timing of the host
side assumed. The properties, depths and assumptions are listed in
[dv/formal/README.rst](dv/formal/README.rst).

Whole-design synthesis at 400 MHz (2,500 ps) with the ASAP7 RVT cells of the
slow corner, ideal clocks, and a setup uncertainty of 250 ps in the
constraints (`syn/amu_top.sdc`), so a slack of zero keeps 250 ps for layout.
Measured by `make synth BUILD=large`. Nothing has been placed or routed.

| Run | Cells (registers) | Worst setup slack, core clock | Worst setup slack, TCK |
|---|---|---|---|
| main path only, as it stood before the e/γ finder, sums and debug plane | 494,544 (118,309) | −47 ps in amu_pus | no path |
| the same after the amu_pus and amu_lnk fixes | 448,242 (103,026) | +120 ps in amu_ofm | no path |
| whole design with e/γ, sums and debug plane | 684,869 (148,851) | −324 ps in amu_sum, every other unit positive (amu_eg +151, amu_dbg +391) | +3,900 ps |

Unit synthesis of the new units, large build, `make synth-unit` (ideal
clocks, no uncertainty, port delays of 500 ps):

| Unit | Cells | Worst setup slack (ps) |
|---|---|---|
| amu_eg | 104,194 | 574 |
| amu_srt (36 slots, top 12) | 47,083 | 960 |
| amu_sum | 81,373 | −29 |
| amu_dbg | 19,559 | 560 |
| amu_dbg_access | 1,182 | 1,440 (TCK untimed in the unit constraints) |

## Known issues

- amu_sum misses 400 MHz. Its tower and jet product parts and its two-step
  CORDIC stages fail by 324 ps in whole-design synthesis (74 ps beyond the
  clock before the 250 ps uncertainty) and by 29 ps in unit synthesis. Two
  rounds of restructuring moved the failure without closing it.
- The latency figures above are those of the tree with SUM_DLY = 13. The
  frame start follows the jet list, and the sums bound only the last payload
  word, so the fixed latency is 29 + SUM_DLY cycles in both builds while
  SUM_DLY is at least 11 (47 of 48 at SUM_DLY = 18).
- top/latency and every top-level test that checks a frame report errors in
  the missing ET and missing HT words (one LSB of the magnitude) and the CRC
  word, because the reference model takes ten vectoring steps and amu_sum
  still takes twelve. The frame fields outside the sum words match.
- The handshake payload of the JTAG bridge crosses between the core clock and
  TCK untimed, because the two clocks are asynchronous groups in the
  constraints. Its delay must be checked after layout against two core
  cycles.
- The TCK domain has no reset of its own but TRST. TRST must be pulsed after
  power-up, with TMS high over the two TCK edges that release it.
- Under a WINDOW below 16, the window of the slot that begins at a marker
  that moves the phase can only open at the marker. A link whose
  start-of-frame word for that slot arrives before the marker's cycle is
  not seen in that slot, so it neither votes nor locks there, while the
  reference model reads it from the link history.
- top/resync_then_phase_marker_overlap, large build (expected to fail): a
  resync and a marker that moves the phase in one cycle, at tag + 8 of an
  event, make every link fail the check of that event's frame, which the
  transmitters ended at the marker. The links are then unmasked one event
  later than the reference model predicts.
- The host port takes a posted write about every four cycles, not one per
  cycle. The arbiter in front of it adds no delay of its own.
- jet/jet_plateau_claim (expected to fail): the requirement that a plateau
  gives exactly one jet holds only for plateaus whose towers are all within
  four rows and four columns of each other. A wider plateau inside one 9 × 9
  window can give two seeds, and the specification says so.
- `make formal` is not part of CI. The commit proofs leave the CRC verdict
  free and assume the host side's port timing, and the sorter proofs are
  bounded at small sizes.
- With a random start the simulator resets the flops only at the first
  clock edge, because a reset asserted from time zero gives it no edge. The
  checks of readies and TDO in reset therefore start at the second edge.
  Verilator runs the benches from a fixed start only.
- The precedence of BUSY over WRITE_PENDING is covered only by the formal
  proof, because the two conditions cannot hold together from the host port.
- Every top-level test fails on this tree on the energy-sum words of the
  frames, so `dv/mutants/run.sh` counts every top-level row as killed. For
  the rows on the JTAG bridge and the arbiter (m47 to m54) the logs were
  read: m47, m49, m50, m52 and m53 show their own failures. m48, m51 and
  m54 are caught by top/jtag_busy_passes, top/jtag_late_core_reset and
  top/jtag_host_w_apart (`dv/mutants/run.sh m48 m51 m54`, large build).
  Their logs show a bridge write that never lands (m48, m51) and the write
  channel given to both masters, which ends in the cycle watchdog (m54).
- top/jtag_late_core_reset: a core reset short enough that the TCK domain
  sees it only after the core side has taken the next bridge write ends
  that write FAILED, but the write is still performed once the host frees
  the write channel (every round of the test). The status codes give FAILED
  after a core reset as refused, so the test accepts the write performed
  once or not at all and checks the outcome of the write after it.
- The JTAG bridge crossing is checked to a depth of one access from
  power-up, and the agreement of both sides after a reset of either one is
  not proved within a bound (`dv/formal/README.rst`).
- Not run yet: coverage, place and route, hold timing, equivalence of
  netlists, gate-level simulation, and `make synth` of the small build with
  every unit.
