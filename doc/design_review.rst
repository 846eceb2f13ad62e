Design review
=============

:Release: 1.2

The architecture was reviewed before and during the RTL work, and the frame
and orbit change again before its RTL. Each fault below was shown on a
concrete case, and the specification in ``interface.rst`` carries the fix.
The last column names the test or the run that covers the case.

Test names are ``<bench>/<test>`` and run under ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test
   * - The event number was taken from the lowest locked link. A bit error in link 0's number word masked the 35 good links and switched an armed bank five events early.
     - serious
     - The event number is the chip's own count, loaded by bitwise majority and checked per link. Only the disagreeing link is masked.
     - top/word1_error_armed, top/link0_dropout, lnk/link0_bit_error
   * - The output header needed 134 bits in two 64-bit words.
     - serious
     - Word 0 is common to all links. Word 1 has the full masked-link mask and the errored bits of the link's own nine inputs.
     - top/header_states
   * - Empty list entries outranked real jets of ET 0, so a true top-N jet was dropped and keys were not unique.
     - serious
     - A candidate of ET 0 is dropped at the sorter input.
     - top/subtract_zero, srt/srt_jet_random
   * - The missing-ET phase of an exactly cancelling vector was arbitrary in double precision, so the phase check could not pass.
     - serious
     - A zero vector reports bin 0, and the phase target applies from 4 LSB of magnitude.
     - top/sum_accuracy with ``make accuracy``, sum/sum_cordic, model/model
   * - Latency counted from the latest allowed arrival left no margin when links lead by 16 cycles.
     - serious
     - Budget of 48 cycles from the fixed point, 47 used in both builds.
     - top/latency
   * - A commit check ending in the cycle of event E's tag armed the commit while E took the old bank.
     - serious
     - Arming and tagging are one decision. The tie counts E as entered and refuses TOO_LATE.
     - top/commit_sweep, cfg/commit_tie
   * - Events could start during the bank-clear sweep with uncleared coefficients.
     - serious
     - Events start only from the first orbit marker after the sweep.
     - top/orbit_early
   * - A toggle handshake across TCK and core replayed a JTAG write after a core reset.
     - serious
     - Four-phase handshake with each domain's reset state seen by the other.
     - top/jtag_core_reset, top/jtag_tck_reset, top/jtag_stopped_reset
   * - A plateau round the whole φ ring gave no seed under a relative tie rule.
     - serious
     - Tie rule by row order and, in the centre row, by the following towers, with the closing plateau seeded at its highest φ.
     - top/plateau_ring, jet/jet_rings
   * - A spy freeze stopped before the triggering event was written.
     - minor
     - A freeze names its event and each spy stops after that event.
     - top/spy_commit, top/spy_link_error, top/spy_freeze_between
   * - The sorter's running merge could not close a one- or two-cycle loop at 2.5 ns.
     - serious
     - Rank merge into two running lists for alternate rows.
     - ``make synth-unit UNIT=amu_srt`` (synthesis only, no layout)
   * - A bitonic row selection needed 15 to 20 cycles, and the e/γ path was missing from the budget.
     - serious
     - Rank selection per row in three cycles, e/γ added to the schedule.
     - top/latency, srt/srt_jet_gap14
   * - Missing HT computed after the last row did not fit the budget.
     - minor
     - Products accumulated row by row.
     - top/latency, top/sum_bank_switch

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test
   * - A six-tower plateau at φ 71, 0, 1, 2, 3 and 4 gave two seeds under the absolute index rule (71 and 4), and three towers at 71, 0 and 1 gave two e/γ seeds.
     - serious
     - In the centre row a tower must be strictly greater than the four towers that follow it across the wrap. Only a plateau that closes round the ring is seeded, at its highest φ.
     - top/plateau_wrap, top/eg_plateau_wrap, jet/jet_directed
   * - After reset, a lone first link with a corrupted number word loaded a wrong count, and every link then failed the number check for good.
     - serious
     - A number mismatch keeps the link locked and voting. The count reloads when the vote disagrees in two consecutive events and the votes are consecutive.
     - top/startup_solo, lnk/startup_solo
   * - Rounding each calibrated tower to an integer made a jet of 80 towers of 1.25 come out 20 LSB low.
     - serious
     - Calibrated towers keep eight fraction bits through the window, the jet and strip sums and pile-up, and the jet is rounded once after its calibration.
     - model/model, top/accuracy with ``make accuracy``
   * - After a resync the count restarted at zero, and the serial comparison made an armed commit for a high event number switch at once.
     - serious
     - Predicted event numbers never flip a bank or make a commit TOO_LATE. The decisions resume from the event that loads the count.
     - top/resync_high_number, cfg/resync
   * - A resync during a frame cleared that event's results while the framer completed it with a good CRC.
     - serious
     - A resync does not clear the datapath. Events whose frame has not begun are dropped at the framer, and a frame already begun completes with its own results.
     - top/resync_in_frame
   * - A core reset while TCK was stopped let a raised JTAG request be performed again after reset.
     - serious
     - After its reset the core side takes no request until the TCK domain has seen it in reset and then up, and the TCK domain ends a request raised before it saw the reset FAILED and lowers it (proved by ``make formal``, task amu_dbg_access:cross).
     - top/jtag_stopped_reset

