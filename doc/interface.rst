Interface specification
=======================

:Release: 1.2

Amudarya-L1Calo is a level-1 calorimeter trigger processor for a grid of
NUM_ROWS η rows by 72 φ columns. One event arrives in every slot of
SLOT_CYCLES core cycles on 36 input links, one η row per cycle. The block
finds jets, e/γ clusters, hadronic τ candidates, large-radius jets and
energy sums, and sends
one frame per event on four output links at a constant latency. Every run-time parameter is held in
two configuration banks. The host fills the shadow bank and commits it for a
named event number, and every output frame names the bank its event used.

This document specifies what is seen at the ports and registers, fully
enough to verify from. The internal interfaces are in
``microarchitecture.rst``.

Builds
------

.. list-table::
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - η rows per event (NUM_ROWS)
     - 56
     - 24
   * - slot length in core cycles (SLOT_CYCLES)
     - 90
     - 40
   * - crossings per slot (SLOT_CROSSINGS)
     - 9
     - 4
   * - slots per orbit of 3,564 crossings
     - 396
     - 891
   * - list length (TOP_N)
     - 12
     - 6
   * - payload words per output frame (P)
     - 7
     - 4
   * - block rows of the large-radius finder (LRJ_BLOCK_ROWS)
     - 19
     - 8
   * - e/γ and τ isolation η bins
     - 14
     - 6

The build is chosen by the define ``AMU_BUILD_LARGE`` or ``AMU_BUILD_SMALL``
in its file list (``rtl/amu_large.f``, ``rtl/amu_small.f``). The core clock is
400 MHz, ten cycles per crossing. TCK is asynchronous, at most 50 MHz.

Top-level ports
---------------

Inputs are sampled and outputs change on the rising edge of ``clk_i``,
except for the TAP ports, which belong to ``jtag_tck_i``. Every port below
is present in both builds.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - core reset, active low, asynchronous assertion
   * - ``tmg_bc_i``
     - in
     - 1
     - crossing strobe, one cycle in ten
   * - ``tmg_orbit_i``
     - in
     - 1
     - orbit marker, with the strobe of crossing 0
   * - ``tmg_accept_i``
     - in
     - 1
     - level-1 accept strobe (counted)
   * - ``tmg_resync_i``
     - in
     - 1
     - resync strobe
   * - ``lnk_data_i``
     - in
     - 36 × 32
     - input link data, link l at ``[l*32 +: 32]``
   * - ``lnk_ctrl_i``
     - in
     - 36
     - input link control flag
   * - ``ofm_data_o``
     - out
     - 4 × 64
     - output link data, link k at ``[k*64 +: 64]``
   * - ``ofm_valid_o``
     - out
     - 4
     - output word valid
   * - ``ofm_sof_o``
     - out
     - 4
     - first word of a frame
   * - ``s_axil_*``
     - slave
     - 32 data, 16 address
     - host register port, AXI4-Lite
   * - ``s_axi_*``
     - slave
     - 64 data, 20 address, 4 ID
     - spy buffer read port, AXI4
   * - ``jtag_tck_i``, ``jtag_trst_ni``, ``jtag_tms_i``, ``jtag_tdi_i``
     - in
     - 1 each
     - TAP
   * - ``jtag_tdo_o``, ``jtag_tdo_oe_o``
     - out
     - 1 each
     - TAP data out and its enable
   * - ``dbg_disable_i``
     - in
     - 1
     - debug disable, asynchronous
   * - ``xtrig_req_o``, ``xtrig_ack_o``
     - out
     - 4 each
     - cross-trigger pads, one bit per external port
   * - ``xtrig_req_i``, ``xtrig_ack_i``
     - in
     - 4 each
     - cross-trigger pads, asynchronous
   * - ``irq_o``
     - out
     - 1
     - interrupt, from cross-trigger lane 3

The AXI4-Lite port has the signals ``awvalid``, ``awready``, ``awaddr``,
``awprot``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``,
``bready``, ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``,
``rvalid``, ``rready``, ``rdata`` and ``rresp``, each as ``s_axil_<name>_i``
or ``_o``. The AXI4 port has the full read and write channels with ``id``,
``len``, ``size``, ``burst`` and ``last`` (``s_axi_<name>_i`` or ``_o``).
``prot``, ``size`` and ``burst`` values other than INCR are ignored.

The TAP ports and ``dbg_disable_i`` belong to the debug access path
(Debug access below). The cross-trigger pads, ``irq_o`` and the AXI4 spy
port are specified under Cross-trigger and spy.

Clocks and resets
-----------------

``rst_ni`` resets the core domain and ``jtag_trst_ni`` the TCK domain. Each
is asserted asynchronously and released on the second rising edge of its
own clock after the pin rises. While the core is in reset, or in the
bank-clear sweep that follows it, no ready is asserted on the host port and
no event is started.

* After a core reset every register holds its reset value, both banks of
  every table read as zero, the active bank is 0, every link is unlocked
  and masked, and the event count is not loaded.
* The first event starts in the slot that begins at the first orbit marker
  after the sweep has ended. Orbit markers during the sweep are ignored, and
  the first marker after the sweep is excused from the orbit check. A
  resync during the sweep is counted in RESYNCS and has no other effect.
* Either reset alone leaves the other domain running. What each does to a
  JTAG access in progress is given under Debug access, Resets.

Timing inputs
-------------

The four timing inputs are synchronous to ``clk_i``. The block keeps a slot
phase (0 to SLOT_CYCLES − 1) and the crossing ID of the current slot's
first crossing.

* An orbit marker sampled in cycle m starts slot 0 of an orbit in cycle
  m + 1. An event is started only when the block was running at the start
  of its slot and still is in its tag cycle. Slot s then starts in cycle m + 1 + s × SLOT_CYCLES and its first
  crossing has ID s × SLOT_CROSSINGS. The phase wraps every SLOT_CYCLES
  cycles whether or not a marker comes, and the crossing ID wraps from
  3,563 to 0.
* An orbit marker is expected in the same cycle as a crossing strobe and
  exactly 3,564 crossing strobes after the previous marker. A marker that
  breaks either rule, other than the first after the sweep or after a
  resync, increments ORBIT_ERRORS. Every marker realigns the slot phase.
  A marker that moves the phase has the effects given under Orbit markers
  that move the phase.
* Each accept strobe increments ACCEPTS.
* A resync strobe is described under Resync.

Orbit markers that move the phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A marker sampled in cycle m moves the phase when the phase would not have
wrapped to 0 in cycle m + 1 anyway. Below, the latest allowed arrivals of
an event's words are those of its own slot (Arrival window), with the
WINDOW value in force when the event's arrival window opened.

* **Cut.** An event whose tag cycle is at or before cycle m and whose
  trailer's latest allowed arrival is after cycle m is cut. Its rows whose
  latest allowed arrival is after cycle m read as zero towers on every
  link, and its trailer CRC is not checked. The rows still pass on the
  event's own schedule, so its frame is sent at its usual time with a
  correct CRC and the rows cut flag (header word 1 bit 45). A marker in the
  tag cycle therefore cuts rows 4 onwards, and a marker in the cycle of the
  last row cuts the event with no row zeroed.
* The cut makes no link errored and changes no mask. The event's error
  record keeps its usual cycle and holds the errors found before the
  marker. For every link the cut frame is not a good frame, so it restarts
  the recovery count of a masked link.
* **Link checks.** The link checks of every slot whose tag cycle is at or
  before cycle m and whose trailer's latest allowed arrival is after cycle m
  end at the marker in the same way, whether the slot has a started event,
  has none, or its event is dropped by a resync, also by a resync in cycle m
  itself. No word whose latest allowed arrival is after cycle m is checked,
  and the frame is not good.
* A window opened on the old phase whose tag cycle would come after cycle
  m starts no event. It takes no vote, uses up no number and leaves the
  reload pair of the event count alone. When its slot has started by cycle
  m, its start-of-frame words that arrived by cycle m are checked as usual: a
  link may lock or lose alignment on them, and the frame neither restarts
  nor advances a recovery count. A window closed before its slot start is
  dropped as at the first marker after the sweep, so no link is checked,
  errored or masked on it.
* **Slot 0 starts no event.** The slot that begins in cycle m + 1 starts
  no event, so that at least 14 empty cycles separate the rows of two
  events for every WINDOW. It still uses up one event number, unless a
  WINDOW write leaves it without a window (Arrival window). Its frames
  take the number vote and the count advances by one as for an event, and
  the vote counts in the reload rule, but no link is masked or errored by
  its number check. The number is never tagged, so it is never entered,
  and a commit named for it switches at the next event. EVENTS does not
  count the slot. A marker in the cycle of a resync uses up no number. From
  the marker that restarts events on, every slot 0 uses one.
* **Window of slot 0.** Under a WINDOW below 16 the arrival window of the
  slot that begins in cycle m + 1 would open before the marker. It opens in
  cycle m instead. A link whose start-of-frame word for that slot arrives
  before cycle m is not seen in the slot. It neither votes nor locks there,
  and a locked link is not checked in it, so it is neither errored nor
  masked and its recovery count is kept. The windows of later slots open
  as usual. The same holds for the slot that begins at the first marker
  after the bank-clear sweep, whether or not that marker moves the phase,
  because the block has no slot timing before it and no earlier slot
  exists. Until then the windows follow the phase kept from reset. When
  that marker moves the phase before the slot start of a window opened in
  the previous slot, the window is closed and the words it took are
  dropped. No link votes, locks or is checked on them, so none is errored
  or masked and every recovery count is kept. A marker that restarts
  events after a resync without moving the phase does not limit the
  window, which may begin in the previous slot as under Arrival window.
* The first marker after the bank-clear sweep is exempt from Slot 0 starts
  no event, and the first event starts in the slot that begins at it. The
  marker that restarts events after a resync is not exempt. When it moves
  the phase, the restart comes in the slot after it.
* **A second marker.** A marker that moves the phase before the trailer's
  latest allowed arrival of a frame cut by an earlier marker leaves that
  cut as it was made. The rows after the earlier marker stay zero, the
  event keeps its cut flag and counts once in ROWS_CUT, and nothing of
  that frame is checked again. The later marker acts on the slots of the
  earlier one as any marker does. Slot 0 of the earlier marker has used up
  its number when it has been tagged, and its frame is then cut like any
  frame in progress. When it has not been tagged, it starts nothing and
  uses up no number. The slot that begins after the later marker uses up
  one number as above.
* A resync decides first. With a resync and a marker in the same cycle, or
  a resync that drops a cut event later, the Resync rules apply and the
  dropped frame counts in DROPPED and not in ROWS_CUT. An event dropped in
  the cycle of the marker takes no cut flag. A cut made before the resync
  stands where it was made, and the input spy keeps its cut flag.

Input links
-----------

Each link carries 32 data bits and a control flag per cycle, one frame per
slot.

