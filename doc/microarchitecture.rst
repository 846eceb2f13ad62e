Microarchitecture
=================

:Release: 1.2

The processor is one synchronous pipeline in the core clock. It moves one
η row of 72 towers per cycle from the link receivers to the output framer.
Every unit has a fixed delay and never stalls, so the latency is the sum of
the unit delays in ``rtl/include/amu_defs.vh``. Configuration lives in two
physical banks inside the units that use it, and every row carries the bank
of its event.

This note fixes the interfaces between units. The ports and registers seen
from outside are in ``interface.rst``.

.. code-block:: text

   lnk_* -> amu_lnk -> amu_cal -> amu_lbf -> amu_jet -> amu_pus -> amu_srt -> amu_ofm -> ofm_*
              |  ^        ^  \-----------------------------------> amu_sum ------^
              |  ^        ^                    \-> amu_eg -> amu_srt (e/g) --/   ^
              |  ^        ^                          \-> amu_tau -> amu_srt (tau) ^
              |  ^        ^  \-> amu_lrj -> amu_srt (large-radius) -------------^
              |  |        |                                                     |
              v  |        | tagged record                                      |
            amu_cfg ------+-------------------------------------------------------+
              ^   timing, banks, commit, CSR decode, config bus
              |
         amu_dbg_access <- jtag_*, dbg_disable_i
              ^
           s_axil_*

Conventions
-----------

* Every module includes ``amu_defs.vh`` inside its body and declares its
  ports in the Verilog-2005 non-ANSI form, so that port widths can use the
  shared localparams. Generic blocks (wrappers, the sorter) use ANSI headers
  with parameters.
* ``clk_i`` is the core clock and ``rst_ni`` the core reset, asserted
  asynchronously and released synchronously by ``amu_reset_sync`` in
  ``amu_top``.
* Packed arrays are little-endian in their index. Tower ``φ`` of a row is
  ``data[φ*W +: W]``, slot ``s`` of a row is ``slot[s*W +: W]``, and bank
  ``b`` of a per-bank parameter is ``param[b*W +: W]``.
* A pulse is high for exactly one cycle.

Row stream
----------

Between datapath units a row travels with a sideband. Rows of one event are
on consecutive cycles, row η = 0 first. Between the last row of one event
and the first row of the next there are at least 14 empty cycles (34 in the
large build, 16 in the small one).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``*_valid``
     - 1
     - a row (or window centre) is present
   * - ``*_first``
     - 1
     - row η = 0 of an event
   * - ``*_last``
     - 1
     - row η = NUM_ROWS − 1 of an event
   * - ``*_eta``
     - ETA_W
     - η of the row or centre
   * - ``*_bank``
     - 1
     - physical bank of the event (from amu_cal on)

Event records
-------------

Per-event facts that are not rows travel as records.

The **link record** leaves amu_lnk exactly ``LNK_REC_LEAD`` (2) cycles
before the event's row 0. amu_cfg stamps it and passes it on as the
**tagged record** ``CFG_TAG_DLY`` (1) cycle later, so the tagged record is
valid one cycle before row 0 leaves amu_lnk. amu_cal uses that cycle to
read the coefficients of row 0.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``evt_num``
     - 32
     - the chip's event number
   * - ``evt_bcid``
     - 12
     - crossing ID of the slot's first crossing
   * - ``evt_masked``
     - 36
     - links whose towers read as zero for the whole event
   * - ``evt_predicted``
     - 1
     - the event count is not loaded from the links
   * - ``evt_restart``
     - 1
     - first event after reset or resync
   * - ``evt_bank``
     - 1
     - tagged record only: physical bank
   * - ``evt_cfgid``
     - 15
     - tagged record only: configuration ID of that bank

The link record's fields are loaded in the cycle before the record, and
only when the window would start an event as seen in that cycle. A window
that starts no event (slot 0 after a marker that moves the phase, or any
slot while events are stopped) leaves them alone, because the rows of the
previous event may still be leaving amu_lnk under its mask. A marker that
moves the phase or a resync seen in the record cycle itself can still
cancel an event whose fields were loaded. No rows of another event pass at
that time.

The **error record** (``lnk_err_valid``, ``lnk_err_links[35:0]``,
``lnk_err_cut``) leaves amu_lnk ``LNK_ERR_LAG`` cycles after the event's last
row. A link is errored in an event when it lost alignment at that event's
header, when its CRC failed, or when a row or trailer word was missing
(control flag set where data was due). ``lnk_err_cut`` is set when an orbit
marker that moved the phase cut the event (see Markers that move the phase),
and amu_ofm and the input spy take it from the record.

Records and rows of one event never overlap those of the next event inside
one unit, so a unit can hold the current event's facts in plain registers.
amu_ofm is the exception and queues the tagged records of events in flight.

Timing signals from amu_cfg
---------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tmg_phase``
     - PHASE_W
     - slot phase, 0 to SLOT_CYCLES − 1; 0 in the cycle after an orbit marker
   * - ``tmg_bcid``
     - 12
     - crossing ID of the current slot's first crossing
   * - ``tmg_run``
     - 1
     - amu_lnk may emit link records in this cycle
   * - ``tmg_resync``
     - 1
     - pulse, one cycle after tmg_resync_i was sampled
   * - ``cnt_snapshot``
     - 1
     - pulse, copy every counter into its snapshot register

Configuration bus
-----------------

amu_cfg drives one request bus shared by the units, with a valid and a
ready per unit. A unit answers a read with ``rvalid`` exactly
``CFGBUS_RD_LAT`` (2) cycles after the read was accepted and never answers
a write. Responses are therefore in order without tags, and a unit drives
``rdata`` to zero when ``rvalid`` is low.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (unit)
     - Width
     - Meaning
   * - ``cfgbus_valid``
     - in
     - 1
     - request for this unit
   * - ``cfgbus_ready``
     - out
     - 1
     - request taken in this cycle; may depend on the request fields
   * - ``cfgbus_write``
     - in
     - 1
     - write, else read
   * - ``cfgbus_bank``
     - in
     - 1
     - physical bank (banked tables only)
   * - ``cfgbus_addr``
     - in
     - CFGBUS_ADDR_W
     - word address inside the unit
   * - ``cfgbus_wdata``
     - in
     - 32
     - write data
   * - ``cfgbus_rvalid``
     - out
     - 1
     - read data valid
   * - ``cfgbus_rdata``
     - out
     - 32
     - read data

A write that has been accepted is visible to every later read. amu_cfg may
withdraw a request that has not been taken (a host read yields to the commit
check), so a unit must treat the valid of each cycle on its own. A unit with
a RAM table gives its pipeline priority and lowers ready while the pipeline
reads the same physical bank or while it completes a read-modify-write.
Each bank of a table is its own RAM. The pipeline reads only the banks
named by the events in flight, and the host writes only the shadow bank
while nothing in flight names it. Writes and the commit check therefore
never wait for the pipeline. Only a read of the active view can.

After reset every unit with a table clears both banks of its own RAMs and
then raises ``clear_done`` and keeps it high. amu_cfg accepts nothing on the
host port and starts no event until every ``clear_done`` is high.

.. list-table:: Unit address spaces on the bus
   :header-rows: 1

   * - Unit
     - Local word address
     - Content
   * - amu_lnk
     - 0x000 to 0x2FF, (host address − 0x400) / 4
     - plain registers (``interface.rst``, link block)
   * - amu_cal
     - ring × 8 + segment
     - calibration segments (banked)
   * - amu_cal
     - 0x200 + ring × 4 + word (word 0 to 2)
     - tower mask (banked)
   * - amu_pus
     - ring × 16 + segment × 2 + word
     - jet calibration segments (banked)
   * - amu_eg
     - η bin × 16 + ET bin
     - isolation limits (banked)
   * - amu_tau
     - η bin × 16 + ET bin
     - τ isolation limits (banked)
   * - amu_dbg
     - 0x000 to 0x015, (host address − 0x1000) / 4
     - debug block registers (``interface.rst``, Cross-trigger and spy)

amu_cfg selects the unit with a three-bit code: 0 amu_lnk, 1 amu_cal,
2 amu_pus, 3 amu_eg, 4 amu_dbg and 5 amu_tau. Codes 6 and 7 are free for
further units. The commit check reads the scalars held in amu_cfg and then
the tables in CRC order, amu_cal first, then amu_pus, amu_eg and amu_tau.

Protected RAMs
--------------