Review of the frame and orbit change
------------------------------------

The frame change (saturation state out of the header, so that the header no
longer waits for the sums) and the rule for orbit markers that move the
phase were reviewed before their RTL, on the specification and the proposed
change alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test
   * - With the count loaded, a marker that moved the phase and a slot 0 that started no event left the count one behind the links. In the next slot every link failed the number check and was masked, and that frame carried the crossing ID of another slot.
     - serious
     - Slot 0 after such a marker uses up one event number. Its frames take the vote and the count advances, but its number check masks and errors no link, and the number is never entered.
     - top/orbit_move_numbering, top/orbit_cut
   * - The first marker after the bank-clear sweep almost always moves the phase, so the first event would have moved to slot 1, depending on when reset was released.
     - serious
     - The first marker after the sweep is exempt, and the first event starts in the slot that begins at it.
     - top/sweep_first_marker
   * - A resync dropped event D, and a marker that moved the phase four cycles later restarted events in slot 0, whose rows overlapped D's rows, which still pass through the datapath.
     - serious
     - The restart marker after a resync is not exempt. When it moves the phase the restart comes one slot later.
     - top/resync_then_phase_marker
   * - The saturation bit in the CRC word was said to be derivable from each frame, but the sum words sit on two of the four links only, and the bit was not said to be the same on every link.
     - minor
     - The bit is the same on all four links, and a sink checks it against header bit 61 and the overflow bits on the links that carry the sums.
     - top/sum_overflow_crc_flag
   * - The proposal expected a latency of about 40 cycles. The sums are still needed for the last payload word, so the frame can start at most five cycles earlier (three in the small build).
     - minor
     - The latency table gives the figures measured by the latency test, both builds, against the unchanged limits.
     - top/latency
   * - The proposed timing exception used an option that the timing tools here do not take.
     - minor
     - The payload is bounded by a maximum delay of one core period with clock latency ignored, and hold between the unrelated clocks is a false path.
     - ``make synth`` (the run fails when a constraint is not read)
   * - The input spy record had no bit for the cut flag, and its first word is written before a later marker is seen.
     - minor
     - Record word 2 bit 36 holds the flag, written with the error record.
     - top/ispy_cut_record
   * - A resync that dropped an already cut event left it open whether it counted as cut or dropped.
     - minor
     - The cut stands where it was made. The frame counts in DROPPED and not in ROWS_CUT, and the spy keeps the flag.
     - top/cut_then_resync
   * - A marker exactly in an event's tag cycle was both "a window of the old phase" that starts no event and an event tagged before the cut.
     - minor
     - A window of the old phase starts no event only when its tag cycle would come after the marker. A marker in the tag cycle tags the event and cuts rows 4 onwards.
     - top/marker_in_tag_cycle

Review of the τ finder
----------------------

The τ finder was reviewed from its plan before any RTL, across the design in
ordinary operation, at limits and mode changes, and against the budgets.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test
   * - Seeds on the e/γ 3 × 3 rule let one deposit give several τs. Towers of 5,120 at (10, 20) and (10, 22) were both seeds, each took the other through a strip, and one two-prong τ was listed twice. A hard tower with six small local maxima two towers away gave seven τs at its ET.
     - serious
     - A τ seed dominates its 5 × 5 neighbourhood under the jet tie rule with a reach of two, so it dominates its core and strips. Seeds of a row are three apart, and a row compacts to 24 slots.
     - top/tau_tie_wrap (equal towers two apart, a hard tower with small maxima two away, both across φ 71/0), top/tau_iso_bins (saturated seed)
   * - The largest of four 20-bit strips and the add to the 22-bit core in one stage took 2.1 to 3.0 ns, past the 2.3 ns usable at 400 MHz.
     - serious
     - The strip compares are one stage and the pick and add the next, so amu_tau takes four cycles, and the τ list is still valid three cycles before the jet list.
     - ``make synth`` (both builds) and ``make synth-unit UNIT=amu_tau``
   * - The plan said that the cleared bank gives an empty τ list, but the cleared bank maps raw ET 511 to saturation with every τ threshold 0, so a saturated tower gives a τ before the first commit.
     - minor
     - The cleared bank gives a τ only for a saturated tower, as for jets.
     - top/tau_cleared_bank
   * - Passing the sums of every position from amu_eg to amu_tau took about 10,800 signals, and the τ rules at every position about 65,000 cells.
     - minor
     - amu_eg compacts the τ local maxima into 24 slots of 143 bits before the port.
     - ``make synth-unit UNIT=amu_tau`` and the area of amu_eg and amu_tau in the README, ``make pnr RUN=tau``