.. list-table::
   :header-rows: 1

   * - Word
     - Control flag
     - Content
   * - 0
     - 1
     - start of frame: bits 31:24 are 0xFB, bits 11:0 the crossing ID of the slot's first crossing, bits 23:12 zero
   * - 1
     - 0
     - event number
   * - 2 to NUM_ROWS + 1
     - 0
     - row η = word − 2, tower φ = 2l in bits 15:0 and φ = 2l + 1 in bits 31:16, for link l
   * - NUM_ROWS + 2
     - 0
     - CRC-32 of words 0 to NUM_ROWS + 1
   * - rest of the slot
     - 1
     - idle, 0x07070707

The CRC is the zlib CRC-32 of the words taken as bytes, least significant
byte of each word first. A tower word holds the ET in bits 8:0 (511 means
saturated), the hadronic-fraction code in bits 11:9, the fine-grain bit 12
and quality in bits 15:13. Quality is not used by the algorithms.

Arrival window
~~~~~~~~~~~~~~

The start-of-frame word of slot s must arrive on every link within a window
of 17 cycles that ends at the latest allowed arrival, the cycle of slot s in
which the phase equals WINDOW (link register, reset value 16). A link may
therefore lead the latest allowed arrival by 0 to 16 cycles, its skew, and
the window may begin in the previous slot, except for the slot that begins
at a marker that moves the phase or at the first marker after the bank-clear
sweep (Window of slot 0 under Orbit markers that move the phase). The
expected crossing ID is always that of slot s. The skew of a link is
constant while it is locked. The block delays each locked link by its own skew, so
that every link is processed as if it had arrived at the latest allowed
time. WINDOW values of SLOT_CYCLES and above are reserved. They are stored as
written, and no link can lock under them.

Every slot takes at most one window, and a window keeps the WINDOW value in
force when it opened, for its positions, its crossing ID and its tag cycle
(Tag decision). A WINDOW write while events run can therefore cost events,
and the links then lock again at the new position, so WINDOW is best written
while no event is started. A write that raises WINDOW to a value below
SLOT_CYCLES costs no event, because a slot whose window has opened does not
open it again. A write that lowers it acts on the next window as follows.

* A window that would open at or before the tag cycle of the window before
  it is not opened. The window of the slot that begins at a marker that
  moves the phase is exempt (Window of slot 0). A slot whose window is not
  opened takes no vote and uses up no number, and no link is checked in it.
  While the count is loaded, the links then differ from the count as under
  Event number. The same holds for a slot whose window has not opened when
  the write takes effect and whose opening under the new value has passed,
  also for slot 0 after a marker that moves the phase.
* An event is started only when its tag cycle comes at least NUM_ROWS + 14
  cycles after that of the event before, also when a resync has dropped
  that event, so that at least 14 empty cycles separate the rows of two
  events. A slot whose tag cycle comes sooner uses up its number and starts
  no event, as slot 0 does after a marker that moves the phase, and its
  number check masks and errors no link. Its frame is checked as usual
  when its tag cycle comes at least NUM_ROWS + 4 cycles after that of the
  event before, or when a marker that moves the phase has cut the frame of
  that event. Otherwise only its start-of-frame words are checked, so a
  link may lock or lose alignment on them, and the frame neither restarts
  nor advances a recovery count.

Link states
~~~~~~~~~~~

A link is unlocked or locked, and masked or unmasked. After reset every link
is unlocked and masked.

* **Acquisition.** An unlocked link locks on a frame whose start-of-frame
  word (control flag set, bits 31:24 = 0xFB, bits 23:0 the crossing ID)
  falls in the window with the expected crossing ID. With several such
  words in one window the earliest is taken. It measures its
  skew from that word, and that frame is checked as a locked frame.
* **Checks.** A frame of a locked link is good when the start-of-frame word
  is at its locked position with the expected crossing ID, the event number
  matches the chip's count (while the count is loaded), no row or trailer
  word has the control flag set, and the CRC matches.
* **Alignment loss.** A start-of-frame word missing from its locked position
  or carrying another crossing ID is an alignment loss. The link is masked
  from this event on, is errored in this event and becomes unlocked. It may
  lock again from the next slot's window.
* **Number mismatch.** An event number that differs from the loaded count
  masks the link for this event and makes it errored. It is counted as an
  alignment loss, but the link stays locked and keeps voting.
* **CRC error.** A CRC mismatch is known only at the trailer, after the
  rows have gone on. The link is errored in this event and masked from the
  next event on.
* **Missing words.** A row or trailer word with the control flag set reads
  as zero towers, makes the link errored in this event, and masks it from
  the next event on. A trailer with the control flag set is a missing word
  and is not counted as a CRC error.
* **Recovery.** A masked link keeps being checked. After 16 consecutive
  good frames it is unmasked from the next event on. Any frame that is not
  good restarts the count. A link that locks on frame 1 and sends 16 good
  frames is therefore unmasked from frame 17.

The mask of an event is fixed at its header and holds for all its rows. A
masked link's towers read as zero. An unlocked link is never errored. The
checks also run in slots without an event (before the first orbit marker and
after a resync), except the number check, so a link can lock and recover
while no event is started. LINK_MASKED_EVENTS counts started events only.

Event number
~~~~~~~~~~~~

The event number is the chip's own count, so no single link can change it.

* After reset and after each resync the count is not loaded. Events then
  take the numbers 0, 1, 2 and so on, and their frames carry the predicted
  flag.
* The count is loaded from the first event in which at least one link has
  a start-of-frame word at its locked position with the expected crossing
  ID (links locking on that frame included). The event takes the bitwise
  majority of word 1 over those links (a tie gives 0), its links are checked
  against that value, and the count advances by one per event from there.
  An event in which no link votes keeps the count advancing.
* While the count is loaded, the same vote is taken at every event. When
  the vote differs from the count in two consecutive events, and the second
  vote is the first plus one, the count is reloaded with the second vote in
  that second event, and its links are checked against the reloaded value.
  A single misnumbered first link at start-up therefore costs at most two
  events. An event in which no link votes breaks the pair. Word 1 is taken
  as it arrives, and its control flag is not checked.

Calibration
-----------

Each tower is calibrated by an eight-segment piecewise-linear function of
its η ring (the row). Segment s of ring r has a breakpoint ``bp`` (9 bits),
a slope (12 bits, 8 fraction bits) and an offset (10 bits). The result is a
calibrated ET of 18 bits with 8 fraction bits, and all later sums carry the
fraction bits.

For a raw ET x:

* x = 0 gives 0, and x = 511 gives the maximum 0x3FFFF.
* Otherwise s is the highest segment with x ≥ bp[s]. If there is none the
  result is 0.
* y = offset[s] × 256 + slope[s] × (x − bp[s]), and the result is
  min(y, 0x3FFFF).

The segment index decides, not the breakpoint order, so software parks an
unused segment at breakpoint 511. A cleared bank has every breakpoint at 0,
chooses segment 7 with slope and offset 0, and gives 0 for every tower.

A tower whose calibrated ET is 0x3FFFF is saturated. A tower whose bit is
set in the ring's tower mask is zero in every field. The hadronic code and
the fine-grain bit pass through unchanged otherwise.

Window and jets
---------------

The jet algorithm looks at the calibrated towers of rows η − 7 to η + 7
around each centre. Columns wrap in φ and rows outside 0 to NUM_ROWS − 1
read as zero. Events never share a window.

Jet sum and strips
~~~~~~~~~~~~~~~~~~

The jet sum J at (η, φ) is the sum of calibrated ET over rows η − 4 to
η + 4 and columns φ − 4 to φ + 4. The four strips are 3 × 9 sums that
border this window: rows η − 7 to η − 5 and rows η + 5 to η + 7 over columns
φ − 4 to φ + 4, and columns φ − 7 to φ − 5 and φ + 5 to φ + 7 over rows
η − 4 to η + 4.

Seed rule
~~~~~~~~~

A position (η, φ) with calibrated ET e is a jet seed when every condition
holds:

* e ≥ JET_SEED_THR × 256.
* e is strictly greater than every tower in rows η + 1 to η + 4 and
  columns φ − 4 to φ + 4.
* e is greater than or equal to every tower in rows η − 4 to η − 1 and
  columns φ − 4 to φ + 4.
* In row η, the centre-row condition below holds.

For the towers of row η alone, T(φ) holds when e(φ) ≥ e(φ ± k) for
k = 1 to 4, and F(φ) holds when e(φ) = e(φ + k) for some k = 1 to 4, all
indices modulo 72. The centre-row condition holds at φ when T(φ) holds and
either F(φ) is false, or no position of the row has T true and F false and
φ is the highest position with T true.

Ties are thus broken by row against the rows above and below, and along the
row against the towers that follow in φ, across the 71/0 wrap. A plateau
that closes round the whole ring gives its seed at its highest φ. A plateau
whose towers all lie within four rows and four columns of each other gives
exactly one seed. A plateau that is wider, even inside one 9 × 9 window, can
give one seed at each end, because two equal towers five columns apart are
not neighbours. Two seeds in one row are at least five columns apart.

Pile-up and jet calibration
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In pile-up mode 1 (strips) the estimate P is the sum of the three lowest of
the four strips, and the subtracted sum is J′ = max(0, J − P). In mode 0,
J′ = J.

J′ is calibrated by the eight segments of the seed's ring. Segment s has a
breakpoint ``bp`` (17 bits, integer ET), a slope (12 bits, 10 fraction bits)
and an offset (16 bits, integer ET). With X = J′ × 256, the integer value of
J′ in units of 1/256:

* X = 0 gives 0.
* Otherwise s is the highest segment with X ≥ bp[s] × 256. If there is none
  the result is 0.
* y = offset[s] × 2^18 + slope[s] × (X − bp[s] × 256), and the jet ET is
  floor((y + 2^17) / 2^18), limited to 0xFFFF.

A jet whose 9 × 9 window holds a saturated tower has ET 0xFFFF. The
saturated flag of the jet is set in both cases of 0xFFFF.

e/γ clusters
~~~~~~~~~~~~

The e/γ finder looks at the calibrated towers of rows η − 3 to η + 3 around
each centre, with the same φ wrap and zero rows outside the grid as the jet
window.

A position (η, φ) with calibrated ET e is an e/γ seed when every condition
holds:

* e ≥ EG_SEED_THR × 256.
* e is strictly greater than the towers of row η + 1 in columns φ − 1 to
  φ + 1.
* e is greater than or equal to the towers of row η − 1 in columns φ − 1 to
  φ + 1.
* In row η, the centre-row condition of the jet seed rule holds with a reach
  of one. T(φ) holds when e(φ) ≥ e(φ − 1) and e(φ) ≥ e(φ + 1), and F(φ)
  holds when e(φ) = e(φ + 1), indices modulo 72. The condition holds when
  T(φ) holds and either F(φ) is false, or no position of the row has T true
  and F false and φ is the highest position with T true.

A seed is therefore strict against the following tower and the row above,
and non-strict against the preceding tower and the row below. A run of equal
towers in a row gives its seed at the run's last tower in φ order, across
the 71/0 wrap, so three equal towers at φ 71, 0 and 1 give one seed, at
φ 1. A row of 72 equal towers gives its seed at φ 71. Two seeds in one row
are at least two columns apart.

Each seed has three sums of calibrated ET, all with the eight fraction bits
kept:

