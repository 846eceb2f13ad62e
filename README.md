# Amudarya-L1Calo

Amudarya-L1Calo is a time-multiplexed level-1 calorimeter trigger processor
in Verilog-2005. It takes one event per slot on 36 input links, finds jets
over a 72-column tower grid, and sends one frame per event on four output
links at a constant latency. Every run-time parameter is held in two
configuration banks, and every frame names the bank its event ran under.

```
 lnk_data_i ─► amu_lnk ─► amu_cal ─► amu_lbf ─► amu_jet ─► amu_pus ─► amu_srt ─► amu_ofm ─► ofm_data_o
  36 × 32      deskew,    tower      15-row     9×9 sums,  pile-up,   top-N      header,     4 × 64
               lock,      calib-     window     seed rule, jet calib- by rank    payload,
               CRC,       ration                strips     ration                CRC-32
               masking        ▲                                ▲                    │
                   │          │ banked tables                  │                    │ retire
                   ▼          │                                │                    ▼
 s_axil_* ───────► amu_cfg: host port, CSR decode, banks, commit check, tag point, drain, timing
 tmg_*     ───────►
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
  through the jet sums, banked tower masks.
- 9×9 jet sums at every position, a tie rule that gives one seed per plateau
  across the φ wrap, pile-up subtraction from the three lowest strips, and
  eight-segment jet calibration per ring.
- Streaming top-N by rank selection and rank merge, a fixed eight cycles
  after the last row.
- Hitless bank switching: the host fills the shadow bank over AXI4-Lite,
  writes its CRC and commits it for a named event. The commit is refused
  with a status code if the CRC differs, a write is pending, a commit is in
  progress or the event has already entered.
- Resync drops the events whose frame has not begun and restarts at the next
  orbit marker, keeping an armed commit.

The ports and registers are specified in [doc/interface.rst](doc/interface.rst),
the unit interfaces in [doc/microarchitecture.rst](doc/microarchitecture.rst)
and the review findings in [doc/design_review.rst](doc/design_review.rst).
The C register header is [sw/amu_regs.h](sw/amu_regs.h).

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both builds, `test` runs every
testbench in `dv/tb/` on both builds with assertions on and fixed seeds, and
`elab` checks the whole design in synthesis for latches, loops and undriven
or multiply driven nets. `make test BENCH=<bench>` runs one bench. The team
tools behind these targets, their versions and the testbench conventions are
described in [tools/README.rst](tools/README.rst).

Other targets:

| Target | What it does |
|---|---|
| `make reconfig-long` | 500 commits at random times under traffic with link faults, both builds |
| `make synth-unit UNIT=<module>` | synthesis of one module at 400 MHz at the ASAP7 slow corner |
| `make accuracy` | calibrated jet ET of a top-level run against a double-precision NumPy model |
| `make mutants` | every planted fault of `dv/mutants/mutants.tsv` against its bench |
| `make formal` | bounded and inductive proofs of the sorter and the commit logic at small sizes (about eight minutes) |

## Measured results

The figures below were measured on this tree. The targets are those of the
requirements.

| Figure | Target | Large | Small | Measured by |
|---|---|---|---|---|
| Latency from the latest allowed trailer arrival | at most 48 cycles, constant | 39 | 37 | `make test` (top/latency) |
| Latency from the actual last input word, links at the earliest arrival | at most 64 cycles, constant | 55 | 53 | `make test` (top/latency) |
| Throughput at full link occupancy | one event per slot | one frame per slot, 139 slots | one frame per slot, 138 slots | `make test` (top/throughput) |
| Commits at random times under traffic with link faults | 500, every frame bit-exact with the model | 500 commits (334 switched, 104 too late, 62 CRC mismatch), 16,526 frames, no error | 500 commits (335, 107, 58), 20,342 frames, no error | `make reconfig-long` |
| Same, short run in CI | | 3 commits | 3 commits | `make test` (top/reconfig) |
| Calibrated jet ET against a double-precision model | within 1 LSB | 2,759 jets, largest error 0.50 LSB | 1,412 jets, largest error 0.50 LSB | `make accuracy` |
| Planted faults | 30 killed or proved equivalent | 27 killed by their benches, 3 proved equivalent | not run (the faults are drawn on shared RTL and run on the large build) | `make mutants` |

`make formal` passes. The sorter is proved at 4 slots with top 2 and top 3,
bounded at 31 cycles (two whole events) and at 24 cycles with any legal
schedule. The commit and tag logic (amu_cfg_commit alone) is proved by
k-induction, with the CRC verdict left free and the port timing of the host
side assumed. The properties, depths and assumptions are listed in
[dv/formal/README.rst](dv/formal/README.rst).

Unit synthesis at 400 MHz (2,500 ps) with the ASAP7 RVT cells of the slow
corner, large build, measured by `make synth-unit UNIT=<module>`. These are
synthesis figures with ideal clocks and port delays of 500 ps. Nothing has
been placed or routed, and the whole design has not been synthesized in one
piece.

| Unit | Cells | Worst setup slack (ps) |
|---|---|---|
| amu_lnk | 190,043 | 308 |
| amu_cal | 53,746 | 638 |
| amu_lbf | 49,345 | 1,659 |
| amu_jet | 149,792 | 77 |
| amu_pus | 39,407 | 36 |
| amu_srt (18 slots, top 12) | 23,201 | 1,108 |
| amu_ofm | 5,972 | 212 |
| amu_cfg | 7,219 | 350 |

## Known issues

- The e/γ finder (amu_eg) is not built. The e/γ list slots of every frame
  are zero, and the EG_ISO table answers SLVERR.
- The energy sums (amu_sum) are not built. The four sum words of every frame
  are zero, so the missing-ET accuracy target has not been measured.
- The debug plane (amu_dbg) is not built: no TAP or JTAG bridge, no
  cross-trigger matrix or ports, no spy buffers and no interrupt. Its outputs
  are held at the idle values given in the specification, and the spy port
  never accepts a transfer. The counter snapshot works only from the
  SNAPSHOT register.
- jet/jet_plateau_claim (expected to fail): the requirement that a plateau
  gives exactly one jet holds only for plateaus whose towers are all within
  four rows and four columns of each other. A wider plateau inside one 9 × 9
  window can give two seeds, and the specification now says so.
- With a random start state the reset synchronizer can come up already
  asserted. The simulator then applies the asynchronous reset only at the
  first clock edge, and the top-level check of host readies in reset fails at
  that edge. CI does not run the random start state.
- The RAM wrappers' read-enable and pending-write flags have no reset. Each
  is loaded from its inputs on every clock, so it is defined one cycle after
  reset.
- The deskew buffers keep 32 entries per link where 19 are read, about
  38,000 flops of amu_lnk's 49,000.
- Timing is known from unit synthesis only. amu_pus (36 ps) and amu_jet
  (77 ps) have thin margins, and amu_lnk met its layout estimate by 8 ps.
- `make formal` is not part of CI. The commit proofs leave the CRC verdict
  free and assume the host side's port timing, and the sorter proofs are
  bounded at small sizes.
- The precedence of BUSY over WRITE_PENDING is covered only by the formal
  proof, because the two conditions cannot hold together from the host port.
- Not run yet: coverage, place and route, equivalence of netlists, gate-level
  simulation, and synthesis of the whole design.
