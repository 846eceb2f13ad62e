# Amudarya-L1Calo

Release 1.2.

Amudarya-L1Calo is a time-multiplexed level-1 calorimeter trigger processor
in Verilog-2005. It takes one event per slot on 36 input links, finds jets,
e/γ clusters, hadronic τ candidates, large-radius jets and energy sums over
a 72-column tower grid, and sends one frame per event on four output links at a constant
latency. Every run-time
parameter is held in two configuration banks, and every frame names the bank
its event ran under. The banked tables carry an error-correcting code with a
scrubber.

```
 lnk_data_i ─► amu_lnk ─► amu_cal ─┬─► amu_lbf ─┬─► amu_jet ─► amu_pus ─┬─► amu_srt ─────────────┐
  36 × 32      deskew,    tower    │   15-row   │   9×9 sums,  pile-up,  │   jet top-N            │
               lock,      calib-   │   window   │   seed rule  jet cal.  │                        ▼
               CRC,       ration   │            ├─► amu_eg ──► amu_srt ──┼──────────────────► amu_ofm ─► ofm_data_o
               masking             │            │   3×3 seeds, e/γ top-N │                    header,    4 × 64
                 │                 │            │   5×5 τ maxima         │                    payload,
                 │                 │            │      └─► amu_tau ─► amu_srt ──────────────► CRC-32
                 │                 │            │          τ rules    τ top-N                  ▲ ▲ │
                 │                 ├────────────┴─────────► amu_sum ◄───┘ jets                 │ │ │
                 │                 │                        ET, HT, missing ET/HT by CORDIC ───┘ │ │
                 │                 └─► amu_lrj ──────────► amu_srt ─────────────────────────────┘ │
                 │  raw rows           3×3 blocks, 5×5     large-radius top-N                     │
                 ▼                     block seeds                                                │
 s_axil_* ─► amu_dbg_access ─► amu_cfg: CSR decode, banks, commit check, tag point, timing ◄─────────┘ retire
 jtag_*  ──► TAP, JTAG bridge   │  config bus to lnk, cal, pus, eg, tau, dbg; table error reports back
 tmg_*   ──────────────────────►│
 s_axi_* ─► amu_dbg: cross-trigger matrix, trigger ports, interrupt, input and frame spies ◄─ rows, frames
 xtrig_* ◄─►
```
## Features

- Two builds from one source: large (56 rows, 90-cycle slot, top-12 lists)
  and small (24 rows, 40-cycle slot, top-6 lists), chosen by the file list
  (`rtl/amu_large.f`, `rtl/amu_small.f`).
- A layout build (8 columns, 4 links, 20 rows, `rtl/amu_layout.f`) from the
  same RTL, for the layout and equivalence runs of the units that are too
  large at the small build. It is never simulated.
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
- Hadronic τ candidates on 5×5 local maxima under the jet tie rule: the 3×3
  core plus the largest of the four bordering 3×1 strips, a minimum
  hadronic-fraction code, a banked threshold and a banked isolation table of
  their own. The e/γ finder forms the τ maxima and strips beside its own
  sums and hands one slot per column triple to amu_tau.
- Large-radius jets on fixed 3×3 tower blocks: a block that dominates its
  5×5 blocks under the jet tie rule across the wrap of the 24 block columns
  seeds a jet whose ET is the sum of the 15×15 towers, with banked seed and
  jet thresholds. amu_lrj takes the calibrated rows beside amu_sum and
  compacts each block row into one slot per block-column triple. The
  centre-row condition of the τ, jet and large-radius seed rules is one
  shared module.
- Scalar ET and HT, and missing ET and HT from generated cosine and sine
  tables with magnitude and phase (144 bins) by a pipelined CORDIC. Every sum
  saturates and flags its overflow, which also sets the saturation bit of
  the frame's CRC word.
- Streaming top-N of jets, e/γ clusters, τs and large-radius jets by rank
  selection and rank merge. A frame carries the four lists and the four sum
  words (10 words per link in the large build, 7 in the small).
- Hitless bank switching: the host fills the shadow bank over AXI4-Lite,
  writes its CRC and commits it for a named event. The commit is refused
  with a status code if the CRC differs, a write is pending, a commit is in
  progress or the event has already entered.
- Resync drops the events whose frame has not begun and restarts at the next
  orbit marker, keeping an armed commit.
- An orbit marker that moves the slot phase cuts the event in progress at
  the marker: its later rows read as zero, its frame is sent on time with a
  rows cut flag and counted in ROWS_CUT, and the slot that begins at the
  marker uses up one event number without an event. The link checks of the
  frames in progress end at the marker, and a second marker leaves the
  first one's cut standing.
- Debug plane after the pattern of the debug block in "DTP debug and
  cross-trigger overview" (sections 1 to 3): an IEEE 1149.1 TAP with a
  JTAG-to-AXI4-Lite bridge that reaches the host's register window through a
  round-robin arbiter, gated by a synchronized debug-disable input; an 8 × 8
  cross-trigger matrix joining link errors, commits, saturation and accepts
  to spy freeze, counter snapshot, the interrupt and four trigger ports in
  wire-OR or point-to-point signalling; input and frame spies of the last 32
  events, read over a 64-bit AXI4 port.
- SECDED protection of the banked tables in both banks (calibration rings
  with their tower masks, jet calibration, e/γ and τ isolation limits): one
  error in a granule of up to 64 data bits is corrected and two are
  detected. An uncorrectable word is used as zero, a calibration ring as
  fully masked, and it flags the event's frame, answers a host read with
  SLVERR and refuses a commit with UNCORRECTABLE. One scrubber per table
  corrects single errors in place in the RAM's free cycles. ECC_STATUS,
  ECC_ERROR_ADDR, counts per table and interrupt bit 1 report the errors.
  The spy buffers are not protected yet, and there is no error-injection
  register (Known issues).