* The cluster sum C over rows η − 1 to η + 1 and columns φ − 1 to φ + 1.
* The isolation energy I, which is the sum over rows η − 3 to η + 3 and
  columns φ − 3 to φ + 3 minus C.
* The cluster is saturated when one of the nine towers of C is saturated.

The seed gives a cluster when its hadronic code is at most EG_HAD_MAX and
either C ≥ EG_CLUSTER_THR × 256 or the cluster is saturated. A seed that
gives no cluster is still a seed, and whether a seed gives a cluster has no
effect on the seeds around it.

.. list-table:: e/γ candidate fields
   :header-rows: 1

   * - Field
     - Value
   * - ET
     - 0xFFFF when the cluster is saturated, otherwise floor((C + 128) / 256),
       that is C rounded to integer ET with halves up
   * - η, φ
     - the seed
   * - saturated
     - the cluster is saturated
   * - isolated
     - I ≤ EG_ISO[b][k] × 256, with η bin b = floor(η / 4) and ET bin
       k = min(15, floor(C / 4096)), that is C / 16 in integer ET

The ET bin uses C as summed, so a saturated cluster is always in bin 15. A
cluster whose rounded ET is 0 never enters the list.

τ candidates
~~~~~~~~~~~~

The τ finder looks at the calibrated towers of rows η − 3 to η + 3 around
each centre, with the same φ wrap and zero rows outside the grid as the e/γ
finder. It looks for narrow hadronic deposits of one or two prongs.

A position (η, φ) with calibrated ET e is a τ seed when every condition
holds:

* e ≥ TAU_SEED_THR × 256.
* e is strictly greater than the towers of rows η + 1 and η + 2 in
  columns φ − 2 to φ + 2.
* e is greater than or equal to the towers of rows η − 1 and η − 2 in
  columns φ − 2 to φ + 2.
* In row η, the centre-row condition of the jet seed rule holds with a reach
  of two. T(φ) holds when e(φ) ≥ e(φ ± k) for k = 1 and 2, and F(φ) holds
  when e(φ) = e(φ + k) for k = 1 or 2, indices modulo 72. The condition
  holds when T(φ) holds and either F(φ) is false, or no position of the row
  has T true and F false and φ is the highest position with T true.

A seed thus dominates every tower of its 5 × 5 neighbourhood. Two equal
towers two columns apart in one row give one seed, at the higher φ in index
order across the wrap (towers at φ 71 and 1 give the seed at φ 1). Two τ
seeds in one row are at least three columns apart.

Each seed has these sums of calibrated ET, all with the eight fraction bits
kept:

* The core C over rows η − 1 to η + 1 and columns φ − 1 to φ + 1, the e/γ
  cluster sum.
* Four strips of three towers that border the core: N over row η + 2 and
  S over row η − 2, both in columns φ − 1 to φ + 1, and E over column
  φ + 2 and W over column φ − 2, both in rows η − 1 to η + 1.
* The τ energy T = C + max(N, S, E, W). Only the value of the largest strip
  matters, so equal strips need no tie rule.
* The isolation energy I = S7 − T, with S7 the sum over rows η − 3 to
  η + 3 and columns φ − 3 to φ + 3. I is never negative.
* The τ is saturated when the seed tower is saturated. Because the seed
  dominates its core and strips, a saturated tower among them always comes
  with a saturated seed.

The seed gives a τ when its hadronic code is at least TAU_HAD_MIN and
either T ≥ TAU_THR × 256 or the τ is saturated. TAU_HAD_MIN = 0 accepts
every seed. A seed that gives no τ is still a seed.

.. list-table:: τ candidate fields
   :header-rows: 1

   * - Field
     - Value
   * - ET
     - 0xFFFF when the τ is saturated, otherwise floor((T + 128) / 256)
   * - η, φ
     - the seed
   * - saturated
     - the τ is saturated
   * - isolated
     - I ≤ TAU_ISO[b][k] × 256, with η bin b = floor(η / 4) and ET bin
       k = min(15, floor(T / 4096))

A τ whose rounded ET is 0 never enters the list. The cleared bank has every
τ parameter at 0, so every seed gives a τ. Its calibration gives 0 for
every tower except a raw ET of 511, which is saturated, so before the first
commit the only τs are those of saturated seeds, as for jets.

Large-radius jets
~~~~~~~~~~~~~~~~~

The large-radius finder looks at fixed blocks of 3 × 3 calibrated towers.
Block row r holds tower rows 3r to 3r + 2 and block column c holds φ 3c to
3c + 2, so there are 24 block columns, which wrap like φ, and
LRJ_BLOCK_ROWS = ceil(NUM_ROWS / 3) block rows. The last block row of the
large build holds rows 54 and 55 and a row of zeros. A block's ET B is the
sum of its nine calibrated towers with the eight fraction bits kept, and the
block is saturated when one of its towers is. Masked towers and cut rows
read as zero, and block rows outside 0 to LRJ_BLOCK_ROWS − 1 read as zero
blocks. Events never share a block or a window.

A block (r, c) with ET B is a large-radius seed when every condition holds:

* B ≥ LRJ_SEED_THR × 256.
* B is strictly greater than the blocks of block rows r + 1 and r + 2 in
  block columns c − 2 to c + 2.
* B is greater than or equal to the blocks of block rows r − 1 and r − 2
  in block columns c − 2 to c + 2.
* In block row r, the centre-row condition of the jet seed rule holds with
  a reach of two over the 24 block columns. T(c) holds when B(c) ≥ B(c ± k)
  for k = 1 and 2, and F(c) holds when B(c) = B(c + k) for k = 1 or 2,
  indices modulo 24. The condition holds when T(c) holds and either F(c) is
  false, or no block of the row has T true and F false and c is the highest
  block column with T true.

A seed thus dominates its 5 × 5 blocks. Two equal blocks two block columns
apart in one block row give one seed, at the higher block column in index
order across the wrap (blocks in block columns 23 and 1 give the seed in
block column 1), and two equal blocks three apart give two. Two seeds in one
block row are at least three block columns apart.

The seed's ET S is the sum of B over block rows r − 2 to r + 2 and block
columns c − 2 to c + 2, which is 15 × 15 towers. The large-radius jet is
saturated when a tower of those 15 × 15 is saturated. A seed gives a
large-radius jet when S ≥ LRJ_THR × 256 or the jet is saturated. No
pile-up subtraction and no jet calibration apply.

.. list-table:: Large-radius candidate fields
   :header-rows: 1

   * - Field
     - Value
   * - ET
     - 0xFFFF when the jet is saturated, otherwise min(0xFFFF, floor((S + 128) / 256))
   * - η, φ
     - 3r + 1 and 3c + 1, the centre tower of the seed block
   * - saturated
     - set whenever ET is 0xFFFF, whether from a saturated tower, the clamp
       or the rounding
   * - isolated
     - zero

A large-radius jet whose rounded ET is 0 never enters the list. The cleared
bank has both large-radius thresholds at 0, so every seed is tested, but
its calibration gives 0 for every tower except a raw ET of 511. Before the
first commit the only large-radius jets are therefore those around a
saturated tower, as for jets.

Energy sums
~~~~~~~~~~~

Four sums are formed for every event. ET and missing ET take the calibrated
towers of the rings SUM_ETA first to last. HT and missing HT take every
calibrated jet of the event (not only the listed ones) whose ET is at least
HT_THR and whose η lies from HT_ETA first to last. Both limits of a range are
included, and a range whose first ring is above its last takes nothing. The
three parameters come from the event's bank. Every quantity below is an exact
integer up to the step that rounds it. No accumulator wraps or saturates for
any input the links can deliver.

With e the calibrated ET of a tower in units of 1/256 and E the ET of a jet:

* S = Σ e over the towers in range, and ET = floor((S + 128) / 256).
* HT = Σ E over the jets in range.
* K(φ) = Σ e over the towers in range of column φ.

Trigonometric tables
^^^^^^^^^^^^^^^^^^^^

For φ = 0 to 71 the tables hold

* COS(φ) = round(cos((φ + 0.5) × 5°) × 2^24)
* SIN(φ) = round(sin((φ + 0.5) × 5°) × 2^24)

rounded half away from zero, as 25-bit two's complement values. No entry
lies within 0.02 of a half. The tables are generated by
``scripts/gen_sum_tables.py`` into ``rtl/units/amu_sum_trig.v``.

Missing vectors
^^^^^^^^^^^^^^^

Each missing vector is minus the vector sum. Its components x and y are in
units of 1/256, with ⌊ ⌋ rounding towards minus infinity.

.. list-table::
   :header-rows: 1

   * - Sum
     - X, Y
     - x, y
   * - missing ET
     - X = −Σ K(φ) COS(φ), Y = −Σ K(φ) SIN(φ) over φ = 0 to 71, in units of 2^−32
     - ⌊X / 2^24⌋, ⌊Y / 2^24⌋
   * - missing HT
     - X = −Σ E COS(φ), Y = −Σ E SIN(φ) over the jets in range, φ of the seed, in units of 2^−24
     - ⌊X / 2^16⌋, ⌊Y / 2^16⌋

Magnitude and phase
^^^^^^^^^^^^^^^^^^^

Both vectors are reduced by the same rule. A zero vector (x = y = 0) gives
magnitude 0 and phase bin 0. Any other vector is first turned by a multiple
of 90° into the quadrant x₀ > 0, y₀ ≥ 0:

.. list-table::
   :header-rows: 1

   * - Quadrant q
     - Condition
     - x₀
     - y₀
   * - 0
     - x > 0, y ≥ 0
     - x
     - y
   * - 1
     - x ≤ 0, y > 0
     - y
     - −x
   * - 2
     - x < 0, y ≤ 0
     - −x
     - −y
   * - 3
     - x ≥ 0, y < 0
     - −y
     - x

Then, with z₀ = 0, ten vectoring steps i = 0 to 9 are taken. Each shift
``>>`` is arithmetic, that is ⌊v / 2^i⌋.

* If yᵢ ≥ 0: xᵢ₊₁ = xᵢ + (yᵢ >> i), yᵢ₊₁ = yᵢ − (xᵢ >> i), zᵢ₊₁ = zᵢ + Aᵢ.
* Otherwise: xᵢ₊₁ = xᵢ − (yᵢ >> i), yᵢ₊₁ = yᵢ + (xᵢ >> i), zᵢ₊₁ = zᵢ − Aᵢ.

Aᵢ is atan(2^−i) in units of 2.5° / 4096, rounded to the nearest integer.

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - Aᵢ
     - 73728
     - 43524
     - 22997
     - 11674
     - 5859
     - 2933
     - 1467
     - 733
     - 367
     - 183

The magnitude is M = ⌊(x₁₀ × 636751 + 2^27) / 2^28⌋, where 636751 is
2^20 divided by the gain of the ten steps (1.6467592), rounded. The phase
bin is 36q + ⌊z′ / 4096⌋ with z′ = min(max(z₁₀, 0), 147455), so the bin never
leaves the quadrant. After ten steps the angle left over is below 0.12°, far
inside a phase bin of 2.5°.