The code of the banked tables (``interface.rst``, Protected tables) is
formed and checked by two shared blocks, and each table's RAMs sit behind
one ECC wrapper with its scrubber. The check-field widths come from the
constant functions of ``rtl/include/amu_ecc.vh``.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
   * - amu_ecc_enc
     - DATA_W
     - ``data_i`` (DATA_W) in, ``word_o`` (ecc_word_w(DATA_W)) out, combinational
   * - amu_ecc_dec
     - DATA_W
     - ``word_i`` in, ``data_o`` (corrected data, zero when uncorrectable), ``word_o`` (corrected codeword), ``corrected_o``, ``uncorrectable_o``, combinational
   * - amu_ecc_ram_sp
     - RAMS, DEPTH, DATA_W
     - per RAM i: ``en_i``, ``we_i``, ``addr_i``, ``wdata_i`` (data bits, encoded inside), ``rdata_o`` (stored codeword); scrubber: ``scrub_start_i``, ``scrub_en_i``, ``scrub_period_i``, ``scrub_corrected_o``, ``scrub_uncorrectable_o``, ``scrub_ram_o``, ``scrub_addr_o``, ``writeback_o``
   * - amu_ram_flop_read
     - DEPTH, WIDTH
     - the zero-padded read select of the flop arrays of amu_ram_sp and amu_ram_1r1w

The per-RAM ports of amu_ecc_ram_sp are packed vectors, RAM i at
``[i*W +: W]``. ``rdata_o`` of RAM i behaves as amu_ram_sp's: the word read
by the latest user read of that RAM, from the cycle after the read until
the next user read. Scrub reads and write-backs never change it. The
scrubber takes RAM i only in a cycle in which ``en_i[i]`` is low, so the
users keep the priority they have among themselves (pipeline, bus, sweep).
``scrub_start_i`` is the unit's own sweep-done flag. ``scrub_corrected_o``
and ``scrub_uncorrectable_o`` pulse for one cycle when a scrub read has been
decoded, with the RAM and word in ``scrub_ram_o`` and ``scrub_addr_o``, and
``writeback_o`` pulses in the cycle a write-back is written.

No table read moves earlier and no unit delay changes. The pipeline
readers of amu_eg and amu_tau decode after the register that took the RAM
output before the code was added. amu_cal and amu_pus decode the ring word
on its way into that register instead, because behind it the decode left
the breakpoint compares short of the clock (all 72 towers of amu_cal, and
the jet slots of amu_pus in the large build). amu_pus registers the
corrected and uncorrectable flags beside the word, so the ring word and its
flags still leave the table two cycles after the read. Bus reads
decode the RAM output on its way into the response register, so
``CFGBUS_RD_LAT`` stays 2. The units register their reports, so a count
reaches amu_cfg one or two cycles after its read. A field write is a read, a
decode into a registered corrected word, and a merge and encode into the
write in a later cycle.

Units with a protected table have these ports beside the bus ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cfgbus_rerr_o``
     - out
     - 1
     - with ``cfgbus_rvalid_o``: the word read was uncorrectable, and ``cfgbus_rdata_o`` is zero
   * - ``ecc_scrub_en_i``, ``ecc_scrub_period_i``
     - in
     - 1, ECC_PERIOD_W
     - ECC_CTRL fields from amu_cfg
   * - ``ecc_corrected_o``
     - out
     - 1
     - some read of the group corrected a word in this cycle
   * - ``ecc_writeback_o``
     - out
     - 1
     - a scrub write-back was written in this cycle
   * - ``ecc_uncorr_count_o``
     - out
     - ECC_COUNT_W
     - reads of an uncorrectable word in this cycle, by every reader
   * - ``ecc_uncorr_bank_o``, ``ecc_uncorr_word_o``
     - out
     - 1, ECC_WORD_NUM_W
     - bank and word number of one of them, valid while the count is not zero
   * - ``ecc_evt_err_o``
     - out
     - 1
     - high in the cycle of the unit's last output row of an event (``cal_row_last_o`` for amu_cal, the last row to its sorter for amu_pus, amu_eg and amu_tau) when some pipeline read of the table for that event was uncorrectable

amu_cfg takes these ports of amu_cal (group 0), amu_pus (1), amu_eg (2)
and amu_tau (3), keeps ECC_CTRL, ECC_STATUS, ECC_ERROR_ADDR and the counts,
turns ``cfgbus_rerr`` into SLVERR on the host read or into the
UNCORRECTABLE refusal of the check, and pulses ``ecc_irq_o`` to amu_dbg in
the cycle after an uncorrectable read. amu_ofm takes the four
``ecc_evt_err`` signals, each delayed by a constant to the event's frame,
and sets header word 1 bit 46.

The bench reaches the stored words through the tasks
``ecc_flip(group, bank, word, bit)`` and ``ecc_peek(group, bank, word)`` of
``dv/tb/common_tb/amu_ecc_backdoor.svh``, where ``bit`` counts the stored
word from bit 0 (data bits, then the check fields) and ``word`` is the word
number of the interface. They act on the RAM models of both builds.

Unit ports
----------

Only the unit-specific ports are listed. Every unit has ``clk_i`` and
``rst_ni``, and units on the configuration bus have the bus ports above
with the prefix ``cfgbus_`` and the suffixes ``_i`` and ``_o``.

amu_lnk
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``lnk_data_i``, ``lnk_ctrl_i``
     - in
     - 36 × 32, 36
     - input links, straight from the pins
   * - ``tmg_phase_i``, ``tmg_bcid_i``, ``tmg_run_i``, ``tmg_resync_i``, ``cnt_snapshot_i``
     - in
     -
     - timing from amu_cfg
   * - ``lnk_evt_valid_o``, ``lnk_evt_num_o``, ``lnk_evt_bcid_o``, ``lnk_evt_masked_o``, ``lnk_evt_predicted_o``, ``lnk_evt_restart_o``
     - out
     -
     - link record
   * - ``lnk_row_valid_o``, ``lnk_row_first_o``, ``lnk_row_last_o``, ``lnk_row_eta_o``
     - out
     -
     - row sideband
   * - ``lnk_row_data_o``
     - out
     - ROW_RAW_W
     - raw tower words after masking
   * - ``lnk_raw_data_o``, ``lnk_raw_ctrl_o``
     - out
     - ROW_RAW_W, 36
     - the same rows as deskewed, before masking and zeroing, with each word's control flag (for the input spy)
   * - ``lnk_err_valid_o``, ``lnk_err_links_o``, ``lnk_err_cut_o``
     - out
     - 1, 36, 1
     - error record

amu_cfg
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axil_*``
     - slave
     -
     - host AXI4-Lite port (``interface.rst``)
   * - ``tmg_bc_i``, ``tmg_orbit_i``, ``tmg_accept_i``, ``tmg_resync_i``
     - in
     - 1 each
     - timing strobes from the pins
   * - ``tmg_phase_o``, ``tmg_bcid_o``, ``tmg_run_o``, ``tmg_resync_o``, ``cnt_snapshot_o``
     - out
     -
     - timing to the units
   * - ``cnt_snapshot_i``
     - in
     - 1
     - snapshot request from the cross-trigger matrix
   * - ``lnk_evt_*_i``
     - in
     -
     - link record
   * - ``cfg_evt_*_o``
     - out
     -
     - tagged record (link record fields plus bank and configuration ID)
   * - ``cfgbus_*_o``, ``cfgbus_*_i``
     -
     -
     - shared request, and ``lnk_``, ``cal_``, ``pus_``, ``eg_``, ``dbg_``, ``tau_`` valid, ready, rvalid and rdata
   * - ``cal_clear_done_i``, ``pus_clear_done_i``, ``eg_clear_done_i``, ``tau_clear_done_i``
     - in
     - 1 each
     - bank-clear sweep finished
   * - ``cal_cfgbus_rerr_i``, ``pus_cfgbus_rerr_i``, ``eg_cfgbus_rerr_i``, ``tau_cfgbus_rerr_i``
     - in
     - 1 each
     - read error flag of the unit's bus answer (Protected RAMs)
   * - ``ecc_scrub_en_o``, ``ecc_scrub_period_o``
     - out
     - 1, ECC_PERIOD_W
     - ECC_CTRL fields, to the four table units
   * - ``cal_ecc_*_i``, ``pus_ecc_*_i``, ``eg_ecc_*_i``, ``tau_ecc_*_i``
     - in
     -
     - ``corrected``, ``writeback``, ``uncorr_count``, ``uncorr_bank`` and ``uncorr_word`` of table groups 0 to 3
   * - ``ecc_irq_o``
     - out
     - 1
     - pulse in the cycle after a cycle with an uncorrectable read, to amu_dbg
   * - ``cfg_jet_seed_thr_o``
     - out
     - 2 × 10
     - jet seed threshold per bank
   * - ``cfg_pus_mode_o``
     - out
     - 2
     - pile-up mode per bank (1 = strips)
   * - ``cfg_eg_seed_thr_o``
     - out
     - 2 × 10
     - e/γ seed threshold per bank
   * - ``cfg_eg_cluster_thr_o``
     - out
     - 2 × 14
     - e/γ cluster threshold per bank
   * - ``cfg_eg_had_max_o``
     - out
     - 2 × 3
     - highest hadronic code kept, per bank
   * - ``cfg_tau_seed_thr_o``
     - out
     - 2 × 10
     - τ seed threshold per bank
   * - ``cfg_tau_thr_o``
     - out
     - 2 × 14
     - τ threshold per bank
   * - ``cfg_tau_had_min_o``
     - out
     - 2 × 3
     - lowest hadronic code of a τ seed, per bank
   * - ``cfg_lrj_seed_thr_o``
     - out
     - 2 × 14
     - large-radius seed threshold per bank
   * - ``cfg_lrj_thr_o``
     - out
     - 2 × 16
     - large-radius threshold per bank
   * - ``ofm_retire_valid_i``, ``ofm_retire_bank_i``, ``ofm_retire_sent_i``, ``ofm_retire_sat_i``, ``ofm_retire_cut_i``
     - in
     - 1 each
     - an event left amu_ofm (frame sent or dropped)
   * - ``cfg_commit_pulse_o``
     - out
     - 1
     - pulse when a bank switch is made (cross-trigger lane 1)