Review of the large-radius jet finder
-------------------------------------

The large-radius finder was reviewed from its plan before any RTL, across
the design in ordinary operation, at limits and mode changes, and against
the budgets.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test
   * - The plan kept 4 large-radius jets in the large build and 2 in the small one, against lists of 12 and 6. A large-build event with five or more large-radius jets lost those ranked 5 to 12.
     - serious
     - The list keeps TOP_N entries. P is 7 (10-word frame) in the large build and 4 (7-word frame) in the small one, OFM_SUM_WAIT drops by two and one, and the latency stays 47 and 63. The 8-slot rows are padded to TOP_N for the sorter, and the frame spy entry grows to 16 words.
     - top/lrj_top_n (more jets than TOP_N, both builds), top/latency, top/throughput, top/lrj_frame_spy (a 10-word and a 7-word frame read over the spy port)
   * - The plan clamped ET at 0xFFFF but set the saturated flag only for a saturated tower. 225 towers of calibrated ET 300 gave 0xFFFF with the flag set under the jet rule and clear under the plan.
     - minor
     - The flag is set whenever ET is 0xFFFF, as for jets.
     - top/lrj_saturation (ET past 0xFFFF without and with a saturated tower)
   * - After a core reset no earlier event had shifted zero block rows into the window, so the first event's centres 0 and 1 were compared with stale or unknown block rows, and a single tower at η 1 could lose its jet.
     - minor
     - The window rows behind the event's first block row are cleared at its first row.
     - lrj/lrj_directed and its random-start twin (a jet at η 1 in the first event after a reset, at the unit's port), top/lrj_first_event and its random-start twin (the first frames after a core reset, whose links are still masked, list nothing, and the first event with every link unmasked lists its η 1 jet)

Review of the table protection
------------------------------

The code and scrubbing of the configuration tables and spy RAMs were
reviewed from their plan before any RTL, across the design in ordinary
operation, at limits, errors and mode changes, and against the budgets. The
banked tables are protected in this release. The spy buffers and the
injection register are not built yet, so the rows that concern them name
no test.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test
   * - Reading a table a cycle earlier to make room for the decoder used the old bank for ring 0 at a bank switch, because the event's bank is known only from its tagged record, one cycle before row 0, while the rest of the event and its frame named the new bank.
     - serious
     - No table read is issued earlier than before. The decoder follows the register that already took the RAM output, and the latency stays 47 and 63.
     - top/latency, top/reconfig and top/suite_ecc (every frame against the model across bank switches), ``make synth`` in both builds, ``make reconfig-long`` with table upsets
   * - An uncorrectable CAL word used as zero cleared its ring's tower mask, so a masked tower stuck at raw ET 511 came back as saturated, with 0xFFFF candidates in every event until the bank was rewritten.
     - serious
     - An uncorrectable CAL word is used with zero segments and every tower of its ring masked. The other tables read as zero.
     - top/ecc_cal_double (a masked raw-511 tower and a double error in its ring's active word)
   * - On the input spy's record RAM, which has separate read and write ports, a record write in the cycle of a scrub read was not after it, so the write-back put an old record back. The scrubber could also read words not yet cleared after reset and report false errors.
     - serious
     - A user write in the cycle of the scrub read or later cancels the write-back, and scrubbing starts after the clear. The spy RAMs are not protected in this release, so the two-port case does not arise yet.
     - ecc unit bench (a user write in every cycle from the scrub read to the write-back), formal amu_ecc:scrub, top/ecc_reset_clean
   * - Decoding, merging and encoding a host field write in one cycle behind a macro output was about 19 logic levels, past 2.5 ns at the slow corner.
     - serious
     - A field write is read, corrected and registered, then merged, encoded and written in a later cycle.
     - top/ecc_field_write, ``make synth-unit`` of amu_cal and amu_pus, ``make synth`` in both builds
   * - One error strobe per unit per cycle could not carry errors that coincide (pipeline and scrubber on two banks, sixteen ISO RAMs read together), and counting every corrected read counted one upset once per event until it was scrubbed.
     - minor
     - Units report a count per group per cycle. ECC_CORRECTED counts write-backs, ECC_UNCORRECTABLE every uncorrectable read, and other corrections set only the sticky bit.
     - top/ecc_iso_pair (two uncorrectable limits of one η bin, read together once for each of its four rings, eight counts per event), top/ecc_single
   * - A host field write into a word with an uncorrectable granule re-encoded the other fields' garbage with a valid code, so they read back OKAY with wrong values.
     - minor
     - A field write into an uncorrectable word merges into zero.
     - top/ecc_field_write
   * - ECC_INJECT took effect in amu_cfg while banked writes were posted, so a write still queued ahead of it took the fault.
     - minor
     - ECC_INJECT is to be posted through the write queue. The register is not built in this release, and the bench places errors in the RAMs directly.
     - none yet (Known issues in the README)
   * - The plan's 12.5 % of area missed the 16-bit ISO words (6 check bits each) and the frame-spy word that would pass the 256-bit macro.
     - minor
     - The ISO limits stay one codeword each in flops, the CAL and JCAL words widen inside their macros, and the area is restated from synthesis. The spy words are not protected in this release.
     - ``make synth`` in both builds (README)

Review of WINDOW writes while events run
----------------------------------------

The window handling of amu_lnk was reviewed against the Arrival window
rules before and after its mend, and a random link-unit test of WINDOW
writes with markers and resyncs found three more faults, mended with the
rest. Each case ran in both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test
   * - WINDOW lowered after a slot's tag cycle (small build 22 to 19, large build 59 to 37) started the next event 13 or 12 empty cycles after the rows of the one before.
     - serious
     - An event is started only when its tag cycle comes at least NUM_ROWS + 14 cycles after that of the event before. A slot tagged sooner takes its number only.
     - lnk/window_write_lower, lnk/window_write_spacing_sof to _event, top/window_write_lower_gap
   * - WINDOW lowered after a slot's window had opened and before its tag (small build 21 to 1, large build 75 to 5) opened the next window over it, so the slot's rows passed without their link record.
     - serious
     - A window that would open at or before the tag cycle of the window before it is not opened, and its slot has no window.
     - lnk/window_write_lower_record, lnk/window_write_refused, lnk/window_write_refused_high, top/window_write_lower_record
   * - WINDOW raised from below 16 after the early window of the slot at a marker in phase had opened (small build 1 to 23, large build 12 to 45) gave that slot's frame the crossing ID it would have had without the marker.
     - serious
     - The retake of the crossing ID at the slot start follows whether the window opened early, as held at its opening.
     - lnk/window_write_raise_bcid, top/window_write_raise_bcid
   * - A write taking effect in the cycle in which amu_lnk sees a marker that moves the phase placed the late window of slot 0 from the new value but decided it from the old one (small build 1 to 23 lost the first event, large build 1 to 79 ran slot 0 at the positions of WINDOW 15).
     - minor
     - The late position is sampled from WINDOW in the same cycle as the decision.
     - lnk/window_write_at_marker_near, lnk/window_write_at_marker
   * - After a marker skipped a slot ID and a slot was left without a window, the next opening's target came round to the 2-bit ID of a window four slots old and was refused as a second window of its slot, so that slot lost its event and number. A lowering did it (small build 31 to 5, large build 87 to 57 and 79 to 1), and so did two markers that move the phase less than a slot apart with no write (WINDOW 30, 5 or 10 cycles apart), which was present before the mend too.
     - serious
     - A window no longer counts against openings after the start of a later slot.
     - lnk/two_markers_slot0, lnk/window_write_at_marker, lnk/window_write_random and its test-full lines
   * - A marker that closed a window whose frame had been refused, because the frame position was still busy with the event before, stopped that event's frame, so its last row was lost (small build 27 to 11, large build 68 to 34, marker in the last row).
     - serious
     - Only a window that started its frame stops the frame position at a marker.
     - lnk/window_write_random and its test-full lines (window_write_random_3 in the large build ends the rows of the cut event early on the tree before the mend)
   * - Under WINDOW 0 a marker that moves the phase one cycle after a slot start closed a window whose vote began in that cycle, while the late window of slot 0 voted two cycles behind it. The closed vote then used up a number of its own, so the slot after slot 0 carried one number too many (with locked links, every link masked and errored). This was present before the mend too.
     - serious
     - The count's decision and record stages count only at the open window's own record positions.
     - lnk/marker_closed_vote, lnk/window_write_random and its test-full lines
   * - Read literally, the rule that holds back the checks of a frame that follows an event's frame too closely also covered slot 0 after a marker that moves the phase, whose frame the marker frees.
     - minor
     - The specification excepts the frame of an event cut by such a marker.
     - model/model, top/suite_orbit
   * - Under a reserved WINDOW from SLOT_CYCLES to SLOT_CYCLES + 15, amu_lnk still opens windows, so links lock and events run.
     - minor
     - None yet. The case is an expected failure and a known issue in the README.
     - lnk/window_reserved_lock (expected to fail)