Sum words and overflow
^^^^^^^^^^^^^^^^^^^^^^

The value of each sum word is the sum (ET, HT) or the magnitude M, limited
to 0xFFFF. The overflow bit is set when the unlimited value exceeds 0xFFFF.
An overflow is part of the event's saturation state, which the CRC word of
the frame carries (Output frames). SATURATIONS and the cross-trigger
saturation lane count an event in which some calibrated tower is saturated
or some sum word has its overflow bit set.

Lists
-----

Each list holds the best TOP_N candidates of the event, ordered by higher
ET, then lower η, then lower φ. A candidate of ET 0 never enters a list.
Lists with fewer candidates end in zero words.

.. list-table:: Candidate word
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - ET
   * - 21:16
     - η
   * - 28:22
     - φ
   * - 29
     - saturated
   * - 30
     - isolated (e/γ and τ only, zero in jets and large-radius jets)
   * - 31
     - zero

.. list-table:: Sum word
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - value or magnitude
   * - 23:16
     - phase bin (missing ET and missing HT), zero otherwise
   * - 24
     - overflow
   * - 31:25
     - zero

Output frames
-------------

Every event gives one frame on each of the four output links. The four
frames start in the same cycle and their words are on consecutive cycles
with ``ofm_valid_o`` high. ``ofm_sof_o`` is high with word 0. Outside frames
``ofm_valid_o`` and ``ofm_sof_o`` are low and ``ofm_data_o`` is zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header word 0
   * - 1
     - header word 1
   * - 2 to 1 + P
     - payload, P = 7 (large) or 4 (small)
   * - 2 + P
     - CRC-32 of words 0 to 1 + P in bits 31:0, saturation in bit 32, zero in bits 63:33

The CRC is the zlib CRC-32 of the frame's words taken as bytes, least
significant byte first.

The saturation bit of the CRC word is set when header word 0 bit 61 is set
or some sum word of the event has its overflow bit set, and it is the same
on all four links. The CRC does not cover it. A sink can check it against
bit 61 and the overflow bits on the links that carry the sum words. The
header does not wait for the sums, which are needed only for the last
payload word.

.. list-table:: Header word 0 (the same on every link)
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - event number
   * - 43:32
     - crossing ID of the slot's first crossing
   * - 58:44
     - configuration ID of the event's bank
   * - 59
     - physical bank of the event
   * - 60
     - predicted: the event count was not loaded
   * - 61
     - tower saturation: some calibrated tower of the event is saturated
   * - 62
     - link error: some input link is errored in this event
   * - 63
     - restart: first event after reset or resync

.. list-table:: Header word 1 of output link k
   :header-rows: 1

   * - Bits
     - Field
   * - 35:0
     - masked input links of this event
   * - 44:36
     - errored bits of input links 9k to 9k + 8 (bit 36 + j is link 9k + j)
   * - 45
     - rows cut: an orbit marker cut the event's rows (the same on every link)
   * - 46
     - configuration error: a table word read for the event was uncorrectable (Protected tables, the same on every link)
   * - 63:47
     - zero

The payload is a sequence of 32-bit slots. Payload word p of output link k
holds slot 8p + 2k in bits 31:0 and slot 8p + 2k + 1 in bits 63:32. The
jet list takes slots 0 to TOP_N − 1, the e/γ list slots TOP_N to
2 × TOP_N − 1, the τ list slots 2 × TOP_N to 3 × TOP_N − 1, the
large-radius list slots 3 × TOP_N to 4 × TOP_N − 1, and the sum words ET,
HT, missing ET and missing HT the next four slots. The remaining slots are
zero. A frame is therefore 10 words long in the large build (56 slots,
slots 52 to 55 zero) and 7 words in the small build (32 slots, slots 28 to
31 zero).

Latency
-------

The latency of an event is the number of cycles from the cycle in which its
last input word is on ``lnk_data_i`` to the cycle in which the CRC word of
its frame is on ``ofm_data_o``. It is constant for every event, bank and
mask state.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large
     - Small
     - Limit
   * - from the latest allowed trailer arrival (LATENCY_FIXED)
     - 47
     - 47
     - 48
   * - from the actual last word, with every link at the earliest arrival
     - 63
     - 63
     - 64

The latest allowed trailer arrival is the cycle of slot s in which the
phase equals WINDOW + NUM_ROWS + 2, counted on from the slot start. One
event is processed per slot at full link occupancy.

Host port and registers
-----------------------

The host port is an AXI4-Lite slave with 32-bit data and a 16-bit byte
address. Only whole aligned words are accessed.

* AW and W are accepted in either order. A write is accepted in the cycle
  in which the later of its two handshakes completes.
* Writes bound for a unit (link registers and the banked tables held in
  units) are posted to a queue of four entries and their response is sent
  when they enter it. Writes to registers held in amu_cfg (the cfg block and
  the banked parameters) take effect when accepted.
* A read is not performed until the queue is empty. A read therefore sees
  every write whose response has been sent before the read was accepted,
  and software can use a read as a write barrier.
* Responses come in the order of the requests on each channel. One read and
  one write are in progress at most.
* SLVERR is returned at once, and nothing changes, for: an address that is
  not in the map below, a write with a byte strobe clear, a write to a
  read-only register, a write to the active view, and a write to the shadow
  view or BANK_CRC while the shadow is locked.
* A read of a banked table word that holds an uncorrectable error answers
  SLVERR with data zero (Protected tables). This SLVERR comes with the read
  data, after the read has been performed.
* Reserved bits read as zero and writes to them are ignored.

Address bits 1:0 are ignored. A write to a register held in amu_cfg that is
accepted in cycle a is visible in reads and on the unit ports from cycle
a + 3, and its response follows then. The lock of the shadow and the
conditions that refuse a commit are taken as they stood at the start of the
cycle of acceptance (Drain and lock).

The map has a plain space and two views of the banked space.

.. list-table::
   :header-rows: 1

   * - Range
     - Content
   * - 0x0000 to 0x03FF
     - configuration and commit block
   * - 0x0400 to 0x0FFF
     - link block
   * - 0x1000 to 0x1FFF
     - debug block (under Cross-trigger and spy)
   * - 0x8000 to 0xBFFF
     - banked space, shadow view (read and write)
   * - 0xC000 to 0xFFFF
     - banked space, active view (read only)

Configuration and commit block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x414D5543
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - 7:0 NUM_ROWS, 15:8 SLOT_CYCLES, 23:16 TOP_N
   * - 0x008
     - STATUS
     - RO
     - 0
     - 0 sweep done, 1 running (events are started, set from the orbit marker that starts or restarts events, also when its slot 0 starts no event), 2 active bank, 3 shadow writable, 5:4 commit state (0 idle, 1 checking, 2 armed)
   * - 0x00C
     - COMMIT_STATUS
     - RO
     - 0
     - 3:0 latest commit outcome (codes below)
   * - 0x010
     - COMMIT
     - RW
     - 0
     - 31:0 event number E; a write starts a commit, and a read returns E of the latest commit that started checking
   * - 0x014
     - BANK_CRC
     - RW
     - 0
     - 31:0 expected CRC-32 of the shadow bank
   * - 0x018
     - COMPUTED_CRC
     - RO
     - 0
     - 31:0 CRC-32 found by the latest check
   * - 0x01C
     - INFLIGHT
     - RO
     - 0
     - 3:0 events in flight on bank 0, 11:8 on bank 1
   * - 0x020
     - SNAPSHOT
     - WO
     - 0
     - 0 write 1 to copy every counter into its snapshot (reads 0)
   * - 0x024
     - ECC_CTRL
     - RW
     - 0x00040001
     - 0 scrub enable, 23:8 SCRUB_PERIOD (Protected tables)
   * - 0x028
     - ECC_STATUS
     - RW1C
     - 0
     - bit 2g corrected and bit 2g + 1 uncorrectable, sticky, for table group g
   * - 0x02C
     - ECC_ERROR_ADDR
     - RW1C
     - 0
     - 31 valid (write 1 to clear), 26:24 group, 20 physical bank, 15:0 word
   * - 0x040 to 0x094
     - counters, live
     - RO
     - 0
     - see below
   * - 0x0C0 to 0x114
     - counters, snapshot
     - RO
     - 0
     - same order

.. list-table:: Counters (32 bits, saturating at 0xFFFFFFFF)
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x00
     - EVENTS
     - events started (tagged)
   * - 0x04
     - FRAMES
     - frames sent
   * - 0x08
     - COMMITS
     - bank switches made
   * - 0x0C
     - REFUSED_WRITE_PENDING
     - commits refused with that code
   * - 0x10
     - REFUSED_BUSY
     -
   * - 0x14
     - REFUSED_TOO_LATE
     -
   * - 0x18
     - REFUSED_CRC
     -
   * - 0x1C
     - ACCEPTS
     - accept strobes
   * - 0x20
     - RESYNCS
     - resync strobes
   * - 0x24
     - ORBIT_ERRORS
     - orbit markers out of place
   * - 0x28
     - SATURATIONS
     - frames sent with the saturation bit of the CRC word set
   * - 0x2C
     - DROPPED
     - events dropped by a resync
   * - 0x30
     - ROWS_CUT
     - frames sent with the rows cut flag, counted at the CRC word
   * - 0x34
     - REFUSED_UNCORRECTABLE
     - commits refused with that code
   * - 0x38 + 8g
     - ECC_CORRECTED(g), g = 0 to 3
     - scrubber write-backs performed in table group g
   * - 0x3C + 8g
     - ECC_UNCORRECTABLE(g), g = 0 to 3
     - reads of an uncorrectable word of table group g, by any reader

Link block
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x400
     - WINDOW
     - RW
     - 16
     - 6:0 phase of the latest allowed start-of-frame arrival
   * - 0x404
     - LOCKED_LO
     - RO
     - 0
     - links 31:0 locked
   * - 0x408
     - LOCKED_HI
     - RO
     - 0
     - 3:0 links 35:32 locked
   * - 0x40C
     - MASKED_LO
     - RO
     - 0xFFFFFFFF
     - links 31:0 masked in the latest event
   * - 0x410
     - MASKED_HI
     - RO
     - 0xF
     - 3:0 links 35:32
   * - 0x414
     - COUNT_STATUS
     - RO
     - 0
     - 0 event count loaded
   * - 0x418
     - LAST_EVENT
     - RO
     - 0
     - 31:0 number of the latest event started
   * - 0x800 + 16l
     - LINK_CRC_ERRORS
     - RO
     - 0
     - 15:0 CRC errors of link l (saturating)
   * - 0x804 + 16l
     - LINK_ALIGN_LOSSES
     - RO
     - 0
     - 15:0 alignment losses and number mismatches
   * - 0x808 + 16l
     - LINK_MASKED_EVENTS
     - RO
     - 0
     - 15:0 events in which link l was masked
   * - 0x80C + 16l
     - LINK_STATUS
     - RO
     - 0x2
     - 0 locked, 1 masked, 6:2 good frames in a row (0 to 16), 12:8 skew
   * - 0xC00 + 16l to 0xC08 + 16l
     - snapshots
     - RO
     - 0
     - the three link counters at the latest snapshot