amu_cal
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``evt_valid_i``, ``evt_bank_i``
     - in
     - 1, 1
     - from the tagged record, one cycle before row 0
   * - ``row_*_i``
     - in
     -
     - rows from amu_lnk
   * - ``cal_row_valid_o``, ``cal_row_first_o``, ``cal_row_last_o``, ``cal_row_eta_o``, ``cal_row_bank_o``
     - out
     -
     - row sideband, ``CAL_DLY`` after the input row
   * - ``cal_row_data_o``
     - out
     - ROW_CAL_W
     - calibrated towers (CTW layout)
   * - ``cal_row_satany_o``
     - out
     - 1
     - some tower of this row is saturated
   * - ``clear_done_o``
     - out
     - 1
     - both banks cleared after reset

Calibrated tower word (CTW, 23 bits): ET in bits 17:0 with eight fraction
bits, hadronic code in 20:18, fine-grain bit 21, saturated bit 22.

amu_lbf
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``row_*_i``
     - in
     -
     - calibrated rows from amu_cal, with bank
   * - ``win_valid_o``, ``win_first_o``, ``win_last_o``, ``win_eta_o``, ``win_bank_o``
     - out
     -
     - centre sideband, ``LBF_DLY`` after the input row of the same η
   * - ``win_full_o``
     - out
     - WIN_FULL_W
     - rows η − 4 to η + 4, row r (0 to 8) is η − 4 + r, full CTW
   * - ``win_outer_o``
     - out
     - WIN_OUTER_W
     - calibrated ET only, index 0 to 2 are rows η − 7 to η − 5, 3 to 5 are η + 5 to η + 7

Rows outside 0 to NUM_ROWS − 1 read as zero words. Towers of one event never
appear in another event's window.

amu_jet
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``win_*_i``
     - in
     -
     - window from amu_lbf
   * - ``cfg_jet_seed_thr_i``
     - in
     - 2 × 10
     - seed threshold per bank, integer ET
   * - ``jet_row_valid_o``, ``jet_row_first_o``, ``jet_row_last_o``, ``jet_row_eta_o``, ``jet_row_bank_o``
     - out
     -
     - row sideband, ``JET_DLY`` after the window
   * - ``jet_slot_valid_o``
     - out
     - 18
     - slot k holds the seed of φ group 4k to 4k + 3, if any
   * - ``jet_slot_phi_o``
     - out
     - 18 × 7
     - seed φ
   * - ``jet_slot_sum_o``
     - out
     - 18 × JET_SUM_W
     - 9 × 9 sum of calibrated ET
   * - ``jet_slot_strips_o``
     - out
     - 18 × 4 × STRIP_SUM_W
     - strips: 0 lower η, 1 upper η, 2 lower φ, 3 upper φ
   * - ``jet_slot_sat_o``
     - out
     - 18
     - the 9 × 9 window holds a saturated tower

amu_pus
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``jet_*_i``
     - in
     -
     - seeds from amu_jet
   * - ``cfg_pus_mode_i``
     - in
     - 2
     - pile-up mode per bank
   * - ``pus_row_valid_o``, ``pus_row_first_o``, ``pus_row_last_o``, ``pus_row_eta_o``
     - out
     -
     - row sideband, ``PUS_DLY`` after the input row
   * - ``pus_row_cand_o``
     - out
     - 18 × 32
     - candidate words; a slot without a jet, or with calibrated ET 0, is zero
   * - ``clear_done_o``
     - out
     - 1
     - both banks cleared after reset

amu_eg
~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``win_valid_i``, ``win_first_i``, ``win_last_i``, ``win_eta_i``, ``win_bank_i``
     - in
     -
     - centre sideband from amu_lbf
   * - ``win_full_i``
     - in
     - WIN_FULL_W
     - window from amu_lbf; rows η − 3 to η + 3 are read
   * - ``cfg_eg_seed_thr_i``
     - in
     - 2 × 10
     - seed threshold per bank, integer ET
   * - ``cfg_eg_cluster_thr_i``
     - in
     - 2 × 14
     - cluster threshold per bank, integer ET
   * - ``cfg_eg_had_max_i``
     - in
     - 2 × 3
     - highest hadronic code kept, per bank
   * - ``eg_row_valid_o``, ``eg_row_first_o``, ``eg_row_last_o``, ``eg_row_eta_o``
     - out
     -
     - row sideband, ``EG_DLY`` after the window
   * - ``eg_row_cand_o``
     - out
     - EG_SLOTS × 32
     - candidate words; slot k holds the cluster of φ 2k or 2k + 1, and a
       slot without a cluster, or with rounded ET 0, is zero
   * - ``tau_valid_o``, ``tau_first_o``, ``tau_last_o``, ``tau_eta_o``, ``tau_bank_o``
     - out
     -
     - row sideband of the τ slots, ``TAU_PORT_DLY`` after the window
   * - ``tau_slot_o``
     - out
     - TAU_SLOTS × TAU_SLOT_W
     - τ local maxima; slot k holds the one of φ 3k, 3k + 1 or 3k + 2
   * - ``clear_done_o``
     - out
     - 1
     - both banks cleared after reset

Two seeds of a row are never in adjacent columns, so each pair of columns
has at most one cluster and the 36 slots hold every cluster of the row. The
isolation table holds one word of 16 limits per η bin and bank, read by the
pipeline once per row.

amu_eg also finds the τ local maxima of each row, that is the positions
that meet the τ seed rule (``interface.rst``, τ candidates) without its
threshold, and forms the four strips beside the cluster sums. Two τ local
maxima of a row are at least three columns apart, so each column triple
holds at most one, and the row is compacted into TAU_SLOTS slots (24, and 3
in the layout build, whose last triple has two columns). The e/γ path is
not changed by this. A τ slot word holds the fields below, named in
``amu_defs.vh``. A slot without a local maximum is zero.

The local maxima take three stages in ``amu_eg_tau``, as the e/γ seeds do.
The first forms the maximum of rows η + 1 and η + 2 and that of rows η − 1
and η − 2 in every column, with the centre-row compares. The second forms
three-column maxima of those and the centre-row condition, and the third
compares the centre with the three-column maxima of φ − 1 and φ + 1, which
together cover φ − 2 to φ + 2. The slots are merged in the fourth stage.
The strips come from ``amu_eg_sums`` with C and S7 − C. N and S are
three-tower sums of rows η + 2 and η − 2, and E and W are the three-row
column sums of φ + 2 and φ − 2 that C is built from.

.. list-table:: τ slot word
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 0
     - a τ local maximum is in the triple
   * - column
     - 2:1
     - its column inside the triple, φ = 3k + column
   * - seed
     - 12:3
     - integer part of the seed tower's calibrated ET (for TAU_SEED_THR)
   * - saturated
     - 13
     - the seed tower is saturated
   * - hadronic
     - 16:14
     - the seed tower's hadronic code
   * - core
     - 38:17
     - C, the 3 × 3 sum (EG_CLUSTER_W)
   * - ring
     - 62:39
     - S7 − C, the e/γ isolation energy (EG_ISO_SUM_W)
   * - strips
     - 142:63
     - strip s at 63 + 20s: s = 0 row η + 2, 1 row η − 2, 2 column φ + 2, 3 column φ − 2

amu_tau
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tau_valid_i``, ``tau_first_i``, ``tau_last_i``, ``tau_eta_i``, ``tau_bank_i``
     - in
     -
     - row sideband from amu_eg
   * - ``tau_slot_i``
     - in
     - TAU_SLOTS × TAU_SLOT_W
     - τ slots from amu_eg
   * - ``cfg_tau_seed_thr_i``
     - in
     - 2 × 10
     - seed threshold per bank, integer ET
   * - ``cfg_tau_thr_i``
     - in
     - 2 × 14
     - τ threshold per bank, integer ET
   * - ``cfg_tau_had_min_i``
     - in
     - 2 × 3
     - lowest hadronic code, per bank
   * - ``tau_row_valid_o``, ``tau_row_first_o``, ``tau_row_last_o``, ``tau_row_eta_o``
     - out
     -
     - row sideband, ``TAU_DLY`` after the τ slots
   * - ``tau_row_cand_o``
     - out
     - TAU_SLOTS × 32
     - candidate words; slot k holds the τ of triple k, and a slot without a
       τ, or with rounded ET 0, is zero
   * - ``clear_done_o``
     - out
     - 1
     - both banks cleared after reset

