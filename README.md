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
- A layout build (8 columns, 4 links, 20 rows, `rtl/amu_layout.f`) for
  unit layout and equivalence runs only, never simulated.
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
make lint test elab coverage formal
```

- `lint` runs Verilator `-Wall` and slang on both builds, and reads every
  bench top in Verilator.
- `test` runs every testbench in `dv/tb/` on both builds with assertions on
  and fixed seeds, the random-start lines marked `sample` (the reset tests,
  smoke, startup_solo, reconfig and two or three a unit bench), and the
  planted faults of the units listed in `dv/mutants/joined`.
- `elab` checks the whole design in synthesis for latches, loops and
  undriven or multiply driven nets.
- `coverage` runs the tests of `dv/coverage/runs` in Verilator, merges both
  builds, and fails below 90 % of the lines or branches of `rtl/` in total,
  when a file of `rtl/` is missing from the report, or when a cover point of
  `dv/coverage/cover_points.txt` is not hit.
- `formal` runs every SymbiYosys task of `FORMAL_JOBS` in parallel. An
  undecided or timed-out proof fails it.

`make test BENCH=<bench>` runs one bench. The team tools behind these
targets, their versions and the testbench conventions are described in
[tools/README.rst](tools/README.rst).

Other targets, outside CI:

| Target | What it does |
|---|---|
| `make test-random` | every random-start line of every bench |
| `make reconfig-long` | 500 commits at random times under traffic with link faults and the debug plane active, both builds |
| `make accuracy` | jets, missing ET and missing HT of top-level runs against a double-precision NumPy model |
| `make synth` | synthesis of the whole of amu_top at 400 MHz at the ASAP7 slow corner, `BUILD=large` or `small` |
| `make synth-unit UNIT=<module>` | synthesis of one module at 400 MHz at the ASAP7 slow corner |
| `make mutants` | every planted fault of `dv/mutants/mutants.tsv` against its tests |
| `make test-verilator` | every bench built and run in Verilator |

## Measured results

The targets are those of the requirements.

| Figure | Target | Large | Small | Measured by |
|---|---|---|---|---|
| Latency from the latest allowed trailer arrival | at most 48 cycles, constant | 47 | 47 | `make test` (top/latency) |
| Latency from the actual last input word, links at the earliest arrival | at most 64 cycles, constant | 63 | 63 | `make test` (top/latency) |
| Throughput at full link occupancy | one event per slot | one frame per slot | one frame per slot | `make test` (top/throughput) |
| Commits at random times under traffic with link faults | 500, every frame bit-exact with the model | 500 commits (354 switched, 105 too late, 41 CRC mismatch), 24,863 frames, no error | 500 commits (326, 110, 64), 28,608 frames, no error | `make reconfig-long` |
| Calibrated jet ET against a double-precision model | within 1 LSB | 6,996 jets, largest error 0.50 LSB | 3,667 jets, largest error 0.50 LSB | `make accuracy` |
| Missing ET magnitude | within 2 LSB or 0.5% | 1,280 events, largest error 0.53 LSB, 0.12% | 1,282 events, largest error 0.52 LSB, 0.12% | `make accuracy` |
| Missing HT magnitude | within 2 LSB or 0.5% | 995 events, largest error 0.57 LSB, 0.10% | 1,127 events, largest error 0.56 LSB, 0.10% | `make accuracy` |
| Missing ET and HT phase, magnitude at least 4 LSB | within one of 144 bins | at most 1 bin (19 events below 4 LSB not counted) | at most 1 bin (35 events below 4 LSB not counted) | `make accuracy` |
| Line and branch coverage of `rtl/` | 90 % each | 97.0 % of lines (651 of 671), 97.8 % of branches (862 of 881), both builds merged, 37 points excluded with their reasons | | `make coverage` |
| Cover points of the test plan | every point hit | 130 of 130 hit | | `make coverage` |
| Planted faults | 30 killed or proved equivalent, at most two waived | 51 rows: 47 killed by their tests, 3 proved equivalent, 1 waived (argued, not proved) | not run (the faults run on the large build) | `make test` (`dv/mutants/run.sh --joined`) |
| Formal proofs | every job proved or passed at its stated depth | 16 tasks pass: 6 proved by k-induction, 8 bounded checks at their stated depths, 2 cover runs reached | | `make formal` |
| CI run (`.ci/run`) | about 30 minutes on 8 cores, well inside 120 on 2 | 47 minutes on six of the eight cores (one test then failing, since listed, so the planted faults did not run in it). On two cores lint, test and elab took 60 minutes, and the run was stopped in coverage (Known issues) | | `.ci/run` |

The relative errors of missing ET and HT are taken over magnitudes of at
least 400 LSB. The 500-commit runs have the debugger, the spy-port master
and the remote trigger ports active beside the host (1,292 bridge accesses
and 299 spy entries checked in the large build, 738 and 175 in the small).

The planted faults are the rows of `dv/mutants/mutants.tsv`: the first draw
across the units, later draws on the e/γ finder, the sums, the debug plane
and the JTAG bridge handshake and host-port arbiter. Rows whose line was
rewritten have left the table. The waiver is in `dv/mutants/waived` with its
reason, and the rows proved equal in `dv/mutants/equivalent`.

The proofs cover the sorter, the commit and tag logic, the framer's record
queue, the control of a spy buffer with the spy port, the host-port arbiter
and the JTAG bridge crossing, each at small sizes. Every proof property is
also a concurrent assertion in its unit's bound checker, run by `make
test`. The properties, depths and assumptions are listed in
[dv/formal/README.rst](dv/formal/README.rst).

Whole-design synthesis at 400 MHz (2,500 ps) with the ASAP7 RVT cells of the
slow corner, ideal clocks, and a setup uncertainty of 250 ps in the
constraints (`syn/amu_top.sdc`), so a slack of zero keeps 250 ps for layout.
The constraints time the JTAG bridge payload between TCK and the core clock
against one core period and cut only the paths into the crossing
synchronizers. The slack columns are those of the timing report, which
takes wires by fan-out alone. The last column is the tool's estimate of the
layout (wires, clock tree, port buffers). Nothing has been placed or
routed.

| Run | Cells (registers) | Worst setup slack, core clock | Worst setup slack, TCK | Layout estimate, core clock | Measured by |
|---|---|---|---|---|---|
| whole design, sums before the ten-step rework, TCK and core as unrelated groups | 684,869 (148,851) | −324 ps in amu_sum, every other unit positive | +3,900 ps (no path between the clocks) | not recorded | `make synth BUILD=large` |
| whole design, sums one carry chain a stage, frame free of the sums | 693,848 (152,229) | −342 ps in amu_sum (jet products), every other unit positive (lowest amu_ofm +76, amu_jet +85) | +2,290 ps, payload timed | missed by 22 ps | `make synth BUILD=large` |
| the same, small build | 663,439 (146,008) | −249 ps in amu_sum (jet products) | +2,288 ps, payload timed | met, 49 ps to spare | `make synth BUILD=small` |

Unit synthesis of amu_sum, large build, `make synth-unit UNIT=amu_sum`
(ideal clocks, no uncertainty, port delays of 500 ps):

| amu_sum | Cells | Registers | Worst setup slack | Layout estimate |
|---|---|---|---|---|
| two CORDIC steps a stage, twelve steps | 81,373 | 9,094 | −29 ps | met, 42 ps to spare |
| one step a stage, ten steps, split sums | 85,984 | 12,460 | −138 ps | missed by 2 ps |

## Known issues

- amu_sum misses 400 MHz. Its stages were split to one carry chain each
  (one CORDIC step a stage, ten steps, jet-row and column-group sums over two
  stages), but the jet products (16 × 25 bits in one stage) still fail by
  342 ps in whole-design synthesis of the large build (92 ps beyond the
  clock before the 250 ps uncertainty) and 249 ps in the small build, and by
  138 ps in unit synthesis, where the design before the rework failed by
  324 ps and 29 ps. Two rounds of restructuring in this rework did not close
  it. Synthesis sizes each stage down until its own layout estimate just
  meets the clock, so shorter stages turned into area rather than slack; by
  that estimate the large build misses by 22 ps and the small build meets
  the clock.
- The latency keeps one cycle of margin to each limit (47 of 48 and 63 of
  64 in both builds). The frame start follows the jet list, the sums bound
  only the last payload word, and the fixed latency is 29 + SUM_DLY with
  SUM_DLY = 18.
- A bridge write that the TCK side ends FAILED because it still sees a short
  core reset through its synchronizer can be performed by the core side,
  which had already left reset when the request rose (top/jtag_late_core_reset
  accepts it performed once or not at all). The specification says an access
  ended by a core reset is never performed after the reset.
- The TCK domain has no reset of its own but TRST. TRST must be pulsed after
  power-up, with TMS high over the two TCK edges that release it. A core
  reset shorter than a TCK period can be missed by the TCK side.
- Under a WINDOW below 16, the window of the slot that begins at a marker
  that moves the phase can only open at the marker. A link whose
  start-of-frame word for that slot arrives before the marker's cycle is
  not seen in that slot, so it neither votes nor locks there, while the
  reference model reads it from the link history. The bench does not
  exercise this.
- top/resync_then_phase_marker_overlap, large build (expected to fail): a
  resync and a marker that moves the phase in one cycle, at tag + 8 of an
  event, make every link fail the check of that event's frame, which the
  transmitters ended at the marker. The links are then unmasked one event
  later than the reference model predicts. The specification does not yet
  say where the link checks of a dropped frame end at such a marker.
- Two markers that move the phase within one frame are not specified or
  tested. The second one restarts the cut of the first.
- cfg/drain, small build, fixed and random start (expected to fail): a
  BANK_CRC write that meets the last retire of the old bank, as that retire
  unlocks the shadow, is refused by the design and accepted by the
  configuration bench's reference. The specification takes the refusal
  conditions of a commit in the cycle of acceptance but does not say in
  which cycle the lock of a shadow write is taken. The case appeared when
  the bench's random stream changed with the new retire input.
- The host port takes a posted write about every four cycles, not one per
  cycle. The arbiter in front of it adds no delay of its own.
- jet/jet_plateau_claim (expected to fail): the requirement that a plateau
  gives exactly one jet holds only for plateaus whose towers are all within
  four rows and four columns of each other. A wider plateau inside one 9 × 9
  window can give two seeds, and the specification says so.
- The JTAG bridge crossing is checked to a depth of one access from
  power-up (48 steps), not proved for all depths, and the agreement of both
  sides within a bound after a reset of either one is not proved
  (`dv/formal/README.rst`). The sorter proofs are bounded, and the commit
  proofs leave the CRC verdict free.
- From a random start, a reset synchronizer output drawn at its asserted
  value gives the simulator no edge, so the flops behind it take their reset
  value only at the first clock edge. The random-start lines therefore check
  readies and TDO in reset one edge later than the four-state runs.
  Verilator runs the benches from a fixed start only.
- The reference model has no WRITE_PENDING refusal, so that outcome is
  predicted and covered only in the configuration-unit bench. The
  precedence of BUSY over WRITE_PENDING is covered only by the formal proof,
  because the two conditions cannot hold together from the host port.
- CI on two cores has not been measured to the end. On two of this
  machine's cores (JOBS 2), lint, test and elab took 60 minutes, partly
  beside other work, and coverage (about 60 CPU-minutes, most of it in the
  Verilator builds and the top-level tests that reach the cover points),
  formal (about 9 CPU-minutes) and the planted faults remain, so the whole
  run would come close to the 120-minute limit there. The random-start
  sample is already small, so the next cut has to come from the coverage
  runs or from the planted-fault runs.
- The coverage holes left are the bank re-read of a ring word when a host
  write meets an event in amu_cal and amu_pus, requests of the JTAG bridge
  that meet debug disable or a core reset while waiting on the other
  domain, two default arms and a few single branches. None is excluded.
- Not run: place and route, hold timing, equivalence of netlists and
  gate-level simulation.