Banked space
~~~~~~~~~~~~

The banked space holds every run-time parameter twice, as physical banks 0
and 1. The active bank is used by new events and the other is the shadow.
Addresses below are offsets from 0x8000 (shadow view) or 0xC000 (active
view). Ring r runs from 0 to NUM_ROWS − 1.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x0000
     - CONFIG_ID
     - 14:0 configuration ID, sent in every frame header
   * - 0x0004
     - PUS_MODE
     - 0 pile-up mode (0 none, 1 strips)
   * - 0x0008
     - JET_SEED_THR
     - 9:0 jet seed threshold, integer ET
   * - 0x000C
     - EG_SEED_THR
     - 9:0 e/γ seed threshold
   * - 0x0010
     - EG_CLUSTER_THR
     - 13:0 e/γ cluster threshold
   * - 0x0014
     - EG_HAD_MAX
     - 2:0 highest hadronic code kept
   * - 0x0018
     - SUM_ETA
     - 5:0 first ring, 13:8 last ring of ET and missing ET
   * - 0x001C
     - HT_ETA
     - 5:0 first ring, 13:8 last ring of HT and missing HT
   * - 0x0020
     - HT_THR
     - 15:0 jet ET threshold for HT
   * - 0x0024
     - TAU_SEED_THR
     - 9:0 τ seed threshold, integer ET
   * - 0x0028
     - TAU_THR
     - 13:0 τ threshold on T, integer ET
   * - 0x002C
     - TAU_HAD_MIN
     - 2:0 lowest hadronic code of a τ seed
   * - 0x0030
     - LRJ_SEED_THR
     - 13:0 large-radius seed threshold on the block ET, integer ET
   * - 0x0034
     - LRJ_THR
     - 15:0 large-radius threshold on S, integer ET
   * - 0x0800 + 4(8r + s)
     - CAL_SEG
     - 8:0 breakpoint, 20:9 slope, 30:21 offset of tower segment s
   * - 0x1000 + 4(4r + w), w = 0 to 2
     - TOWER_MASK
     - bit i masks tower φ = 32w + i (word 2 bits 7:0 only)
   * - 0x2000 + 4(16r + 2s)
     - JCAL_SEG0
     - 16:0 breakpoint, 28:17 slope of jet segment s
   * - 0x2004 + 4(16r + 2s)
     - JCAL_SEG1
     - 15:0 offset of jet segment s
   * - 0x3000 + 4(16b + k)
     - EG_ISO
     - 15:0 isolation limit of η bin b (0 to NUM_ROWS / 4 − 1) and ET bin k (0 to 15), integer ET
   * - 0x3800 + 4(16b + k)
     - TAU_ISO
     - 15:0 τ isolation limit of η bin b and ET bin k, as EG_ISO

The bank CRC is the zlib CRC-32 of the implemented banked words of the
shadow in ascending address, which is the order of the table (scalars from
0x0000 to 0x0034, then every CAL_SEG, TOWER_MASK, JCAL_SEG0, JCAL_SEG1,
EG_ISO and TAU_ISO word), each word as read (reserved bits zero) and taken
least significant byte first. That is CFG_CRC_WORDS words, 1,974 in the
large build and 854 in the small one.

Protected tables
----------------

Every banked table held in a unit RAM carries an error-correcting code in
both physical banks: the calibration rings (CAL_SEG with TOWER_MASK), the
jet calibration rings (JCAL_SEG0 and JCAL_SEG1), EG_ISO and TAU_ISO. One
error in a granule is corrected and two are detected. The banked scalars,
the plain registers, the pipeline registers, the deskew buffers, the
window, the sorters and the spy buffers are not protected.

.. list-table:: Table groups
   :header-rows: 1

   * - Group g
     - Table
     - Word
     - Data bits
     - Granules
     - Stored bits
   * - 0
     - CAL
     - ring r: CAL_SEG s in bits 31s + 30 to 31s (breakpoint, slope, offset as in the register), TOWER_MASK in bits 319:248 (φ i at bit 248 + i)
     - 320
     - 5 of 64
     - 360
   * - 1
     - JCAL
     - ring r: segment s in bits 45s + 44 to 45s (breakpoint 16:0, slope 28:17, offset 44:29)
     - 360
     - 5 of 64, 1 of 40
     - 407
   * - 2
     - EG_ISO
     - one limit, η bin b and ET bin k
     - 16
     - 1 of 16
     - 22
   * - 3
     - TAU_ISO
     - one limit, η bin b and ET bin k
     - 16
     - 1 of 16
     - 22

The word number w of a table is r for CAL and JCAL and 16b + k for EG_ISO
and TAU_ISO. A host register reaches the word that holds its fields.

Code
~~~~

The data bits of a word are cut into granules from bit 0 up, 64 bits each,
the last one shorter. A granule of k data bits carries r Hamming check bits,
r the least number with 2^r ≥ k + r + 1, and one parity bit, so 8 check bits
for 64 data bits, 7 for 40 and 6 for 16.

* The Hamming positions run from 1 to k + r. Check bit j sits at position
  2^j, and the data bits fill the other positions in ascending order (data
  bit 0 at position 3, bit 1 at 5, bit 2 at 6, bit 3 at 7, bit 4 at 9).
* Check bit j is the XOR of the data bits whose position has bit j set.
* The parity bit is the XOR of the k data bits and the r check bits.
* The stored word holds the data bits in its low bits and then the check
  fields of granule 0, 1 and so on, each field the r check bits in its low
  bits and the parity bit above them.

An all-zero word is a valid codeword. On a read the syndrome s is the XOR of
the stored and the recomputed check bits, and p is the XOR of every stored
bit of the granule.

.. list-table::
   :header-rows: 1

   * - Syndrome and parity
     - Granule
   * - s = 0, p = 0
     - clean
   * - p = 1, s = 0 or s = 2^j
     - corrected, the error is in a check or parity bit and the data are used as stored
   * - p = 1, s a data position
     - corrected, that data bit is inverted
   * - p = 1, s > k + r
     - uncorrectable
   * - p = 0, s ≠ 0
     - uncorrectable

A word is corrected when no granule is uncorrectable and at least one is
corrected, and uncorrectable when some granule is uncorrectable. Three or
more errors in a granule can be taken for one and miscorrected.

Readers
~~~~~~~

Every reader decodes the word it reads. A corrected word is used with its
corrected data, and the RAM is not written by the read. An uncorrectable
word is used as zero, except a CAL word, which is used with zero segments
and every tower of its ring masked, so a masked tower stuck at raw ET 511
cannot reappear as saturated.

.. list-table::
   :header-rows: 1

   * - Reader
     - Uncorrectable word
   * - pipeline, for an event
     - the word is used as above, and the event's frame has header word 1 bit 46 set on every link
   * - host or JTAG read of the shadow or active view
     - SLVERR with data zero
   * - commit check
     - the word is taken as zero in COMPUTED_CRC, and the commit is refused with UNCORRECTABLE
   * - host field write into a CAL or JCAL word
     - the other fields of the word are written as zero and the word gets a valid code; software rewrites every field of the word
   * - scrubber
     - the word is left as it is

Every event reads every word of its bank's four tables, so every event
that runs on a bank with an uncorrectable word is flagged until the word is
rewritten. A host write replaces the whole word for EG_ISO and TAU_ISO and
one field for CAL and JCAL, whose word is read, corrected, merged and
written again. A host field write into a corrected word writes the
corrected word with the new field.

Scrubbing
~~~~~~~~~

Each table group has a scrubber, which reads every word of its RAMs in both
banks in turn and starts again. A scrub read takes a cycle in which neither
the pipeline, nor the configuration bus, nor the sweep uses that RAM, and
at most one scrub read of a group is made in any SCRUB_PERIOD consecutive
cycles (ECC_CTRL bits 23:8, 0 is taken as 1). With scrubbing enabled
(ECC_CTRL bit 0), every word of a group is therefore read within
(number of words of the group in both banks) × SCRUB_PERIOD cycles plus
the cycles in which its RAMs are busy. A group has, over both banks, 128
CAL words (64 per bank, rings past NUM_ROWS − 1 included), 112 JCAL words
and 448 EG_ISO or TAU_ISO words in the large build, and 64, 48 and 192 in
the small one.

* A scrub read that finds a corrected word writes the corrected codeword
  back in a later cycle in which the RAM is free, and counts it in
  ECC_CORRECTED(g) when it is written. The decode takes two cycles after the
  scrub read, and no other scrub read of the group is made from its end
  until the write-back. With SCRUB_PERIOD below 3, reads made in those two
  cycles are dropped and made again after the write-back.
* A write to the same word by the configuration bus or the sweep in the
  cycle of the scrub read or later, before the write-back, cancels the
  write-back. A write-back never restores old data.
* A write-back does not change the decoded value of the word. It is
  allowed in a locked shadow and during a commit check, and it never makes a
  write pending.
* A scrub read that finds an uncorrectable word counts it and leaves it.
* Scrubbing starts when the bank-clear sweep ends. A core reset drops a
  pending write-back. A change of ECC_CTRL takes effect at the next scrub
  read, and a pending write-back is still made when scrubbing is disabled.
  A resync does not affect the RAMs or the scrubbers.

Status and counts
~~~~~~~~~~~~~~~~~

* ECC_STATUS bit 2g is set by any read of group g that corrects a word,
  pipeline, bus or scrubber, and bit 2g + 1 by any read that meets an
  uncorrectable word. Writing 1 clears a bit. A set and a clear in one
  cycle leave the bit set.
* ECC_CORRECTED(g) counts write-backs made. Corrections by the pipeline and
  the bus are not counted, because one upset would count once per event
  until it is scrubbed.
* ECC_UNCORRECTABLE(g) counts every read of an uncorrectable word, by the
  pipeline, the bus, the commit check and the scrubber. The pipeline reads
  every CAL and JCAL word once per event, and the 16 EG_ISO or TAU_ISO words
  of an η bin together once for each of the bin's four rings. A word
  therefore counts once (CAL, JCAL) or four times (EG_ISO, TAU_ISO) per
  event on its bank, and again at each scrub read. A host read, the read of
  a field write and the commit check count once for every register they
  read from the word, so the check counts a CAL word 11 times and a JCAL
  word 16 times. Several reads of a group can count in one cycle.
* ECC_ERROR_ADDR records the first uncorrectable read while its valid bit
  is clear, with the group, bank and word. Its fields read zero while the
  valid bit is clear. When several meet in one cycle,
  the lowest group is recorded, and inside a group the choice is free.
  Writing 1 to bit 31 clears the valid bit.
* IRQ_STATUS bit 1 (Debug block) is set by every uncorrectable read.
* The counters are 32 bits, saturate and are copied by SNAPSHOT with the
  others. None of these registers is banked or covered by the bank CRC.

The bench can place errors in the RAMs directly. A double error in the
active bank stays until the host rewrites the word, which it can do only
after committing the other bank and waiting for the drain.

Commit
------

The host fills the shadow view, writes BANK_CRC, makes sure its writes have
completed (by reading any register), and writes COMMIT with the event
number E from which the new bank is to be used.