amu_tau applies the τ rules of the bank named by each row in four stages,
each with one carry chain:

#. The six compares between the four strips, the seed and hadronic tests,
   and the read of the row's η bin from the isolation table.
#. The pick of the largest strip and T = C + max.
#. I = ring − max, the ET bin of T and the pick of the limit, and the
   threshold test on T.
#. The isolation compare, rounding and the candidate word.

The isolation table is the e/γ table block (``amu_eg_table``) with its own
RAMs, so it is cleared by the reset sweep and served on the configuration
bus in the same way, with the pipeline's row read first.

amu_lrj
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cal_row_valid_i``, ``cal_row_first_i``, ``cal_row_last_i``, ``cal_row_eta_i``, ``cal_row_bank_i``
     - in
     -
     - calibrated row sideband from amu_cal (the tap of amu_sum)
   * - ``cal_row_data_i``
     - in
     - ROW_CAL_W
     - calibrated towers (CTW layout)
   * - ``tmg_resync_i``
     - in
     - 1
     - resync pulse
   * - ``cfg_lrj_seed_thr_i``
     - in
     - 2 × 14
     - seed threshold on B per bank, integer ET
   * - ``cfg_lrj_thr_i``
     - in
     - 2 × 16
     - threshold on S per bank, integer ET
   * - ``lrj_row_valid_o``, ``lrj_row_first_o``, ``lrj_row_last_o``, ``lrj_row_eta_o``
     - out
     -
     - block row sideband: first is block row 0, last is block row
       LRJ_BLOCK_ROWS − 1, and eta is the seed's tower row 3r + 1
   * - ``lrj_row_cand_o``
     - out
     - LRJ_SLOTS × 32
     - candidate words; slot k holds the jet of block columns 3k to 3k + 2,
       and a slot without a jet, or with rounded ET 0, is zero

The unit works on block rows. In the cycle a calibrated row is at the
input, the three towers of each block column and the sum of the block row's
earlier rows are added in one carry-save tree with one carry chain, and the
saturated bits are ORed in the same way. The block row's first row ignores
that sum, so the accumulator needs no clear. Rows are counted from the
event's first row (``cal_row_eta_i`` is not read). A block row closes in the
cycle of its third row, or of the event's last row when NUM_ROWS is not a
multiple of three, in which case the missing rows count as zero. In the two
cycles after the last block row closes, two zero block rows are closed, so
the last two block rows reach the centre of the window at once and the
unit's delay does not depend on the event.

The last five closed block rows are held in registers, because every one of
them is read at each step. At the event's first row the window is cleared,
so block row 0 never meets the previous event's rows nor, after a reset, an
unknown one. A close shifts the window and starts a step, which takes the
closed block row as row r + 2 and decides the seeds of centre row r. The
first two closes of an event start no step. Each step passes through three
stages, each with one carry chain at 400 MHz:

#. Block-column sums over the five block rows (carry-save, then one
   carry chain), the maximum of block rows r + 1 and r + 2 and that of block
   rows r − 1 and r − 2 per block column, the seed threshold test of the
   centre with the bank's LRJ_SEED_THR, the centre row's pair compares
   (``amu_seed_row``), and the saturation OR of each block column.
#. The sliding five-column sums S with wrap (carry-save, then one carry
   chain), the compares of the centre with the two maxima of each of the
   five block columns (strict above, non-strict below, so no five-column
   maximum is formed), the centre-row condition, the saturation of the
   5 × 5 blocks, and the compaction of each block-column triple into its
   slot.
#. The threshold test of S against LRJ_THR, rounding and clamp, and the
   candidate word.

Seeds of a block row are at least three block columns apart, so each
triple holds at most one, and the row compacts into LRJ_SLOTS slots (8, and
1 in the layout build, whose last block column has two towers) with AND-OR
and no priority. Both banks' thresholds are read, and each step uses the
bank named by its centre row, so adjacent events may differ. The row of
centre r leaves the unit LRJ_STEP_DLY (4) cycles after the cycle in which
block row r + 2 closes, and the last row of an event leaves LRJ_DLY (6)
cycles after the event's last row leaves amu_cal. At most one row leaves in
a cycle. The rows leave three cycles apart, except that the last block row
closes with the event's last row and the two zero block rows close in the
next two cycles, so the last rows of an event can leave on consecutive
cycles.

A resync pulse ends the event in progress. The unit takes no further row
until the next first row, and it clears the window, the zero block rows
still due and every step in flight, so no row of the event leaves the unit
after the cycle of the resync. Those events are dropped by the resync, and
the next event starts from its first row as after a reset.

The centre-row condition of the seed rules of amu_jet, amu_eg (τ) and
amu_lrj is formed by ``amu_seed_row``, with the column count, reach and
value width as parameters. It takes the row's values and gives for every
column whether the condition holds, over the wrap of the row. The pair
compares and T and F are registered inside it, so the condition comes one
cycle after the values.

amu_srt
~~~~~~~

Parameters ``SLOTS`` and ``LIST_N``. There are four instances, one for the
jets (``SLOTS`` = JET_SLOTS), one for the e/γ clusters (``SLOTS`` =
EG_SLOTS), one for the τs (``SLOTS`` = TAU_SLOTS) and one for the
large-radius jets (``SLOTS`` = LRJ_SRT_SLOTS), all with ``LIST_N`` = TOP_N.
The row selection picks TOP_N of its slots, so amu_top pads the
large-radius rows with zero words to TOP_N slots where LRJ_SLOTS is
smaller (the large and layout builds). Rows need not come on consecutive
cycles. Ports ``row_valid_i``,
``row_first_i``, ``row_last_i``, ``row_cand_i[SLOTS*32]``, ``list_valid_o``
and ``list_o[LIST_N*32]``. The list is valid exactly ``SRT_DLY`` cycles after
the last row and holds until the next list. Entry 0 is the best and empty
entries are zero.

amu_sum
~~~~~~~

The energy sums tap the calibrated rows of amu_cal and the candidate rows of
amu_pus. The four sum words of an event are loaded together and held until
the next event's words.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cal_row_valid_i``, ``cal_row_first_i``, ``cal_row_last_i``, ``cal_row_eta_i``, ``cal_row_bank_i``
     - in
     -
     - calibrated row sideband from amu_cal
   * - ``cal_row_data_i``
     - in
     - ROW_CAL_W
     - calibrated towers (CTW layout)
   * - ``pus_row_valid_i``, ``pus_row_first_i``, ``pus_row_last_i``, ``pus_row_eta_i``
     - in
     -
     - jet row sideband from amu_pus
   * - ``pus_row_cand_i``
     - in
     - 18 × 32
     - calibrated jets (candidate words)
   * - ``cfg_sum_eta_i``, ``cfg_ht_eta_i``
     - in
     - 2 × SUM_RANGE_W
     - per bank, last ring in the upper ETA_W bits, first ring in the lower
   * - ``cfg_ht_thr_i``
     - in
     - 2 × SUM_THR_W
     - HT threshold per bank
   * - ``sum_valid_o``
     - out
     - 1
     - pulse, the event's words are loaded, ``SUM_DLY`` (18) cycles after its last jet row
   * - ``sum_words_o``
     - out
     - 4 × 32
     - ET, HT, missing ET, missing HT (sum word layout)

amu_pus has no bank output. Because a row takes exactly ``SUM_JET_LAG``
(LBF_DLY + JET_DLY + PUS_DLY = 19) cycles from amu_cal to amu_pus, the bank of
a jet row is ``cal_row_bank_i`` delayed by that many cycles. This also holds
in the small build, where the next event's calibrated rows start before the
previous event's last jet row.

We pipeline the unit so that every stage holds at most one carry chain: one
adder, one multiplier, or one carry-save sum with its final adder. A wide
select, such as the first row of an event or the sign of a vectoring step,
is taken from a register.

The jets are summed as they pass, one row a cycle. Slot s of a row holds a
jet of φ 4s to 4s + 3 (amu_jet places the seed of each group of four columns
in its own slot), so the slot fixes the upper bits of φ and the coefficients
of a slot are read from four table entries by the low two bits of φ. This
is cheap enough to take at the input, beside the threshold. The ET is cut
into two halves of 8 bits and each coefficient into its low 13 bits and the
rest, which gives four kinds of product for each of COS and SIN. Each kind is
summed over two groups of nine slots and kept in an event total of its own,
so that the wide join of the kinds is made once per event rather than once
per row. The SIN products read a copy of the taken ET, which holds between
rows, so that each ET bit drives half the load.