The ports and registers are specified in [doc/interface.rst](doc/interface.rst),
the unit interfaces, the builds and the layout runs in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the verification plan
with every test and cover point in [doc/verification.rst](doc/verification.rst)
and the review findings in [doc/design_review.rst](doc/design_review.rst). The C
register header is [sw/amu_regs.h](sw/amu_regs.h).

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab coverage formal
```

| Target | In CI | What it runs |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang on the three builds' RTL and RAM wrapper shapes (the Verilator read of every bench top runs in `make test-full`) |
| `make test` | yes | the CI list: the lines of `dv/tb/*/tests` marked `ci` or `ci=<build>`, with assertions on. It holds every unit bench at one seed with one random-start run a bench, latency, throughput, the orbit's crossing IDs, WINDOW writes while events run and random traffic with commits and link faults in both builds, every reset alone in traffic, the directed top-level tests in one build, most of them as scenarios of six suites (seven runs) that each share one bring-up, and the debug access bench with the JTAG cases; then the planted faults of the units in `dv/mutants/joined`, each on the cheapest CI line of its build that kills it and ending at its first error, except the waived row |
| `make test-full` | passes | not run as a whole on this tree. On this tree every line of the lnk bench in both builds (184 passed and the 4 expected failures of window_reserved_lock), the random-start lines of window_write_lower_gap, window_write_lower_record and window_write_raise_bcid in both builds, the model bench and the lint of the top, model and lnk bench tops pass. On earlier trees, its 966 simulator runs (962 passed and the 4 expected failures, the two 500-commit runs among them), every planted fault of the joined units (64 killed, 7 proved, m33 waived and surviving, m31 then still in the table) and `make test-verilator BENCH=lnk` (64 passed, 6 expected failures) passed. `make test-verilator` as a whole was not run, since top/jtag_commit runs past the runner's limit there (Known issues) | | the parts of `make test-full` run one by one |
| `make elab` | yes | the whole design of each build in synthesis, for latches, loops and undriven or multiply driven nets |
| `make coverage` | yes | the tests of `dv/coverage/runs` in Verilator (top-level tests in the small build, top/lrj_top_n in the large build, and the cfg, lnk, common_tb and debug access benches); fails below 90 % of the lines or branches of `rtl/`, when a file of `rtl/` is missing, or when a cover point of `dv/coverage/cover_points.txt` is not hit |
| `make formal` | yes | every SymbiYosys task of `FORMAL_JOBS`; an undecided or timed-out proof fails it |
| `make test-random` | no | every random-start line of every bench |
| `make test-verilator` | no | every bench built and run in Verilator, the top-level bench in parts of at most 40 test names (one of its lines runs past the runner's limit, Known issues) |
| `make mutants` | no | every planted fault of `dv/mutants/mutants.tsv`, joined units or not |
| `make reconfig-long` | no | 500 commits at random times under traffic with link faults and the debug plane active, both builds |
| `make accuracy` | no | jets, missing ET and missing HT of top-level runs against a double-precision NumPy model |
| `make synth` | no | synthesis of the whole of amu_top at 400 MHz, ASAP7 slow corner, `BUILD=large`, `small` or `layout` |
| `make synth-unit UNIT=<module>` | no | synthesis of one module at 400 MHz, ASAP7 slow corner |
| `make pnr` | no | every layout run of `syn/pnr/runs`: synthesis, place and route, the figures and the equivalence of the routed netlist with the RTL |
| `make gls` | no | the small build's synthesized netlist in the simulator from X: the smoke test and a check of every control output after reset |

`make test BENCH=<bench>` runs one bench. The team tools behind these
targets, their versions, which tool runs each step and the testbench
conventions are described in [tools/README.rst](tools/README.rst).

## Measured results

The targets are those of the requirements. Unless a row says otherwise,
the figures were measured on this tree. The 500-commit figures come from
the long runs of `make test-full`, which are the list of `make
reconfig-long`.

| Figure | Target | Large | Small | Measured by |
|---|---|---|---|---|
| Latency from the latest allowed trailer arrival | at most 48 cycles, constant | 47 | 47 | `make test` (top/latency, run alone in both builds with the runner's `--only latency`) |
| Latency from the actual last input word, links at the earliest arrival | at most 64 cycles, constant | 63 | 63 | `make test` (top/latency, the same runs) |
| Throughput at full link occupancy | one event per slot | one frame per slot | one frame per slot | `make test` (top/throughput) |
| Commits at random times under traffic with link faults | 500, every frame bit-exact with the model | 500 commits (338 switched, the rest refused too late or on a CRC mismatch), 29,211 frames with 214,542 τs and 222,819 large-radius jets; 1,857 single-bit upsets in the four protected tables, 1,660 written back by the scrubber and the rest overwritten by the host, no word left with an error; no error | 500 commits (356 switched), 32,872 frames with 148,262 τs and 128,792 large-radius jets; 1,023 upsets, 932 written back, no word left with an error; no error | `make reconfig-long` |
| Calibrated jet ET against a double-precision model | within 1 LSB | 7,455 jets, largest error 0.50 LSB | 4,267 jets, largest error 0.50 LSB | `make accuracy` |
| Large-radius jet ET against the double-precision sum S / 256 | within 1 LSB | 6,274 jets (221 clamped, 1,348 saturated), largest error 0.50 LSB | 2,896 jets (32 clamped, 347 saturated), largest error 0.50 LSB | `make accuracy` |
| Missing ET magnitude | within 2 LSB or 0.5% | 1,360 events, largest error 0.53 LSB, 0.12% | 1,334 events, largest error 0.50 LSB, 0.12% | `make accuracy` |
| Missing HT magnitude | within 2 LSB or 0.5% | 1,213 events, largest error 0.57 LSB, 0.11% | 1,128 events, largest error 0.61 LSB, 0.10% | `make accuracy` |
| Missing ET and HT phase, magnitude at least 4 LSB | within one of 144 bins | at most 1 bin (25 events below 4 LSB not counted) | at most 1 bin (38 events below 4 LSB not counted) | `make accuracy` |
| Line and branch coverage of `rtl/` | 90 % each | 95.6 % of lines (808 of 845), 98.0 % of branches (1,085 of 1,107), top-level tests in the small build with top/lrj_top_n in the large build, points excluded with their reasons | | `make coverage` (in `.ci/run`) |
| Cover points of the test plan | every point hit | 163 of 163 hit | | `make coverage` (in `.ci/run`) |
| Planted faults | 30 killed or proved equivalent, at most two waived | 71 rows: 63 killed, each by a CI line of its build, 7 proved equivalent (m66 in the large and small builds only, m67 at the layout build), 1 waived (argued, not proved); the 10 rows of the table code are all killed, by the ecc unit bench | 27 of the killed rows run their killing test in the small build (`top/small/<test>` or `dbg_access/small/<test>` in the table) | `make test` (`dv/mutants/run.sh --joined --no-waived`, the 70 rows not waived); the waived row in `make test-full` |
| Formal proofs | every job proved or passed at its stated depth | 33 tasks pass: 18 proved for all depths (7 by k-induction, 11 by PDR, the bridge crossing on the synchronizer model and the SECDED code at 64 data bits among them), 2 CRC-32 comparisons proved, 9 bounded checks (the sorter at depth 31 or 24, the ECC wrapper's read data at depth 10), 4 cover runs reached | | `make formal` (in `.ci/run`) |
| Core clock in synthesis, 250 ps setup uncertainty | 400 MHz | met, worst slack, cells and layout estimate in the table under Synthesis | met (Synthesis) | `make synth` |
| Layout of every unit | every net routed, no DRC violation, no negative slack at WC and BC | 17 of 17 runs pass on this tree, recovery and removal timed on every driven reset pin but the two of the TCK reset synchronizer; thinnest margin +2.9 ps (amu_dbg, BC hold) (Layout) | | `make pnr`, `make pnr RUN=<run>` |
| Routed netlist equal to the RTL | every run | 17 of 17 proved | | `make pnr`, `make pnr RUN=<run>` |
| Synthesized netlist in the simulator | one top-level test, every control output known after reset from X | | smoke passes (43 frames bit-exact, 162 τs and 162 large-radius jets listed), X-start passes | `make gls` |
| CI run (`.ci/run`) | at most 100 CPU-minutes | missed on this machine (Known issues): 147.5 CPU-minutes (8,849 CPU-s): lint 147 s, test 3,757 s (324 simulator runs, 4 of them expected failures, 2,993 s in the runs; planted faults 527 s, 63 killed and 7 proved), elab 10 s, coverage 2,460 s, formal 2,475 s | | `.ci/run` with `JOBS=2` and an empty HOME, pinned to cores 0 and 1 with the rest of the machine idle, on a clean clone of this tree before its last changes to README.md, a line wrap of doc/interface.rst and two cleanups of the lnk and model benches (the lnk CI list and the model bench passed again after them) |
| CI run on two cores | at most 60 minutes | missed on this machine (Known issues): 78 minutes (4,651 s): lint 76 s, test 1,893 s, elab 10 s, coverage 1,399 s, formal 1,273 s | | the same run of `.ci/run` |
| `make test-full` | passes | not run as a whole on this tree. On this tree every line of the lnk bench in both builds (184 passed and the 4 expected failures of window_reserved_lock), the random-start lines of window_write_lower_gap, window_write_lower_record and window_write_raise_bcid in both builds, the model bench and the lint of the top, model and lnk bench tops pass. On earlier trees, its 966 simulator runs (962 passed and the 4 expected failures, the two 500-commit runs among them), every planted fault of the joined units (64 killed, 7 proved, m33 waived and surviving, m31 then still in the table) and `make test-verilator BENCH=lnk` (64 passed, 6 expected failures) passed. `make test-verilator` as a whole was not run, since top/jtag_commit runs past the runner's limit there (Known issues) | | the parts of `make test-full` run one by one |

The relative errors of missing ET and HT are taken over magnitudes of at
least 400 LSB. The 500-commit runs have the debugger, the spy-port master
and the remote trigger ports active beside the host (1,534 bridge accesses
and 338 spy entries checked in the large build, 851 and 192 in the small
one), and every commit draws new τ and large-radius thresholds, hadronic
minimum and isolation limits.

The planted faults are the rows of `dv/mutants/mutants.tsv`, which are
deliberate one-line test bugs applied to a copy of `rtl/`: the first draw
across the units, later draws on the e/γ finder, the sums, the debug plane,
the JTAG bridge handshake and host-port arbiter, amu_tau with the τ
front end of amu_eg, and amu_lrj with the shared seed-row module (eight rows,
seed 6301). Rows whose line
was rewritten have left the table. The waivers are in `dv/mutants/waived` with
their reasons, and the rows proved equal in `dv/mutants/equivalent`.

The proofs cover the sorter, the commit and tag logic, the framer's record
queue, the control of a spy buffer with the spy port, the host-port arbiter
and the JTAG bridge crossing, each at small sizes, and the XOR form of the
CRC-32 against a bit-serial one. The proof properties of the design also
run as concurrent assertions in `make test`, in the units' bound checkers
or in `tb_crc32`. Those of the proofs' own models have none, as
dv/formal/README.rst lists. The properties, depths, bounds and assumptions are listed in
[dv/formal/README.rst](dv/formal/README.rst).

### Synthesis

Whole-design synthesis at 400 MHz (2,500 ps) with the ASAP7 RVT cells of the
slow corner, ideal clocks and a setup uncertainty of 250 ps
(`syn/amu_top.sdc`), so a slack of zero keeps 250 ps for layout. The
constraints time the JTAG bridge payload between TCK and the core clock
against one core period and cut only the paths into the crossing
synchronizers. The timing report takes wires by fan-out alone. The layout
estimate is the tool's own (wires, clock tree, port buffers).

| Run | Cells (registers) | Worst setup slack, core clock | Lowest units | TCK | Layout estimate, core clock | Measured by |
|---|---|---|---|---|---|---|
| large build | 988,674 (218,432) | +69 ps | u_sum +69, u_eg +80, u_jet +97, u_pus +100, u_lrj +178, u_cal +234 | +2,289 ps | met, 5 ps to spare | `make synth BUILD=large` |
| small build | 907,380 (202,940) | +54 ps | u_lrj +54, u_pus +102, u_tau +110, u_jet +124, u_eg +127, u_sum +139 | +2,289 ps | met, 1 ps to spare | `make synth BUILD=small` |

The latest path by the layout estimate is the bus read of amu_cal's table
into its response register in both builds. Each of the 32 RAMs of the e/γ
isolation table, and of the τ table built from the same module, takes its
enable and address from its own kept copy of the table's sweep state, because the fan-out of the one sweep register
into them missed the clock by 26 ps in the small build.

Against the tree before, whose RTL differs in amu_lnk and the isolation
table alone, these figures of the table fell: in the large build u_sum from
+83 to +69 ps, u_eg from +139 to +80 ps, u_jet from +146 to +97 ps, u_pus
from +103 to +100 ps, u_cal from +245 to +234 ps and the estimate from 7 to
5 ps to spare, and in the small build the worst slack from +78 to +54 ps
(u_lrj), u_pus from +109 to +102 ps, u_tau from +287 to +110 ps, u_jet from
+153 to +124 ps, u_sum from +142 to +139 ps, the estimate from 4 to 1 ps to
spare and TCK by 1 ps. The paths of u_lrj, u_sum, u_jet and u_pus are
unchanged RTL. The large build has 116 cells more and the small build 102,
77 and 76 of them registers.

The table code adds the check bits, an encoder and decoders per table,
the registers that keep each RAM's last user read beside the scrubbers,
and the counts in amu_cfg. The stage staging the spy writes sits next to
the spy RAM macros, for hold at the fast corner.

The large-radius finder added about 54,000 cells to the large build and
47,000 to the small one. Its five-column sums are a kept carry-save tree
with one carry chain, because three chained adders missed the clock by
142 and 178 ps. The CRC-32 update of the framer, the link receivers and
the commit check forms each bit as one XOR of the input bits it depends on,
because the chain of one-bit steps had left the framer's CRC loop 13 ps
short in the large build. amu_lrj alone (`make synth-unit UNIT=amu_lrj
BUILD=small`) has 36,471 cells and +153.5 ps, on its block accumulation.

amu_sum alone (`make synth-unit UNIT=amu_sum`, ideal clocks, no
uncertainty, port delays of 500 ps) has 86,936 cells and +449 ps in both
builds. Its long carry chains are split, with the upper half formed for
each carry and kept from merging by a keep attribute.

The units that hold a protected table, and amu_cfg, amu_dbg and amu_lnk,
alone under the same unit constraints (`make synth-unit UNIT=<module>`), on
the RTL of this tree:

| Unit | Build | Cells (registers) | Area (um²) | Worst setup slack | Layout estimate |
|---|---|---|---|---|---|
| amu_cal | large | 66,305 (10,922) | 13,825.8 | +325.0 ps | 72 ps to spare |
| amu_pus | large | 57,589 (9,721) | 13,142.7 | +24.4 ps | 32 ps to spare |
| amu_eg | large | 202,594 (52,672) | 31,590.7 | +187.7 ps | 196 ps to spare |
| amu_tau | large | 70,154 (18,685) | 10,410.5 | +61.3 ps | 167 ps to spare |
| amu_cfg | small | 10,710 (2,657) | 1,752.0 | +559.8 ps | 534 ps to spare |
| amu_dbg | small | 20,087 (6,368) | 47,408.2 | +607.4 ps | 869 ps to spare |
| amu_lnk | small | 147,560 (35,497) | 21,833.2 | +369.5 ps | 189 ps to spare |

amu_pus's worst path runs from its jet strip inputs into the breakpoint
compares of a slot, and its latest path by the layout estimate is the bus
read decode of the table into the response register. amu_eg's worst path
now runs from the host request's bank into the read registers of its
table's flop RAMs, because the request reaches the RAM controls ahead of
the sweep gate, and it fell from +269.0 ps. amu_tau's runs from its slot
valid into the same registers of its own table. amu_lnk's worst path runs
from the slot phase to the lock position of link 0, and its latest path by
the layout estimate to that of link 8, through the window opening, which
now also waits for the record position of the window before. Its worst
slack fell from +468.1 ps and the estimate from 428 ps to spare, and the
window handling adds 12 registers. The rows of amu_cal, amu_cfg and
amu_dbg were measured on earlier trees, whose RTL of those units is that of
this tree.

### Layout

`make pnr` lays out every unit of amu_top on its own in the stock
OpenROAD flow on ASAP7, from `syn/pnr/config.mk` and `syn/pnr/amu_pnr.sdc`:
the core clock at 400 MHz and TCK at 50 MHz, the slow (WC) and fast (BC)
corners, minimum and maximum delays on every port. A unit is laid out at
the small build where it has under 40,000 cells, and at the layout build
(8 columns, 4 links, 20 rows) otherwise. amu_srt is laid out with the
parameters of each of its instances, and amu_dbg with its spy RAM macros.
Each run ends with the equivalence check of the routed netlist against the
unit's RTL at its build. Slacks are in ps, worst over the unit's registers
and ports, recovery and removal included, and cells are counted after
layout, buffers included. A run fails when a clock's setup or hold, or the
recovery or removal of reset pins that are not tied off, has no timed path
(`scripts/pnr_report.py --check`). The last column counts the driven reset
pins that a timed path reaches. Every run has no router DRC violation and
no unrouted net.

| Run | Unit | Build | Cells (synthesis / layout) | WC setup | WC hold | BC setup | BC hold | Reset pins timed | Routed netlist |
|---|---|---|---|---|---|---|---|---|---|
| dbg_access | amu_dbg_access | small | 1,172 / 1,980 | +1,204.6 (TCK +2,303.4) | +45.8 (TCK +74.6) | +1,301.7 (TCK +2,408.6) | +21.5 (TCK +19.1) | 95 of 97 | proved |
| ofm | amu_ofm | small | 6,483 / 10,349 | +1,385.3 | +20.7 | +1,596.9 | +18.7 | 398 of 398 | proved |
| lbf | amu_lbf | layout, utilisation 30 %, pins on two layers each way | 5,629 / 30,046 | +1,425.6 | +46.9 | +1,659.1 | +19.8 | 80 of 80 | proved |
| lrj_srt | amu_srt, 8 slots | small | 7,466 / 11,471 | +1,309.2 | +52.1 | +1,727.0 | +18.9 | 16 of 16 | proved |
| cfg | amu_cfg | small | 10,667 / 17,035 | +608.9 | +24.5 | +1,197.1 | +19.4 | 2,130 of 2,130 | proved |
| cal | amu_cal | layout | 18,561 / 24,620 | +680.7 | +38.6 | +994.4 | +16.0 | 147 of 147 | proved |
| pus | amu_pus | layout | 25,585 / 31,306 | +239.5 | +35.5 | +1,006.7 | +16.1 | 172 of 172 | proved |
| jet_srt | amu_srt, 18 slots | small | 14,692 / 22,919 | +1,218.6 | +51.8 | +1,714.2 | +17.4 | 16 of 16 | proved |
| jet | amu_jet | layout | 17,229 / 26,605 | +612.6 | +33.6 | +1,232.9 | +18.5 | 54 of 54 | proved |
| lnk | amu_lnk | layout | 17,783 / 24,728 | +843.5 | +44.0 | +1,095.2 | +18.7 | 902 of 902 | proved |
| dbg | amu_dbg, 19 macros | small | 20,085 / 48,367 | +683.8 | +48.2 | +1,174.7 | +2.9 | 910 of 910 | proved |
| eg | amu_eg | layout | 39,660 / 58,830 | +432.8 | +38.4 | +1,101.6 | +17.0 | 242 of 242 | proved |
| tau_srt | amu_srt, 24 slots | small | 20,296 / 29,635 | +1,238.2 | +44.5 | +1,719.6 | +19.4 | 16 of 16 | proved |
| lrj | amu_lrj | small | 36,431 / 43,231 | +413.9 | +28.2 | +1,094.0 | +18.3 | 53 of 53 | proved |
| eg_srt | amu_srt, 36 slots | small | 35,951 / 52,353 | +1,151.6 | +52.5 | +1,679.1 | +16.3 | 16 of 16 | proved |
| tau | amu_tau | layout | 24,868 / 35,015 | +869.9 | +24.8 | +1,101.1 | +17.1 | 222 of 222 | proved |
| sum | amu_sum | layout | 31,830 / 36,005 | +603.3 | +45.2 | +1,424.2 | +17.8 | 254 of 254 | proved |

Every row was measured on this tree by one `make pnr` (`PNR_JOBS=2
PNR_CORES=3`, 20 minutes beside other work). The worst recovery
slack is +896.6 ps (amu_dbg at WC) and the worst removal slack +22.7 ps
(amu_dbg_access at BC). The two reset pins of amu_dbg_access that no path
reaches are those of the TCK reset synchronizer, behind the false path
from `jtag_trst_ni`. Every register of the library has a set and a reset
pin, and the one a register does not use is tied off and not counted.
amu_tau has 45,973 cells at the small build, past the 40,000 of the rule,
so it is laid out at the layout build. amu_dbg meets hold at the fast
corner with +2.9 ps, the thinnest margin of the table, on a path from the
staged spy write data into a spy RAM macro, as on the tree before.
Against the tree before, amu_lnk rose at WC setup from +814.1 to +843.5
and at WC hold from +32.7 to +44.0 ps and fell at BC hold from +19.1 to
+18.7 ps, on a path that holds a word 1 of a link, with 88 cells more
after synthesis and 294 more after layout. Its worst setup path is now the
port path from the slot phase to the link record's valid. amu_eg rose in
every slack, with 623 cells more after synthesis and 302 fewer after
layout. amu_tau fell at WC setup from +976.6 to +869.9 ps, at BC setup from
+1,155.3 to +1,101.1 ps and at BC hold from +17.6 to +17.1 ps (paths not
traced), with 678 cells more after synthesis and 1,057 after layout. The
32 reset pins added to each are those of the
copies of the sweep state. The fourteen other runs give the same figures
as on the tree before.
The area of the routed cells is 5,838 um² for amu_lrj at the small build.

The paths between units, the clock tree of the whole chip and the shipped
sizes of the units laid out at the layout build are not laid out. The port
budgets and uncertainties of the layout constraints are described in
doc/microarchitecture.rst ("Layout runs").

## Known issues

- Hold buffers take a large share of some layouts, because the port
  constraints count the whole spread of a unit's clock tree as skew to its
  neighbours. The layouts of amu_dbg, amu_eg and the 36-slot amu_srt pass
  40,000 cells with them (48,367, 58,830 and 52,353), though their netlists
  from synthesis have 20,085, 39,660 and 35,951 (amu_lbf 30,046 against
  5,629). amu_lbf meets hold only with its repair called in rounds, and its
  die ends 89.9 % full (`make pnr RUN=lbf`), so a larger amu_lbf would need
  a larger die.
- The layout runs cover each unit against port budgets. The paths between
  units, the clock tree of the whole chip and the shipped sizes of the units
  laid out at the layout build are not laid out. The layout build (8
  columns, 4 links, 20 rows) is never simulated. At 8 columns the jet window
  wraps onto itself, so its results have no physical meaning. Its change to
  amu_ofm's header word was proved equal for the shipped builds on that word
  alone, not for the whole module (the top-level tests compare whole
  frames).
- Synthesis margins are thin in both builds, in the worst slack (+69 ps
  in the large build and +54 ps in the small one) and in the layout
  estimate, which meets the clock with 5 and 1 ps to spare (Synthesis,
  `make synth`). Unit slacks moved by tens and
  at times hundreds of ps between runs whose RTL differed elsewhere: with
  the τ finder added, u_jet went from +85 to −84 ps and u_cfg to −21 and
  then −36 ps, and both met the clock again after changes to amu_jet_seed
  and amu_cfg_commit. With only amu_lnk changed, u_eg of the small build
  went from +110 to −26 ps, and it met the clock again with the kept copies
  of its table's sweep state. On this tree u_lrj of the small build fell
  from +78 to +54 ps and u_tau from +287 to +110 ps. amu_sum's split sums
  meet the clock only while synthesis honours their keep attributes, and
  so do the isolation tables while it keeps their sweep copies.
- amu_lrj at the layout build (3 block columns) wraps its reach of two
  onto itself, so S counts two block columns twice. That build is never
  simulated and serves the layout and equivalence runs only.
- Every link is masked for the first 16 events after a core reset, so no
  event carries towers before the 17th. top/lrj_first_event therefore
  checks that the first frames after a reset list nothing and that the
  first event with every link unmasked lists its η 1 jet, and the unit
  bench checks the η 1 jet of the first event after a reset at amu_lrj's
  port (lrj/lrj_directed). A first row that arrives in the cycle of a
  resync pulse is dropped by amu_lrj together with its event, which the
  resync drops anyway. The lrj bench holds the bank and its thresholds
  steady inside an event and changes only the other bank, so it cannot
  tell which row's bank a step uses.
- The sorter's formal proof drives rows with gaps of up to two idle cycles
  for the first event only (task gaps2, depth 24). No cover task shows that
  its assumptions reach a gapped row. A second event with gaps needs depth
  43, which did not end within the job's 600 s, so it and events ended by a
  resync are covered by simulation (srt/srt_lrj_gaps and the top-level
  tests).
- amu_lrj's five-column sums meet the clock only while synthesis keeps the
  carry-save tree's keep attributes, as amu_sum's split sums do. Its
  tightest path under the unit constraints is the block accumulation
  (Synthesis, `make synth-unit UNIT=amu_lrj BUILD=small`).
- amu_crc32 forms each output bit as the XOR of the input bits it depends
  on, with the masks worked out by a constant function. It is proved equal
  to a bit-serial CRC-32 at 32 and 64 data bits (`make formal`, tasks
  amu_crc32:data32 and data64), but only after ABC collapses both sides to
  BDDs, because SAT and PDR did not decide the miter of two wide XOR
  functions within minutes. With the serial form's polynomial changed in
  one bit, data32 failed at step 0, but data64 ran past its limit of 600 s
  in the collapse, so a fault in the 64-bit form would fail `make formal`
  by a time-out, with no trace. Coverage counts lines 20, 28 and 32 of the
  module, the mask function that runs only at elaboration, as not hit, and
  so it does for the width and mask functions of the table code
  (`rtl/include/amu_ecc.vh`, amu_ecc_enc and amu_ecc_dec).
- The datapath lines of amu_lrj's block sums (m63, m66) were drawn as
  control rows, under an earlier rule of the draw script that took every
  line containing "lock" for control. The rule now takes lock only as a
  word or after an underscore, and the rows stay as drawn.
- The latency keeps one cycle of margin to each limit (47 of 48 and 63 of
  64 in both builds). The fixed latency is 29 + SUM_DLY with SUM_DLY = 18.
- The TCK domain has no reset of its own but TRST. TRST must be pulsed after
  power-up, with TMS high over the two TCK edges that release it.
- The bridge crossing proof lets every synchronizer take two or three edges
  per change (`dv/formal/README.rst`). On that model the earlier bounds
  fail with counterexamples (answer within 8, settled within 10, agreement
  within 7 TCK edges), so they were restated: the proved bounds are an
  answer within 12, settled within 13 and agreement within 8 TCK edges.
  Settle 13 and agreement 8 are exact. Answer bounds of 10 and 11 were not
  decided. The bounds hold only for a slave that answers within two core
  cycles and for at least two core edges per TCK edge. The sorter proofs
  are bounded, and the commit proofs leave the CRC verdict free.
- Planted fault m33 is waived with its reason (`dv/mutants/waived`), argued
  and not proved. m51 is proved equivalent inside the crossing harness,
  where the mutated core side runs in lockstep with the design's
  (`dv/mutants/equivalent`, method crossing). Of the amu_lrj rows, m66 is
  proved only for the large and small builds, because the layout build
  elaborates its line and is never simulated. m67 is proved at the layout
  build only, and carries to the shipped builds because its count does not
  depend on the number of columns.
- jet/jet_plateau_claim (expected to fail): the requirement that a plateau
  gives exactly one jet holds only for plateaus whose towers are all within
  four rows and four columns of each other. A wider plateau inside one 9 × 9
  window can give two seeds, and the specification says so.
- A WINDOW write that lowers the value so far that the next window would
  open by the tag cycle of the window before leaves that slot without a
  window, and it uses up no number (Arrival window in the specification).
  With the count loaded and locked links that follow the new value, the
  next event's links then differ from the count, so that event has every
  voting link masked and errored and one alignment loss counted on each,
  and the count reloads one event later. One such write therefore costs
  two events.
- A frame of a slot that starts no event (events stopped, or a slot that
  takes its number only) is not protected against the next frame: when a
  WINDOW write moves the next window to open 22 to NUM_ROWS + 3 cycles
  after it, the next frame starts over it, so its trailer is never compared
  and it counts neither as good nor as broken. This rests on reading
  amu_lnk and is not driven by a test.
- WINDOW values from SLOT_CYCLES to SLOT_CYCLES + 15 are reserved, but
  amu_lnk still opens a window under them, so every link can lock and
  events run (lnk/window_reserved_lock, an expected failure). The
  specification says that no link can lock under a reserved value. A
  random run of the link unit with WINDOW writes, resyncs and markers (not
  kept in the tree) also gave a second link record for one slot after a
  reserved value was written.
- The specification names no cycle in which a WINDOW write comes in force
  in the link unit, so the link tests keep their writes a few cycles clear
  of every window opening and tag cycle that their rules compare, and
  lnk/window_write_at_marker accepts either value within two cycles of the
  write. Writes in those cycles are not checked. The draws of
  lnk/window_write_random come from the bench's shared random state, so a
  change elsewhere in the link bench moves its stimulus.
- a_no_record_before_resync takes the slot of a link record to be the latest
  slot start at least LNK_DLY cycles before it. Under a reserved WINDOW
  value a record can come after the next slot start, and the check then
  judges that later slot, so it can miss a record there.
- The top-level reference model takes a WINDOW write when the host port
  accepts it, while the link unit takes it later from the queue. Both give
  each slot the WINDOW in force when its window opened, so the model is
  exact only for writes accepted clear of a window's opening and of the
  cycles that the Arrival window rules compare, and the top-level tests
  keep them there (top/window_write_open and the three window_write tests).
  The wire-OR port
  model of the top-level bench likewise takes XTRIG_STRETCH and XTRIG_ROUTE
  at the host's acceptance and both lengths of a trigger at its pulse
  start, so its tests write the stretch only while the ports are idle and
  the routes before the port checks begin.
- The host port takes a posted write about every four cycles, not one per
  cycle. The arbiter in front of it adds no delay of its own.
- The reference model predicts WRITE_PENDING from the cycle after a unit
  takes each banked table write, which the top-level bench reads at the
  bus ports of amu_cal, amu_pus and amu_eg, so the netlist run does not
  predict it. top/commit_write_pending reaches it with a shadow write held
  in the queue behind a read of the active view that waits for an event's
  rows. The outcome is counted as a cover point only in the
  configuration-unit bench, because that test is not in the coverage list.
  The precedence of BUSY over WRITE_PENDING is covered only by the formal
  proof, because the two conditions cannot hold together from the host
  port. The cycle in which the refusal counters move is consistent with the
  tests but not checked to the cycle.
- The link unit keeps an earlier cut by the rule that a frame cut while an
  earlier event's cut tail is running holds no event. That rule follows from
  the slot timing but is not asserted. Two markers one, two and three cycles
  apart are exercised (top/orbit_close_markers_gap1 to gap3) and pass.
- Early start-of-frame words (a window of WINDOW below 16 that opens in the
  previous slot) are settled at the slot start. After a restart marker in
  phase they are taken with crossing ID 0, and before the first marker
  after the sweep they are held and dropped at that marker, also when it
  moves the phase and closes their window, as the specification says
  (top/first_marker_lead, top/first_marker_lead_in_phase,
  top/first_marker_lead_cut, lnk/first_marker_early). Every early check,
  a missing word included, is held until the slot start, and a marker that
  moves the phase before the slot start drops them all. A locked link whose
  early word is missing or misses its position or crossing ID is therefore
  counted as an alignment loss at the slot start, up to 16 cycles after its
  window opens, and ALIGN_LOSSES moves one cycle after the loss. A link
  that is not locked locks on an early word only at the slot start, so
  LOCKED shows such a lock from then on (top/early_lock_closed_window,
  lnk/early_lock_closed_window). The early handling holds a spare word 1
  and two positions per link, about 1,800 flops in all.
- The link record is loaded only for a window that starts an event, judged
  by the run state of the cycle before the record. A resync or a marker
  that moves the phase, sampled in the cycle before the tag cycle, reaches
  amu_lnk in the record cycle itself and can still load the record with no
  event started. The rows of the previous event have left by then. This
  rests on reading the RTL and is neither asserted nor driven by a test.
- A freeze that names an older event while the spy holds no complete event
  (before the first event closes, or after every entry was abandoned)
  stops the spy at once, with the entry and number of the last event that
  completed (0 after reset). The specification does not say what such a
  spy shows. The rule that a frozen spy stops on the latest complete event
  or the one before it is asserted in simulation only; the proofs hold the
  part that its entry holds an event. The top-level spy tests keep the
  bench's expected entry by the specification's timing, not by a model of
  the spy.
- top/begun_slot_marker_lock drives begun windows that open at or after
  their slot start (WINDOW 16 and 30). An early word of a begun window
  under a WINDOW below 16 is not driven there. The reference model shows
  such a lock from the marker cycle rather than from the word, and the test
  reads LOCKED only after the marker.
- top/first_marker_lead_cut drives the closed window with scanning links
  only. A link locked on the phase kept from reset is not exercised there,
  because the reference model has no slots before the first marker, and
  the link unit bench moves the phase only in lnk/early_lock_closed_window,
  with its model off and scanning links only. That part of the rule (no
  alignment loss and the recovery count kept) rests on reading amu_lnk.
- From a random start, a reset synchronizer output drawn at its asserted
  value gives the simulator no edge, so the flops behind it take their reset
  value only at the first clock edge. The random-start lines therefore check
  readies and TDO in reset one edge later than the four-state runs.
  Verilator runs the benches from a fixed start only.
- No read passes the end of an array any more. Flop RAMs whose depth is not
  a power of two read zero past their end, the input-spy row words are
  padded to every value of the word select, and the bound checkers assert
  that every enabled read stays inside its array. amu_eg, amu_tau and
  amu_lrj now prove with x free. The equivalence checks still let an x of
  the RTL take any value in the netlist for amu_cfg, amu_dbg_access,
  amu_lnk, amu_ofm and amu_dbg, because the reference names an x as the
  next value of a register in a branch that leaves it alone (`masked_q` and
  `good_q` of every link, the spy freeze controls and the spy port's write
  count in amu_dbg, registers of the host port, the commit unit, the TAP
  and the bridge). Run with x free, amu_dbg and amu_lnk (small) and amu_lnk
  (layout) also proved, and amu_cfg, amu_dbg_access and amu_ofm were not
  run that way (tools/README.rst). amu_dbg_access is checked without the
  control rule, because it has two clocks, so glitches and the crossing are
  not checked there. Registers are matched freely, and amu_top as a whole,
  the large build and the inside of the RAM macros are not compared.
- Gate-level simulation covers the small build only, one test at one seed,
  without timing (no SDF), so hold and the crossings are not checked at gate
  level. The bound checkers do not run on the netlist, and
  top/jtag_answer_reset cannot run there because it waits on an internal
  net.
- CI missed both of its targets on this tree, at 147.5 CPU-minutes and 78
  minutes pinned to two cores with the rest of the machine idle
  (`.ci/run`), against 67.0 CPU-minutes and 36 minutes for the tree
  before. The tree adds about 30 simulator runs, but the machine itself
  ran at about half its earlier speed: top/orbit_crossing_ids of the tree
  before took 36.7 CPU-seconds in the small build on the same day, against
  about 19 when the tree before was measured. Runs of nearly the same tests
  on this machine have taken from 58.6 to 89.7 CPU-minutes before, and a
  machine loaded from elsewhere slows the simulator, the C++ builds of
  Verilator and the proofs further. The run was made once on this tree,
  and the list was not cut to fit. The top-level coverage builds remain the
  longest single steps.
- The coverage holes left are the bank re-read of a ring word when a host
  write meets an event in amu_cal and amu_pus, a few arms of the link
  unit's marker handling, default arms and a few single branches. None is
  excluded. The bank re-read cannot be reached from the ports: a shadow
  write is accepted only while no commit checks or is armed and no event in
  flight names the shadow bank, so no event can start reading the written
  bank before the write has completed. top/bank_read_meet covers what can
  meet. The relaunch arm of `amu_dbg_port.v` line 108 is reached only by
  top/xtrig_p2p, which runs in `make test` but left the coverage list at
  120 CPU-seconds for that one point. The reasons of the holes were written
  for the former coverage list and not checked again line by line
  (doc/verification.rst, Coverage).
- Verilator builds of the top-level bench hold only the tests of their run
  (`scripts/run_verilator.py` writes the dispatch), but the RTL alone is
  more than 50 MB of C++, so each top-level coverage build takes 4 to 5
  CPU-minutes on a quiet machine and up to twice that on a loaded one.
  Verilator reads the bench tops for lint only in `make test-full`, so a
  bench change that Verilator refuses shows in CI only for the benches
  that `make coverage` builds (top, cfg, lnk, common_tb, dbg_access).
- `make test-verilator` builds the top-level bench in ten parts of at most
  40 test names (3,027 CPU-seconds for the builds of both builds).
  top/jtag_commit runs past the runner's limit of 900 s a test in both
  builds (1,124 CPU-seconds in the small build), so the target fails on
  it. Its one run with `JOBS=2` was stopped with 37 of 247 lines run
  (doc/verification.rst, Verilator), so the whole target has not passed.
- `tools/gls.sh` and `scripts/run_verilator.py` still pass a test on exit 0
  with TEST PASSED, without the simulator's own word on how the run ended,
  so a run that crashes with exit 0 would pass there. The test runner and
  the planted-fault runs tell a crash, a run with no result and a time-out
  apart from a pass and a kill.
- A scenario of a suite checks only the frames it waits for (6 to 8 where
  it needs no commit), against at least 20 when its test runs alone, and a
  scenario whose bank differs from the active one only in CONFIG_ID runs
  under the suite's CONFIG_ID. The standalone lines run in `make
  test-full`.
- The debug access bench answers from a model of the CSR window, not from
  amu_cfg. The model serves the registers its tests use, answers SLVERR for
  the link registers, where amu_cfg answers OKAY, and reports every commit
  switched 300 cycles after it, so dbg_access/jtag_commit checks the path
  only. The commit rules are checked in the cfg bench and at the top level,
  and top/jtag_csr keeps one bridge access through amu_cfg in CI.
- The table code covers the banked tables only. The spy buffers (input-spy
  rows and records, frame-spy words) carry no code, no scrubber and no clear
  yet, and the ECC_INJECT register is not built, so the tests place errors
  through the bench's backdoor into the RAM models. The design review rows
  of the spy and of the injection name no test for that reason
  (doc/design_review.rst).
- amu_cal and amu_pus correct the ring word on its way into the register
  that holds it, not behind it as amu_eg and amu_tau do, because behind it
  the decode left the breakpoint compares short of the clock. In amu_cal
  these are the compares of all 72 towers, 38 ps short in synthesis of the
  small build, and in amu_pus those of the jet slots in synthesis of the
  large build. The reads are made in the same cycle as before, so amu_cal's
  event bank still comes from its tagged record. The
  latest path of the layout estimate is the bus read decode of the JCAL
  table into amu_pus's response register in the large build and amu_cal's
  ring word decode in the small one (`make synth`).
- With SCRUB_PERIOD below 3 the scrubber makes reads while a corrected word
  is still being decoded, drops them and makes them again after the
  write-back, as the specification states. The sweep bound then holds only
  from period 3 up.
- The wrapper proof of the scrubber (formal amu_ecc:scrub_data, every user
  read returns the last user write with any one stored bit flipped) is
  bounded at depth 10, because PDR ran past 600 s. It and amu_ecc:scrub
  cover 2 RAMs of 2 words. The decoder is proved at 64 data bits only, and
  the 40- and 16-bit granules are checked in simulation (ecc/ecc_codec).
  The wrapper's port checker sees write-backs but not clean scrub reads, so
  the rule that the scrubber never takes a busy RAM is asserted in
  simulation on write-backs only and proved for reads.
- The model cannot tell which of the reads of an event in flight see an
  error placed during that event, so after such a placement it checks the
  uncorrectable count of EG_ISO and TAU_ISO as a range (up to four reads an
  event in flight) for the rest of the run. Counts are exact only with
  scrubbing off and no event in flight at the placement.
- The 500-commit run with table upsets failed once in the small build on a
  JTAG read of LOCKED_LO (0x7FFFFBFF against 0xFFFFFFFF from the model),
  while links 9, 10 and 31 unlocked and locked again during the read. The
  failure did not come back after a model change shifted the random
  stream, and its cause was not found. The model's handling of a host write
  accepted in the cycle of a scrub write-back of the same word was changed
  by reasoning, and that case was not reproduced.
- The crossing proofs reduce their model with signal correspondence before
  PDR, so a counterexample does not map back onto the harness, and a
  failing task must be run again with plain PDR for a trace
  (`dv/formal/README.rst`).
- The model and the benches read most build, timing and link figures from
  the design's own include files, so a wrong figure there that leaves the
  design consistent with itself can pass the tests. The model holds
  crossings per slot and slots per orbit itself, and
  top/orbit_crossing_ids (CI, both builds) ties the slot length and the
  orbit length to them. One-line changes of the include files were applied
  to copies of rtl/ and run by hand against the CI list of one build with
  the test runner's --rtl-dir (deliberate test faults, no make target, not
  kept in the tree). The CI list without orbit_crossing_ids passes with
  the large build's slot length at 88, 89 or 91 and with an orbit of 3,563
  or 3,565 crossings in either build, and orbit_crossing_ids fails on each
  of them and on slot lengths 39, 41 and 50 in the small build. The top-
  level tests pass with TOP_N 7, NUM_ROWS 23, a WINDOW reset value of 15
  or a start-of-frame code of 0xFC in the small build and with TOP_N 13 in
  the large build, where only checks of the figures in the model bench or
  the configuration bench fail (model/model, cfg/registers). With TOP_N 13
  the model bench fails only because its stimulus wraps round φ. The
  configuration-error flag moved from bit 46 to bit 47 of header word 1
  passes the whole small-build CI list. By a reading of the benches, they
  and the model also take the reset value of XTRIG_STRETCH, the TAP's
  IDCODE, instruction codes and register lengths and the input spy's
  address offsets from the include files, with no check of their own. The
  idle word (0x07070707) and the core cycles per crossing are read by no
  RTL unit, so no port can show a change of them.