A COMMIT write accepted in cycle a is refused at once, with the first code
that applies:

#. WRITE_PENDING when a write to a banked table is in the queue or not yet
   taken by its unit.
#. BUSY when a commit is checking or armed, or the shadow is draining.
#. TOO_LATE when an event with number E or later (32-bit serial order, in
   which a follows b when a − b modulo 2^32 is below 2^31) has been tagged
   in cycle a or earlier. The comparison is made against the most recent
   entered event.

Otherwise the commit is checking. The shadow is locked and read in the CRC
order, one word per cycle. The check ends in cycle
a + CFG_CHECK_CYCLES (1,982 in the large build, 862 in the small one).

* A word read by the check that holds an uncorrectable error refuses the
  commit with UNCORRECTABLE, which takes precedence over CRC_MISMATCH and
  TOO_LATE. The check still reads every word, and the word is taken as zero
  for COMPUTED_CRC (Protected tables).
* A CRC mismatch with BANK_CRC refuses the commit with CRC_MISMATCH, which
  takes precedence over TOO_LATE.
* When an entered event with number E or later has been tagged after
  cycle a and by cycle a + CFG_CHECK_CYCLES, and after any resync in that
  time, the commit is refused with TOO_LATE.
* Otherwise the commit is armed from the next cycle.

A refused commit unlocks the shadow. A refusal never disturbs a commit
that is already checking or armed.

Tag decision
~~~~~~~~~~~~

Every event is tagged once. The tag cycle of the event of slot s is the
cycle of slot s in which the phase equals WINDOW + LNK_DLY (LNK_DLY = 5),
counted on from the slot start, that is LNK_DLY − 1 cycles after the latest
allowed arrival of its word 1. When a commit is armed and the event's number is E or later,
the active bank flips first and the event takes the new bank. The commit is
then done, the outcome is SWITCHED, and COMMITS is incremented. Otherwise
the event takes the active bank.

An event whose number is predicted (the count is not loaded) is never
counted as entered. It neither flips the bank nor makes a commit TOO_LATE,
and the decisions are taken again from the event that loads the count.
Numbers are compared only after loading, so a resync that restarts the
count cannot switch a bank early.

.. list-table:: Commit outcome codes (COMMIT_STATUS bits 3:0)
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - NONE
     - no commit since reset
   * - 1
     - CHECKING
     - the latest commit is being checked
   * - 2
     - ARMED
     - the latest commit passed its check and waits for its event
   * - 3
     - SWITCHED
     - the bank was switched for the commit's event
   * - 4
     - WRITE_PENDING
     - refused, a banked write was still pending
   * - 5
     - BUSY
     - refused, a commit was in progress or the shadow was draining
   * - 6
     - TOO_LATE
     - refused, the event had already entered
   * - 7
     - CRC_MISMATCH
     - refused, the shadow's CRC differs from BANK_CRC
   * - 8
     - UNCORRECTABLE
     - refused, a word of the shadow held an uncorrectable error

The field holds the most recent change, so a BUSY refusal of a second commit
shows BUSY while the first stays armed (STATUS bits 5:4), and shows SWITCHED
once the first switches. A COMMIT write accepted in cycle a and refused at
once shows its code in the field and its counter from cycle a + 3, as any
write to amu_cfg. A decision or switch of the running commit in cycle d
shows from cycle d + 1. When both show from the same cycle (d = a + 2), the
field shows the running commit's outcome, and both counters count.

Drain and lock
~~~~~~~~~~~~~~

After a switch the old bank is the shadow but is still read by the events
in flight. A per-bank count of events in flight is raised when an event is
tagged and lowered when its frame's CRC word is sent or would have been
sent. The shadow is locked while a commit checks or is armed and while the
shadow's count is not zero. STATUS bit 3 is set when the shadow is
writable. Host reads of the shadow and the active view are allowed at all
times.

A write accepted in cycle a finds the lock as it stood at the start of
cycle a, and a COMMIT write finds BUSY the same way. The count lowered by a
CRC word in cycle a, a check that ends in cycle a and a switch in cycle a
therefore act on writes from cycle a + 1. Only TOO_LATE also counts an
event tagged in cycle a itself (Commit). Where a write meets the change
that unlocks the shadow, the outcome is:

.. list-table::
   :header-rows: 1

   * - Write accepted in the cycle of
     - Shadow view or BANK_CRC
     - COMMIT
   * - the CRC word of the last frame in flight on the shadow, sent or dropped
     - SLVERR
     - BUSY
   * - the end of a check that refuses the commit
     - SLVERR
     - BUSY
   * - the tag of the event that switches the bank, with nothing in flight on the old bank
     - SLVERR
     - BUSY

The same write accepted one cycle later finds the shadow writable.

Resync
------

A resync strobe sampled in cycle t has these effects:

* No event is started from cycle t + 1 on until the slot that begins at the
  next orbit marker, or the slot after it when that marker moves the phase
  (Orbit markers that move the phase), because the rows of dropped events
  still pass through the datapath.
* Every event whose frame would begin after cycle t + 1 is dropped. Its
  frame is not sent, it counts in DROPPED, and it leaves the in-flight count
  at the time its CRC word would have been sent. A frame already begun is
  completed with the event's own results.
* A commit that is checking or armed survives, and a switch already made
  stays made. Link masks and lock states are kept. The record of entered
  events is cleared, including an entry seen by a running check.
* An orbit marker sampled in cycle t itself does not restart events. The
  restart comes with the next marker, which is also excused from the orbit
  check.
* The event count is unloaded and reloads from the links, and the first
  event after the restart carries the restart flag.

Debug access
------------

A debugger on the five TAP pins reaches the same register window as the
host port. The path follows the DTP of "DTP debug and cross-trigger
overview" (section 1, JTAG Interface Unit, and section 3, Debug Access
Paths): an IEEE 1149.1 TAP in the TCK domain, a JTAG-to-AXI4-Lite bridge
whose request crosses into the core on a four-phase handshake, and an
arbiter in front of amu_cfg that shares the host port between the host and
the bridge. A bridge access is decoded, checked and answered by amu_cfg
exactly as a host access to the same address.

TAP
~~~

The controller is the 16-state machine of IEEE 1149.1, moved by TMS on
every rising edge of TCK. A state said below to capture, shift or update
acts at the rising edge of TCK at which the controller is in that state,
that is the edge that leaves it. There is no boundary-scan register.

* Shift registers move towards bit 0. At each shift edge TDI enters the top
  bit and bit 0 leaves, so the first bit on TDO is bit 0 of the captured
  value, and the first bit shifted in ends in bit 0 after exactly the
  register's length of shifts.
* ``jtag_tdo_o`` and ``jtag_tdo_oe_o`` change on the falling edge of TCK. At
  a falling edge in Shift-IR or Shift-DR the enable goes to 1 and TDO to
  bit 0 of the selected register. At a falling edge in any other state both
  go to 0.
* The instruction register is 5 bits long and captures 0b00001. Update-IR
  makes the shifted value the current instruction. When the controller
  enters Test-Logic-Reset the instruction becomes IDCODE, which is also the
  instruction after a TCK reset.

.. list-table:: Instructions
   :header-rows: 1

   * - Code
     - Name
     - Data register
     - Length
   * - 0x01
     - IDCODE
     - identification
     - 32
   * - 0x10
     - DBG_ACCESS
     - bridge access
     - 52
   * - 0x11
     - DBG_STATUS
     - bridge status
     - 2
   * - 0x1F
     - BYPASS
     - bypass
     - 1
   * - any other
     - BYPASS
     - bypass
     - 1

BYPASS captures 0. IDCODE captures 0x1A3C1001 (version 1 in bits 31:28,
part number 0xA3C1 in bits 27:12, manufacturer field 0 in bits 11:1, since
no JEDEC code is assigned, and bit 0 set). Update-DR has no effect on
either.

Bridge registers
~~~~~~~~~~~~~~~~

The bridge keeps three values in the TCK domain: the status, the address of
the latest access and the data of the latest access. A TCK reset sets them
to DONE, 0 and 0. The status reads BUSY while an access is in progress and
otherwise holds the outcome of the latest access.

.. list-table:: Bridge status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - DONE
     - the latest access completed with OKAY, or there was none since the TCK reset
   * - 1
     - FAILED
     - the latest access completed with SLVERR or DECERR, or was refused because of a core reset
   * - 2
     - BUSY
     - an access is in progress
   * - 3
     - DISABLED
     - the latest access was refused because debug is disabled, and nothing was issued

.. list-table:: DBG_ACCESS (52 bits)
   :header-rows: 1

   * - Bits
     - Shifted in (used at Update-DR)
     - Captured
   * - 1:0
     - operation: 0 none, 1 read, 2 write, 3 none
     - 0
   * - 17:2
     - byte address on the host port map
     - address of the latest access
   * - 49:18
     - write data
     - read data of the latest access when it was a read that ended DONE, else 0
   * - 51:50
     - ignored
     - status

DBG_STATUS captures the status in bits 1:0, and its Update-DR has no
effect. A debugger can poll with it, or with a DBG_ACCESS pass whose
operation is none.

An Update-DR of DBG_ACCESS with operation read or write is handled as
follows.

#. When the status captured in the same pass was BUSY, the update is
   dropped and nothing changes. The debugger repeats the access.
#. Otherwise the access is taken. The address is set from bits 17:2 and the
   data to 0.
#. When debug is disabled as seen in the TCK domain, the status becomes
   DISABLED and nothing is issued.
#. Otherwise, when the TCK domain sees the core in reset, the status becomes
   FAILED and nothing is issued.
#. Otherwise the status is BUSY and the request is raised to the core at the
   same edge. Only after a reset can the previous handshake still be open.
   The request is then raised at the first later rising edge of TCK at which
   it has closed.

Each DBG_ACCESS pass with an operation thus shows in its own captured
status whether it was taken (any status but BUSY), and its captured fields
are the outcome of the access before it. A debugger can issue accesses
back to back this way without losing or repeating one. A pass that reaches
Update-DR without a shift carries operation 0 and does nothing.

On the core side a write is one AXI4-Lite write with AW and W together,
WSTRB 0xF and PROT 0, and a read is one AXI4-Lite read, both to the byte
address given. OKAY ends the access DONE, and SLVERR or DECERR ends it
FAILED. The status changes only at rising edges of TCK, so a debugger that
stops TCK finds the outcome when it starts TCK again. An access waits as
long as a host access to the same address would wait (during the bank-clear
sweep, behind the write queue, or for a commit check), and the status is
BUSY meanwhile.

Debug disable
~~~~~~~~~~~~~

``dbg_disable_i`` high disables the bridge. The TAP, IDCODE, BYPASS and the
status are not affected. The pin passes through a two-stage synchronizer on
TCK and another on ``clk_i``, and each counts as asserted while its domain
is in reset. Each domain sees a change of the pin within three of its own
rising edges.

* An Update-DR that takes an access while the TCK domain sees the disable
  ends DISABLED, and nothing is issued.
* A request raised to the core and not yet taken by it when the core sees
  the disable is answered DISABLED, and nothing is issued.