.. list-table:: Jet path, cycles after the jet row enters
   :header-rows: 1

   * - Cycle
     - Step
   * - 1
     - jets outside the HT range or below HT_THR are zeroed, and COS and SIN of each slot are read
   * - 2
     - products of each half of the ET with each part of COS and SIN, and the HT of each group
   * - 3
     - sums of each kind over each group of nine slots, and the row HT
   * - 4
     - both groups of each kind added to its own event total
   * - 5
     - the kind totals weighed by their place and summed apart below and above bit 26
   * - 6
     - carries of the low sum added to the high sum, missing-HT vector out, row HT added to the event HT

The towers are summed per column, after a register stage that zeroes the
rows out of range. After the last row the 72 column sums are read
``SUM_COL_GROUP`` (8) at a time over ``SUM_COL_STEPS`` (9) cycles. Each column
sum is cut into three parts of 8 bits and each coefficient into its low 13
bits and the rest, and every pair is multiplied on its own. Each product
but the one of the low COS part reads a copy of the eight columns in front
of its own, so that each column bit and its product digits drive a quarter
of the load. The copies follow the column sums while these are summed or
read and load other values when idle, so that synthesis keeps them apart.
The products are summed over each half of the group, then over the group
for each part, and each part is added to an event total of its own. After
the last group, the three part totals are weighed by their place and summed
apart below and above bit 28, and the carries of the low sum are added to
the high sum as the vector is loaded. The column sums follow the same
stages for S.

Sums whose carry chain would run over about 25 bits are split. The lower
part is added on its own, the upper part is formed once for each carry that
the lower part can give, and the carry picks one. The upper parts are
declared ``keep``, because synthesis otherwise joins the parts into one
chain of the full width and sizes it down until its own layout estimate just
meets the clock, while the timing report, which takes wires by fan-out, then
shows the chain late. This holds for the vectoring steps, the event totals
of both paths and the part sums of the towers.

One vectoring pipeline serves both missing vectors, one vector a cycle.
Each vector is zero outside its valid cycle, so the two are merged by an OR.
The first stage turns the vector into its quadrant and takes step 0 at once:
y₀ ≥ 0 always holds, so x₁ and y₁ are sums and differences of the input x
and y, which are all formed and picked by the quadrant. Each of the next
nine stages takes one step, with its sums split as above. The sums of the
first stage are cut into three blocks of 12 bits, because their carry in can
be 2 (−x − y is formed as ~x + ~y + 2). The gain stage
multiplies the low 13 bits and the next 12 bits of x₁₀ by 636751 apart, and
the rounded magnitude is added up and limited as it is loaded into the sum
word. An x₁₀ of 2^25 or more always gives a magnitude above 0xFFFF.

.. list-table:: Vector timing
   :header-rows: 1

   * - Step
     - Cycle
   * - missing-ET vector ready
     - 16 after the last calibrated row
   * - missing-HT vector ready
     - 6 after the last jet row
   * - magnitude and phase out of the vectoring pipeline
     - ``SUM_VECTOR_STEPS`` + 1 (11) after the vector
   * - sum words loaded
     - one cycle later

Missing ET therefore enters SUM_JET_LAG − 10 cycles (nine) before missing HT.