* An access already issued on the core side completes and reports its own
  outcome.

When the disable rises during an access, the access therefore ends either
with its own outcome or DISABLED with nothing performed.

Arbiter
~~~~~~~

The arbiter passes the host port pins and the bridge to amu_cfg's host
port. The write channels (AW, W and B) and the read channels (AR and R)
are arbitrated apart, so one read and one write can be in progress
together, from either master, as on the host port alone.

* A channel is held by a master from the first handshake of its
  transaction (AW or W for a write, AR for a read) to the response handshake
  (B or R). The response goes to that master.
* A free channel is offered to one master, and a master's ready is low
  while the channel is not offered to it. The channel is offered to the
  host, unless the bridge requests it and either the host does not or it
  is the bridge's turn. A request for the write channel is AWVALID or
  WVALID, and for the read channel ARVALID.
* The turn passes to the bridge when a host transaction completes and to
  the host when a bridge transaction completes. It starts with the host.
* The offer is a register, so a change takes effect in the next cycle. It
  changes only in a cycle in which amu_cfg is shown no valid on that
  channel, and a master's AW, W or AR is hidden from amu_cfg from its
  handshake until the response. A valid shown to amu_cfg therefore stays,
  with its master, until it is taken.

With the bridge idle the channel stays offered to the host, so the host
port behaves cycle for cycle as without the arbiter, and every figure given
above for it holds. The bridge has at most one access in progress, so a
host transaction waits for at most one bridge transaction.

A read from either master waits for the write queue as described under Host
port and registers. A read accepted after the response of a master's write
therefore sees that write, and, since the bridge issues one access at a
time, every bridge read sees every earlier bridge write.

Resets
~~~~~~

A **TCK reset** (``jtag_trst_ni``) puts the controller in Test-Logic-Reset
with IDCODE, drives TDO and its enable to 0, sets the bridge registers to
DONE, 0 and 0, and lowers the request line. It is the only reset of the TCK
domain, so ``jtag_trst_ni`` must be asserted once after power-up. TMS must
be high at the two rising edges of TCK that release it.

* A request that the core had already taken completes on the core side,
  and its response is discarded. A request the core had not taken is never
  performed.
* The first access after the reset waits, BUSY, until the core side is done
  with the old one, and then gets its own outcome.

The reset by five rising edges with TMS high brings the controller to
Test-Logic-Reset and IDCODE only. The bridge keeps its access in progress
and its registers. Note that leaving Shift-DR with TMS high passes
Update-DR, so a TMS reset from inside a DBG_ACCESS shift updates it with
the bits shifted so far.

A **core reset** (``rst_ni``) resets the core side of the bridge and the
arbiter with the rest of the core. The core side tells the TCK domain that
it is up by a level, which a core reset clears and which passes through a
two-stage synchronizer on TCK. After the reset the core side keeps the
level low until it sees, through a synchronizer on ``clk_i``, that the TCK
domain has taken it low, then raises it, and takes requests only once it
sees that the TCK domain has taken it high. The TCK domain sees the core
in reset from within three rising edges of TCK after the internal core
reset is asserted, also for a reset shorter than a TCK period, and sees it
up again from the fourth rising edge of TCK after the level rises. While
TCK is stopped the core side waits, and takes no request.

* While the TCK domain sees the core in reset, an access in progress ends
  FAILED and its request line is lowered, and an Update-DR that takes an
  access ends FAILED at once.
* Every request raised before the TCK domain saw the reset has therefore
  been lowered before the core side takes a request, and the core side
  never performs it.

An access in progress at a core reset therefore ends FAILED, or with its
own outcome when the core had answered it before the reset and the TCK
domain takes that answer. An access that ends FAILED because of a core
reset is never performed after the reset, also when TCK is stopped across
the whole reset or the TCK domain sees the reset only after it has raised
the request.

Cross-trigger and spy
---------------------

The debug block joins on-chip conditions and four external trigger ports in
a cross-trigger matrix, after the pattern of "DTP debug and cross-trigger
overview", section 2 (Cross Trigger Network). Two spy buffers keep the
recent input rows and output frames, and stop on a trigger so that the host
can read the triggering event on the AXI4 port.

Lanes and matrix
~~~~~~~~~~~~~~~~

The matrix has eight input lanes and eight output lanes. Every lane carries
one-cycle pulses.

.. list-table::
   :header-rows: 1

   * - Lane
     - Input, raised in the cycle of
     - Output, acts on
   * - 0
     - link error: an error record with at least one errored link
     - input spy freeze
   * - 1
     - commit: a bank switch (the tagged record of the switching event)
     - frame spy freeze
   * - 2
     - saturation: the CRC word of a sent frame with its saturation bit set
     - counter snapshot, as a write of 1 to SNAPSHOT
   * - 3
     - accept: ``tmg_accept_i`` sampled high
     - interrupt, sets IRQ_STATUS bit 0
   * - 4 + p
     - a trigger received on port p
     - a trigger sent on port p

Output lane j pulses in cycle t + 1 when some input lane i pulses in cycle t
and bit i of XTRIG_ROUTE(j) is set. Several inputs in one cycle give one
output pulse. A route written in cycle w applies to input pulses from cycle
w + 1 on. The snapshot copies the counters as they stand in cycle t + 2, and
IRQ_STATUS bit 0 reads 1 from cycle t + 2.

Here and below, "a write taken in cycle w" is the cycle in which the debug
block takes the write from the configuration bus. For a host write accepted
in cycle a, with the write queue empty and no commit check running, w is
a + 4.

Trigger ports
~~~~~~~~~~~~~

Port p has four pads: request out ``xtrig_req_o[p]``, acknowledge in
``xtrig_ack_i[p]``, request in ``xtrig_req_i[p]`` and acknowledge out
``xtrig_ack_o[p]``. Each pad input passes a two-stage synchronizer, so it
is seen two or three cycles after it changes. The outputs are registered.
Bit p of XTRIG_MODE chooses the signalling of the port, 0 for wire-OR and
1 for point-to-point. Both pad directions of a port work at once.

A trigger to send is an output lane 4 + p pulse. The port is free or busy.
A trigger in cycle t on a free port raises ``xtrig_req_o[p]`` in cycle
t + 1. A trigger that finds the port busy is held, and it raises the request in
the cycle after the last busy cycle. One trigger is held per port. A trigger
that comes while one is already held is dropped and counted in
XTRIG_LOST(p).

In **wire-OR** mode a trigger is a pulse of L = XTRIG_STRETCH + 1 cycles.
``xtrig_req_o[p]`` is high for L cycles and then low for at least L cycles,
and the port is busy from the first high cycle to the last of those low
cycles. Each pulse and each gap takes L from XTRIG_STRETCH as it stands
in the cycle before it begins. ``xtrig_ack_i[p]`` is ignored and
``xtrig_ack_o[p]`` stays 0.
Received, a trigger is a rising edge of the synchronized
``xtrig_req_i[p]``: input lane 4 + p pulses in the cycle after the
synchronizer output rises. The remote must hold the request high and then
low for at least two cycles each. The port takes ``xtrig_req_i[p]`` as it
finds it. Where the board returns the chip's own request on it, a route from
input lane 4 + p to output lane 4 + p repeats without end, and software must
not set one.

In **point-to-point** mode each trigger is a four-phase handshake.

#. The port raises ``xtrig_req_o[p]``. While the synchronized
   ``xtrig_ack_i[p]`` is high on a port without a handshake, the port
   counts as busy and raises nothing. A trigger then held raises the request
   in the cycle after the first cycle in which the acknowledge reads low.
#. The remote raises its acknowledge. The port lowers the request in the
   cycle after the synchronized acknowledge is high.
#. The remote lowers its acknowledge. The first cycle in which the
   synchronized acknowledge reads low again is the last busy cycle.

The port is busy from the cycle the request rises to that last cycle. There
is no time limit, and a remote that never answers keeps the port busy.
Received, a request is answered the same way. When the synchronized
``xtrig_req_i[p]`` is high and ``xtrig_ack_o[p]`` is low, in the next cycle
``xtrig_ack_o[p]`` rises and input lane 4 + p pulses. When the synchronized
request is low, ``xtrig_ack_o[p]`` falls in the next cycle.

A received request counts as a trigger only after the port has seen the
synchronized request in low since the core reset or since its mode bit was
last written. The request-in synchronizers leave reset high for this
purpose. A request found high without that low is therefore no trigger. In
point-to-point mode it is still acknowledged, so that the remote can finish
its handshake.

Interrupt
~~~~~~~~~

IRQ_STATUS bit 0 is set by output lane 3 and bit 1 by a read of an
uncorrectable table word (Protected tables), and each is cleared by writing
1 to it. When a set and a clear fall in one cycle, the bit stays set.
``irq_o`` is high from the cycle after IRQ_STATUS bit i and IRQ_ENABLE bit i
are both set for some i, and low from the cycle after no such pair is
left.

Spy buffers
~~~~~~~~~~~

The **input spy** keeps the last 32 started events. For each it keeps the
rows in the link order of the input, as the words were deskewed and before
any masking or zeroing, with the control flag of every word, and the event
record (the tagged record and the error record). The words of a link that
is not locked are taken at the skew it last locked with, or at zero skew
after reset. The event of the input spy opens in the cycle of its tagged
record (T) and closes in the cycle of its error record (E). The tagged
record of an event is made in the cycle after its tag cycle, and its error
record six cycles after its latest allowed trailer arrival.

The **frame spy** keeps the output words of the last 32 sent frames, all
four links. A frame opens in the cycle of its word 0 on ``ofm_data_o`` (F)
and closes in the cycle of its CRC word (C = F + OFM_FRAME_WORDS − 1).
Dropped frames are not seen.

Each spy writes its events into 32 entries in turn, entry 0 first after
reset. The spy is armed, freezing or frozen.

* **Armed.** The spy records every event that opens while it is armed.
* **Freezing.** A freeze request has named an event. The spy records events
  until the named event has closed and is written, and then stops.
* **Frozen.** The spy writes nothing and its entries can be read on the
  AXI4 port.

A freeze request is an input spy freeze (output lane 0) or a frame spy
freeze (output lane 1) for lane inputs raised in cycle t, or a SPY_CTRL
freeze bit in a write taken in cycle t. It names an event by its number, so
that both spies stop on the same event when one trigger is routed to both.

.. list-table:: Event named by a freeze request
   :header-rows: 1

   * - Cause in cycle t
     - Named event
   * - link error (lane 0)
     - the event of the error record
   * - commit (lane 1)
     - the switching event
   * - saturation (lane 2)
     - the event of the frame
   * - any other lane, SPY_CTRL
     - the event with T ≤ t ≤ E, or else the next event whose tagged record comes after cycle t, with the number of that record, also after a resync

When several inputs routed to one freeze lane pulse in the same cycle, the
lowest-numbered lane of the table names the event. A lane freeze and a
SPY_CTRL freeze of one spy in the same cycle name the lane's event.

A spy takes the request in cycle t + 1 and compares the named number N with
the events it recorded last.

* N is the open event, or an event still to come: the spy goes on recording
  and stops on the first event numbered N or later (32-bit serial order).
  It is frozen from cycle E + 2 (C + 2) of that event.
* N is the latest or the one before the latest recorded event, and it has
  closed: the spy stops at once and is frozen from cycle t + 2. An event
  still open then, or opening or closing in cycle t + 1, is abandoned and
  its entry holds no event.
* N is older: the spy stops at once on the latest complete event.

A saturation thus stops the input spy on the event of the saturated frame,
which is usually the one before the open event, and a commit stops the frame
spy after the frame of the switching event. When the named event's frame is
dropped, the frame spy stops after the next frame sent, if its number is
later. A freeze request to a spy that is freezing or frozen is ignored.

A SPY_CTRL re-arm bit in a write taken in cycle w makes a frozen spy armed
from cycle w + 2. Its entries are kept, writing goes on at the entry after
the last one opened (an abandoned entry counts as opened), and an event
that opened before cycle w + 2 is not recorded. A beat read from cycle
w + 1 on answers SLVERR. A re-arm of a spy that is armed or freezing
withdraws its freeze request and changes nothing else.

The status registers give the state, the entry of the event the spy
stopped on, whether a lane or SPY_CTRL named it, the number of entries that
hold a complete event (0 to 32), and the event number. The input spy takes
the number from the tagged record and the frame spy from bits 31:0 of frame
word 0. When the spy stopped on entry k, entry (k − i) modulo 32 holds the
event recorded i events earlier, for i below the entry count, except for an
abandoned entry.

Debug block
~~~~~~~~~~~

The debug block is a unit on the configuration bus. It is not banked and is
not cleared by the sweep. Registers not listed answer SLVERR, as do writes
to read-only registers.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x1000 + 4j
     - XTRIG_ROUTE(j), j = 0 to 7
     - RW
     - 0
     - 7:0 input lanes routed to output lane j
   * - 0x1020
     - XTRIG_MODE
     - RW
     - 0
     - bit p mode of port p (0 wire-OR, 1 point-to-point)
   * - 0x1024
     - XTRIG_STRETCH
     - RW
     - 7
     - 7:0 wire-OR pulse and gap length minus one
   * - 0x1028
     - IRQ_STATUS
     - RW1C
     - 0
     - 0 set by output lane 3, 1 set by an uncorrectable table read
   * - 0x102C
     - IRQ_ENABLE
     - RW
     - 0
     - bit i drives ``irq_o`` from IRQ_STATUS bit i (i = 0, 1)
   * - 0x1030
     - SPY_CTRL
     - WO
     - 0
     - write 1 to act (reads 0): 0 freeze input spy, 1 freeze frame spy, 4 re-arm input spy, 5 re-arm frame spy
   * - 0x1034
     - XTRIG_STATUS
     - RO
     - 0
     - bit p port p busy sending, bit 4 + p trigger held on port p, bit 8 + p ``xtrig_ack_o[p]``
   * - 0x1038
     - ISPY_STATUS
     - RO
     - 0
     - input spy: 1:0 state (0 armed, 1 freezing, 2 frozen), 2 named by lane 0 (else by SPY_CTRL), 12:8 entry (of the event stopped on, while frozen), 21:16 entries held
   * - 0x103C
     - ISPY_EVENT
     - RO
     - 0
     - 31:0 number of the event the spy stopped on, valid while frozen
   * - 0x1040
     - FSPY_STATUS
     - RO
     - 0
     - frame spy, fields as ISPY_STATUS (bit 2: named by lane 1)
   * - 0x1044
     - FSPY_EVENT
     - RO
     - 0
     - 31:0 number of the event of the frame the spy stopped on, valid while frozen
   * - 0x1048 + 4p
     - XTRIG_LOST(p), p = 0 to 3
     - RO
     - 0
     - 15:0 triggers dropped on port p (saturating)

Writes take effect in the cycle after the debug block takes them. A write
taken in cycle w that changes bit p of XTRIG_MODE returns port p to free,
with nothing held, both of its outputs low from cycle w + 2, and its
request-in low not yet seen. The other ports are not disturbed. A SPY_CTRL
write with both the freeze and the re-arm bit of one spy re-arms it and
ignores the freeze.
While a spy is armed or freezing, its entry field and event number are those
of the latest event it opened (0 before the first).

Spy port
~~~~~~~~

The spy port is an AXI4 slave with 64-bit data, a 20-bit byte address and
4-bit IDs. It reads the spies. Every beat is eight bytes whatever
``arsize`` says, bits 2:0 of the address are ignored, and every burst is
taken as INCR. Beat i of a read burst reads byte address
A + 8i modulo 2^20, where A is ``araddr`` with bits 2:0 cleared.

.. list-table:: Spy address map
   :header-rows: 1

   * - Address
     - Content
   * - 0x00000 + 0x4000k + 0x100η + 8w, w = 0 to 17
     - input spy entry k, row η: bits 31:0 link 2w, bits 63:32 link 2w + 1
   * - 0x00000 + 0x4000k + 0x100η + 0x90
     - input spy entry k, row η: bits 35:0 control flag of links 0 to 35, bits 63:36 zero
   * - 0x00000 + 0x4000k + 0x3F00
     - input spy entry k, record word 0: the layout of frame header word 0, with bit 61 zero
   * - 0x00000 + 0x4000k + 0x3F08
     - record word 1: bits 35:0 masked links, bits 63:36 zero
   * - 0x00000 + 0x4000k + 0x3F10
     - record word 2: bits 35:0 errored links, bit 36 rows cut, bits 63:37 zero
   * - 0x80000 + 0x200k + 32w + 8l
     - frame spy entry k: frame word w (0 to OFM_FRAME_WORDS − 1) of output link l

Entries k run from 0 to 31 and rows η from 0 to NUM_ROWS − 1. The frame
spy map is the same in both builds. OFM_FRAME_WORDS is 10 in the large build
and 7 in the small one, and words w from OFM_FRAME_WORDS to 15 of an entry
are gaps. Record word 0
bit 62 is the OR of the errored links.

A read beat answers OKAY with the data when its address is in the map, its
spy is frozen, and its entry holds a complete event. Every other beat
answers SLVERR with zero data, whether the spy is not frozen, the address
lies outside the map (gaps included), or the entry has held no event since
reset. The answer is taken separately for each beat, in the cycle the beat
is read. Beats are read ahead of their handshake into a queue of eight, so
a beat's answer is taken between its burst's address handshake and its own
handshake. A burst that runs outside the map goes on with SLVERR beats.

* Every burst returns exactly ``arlen`` + 1 beats with the burst's ID, and
  ``rlast`` on the last beat only. Bursts are answered in the order of
  their addresses, and the port takes a second address while a burst is
  being answered.
* ``rready`` may be low at any beat. The port then holds the beat and its
  fields until it is taken.
* A write burst is answered SLVERR. The port takes the address, then
  ``awlen`` + 1 data beats whatever ``wlast`` says, and then gives one
  response with the burst's ID. Nothing is written. Reads and writes do not
  wait for each other.

While the core is in reset the port drives every ready and valid low, and
it raises no ready before the third rising edge after ``rst_ni`` rises. A
core reset ends any burst in progress at once. The rest of its beats and
its response are never sent, and the master must abandon them.

Reset
~~~~~

After a core reset the debug registers hold their reset values, both spies
are armed with no entry held and the entry field 0, every port is free with
nothing held and its outputs low, and ``irq_o`` is 0. Entry contents are not
cleared, and they read SLVERR until written again.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - COMMIT check ends in the cycle event E is tagged
     - E counts as entered, the commit is refused TOO_LATE, and E takes the old bank
   * - COMMIT accepted while a banked write waits in the queue
     - refused WRITE_PENDING
   * - banked write while a commit checks or is armed, or the shadow drains
     - SLVERR, nothing written
   * - read of the active view in the cycle the bank flips
     - the read returns the bank that was active when the read left the queue stage; it never mixes banks
   * - host access to a unit during a check
     - the check has the configuration bus once it has read the banked scalars, and the host may take two bus cycles from then on; further unit reads and writes wait until the check has read its last word, so they can be delayed by up to CFG_CRC_WORDS cycles. Registers held in amu_cfg are served at once. The check is never delayed
   * - second COMMIT while one is armed
     - refused BUSY, the armed commit is kept
   * - resync while a commit checks or is armed
     - the commit carries on and switches at its event once the count is loaded
   * - host and JTAG bridge request the same channel in the same cycle
     - the master whose turn it is goes first (Arbiter), and the other waits for the first one's response
   * - host and JTAG bridge write the same register
     - both writes are performed whole, in the order amu_cfg accepts them, and the later one stays
   * - host read while a bridge write waits in the queue, or the reverse
     - the read waits for the queue and returns the value after that write; a read never sees half of another master's write
   * - bridge access while the host holds its channel
     - the access waits for the host's response and then takes the channel, so one host transaction delays it at most
   * - dbg_disable_i rises while a bridge access is in progress
     - the access either completes with its own outcome (it was already issued) or ends DISABLED with nothing performed
   * - core reset while a bridge access is in progress
     - the access ends FAILED and is never performed after the reset (Debug access, Resets)
   * - TCK reset while a bridge access is in progress
     - the access is performed once or not at all, and its outcome is lost; the next access gets its own outcome
   * - SPY_CTRL re-arm during a read burst of that spy
     - beats read before the re-arm take effect carry data, every later beat of the burst answers SLVERR
   * - freeze of a spy during a read burst of it
     - beats read before the spy is frozen answer SLVERR, later beats carry data
   * - second freeze request while a spy is freezing or frozen
     - ignored, the first named event stands
   * - freeze lane input raised, or SPY_CTRL freeze taken, in the cycle a SPY_CTRL re-arm of the same spy is taken
     - the spy is re-armed and the freeze request is ignored
   * - spy freezing on an event still to come when a resync restarts the count
     - the spy stops on the first event whose number is at or after the named one in serial order, which can be far off; SPY_CTRL re-arm ends the wait
   * - lane 3 pulse in the cycle IRQ_STATUS bit 0 is written 1
     - the bit stays set
   * - trigger to a busy port with one already held
     - dropped and counted in XTRIG_LOST
   * - XTRIG_MODE bit written while its port is busy or holds a trigger
     - the handshake and the held trigger are abandoned, and XTRIG_LOST is unchanged
   * - core reset during a spy burst
     - the burst ends, and the first access after the reset is answered as any other
   * - configuration bus write to a word between its scrub read and the write-back
     - the write-back is cancelled and the written word stays
   * - pipeline or bus access to a RAM in the cycle a scrub read or write-back would take it
     - the pipeline, then the bus, then the sweep go first, and the scrubber waits for a free cycle
   * - commit check while a write-back is pending on the shadow
     - the write-back is made in a free cycle, the check reads the corrected value either way, and nothing becomes pending
   * - core reset with a write-back pending
     - the write-back is dropped, and the bank-clear sweep that follows the reset writes the word as zero
   * - uncorrectable read and a write of 1 to its ECC_STATUS bit in one cycle
     - the bit stays set