.. list-table:: Accumulator widths (two's complement for signed quantities)
   :header-rows: 1

   * - Quantity
     - Localparam
     - Bits
     - Bound
   * - column sum K, units 1/256
     - SUM_COL_W
     - 24
     - 56 × (2^18 − 1)
   * - S, units 1/256
     - SUM_ET_ACC_W
     - 31
     - 4,032 × (2^18 − 1)
   * - HT
     - SUM_HT_ACC_W
     - 27
     - 1,008 jets × 0xFFFF
   * - missing-ET X and Y, units 2^−32
     - SUM_MET_ACC_W
     - 56 (signed)
     - 72 × 2^24 × 2^24
   * - missing-HT X and Y, units 2^−24
     - SUM_MHT_ACC_W
     - 52 (signed)
     - 1,008 × 0xFFFF × 2^24
   * - event total of one kind of jet product
     - KIND_ACC_W (amu_sum_jets)
     - 33 (signed)
     - 1,008 × 255 × 2^13
   * - event total of one part of the tower products
     - PART_ACC_W (amu_sum_towers)
     - 40 (signed)
     - 72 × 255 × 2^24
   * - x and y of the vectoring steps, units 1/256
     - VEC_W
     - 37 (signed)
     - 1.65 × √2 × 2^34
   * - z, units 2.5° / 4096
     - ANGLE_W
     - 19 (signed)
     - ± 163,465

amu_ofm
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``evt_*_i``
     - in
     -
     - tagged record
   * - ``lnk_err_valid_i``, ``lnk_err_links_i``, ``lnk_err_cut_i``
     - in
     - 1, 36, 1
     - error record
   * - ``cal_row_valid_i``, ``cal_row_first_i``, ``cal_row_satany_i``
     - in
     - 1 each
     - saturation of the event's calibrated towers
   * - ``cal_ecc_evt_err_i``, ``pus_ecc_evt_err_i``, ``eg_ecc_evt_err_i``, ``tau_ecc_evt_err_i``
     - in
     - 1 each
     - ``ecc_evt_err_o`` of the four table units, for header word 1 bit 46
   * - ``jet_list_valid_i``, ``jet_list_i``
     - in
     - 1, TOP_N × 32
     - jet list
   * - ``eg_list_valid_i``, ``eg_list_i``
     - in
     - 1, TOP_N × 32
     - e/γ list
   * - ``tau_list_valid_i``, ``tau_list_i``
     - in
     - 1, TOP_N × 32
     - τ list
   * - ``lrj_list_valid_i``, ``lrj_list_i``
     - in
     - 1, TOP_N × 32
     - large-radius list
   * - ``sum_valid_i``, ``sum_words_i``
     - in
     - 1, 4 × 32
     - sum words (ET, HT, missing ET, missing HT)
   * - ``tmg_resync_i``
     - in
     - 1
     - resync pulse
   * - ``ofm_data_o``, ``ofm_valid_o``, ``ofm_sof_o``
     - out
     - 4 × 64, 4, 4
     - output links
   * - ``ofm_retire_valid_o``, ``ofm_retire_bank_o``, ``ofm_retire_sent_o``
     - out
     - 1 each
     - one pulse per tagged record, in the cycle of its frame's CRC word
   * - ``ofm_retire_sat_o``, ``ofm_retire_cut_o``
     - out
     - 1 each
     - with the retire pulse: CRC word bit 32 (saturation), header word 1 bit 45 (rows cut)

Frame word 0 of an event leaves ``OFM_FRAME_START`` cycles after its tagged
record, and the payload follows the header without a gap. Header word 0
carries only the tower saturation, which is known long before the frame
starts. The sum words are read only by the last payload word, and the CRC
word adds their overflow bits to the tower saturation in bit 32. The frame
therefore starts ``OFM_SUM_WAIT`` cycles after the jet list alone would
allow, enough for the sums to be loaded by the cycle the last payload word
is formed (6 cycles in the large build and 8 in the small one with
``SUM_DLY`` = 18). The lists and sums are held in their units until the last
payload word. The cut flag of the error record goes to bit 45 of header word
1. amu_ofm queues up to four tagged records, and two are in flight at a
time.

The four table error flags come at fixed distances from the tagged record,
each in the cycle of its unit's last row of the event (Schedule):
NUM_ROWS + CAL_DLY for amu_cal, NUM_ROWS + CAL_DLY + LBF_DLY + EG_DLY for
amu_eg, NUM_ROWS + CAL_DLY + LBF_DLY + TAU_PORT_DLY + TAU_DLY for amu_tau
and NUM_ROWS + CAL_DLY + SUM_JET_LAG for amu_pus. Each flag joins one shift
register at the stage of its distance, and the register ends in the cycle
that forms header word 1, ``OFM_FRAME_START`` cycles after the record. The
flag of an event therefore never reaches another event's frame, although
in the small build the amu_pus flag of an event comes after the next
event's record.

amu_dbg_access
~~~~~~~~~~~~~~

The debug access path sits in amu_top between the ``s_axil_*`` pins and
amu_cfg's host port. Its units are amu_dbg_tap and amu_dbg_bridge_tck in
the TCK domain, amu_dbg_bridge_core and amu_dbg_arb in the core domain, and
amu_dbg_cdc, which holds every synchronizer between the two. The TCK reset
is made by an ``amu_reset_sync`` clocked by TCK. ``rst_ni`` is the core
reset from amu_top.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axil_*``
     - slave
     -
     - host port pins (``interface.rst``)
   * - ``m_axil_*``
     - master
     -
     - to amu_cfg's host port, same signals
   * - ``jtag_tck_i``, ``jtag_trst_ni``, ``jtag_tms_i``, ``jtag_tdi_i``
     - in
     - 1 each
     - TAP pins
   * - ``jtag_tdo_o``, ``jtag_tdo_oe_o``
     - out
     - 1 each
     - TAP data out and its enable
   * - ``dbg_disable_i``
     - in
     - 1
     - debug disable pin

The request crosses as a level ``req`` from TCK to the core, and the answer
as a level ``ack`` back. ``req`` rises only while the TCK side sees ``ack``
low and falls once it sees ``ack`` high, and ``ack`` rises only while the
core sees ``req`` high and falls once it sees ``req`` low. The payloads are
registers held stable by the handshake and read across the boundary without
a synchronizer: the request (``req_write``, ``req_addr``, ``req_wdata``)
while ``req`` is high, and the answer (``resp_code``, ``resp_data``) while
``ack`` is high. ``resp_code`` uses the bridge status codes. The TCK side
takes ``resp_data`` only with DONE and captures zero otherwise.

A third level, ``up``, tells the TCK side that the core side is out of
reset and has finished its start-up exchange. After a core reset
amu_dbg_bridge_core holds ``up`` low in its START state until amu_dbg_cdc
shows that the TCK side has seen it low, then raises it, and moves to IDLE
only once the TCK side is seen to have seen it high. A request raised before
the TCK side saw the reset has therefore been ended FAILED and lowered before
the core side can take it. The TCK side's view of ``up`` is the synchronizer
output ANDed with one more TCK flop, because a reset that meets the rising
level on its way can leave one TCK period of a stale high.

Every synchronizer of amu_dbg_cdc, and the TCK reset synchronizer, can take
two or three edges of its own clock to pass a change, because its first
flop may settle either way. The handshake does not rely on two of them
passing changes in the same cycle. The crossing proof lets each one choose
per change (``dv/formal/README.rst``).

amu_dbg_tap (TCK domain, ``tck_i``, ``trst_ni``):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tms_i``, ``tdi_i``
     - in
     - 1 each
     - TAP pins
   * - ``tdo_o``, ``tdo_oe_o``
     - out
     - 1 each
     - from falling-edge registers
   * - ``capture_dr_o``, ``shift_dr_o``, ``update_dr_o``
     - out
     - 1 each
     - the controller is in that state, so the next rising edge acts
   * - ``access_sel_o``, ``status_sel_o``
     - out
     - 1 each
     - the instruction is DBG_ACCESS or DBG_STATUS
   * - ``access_tdo_i``, ``status_tdo_i``
     - in
     - 1 each
     - bit 0 of the bridge's data registers

amu_dbg_bridge_tck (TCK domain):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tdi_i``, ``capture_dr_i``, ``shift_dr_i``, ``update_dr_i``, ``access_sel_i``, ``status_sel_i``
     - in
     - 1 each
     - from amu_dbg_tap
   * - ``access_tdo_o``, ``status_tdo_o``
     - out
     - 1 each
     - to amu_dbg_tap
   * - ``disable_i``, ``core_up_i``, ``ack_i``
     - in
     - 1 each
     - synchronized on TCK
   * - ``req_o``
     - out
     - 1
     - request level
   * - ``req_write_o``, ``req_addr_o``, ``req_wdata_o``
     - out
     - 1, 16, 32
     - request payload
   * - ``resp_code_i``, ``resp_data_i``
     - in
     - 2, 32
     - answer payload from the core side

amu_dbg_cdc (both domains):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``, ``tck_i``, ``tck_rst_ni``
     - in
     - 1 each
     - both clocks and resets
   * - ``dbg_disable_i``
     - in
     - 1
     - pin
   * - ``tck_req_i``, ``core_ack_i``, ``core_up_i``
     - in
     - 1 each
     - handshake levels from their own domains
   * - ``core_req_o``, ``core_tck_up_o``, ``core_disable_o``
     - out
     - 1 each
     - on ``clk_i``: request, TCK domain out of reset, disable
   * - ``core_up_seen_o``
     - out
     - 1
     - on ``clk_i``: the TCK side's view of ``up``, returned
   * - ``tck_ack_o``, ``tck_core_up_o``, ``tck_disable_o``
     - out
     - 1 each
     - on TCK: answer, core side up, disable

Each output is one ``amu_sync`` of two stages, and ``tck_core_up_o`` has
one more TCK flop behind its synchronizer. The disable outputs reset to 1,
``tck_ack_o`` resets to 1 so that the TCK side waits for a real low after
its reset, ``core_up_seen_o`` resets to 1 so that the core side does not
take the view from before its reset for an answer to its low level, and
the others reset to 0.

amu_dbg_bridge_core (core domain):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``req_i``, ``tck_up_i``, ``up_seen_i``, ``disable_i``
     - in
     - 1 each
     - from amu_dbg_cdc
   * - ``req_write_i``, ``req_addr_i``, ``req_wdata_i``
     - in
     - 1, 16, 32
     - request payload from the TCK side
   * - ``ack_o``, ``up_o``
     - out
     - 1 each
     - answer level, core side up
   * - ``resp_code_o``, ``resp_data_o``
     - out
     - 2, 32
     - answer payload
   * - ``m_axil_*``
     - master
     -
     - AXI4-Lite to amu_dbg_arb

amu_dbg_arb (core domain):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``host_axil_*``
     - slave
     -
     - host port pins
   * - ``dbg_axil_*``
     - slave
     -
     - from amu_dbg_bridge_core (no ``prot``)
   * - ``m_axil_*``
     - master
     -
     - to amu_cfg

amu_dbg
~~~~~~~

The cross-trigger matrix, the trigger ports, the interrupt, both spy
buffers and the AXI4 spy port. The input spy keeps its rows in one
single-port RAM of 32 × NUM_ROWS words of ROW_RAW_W + 36 bits and its
records in a two-port RAM of 32 words. The frame spy keeps one single-port
RAM of 4 × 64-bit words, SPY_FRAME_STRIDE words per entry: 16 in the large
build (512 words, two 256 × 256 macros) and 8 in the small one (256 words,
one macro). A frame of 10 words leaves six words of its entry unwritten and
a frame of 7 words leaves one. The RAM word of entry k and frame word w is
k × SPY_FRAME_STRIDE + w, while the port's map gives every entry 16 words
in both builds.

A write to a spy's single-port RAM passes a write stage before the port
register at the macros, so that the register at the macro data pins is fed
from a register and not from the input ports. The write reaches the RAM two
cycles after it is decided, by the end of cycle E + 2 (C + 2) for the last
word of an entry, which is before the first read of that entry can reach
the RAM. A spy RAM is read only while its spy is frozen, so a read can meet
only a staged write decided in the cycle the spy stopped. That write belongs
to an abandoned entry, so the read takes the port and the write is dropped.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``evt_*_i``
     - in
     -
     - tagged record (all fields)
   * - ``row_valid_i``
     - in
     - 1
     - row valid from amu_lnk; rows of an event come in η order
   * - ``raw_data_i``, ``raw_ctrl_i``
     - in
     - ROW_RAW_W, 36
     - ``lnk_raw_data_o``, ``lnk_raw_ctrl_o``
   * - ``lnk_err_valid_i``, ``lnk_err_links_i``, ``lnk_err_cut_i``
     - in
     - 1, 36, 1
     - error record, lane 0 input and the end of an input spy event; the cut flag goes to record word 2 bit 36
   * - ``commit_pulse_i``
     - in
     - 1
     - ``cfg_commit_pulse``, lane 1 input
   * - ``retire_valid_i``, ``retire_sent_i``, ``retire_sat_i``
     - in
     - 1 each
     - from amu_ofm, lane 2 input
   * - ``tmg_accept_i``
     - in
     - 1
     - accept strobe from the pin, lane 3 input
   * - ``ecc_irq_i``
     - in
     - 1
     - ``ecc_irq_o`` of amu_cfg, sets IRQ_STATUS bit 1
   * - ``ofm_data_i``, ``ofm_valid_i``, ``ofm_sof_i``
     - in
     - 4 × 64, 1, 1
     - output words of link 0 to 3, valid and start of frame of link 0
   * - ``cnt_snapshot_o``
     - out
     - 1
     - lane 2 output, to ``cnt_snapshot_i`` of amu_cfg
   * - ``s_axi_*``
     - slave
     -
     - AXI4 spy port (``interface.rst``)
   * - ``xtrig_req_o``, ``xtrig_ack_i``, ``xtrig_req_i``, ``xtrig_ack_o``
     - out, in, in, out
     - 4 each
     - trigger port pads
   * - ``irq_o``
     - out
     - 1
     - interrupt

Schedule
--------

With R the cycle in which row 0 leaves amu_lnk, the event's other steps fall
at fixed cycles.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - link record
     - R − 2
   * - tagged record, row 0 coefficient read
     - R − 1
   * - row η leaves amu_lnk
     - R + η
   * - row η leaves amu_cal
     - R + CAL_DLY + η
   * - window centre η leaves amu_lbf
     - R + CAL_DLY + LBF_DLY + η
   * - seeds of row η leave amu_jet, then amu_pus
     - + JET_DLY, + PUS_DLY
   * - clusters of row η leave amu_eg
     - R + CAL_DLY + LBF_DLY + EG_DLY + η
   * - e/γ list valid
     - L − (JET_DLY + PUS_DLY − EG_DLY)
   * - τ slots of row η leave amu_eg, τ row η leaves amu_tau
     - R + CAL_DLY + LBF_DLY + TAU_PORT_DLY + η, + TAU_DLY
   * - τ list valid
     - L − (JET_DLY + PUS_DLY − TAU_PORT_DLY − TAU_DLY)
   * - last large-radius row leaves amu_lrj
     - R + NUM_ROWS − 1 + CAL_DLY + LRJ_DLY
   * - large-radius list valid
     - L − (LBF_DLY + JET_DLY + PUS_DLY − LRJ_DLY)
   * - last jet row leaves amu_pus (J)
     - R + NUM_ROWS − 1 + CAL_DLY + SUM_JET_LAG
   * - jet list valid (L)
     - J + SRT_DLY
   * - sum words valid
     - J + SUM_DLY
   * - frame word 0
     - L − 1 + OFM_SUM_WAIT
   * - frame CRC word
     - L + OFM_SUM_WAIT + OFM_PAYLOAD_WORDS + 1

The e/γ, τ and large-radius lists must be valid by L (they are 5, 3 and
19 − LRJ_DLY cycles early), and the sum words by the cycle in which the
last payload word is formed, L + OFM_SUM_WAIT + OFM_PAYLOAD_WORDS − 2.
Each list holds until the next event's list, which comes at least
SLOT_CYCLES − 19 cycles after L, well after the payload has left. The
payload grew to 7 words in the large build and 4 in the small one, so
OFM_SUM_WAIT is 4 and 7 cycles and the latency did not change.

Markers that move the phase
---------------------------

amu_lnk sees a marker that moved the phase in the cycle after it, when the
phase is 0 and the previous phase was not SLOT_CYCLES − 1. In that cycle it
acts on the windows and frames in progress.

* A window whose link record has not left (window position up to the record
  cycle) is closed. Its vote gives no record and changes no count state, and
  its frame is stopped if it had started.
* A frame whose position lies between row 0 and the last row is cut, also
  when a resync is seen in the same cycle. Frames of started events, of
  slots without an event and of events dropped by a resync are cut alike.
  Only a started event that no resync dropped, earlier or in the marker's
  cycle, gets the cut flag. The flag is taken when the marker is seen.
* The first word due after the marker leaves the deskew buffer four cycles
  after the marker is seen. There the frame's checks close: each link's
  error bit takes the errors found so far, the frame counts as not good, and
  the trailer is never compared. A tail position then carries the remaining
  rows, which read as zero towers, and the error record to their usual
  cycles, and the frame position is free for the next window.
* Slot 0 of the new phase takes a number and starts no event. Its window
  votes as usual and its frame is checked, but the record fields and the
  mismatch vector keep the values of the earlier event, and only the count
  state (loaded, next number, reload pair) is advanced. The restart flag and
  LAST_EVENT are not touched.
* With WINDOW below LNK_SKEW_MAX the window of slot 0 would have opened
  before the marker. It opens at the marker instead, at the window position
  of the marker's own cycle, so a link whose start-of-frame word arrived
  before that cycle is not seen in slot 0.
* The first marker after the sweep (no event has run since reset) is exempt
  from the slot 0 rule. A marker in the same cycle as a resync finds the run
  state already low, so it uses no number. It still cuts the frame in
  progress.

A second marker may come while the tail still carries the rows of an
event cut by the first one.

* A frame that is already cut is not cut again. A marker seen before its
  checks close (within CUT_LEAD cycles) leaves that frame alone.
* The frame then in the frame position is slot 0 of the first marker,
  which holds no event. It is cut as usual, but the tail keeps the earlier
  event's rows, and the links' error bits keep the errors of that event
  for its error record. The cut only closes the checks of the slot 0 frame.
* A tail that carries no event is taken over by the next cut.

WINDOW writes
-------------

amu_lnk samples WINDOW from its register in every cycle into the opening
phase, the in-slot flag and the late position, and uses them only to place
the next opening. A window keeps what held at its opening: its target slot,
its positions, whether it opened early (``win_early_q``, which also gates
the crossing ID retaken at the slot start) and its expected crossing ID. A
write that moves the next opening ahead is handled where the windows share
state.

* The window position is shared, so a window opens only after the record
  cycle of the window before it (``win_record_due``). A phase hit before
  then is refused, and its slot has no window. The marker that moves the
  phase is exempt, because it closes the older window in the same cycle.
* ``evt_age_q`` counts the cycles since the latest link record. A window
  whose frame starts fewer than NUM_ROWS + 12 cycles after that record
  (``win_short_q``) takes its number only, like slot 0 after a marker. Its
  frame is still checked, and its rows are not sent.
* A window that finds the frame position still busy with an event that was
  not cut starts no frame. It takes its number only too, and only its
  start-of-frame words are checked. A marker that closes such a window
  leaves the frame position alone (``frame_kill`` needs ``win_framed_q``).
* Slot IDs are two bits wide. A window counts against a second opening of
  its slot only until the start of a later slot (``win_slot_valid_q``), so
  slots left without a window, by a write or by markers, cannot bring the
  ID round to that of an old window.
* The vote runs three cycles in ``u_count``, and a closed window's vote can
  still be in flight when the late window of slot 0 votes two cycles
  behind it (WINDOW 0). A number is therefore used only at the open
  window's own positions 19 and 20 (``record_stage``).

Markers in phase
----------------

A marker that keeps the phase still sets the crossing ID to 0, and amu_lnk
sees the new ID only when the slot starts. With WINDOW below LNK_SKEW_MAX
the window of that slot opened in the previous slot, so until the slot
starts each link takes a start-of-frame word with the expected ID and also
with ID 0. The slot start settles these early words by the ID it brings.

* A locked link whose word fits either ID is held as a voter. At the slot
  start it loses alignment when its word does not fit the slot's ID, with
  the usual mask, count and state, a few cycles later than a loss found
  live. A link whose word is missing or fits neither ID is not a voter and
  loses alignment at the slot start in the same way.
* A scanning link does not lock before the slot start. It keeps aside the
  earliest word with the expected ID and the earliest with ID 0, each with
  its position. The word 1 of the first goes straight to the word 1
  register, which nothing reads between the vote of the previous window and
  the slot start, and the second keeps its word 1 in a register of its own.
  The slot start locks the link on the word of the ID it brings, or else on
  a word with that ID in its own cycle. Without one the link is unlocked and
  scans on from the slot start.
* A window closed by a marker that moves the phase is not settled. Its held
  words are dropped, so its early words lock, unlock, mask and error no
  link, and LOCKED and LINK_STATUS never show a lock taken from them.

Before the first marker after the sweep the early words change no link
state, because amu_lnk cannot tell whether that marker will start their
slot. A scanning link keeps the earliest word with the expected ID in the
place of the ID 0 word, and a locked link whose word does not carry the
expected ID loses alignment only at the slot start.

* Any other slot start locks a scanning link on the word kept aside and
  applies a held loss, as if both had been found live.
* At the first marker after the sweep, in phase, the slot start drops them,
  because the window of its slot opens at the marker. A locked link whose
  position lay in the early part is neither a voter nor checked in the
  slot, and keeps its lock, mask and recovery count. A scanning link scans
  on from the slot start.
* When that marker moves the phase, its window opens late as described
  under Markers that move the phase, so it has no early words.

Resync inside the pipeline
--------------------------

A resync does not clear the datapath. The event whose rows are passing
through amu_lnk finishes its rows, and every unit rebuilds its per-event
state from the next first row. amu_lrj is the exception: it clears its
block accumulation, window and steps at the resync, because its steps lag
the rows by up to LRJ_DLY cycles. The events it loses are dropped by the
resync anyway, and the fourth sorter starts afresh at the next first row. amu_ofm drops every queued event whose frame
has not started by the cycle of ``tmg_resync``, and still retires each of
them at the cycle its CRC word would have left, so that the drain count in
amu_cfg falls at a fixed time. The frame on the links completes with the
event's own results, because the sorter and the sums of that event were
never cleared.

amu_lnk keeps, for each slot, whether events ran at the slot start, and a
window starts an event only when that bit and the run state of its record
cycle are both set. A resync clears the bit of every slot, so no slot that
began before the resync starts an event, also when its tag cycle comes after
the marker that restarts events.

Layout build
------------

A layout run takes at most 40,000 cells, and several units of the shipped
builds are far larger. We therefore lay them out from a third build,
``layout`` (``rtl/amu_layout.f``, define ``AMU_BUILD_LAYOUT``), with fewer
columns, links and rows. Its RTL is the shipped RTL. Only the figures of
``rtl/include/amu_build_layout.vh`` differ, and every unit takes its widths,
slot counts, table depths and generated tables from them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large
     - Small
     - Layout
   * - ``NUM_PHI`` (columns)
     - 72
     - 72
     - 8
   * - ``NUM_LINKS``
     - 36
     - 36
     - 4
   * - ``NUM_ROWS``
     - 56
     - 24
     - 20
   * - ``SLOT_CYCLES``, ``SLOT_CROSSINGS``
     - 90, 9
     - 40, 4
     - 40, 4
   * - ``TOP_N``, ``OFM_PAYLOAD_WORDS``
     - 12, 4
     - 6, 2
     - 6, 2
   * - ``EG_ETA_BINS``
     - 14
     - 6
     - 5
   * - ``JET_SLOTS``, ``EG_SLOTS``
     - 18, 36
     - 18, 36
     - 2, 4
   * - ``CAL_MASK_WORDS``, ``LINKS_PER_OFM``
     - 3, 9
     - 3, 9
     - 1, 1

The windows (9 × 9 jet sums with their strips, 3 × 3 clusters, 7 × 7
isolation), the pile-up strips, the sorter's list length, the slot, the spy
depth of 32 events and the unit delays are those of the small build. The
column count must be a multiple of eight, because the sums read eight
columns a step, the seed rules search groups of eight, and the jet slots
are summed in two halves. Twenty rows keep the calibration rings above the
4,096 bits up to which the RAM wrapper uses registers, so they sit in a
macro as in the shipped builds.

Register addresses and frame fields keep their places. Per-link registers
and the masked and errored fields of header word 1 hold fewer links, and
the bits above them read as zero.

The build exists only for layout runs and for the equivalence of their
netlists with this RTL. It is not simulated, and its results would not be
those of a calorimeter: with eight columns the φ reach of the jet window
(nine columns, fifteen with the strips) wraps onto itself, so the jet sums
count some towers twice, and the sums read their columns in one step
instead of nine, so the missing-ET vector is formed earlier than in the
shipped builds. ``make lint`` and ``make elab`` check its RTL, and no bench
is read for it.

Unit synthesis, ``make synth-unit UNIT=<unit> BUILD=small`` and
``BUILD=layout`` (ideal clocks, no uncertainty, port delays of 500 ps):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, small
     - Cells, layout
     - Registers, layout
     - Worst setup slack, layout
   * - amu_dbg_access
     - 1,179
     - 1,179
     - 318
     - +1,440 ps
   * - amu_cfg
     - 7,557
     - 7,355
     - 1,781
     - +250 ps
   * - amu_lnk
     - 142,836
     - 17,034
     - 4,156
     - +434 ps
   * - amu_cal
     - 53,868
     - 8,916
     - 1,777
     - +811 ps
   * - amu_lbf
     - 49,345
     - 5,629
     - 2,720
     - +1,822 ps
   * - amu_jet
     - 149,792
     - 16,589
     - 3,590
     - +278 ps
   * - amu_pus
     - 42,811
     - 9,921
     - 2,242
     - +293 ps
   * - amu_eg
     - 89,392
     - 20,697
     - 5,164
     - +612 ps
   * - amu_srt, e/γ (``SLOTS`` = EG_SLOTS, ``LIST_N`` = TOP_N)
     - 35,917
     - 5,149
     - 1,395
     - +1,010 ps
   * - amu_srt, jets (``SLOTS`` = JET_SLOTS, ``LIST_N`` = TOP_N)
     - 14,717
     - 4,427
     - 1,192
     - +1,324 ps
   * - amu_sum
     - 85,984
     - 24,690
     - 5,464
     - −125 ps
   * - amu_ofm
     - 5,450
     - 4,415
     - 764
     - +275 ps
   * - amu_dbg
     - 17,082
     - 17,417
     - 4,785
     - +691 ps

Cell counts include the RAM macros. amu_sum keeps most of its size, because
its CORDIC and its eight-column product group do not depend on the build
figures. The whole layout build, ``make synth BUILD=layout``, has 141,491
cells (34,408 registers), with a worst setup slack of −101 ps on the core
clock, in amu_sum, and +2,293 ps on TCK. The figures of this table and that
run were taken before amu_sum's sums were split. Its layout run below is of
the split design.

Layout runs
-----------

We lay out every unit of amu_top in a run of its own, because the whole
design has over 800,000 cells and a layout run takes at most 40,000. A
unit with fewer cells than that at the small build is laid out there, and
the others at the layout build. amu_srt is laid out once with the
parameters of each of its four instances, and amu_dbg with its spy RAM
macros. The runs are the lines of ``syn/pnr/runs``, and ``make pnr`` runs
them all (``make pnr RUN=<run>`` one of them).

.. list-table::
   :header-rows: 1

   * - Run
     - Unit
     - Build
     - Parameters
   * - dbg_access
     - amu_dbg_access
     - small
     -
   * - ofm
     - amu_ofm
     - small
     -
   * - lbf
     - amu_lbf
     - layout
     -
   * - lrj_srt
     - amu_srt
     - small
     - ``SLOTS`` = 8, ``LIST_N`` = 6
   * - cfg
     - amu_cfg
     - small
     -
   * - cal
     - amu_cal
     - layout
     -
   * - pus
     - amu_pus
     - layout
     -
   * - jet_srt
     - amu_srt
     - small
     - ``SLOTS`` = 18, ``LIST_N`` = 6
   * - jet
     - amu_jet
     - layout
     -
   * - lnk
     - amu_lnk
     - layout
     -
   * - dbg
     - amu_dbg
     - small
     -
   * - eg
     - amu_eg
     - layout
     -
   * - tau_srt
     - amu_srt
     - small
     - ``SLOTS`` = 24, ``LIST_N`` = 6
   * - lrj
     - amu_lrj
     - small
     -
   * - eg_srt
     - amu_srt
     - small
     - ``SLOTS`` = 36, ``LIST_N`` = 6
   * - tau
     - amu_tau
     - layout
     -
   * - sum
     - amu_sum
     - layout
     -

amu_lbf has 2,726 ports at the layout build, and its run has settings of
its own (``syn/pnr/lbf.mk``). Its pins are placed on two layers each way,
M4 and M6 on the left and right edges and M5 and M7 on the top and bottom,
which lets the die start at a utilisation of 30 % instead of 40 %. With one
layer each way the pins needed a perimeter of over 262 µm, and the die was
laid out at 20 %. In ``make pnr RUN=lbf`` the pins took all four edges
(658 to 698 pins an edge) of a die of 59.8 µm square.

Every registered output and every shift stage of amu_lbf needs a string of
hold buffers at BC. The hold repair caps the buffers that one call may add
at a share of the cells that the design has when it starts, so for amu_lbf
the repair after the clock tree is called in rounds
(``syn/pnr/repair_hold_rounds.tcl``) until hold is met with the 20 ps margin
or a round adds no buffer. In ``make pnr RUN=lbf`` the flow's own repair
stopped at its cap after 1,817 buffers, two rounds added 19,751 more and the
repair after global routing 2. The routed unit holds 21,570 hold buffers
among its 30,046 cells, at a utilisation of 89.9 %, and its worst hold
slack at BC is +19.8 ps.

Each run synthesizes the unit at the ASAP7 slow corner and places and
routes it in the ASAP7 flow of OpenROAD, with one configuration
(``syn/pnr/config.mk``) and one set of constraints (``syn/pnr/amu_pnr.sdc``)
for all runs. RAMs over 4,096 bits are SRAM macros with a halo of 2 µm.

The constraints clock the core at 2,500 ps and TCK at 20,000 ps and keep
the clock relationships and false paths of ``syn/amu_top.sdc``. Every port
has a minimum and a maximum delay. The maximum takes a fifth of the period
outside the unit at each end. On the core clock the minimum is a budget of
20 ps between two units: every output changes no earlier than 20 ps after
the edge, so every input may change that early. The delays are given on a
virtual clock of the port's domain, which takes the latency of the unit's
own clock tree once it is built, because the registers of the neighbouring
units hang on the same tree. The setup uncertainty
is 100 ps on the core clock (1,000 ps on TCK) and the hold uncertainty
30 ps, because the clock tree and the wires are real after layout. Until
placement has buffered the reset nets only data pins are timed. From the
clock tree on, recovery and removal are timed too.

A run passes when

* every net is routed and the router leaves no DRC violation,
* no setup or hold slack (recovery and removal included) is negative at
  the slow (WC) or the fast (BC) corner, on either clock, and
* the routed netlist is proved equal to the RTL of the unit at its build.

A run shows each unit against port budgets, not against its neighbours.
The paths between units, the clock tree of the whole chip and the units of
the shipped builds that are larger than the layout build are not laid out.
