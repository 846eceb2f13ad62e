  // LINK HELPERS

  localparam integer RELOCK_LINK = 16;

  task automatic read_link_status(int l, output bit [31:0] data);
    read_at(LINK0_STATUS + 16'(16 * l), data);
  endtask

  // A new skew costs the link one alignment loss and a relock, so the wait
  // covers its recovery
  task automatic move_link_skew(int l, int skew);
    if (link_skew[l] == skew) return;
    link_skew[l] = skew;
    wait_slots(LNK_RECOVER_FRAMES + 4);
  endtask

  task automatic expect_all_locked();
    bit [31:0] data;
    wait_quiet();
    read_reg("LNK_LOCKED_LO", data);
    expect_value("LOCKED_LO", data, 32'hFFFF_FFFF);
    wait_quiet();
    read_reg("LNK_LOCKED_HI", data);
    expect_value("LOCKED_HI", data, 4'hF);
  endtask

  // LINK TESTS

  // Link 16 at skew 16 misses its start-of-frame word at slot start S, and
  // a marker 4, 3 or 2 cycles later moves the phase. The link sends again
  // from slot 0 at the same skew and locks there. The frame of slot S - 1
  // ends after that relock in the small build, and it must not count, so
  // the good-frame count reads 0 in slot 0 and 1 in slot 1, and the link
  // stays masked up to slot 15.
  task automatic test_relock_recovery_count();
    int delay[3] = '{4, 3, 2};
    int saved_skew;
    longint start;
    longint marker;
    longint slot0;
    bit [31:0] data;
    bit [63:0] header;
    bit [NUM_LINKS-1:0] recovering;
    bit [31:0] number;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    scenario_start(identity_bank(15'h0A40, 1, 0));
    scenario_wait(20);
    saved_skew = link_skew[RELOCK_LINK];
    move_link_skew(RELOCK_LINK, LNK_SKEW_MAX);
    expect_unmasked();
    recovering = '0;
    recovering[RELOCK_LINK] = 1;

    foreach (delay[round]) begin
      tx_finish_frames = 0;
      read_link_counters(losses, crc_errors);
      start  = slot_start_ahead(3);
      marker = start + delay[round];
      slot0  = marker + 1;
      add_fault(start, RELOCK_LINK, F_NO_SOF);
      losses[RELOCK_LINK]++;
      $display("round %0d: slot start %0d, marker at slot phase %0d", round, start, delay[round]);
      marker_at(marker);

      // locked in slot 0, its frame still open
      wait_quiet();
      if (cycle >= slot0 + SLOT_CYCLES - 4) fail("status read of slot 0 comes too late");
      read_link_status(RELOCK_LINK, data);
      expect_value("link 16 locked in slot 0", data[0], 1);
      expect_value("link 16 masked in slot 0", data[1], 1);
      expect_value("link 16 good frames in slot 0", data[6:2], 0);
      expect_value("link 16 skew", data[12:8], LNK_SKEW_MAX);

      // the frame of slot 0 counted
      while (cycle < slot0 + SLOT_CYCLES) @(posedge clk);
      wait_quiet();
      read_link_status(RELOCK_LINK, data);
      expect_value("link 16 masked in slot 1", data[1], 1);
      expect_value("link 16 good frames in slot 1", data[6:2], 1);

      while (cycle < frame_start_of(slot0 + 17 * SLOT_CYCLES) + OFM_FRAME_WORDS) @(posedge clk);
      for (int k = 1; k <= 16; k++) begin
        number = number_at(slot0 + k * SLOT_CYCLES);
        if (!header1_of.exists(number)) begin
          fail($sformatf("no frame seen for slot %0d after the marker", k));
          continue;
        end
        header = header1_for(number);
        expect_value($sformatf("link 16 mask in slot %0d after the marker", k), header[RELOCK_LINK],
                     k < LNK_RECOVER_FRAMES);
        expect_clean(number, recovering);
      end
      expect_link_counters(losses, crc_errors);
      expect_all_locked();
      expect_unmasked();
    end

    move_link_skew(RELOCK_LINK, saved_skew);
    read_registers();
    scenario_end(60);
  endtask

  // A resync and a marker that moves the phase in one cycle, 1 to 4 cycles
  // after the tag of event n, which is dropped. The transmitters keep their
  // slots, so every link misses its start-of-frame word in slot 0 while the
  // rows of n still pass. The mask of n must hold over its rows. A restart
  // marker on a slot start of the transmitters brings the links back.
  task automatic test_resync_marker_mask();
    int delay[4] = '{1, 2, 3, 4};
    longint start;
    longint marker;
    bit [31:0] number;
    bit [31:0] dropped_before;
    bit [31:0] dropped;
    bit [31:0] data;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    watchdog_cycles = 1500000;
    bring_up(identity_bank(15'h0A80, 1, 0));
    wait_slots(LNK_RECOVER_FRAMES + 6);
    expect_unmasked();

    foreach (delay[round]) begin
      read_counter("DROPPED", dropped_before);
      read_link_counters(losses, crc_errors);
      start  = slot_start_ahead(3);
      number = number_at(start);
      marker = tag_of(start) + delay[round];
      $display("round %0d: event 0x%08h, resync and marker at tag + %0d", round, number,
               delay[round]);
      tx_ignore_marker = 1;
      resync_at = marker;
      marker_at(marker);
      wait_slots(3);
      tx_ignore_marker = 0;
      restart_orbit(2);

      wait_slots(4);
      expect_no_frame(number, "event dropped by the resync");
      read_counter("DROPPED", dropped);
      if (dropped == dropped_before) fail("no event dropped by the resync");
      foreach (losses[l]) losses[l]++;
      expect_link_counters(losses, crc_errors);
      expect_all_locked();
      wait_slots(LNK_RECOVER_FRAMES + 2);
      expect_unmasked();
      wait_quiet();
      read_reg("LNK_COUNT_STATUS", data);
      expect_value("count loaded after the restart", data[0], 1);
    end
    read_registers();
    finish_test(40);
  endtask

  // WINDOW 8, link l at skew l mod 17, and a marker 2 to 8 cycles before
  // slot start S of the old phase, after the window of S has opened. The
  // transmitters follow the marker and send nothing for S. Links 12 to 16
  // and 29 to 33 have their lock positions of S before the marker, and the
  // closed window must check none of them.
  task automatic test_early_window_marker();
    int window = 8;
    int lead[7] = '{3, 2, 4, 5, 6, 7, 8};
    longint start;
    longint marker;
    bit [31:0] number;
    bit [NUM_LINKS-1:0] early;
    bit [31:0] status;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    watchdog_cycles = 1500000;
    all_links(1);
    foreach (link_skew[l]) link_skew[l] = l % (LNK_SKEW_MAX + 1);
    tx_ahead = LNK_SKEW_MAX - window;
    bring_up_window(window, identity_bank(15'h0AC0, 1, 0));
    tx_finish_frames = 1;
    wait_slots(LNK_RECOVER_FRAMES + 6);
    expect_all_locked();
    expect_unmasked();

    foreach (lead[round]) begin
      read_link_counters(losses, crc_errors);
      start  = slot_start_ahead(4);
      marker = start - lead[round];
      early  = '0;
      foreach (link_skew[l]) early[l] = (start + window - link_skew[l] < marker);
      $display("round %0d: marker %0d cycles before slot start %0d, early links 0x%09h", round,
               lead[round], start, early);
      marker_at(marker);
      while (cycle < frame_start_of(marker + 1 + 4 * SLOT_CYCLES) + OFM_FRAME_WORDS) @(posedge clk);
      number = number_at(marker + 1 + SLOT_CYCLES);
      expect_no_frame(number - 1, "slot 0 of the new phase");
      for (int i = 0; i < 4; i++) expect_clean(number + i);
      expect_link_counters(losses, crc_errors);
      foreach (early[l])
        if (early[l]) begin
          wait_quiet();
          read_link_status(l, status);
          expect_value($sformatf("link %0d locked", l), status[0], 1);
          expect_value($sformatf("link %0d masked", l), status[1], 0);
          expect_value($sformatf("link %0d good frames", l), status[6:2], LNK_RECOVER_FRAMES);
        end
      expect_all_locked();
      expect_unmasked();
    end
    read_registers();
    finish_test(40);
  endtask

  // Header word 0 by the cycle its frame began on the output links, taken
  // at the ports and not from the scoreboard, so that the checks below do
  // not lean on the model's numbering
  bit [63:0] port_header0[longint];
  longint no_frame_after = -1;   // no frame may begin after this cycle
  longint no_frame_before = -1;  // and before this one
  int early_frames = 0;          // frames begun between the two
  longint early_start;
  bit [63:0] early_header0;

  task automatic watch_frame_starts();
    fork
      forever begin
        @(posedge clk);
        if (rst_n && ofm_sof === {OFM_LINKS{1'b1}}) begin
          port_header0[cycle] = ofm_data[OFM_W-1:0];
          if (cycle > no_frame_after && cycle < no_frame_before) begin
            if (early_frames == 0) begin
              early_start = cycle;
              early_header0 = ofm_data[OFM_W-1:0];
            end
            early_frames++;
            fail($sformatf({"frame of event 0x%08h (restart flag %0d) begun after the resync ",
                            "and before the restart event"}, ofm_data[31:0],
                           ofm_data[HDR0_RESTART_BIT]));
          end
        end
      end
    join_none
  endtask

  // Under WINDOW SLOT_CYCLES - 5 to SLOT_CYCLES - 1 the tag cycle of slot s
  // lies in slot s + 1. A resync in slot s and a marker in its last cycle,
  // which keeps the phase, restart events in slot s + 1. Slot s starts no
  // event although the block runs again by its tag cycle, and the restart
  // flag goes to slot s + 1 with the number the links send. WINDOW 38 in the
  // large build tags slot s inside its own slot, before or after the resync.
  task automatic test_resync_tag_after_marker();
    int windows[3] = '{38, SLOT_CYCLES - 1, SLOT_CYCLES - 5};
    int offsets[3] = '{1, 18, SLOT_CYCLES - 2};
    longint start;
    longint resync;
    longint marker;
    longint slot;
    longint restart_frame;
    longint read_first;
    longint read_last;
    bit [31:0] number;
    bit [31:0] dropped_before;
    bit [31:0] dropped;
    bit [31:0] events_before;
    bit [31:0] events;
    bit [63:0] header;
    int expect_dropped;
    int expect_events;
    int rounds = 0;
    watchdog_cycles = 1500000;
    watch_frame_starts();

    foreach (windows[w]) begin
      // fresh start under the new WINDOW
      traffic_enable = 0;
      tx_anchored = 0;
      next_orbit = -1;
      clear_schedule_after(cycle);
      faults.delete();
      all_links(1);
      tx_ahead = 0;
      bring_up_window(windows[w], identity_bank(15'h0B40 + 15'(w), 1, 0));
      wait_slots(LNK_RECOVER_FRAMES + 6);
      expect_all_locked();
      expect_unmasked();

      foreach (offsets[k]) begin
        read_counter("DROPPED", dropped_before);
        read_counter("EVENTS", events_before);
        read_first = cycle;
        start = slot_start_ahead(3);
        resync = start + offsets[k];
        marker = start + SLOT_CYCLES - 1;
        restart_frame = frame_start_of(start + SLOT_CYCLES);
        number = number_at(start + SLOT_CYCLES);
        $display("round %0d: WINDOW %0d, S = %0d, tag of slot s at S + %0d, resync at S + %0d, %s",
                 rounds, windows[w], start, tag_of(start) - start, offsets[k],
                 $sformatf("marker at S + %0d", marker - start));
        no_frame_after = resync + 1;
        no_frame_before = restart_frame;
        early_frames = 0;
        resync_at = resync;
        marker_at(marker);
        while (cycle < frame_start_of(start + 2 * SLOT_CYCLES) + OFM_FRAME_WORDS) @(posedge clk);
        no_frame_after = -1;
        no_frame_before = -1;
        read_counter("DROPPED", dropped);
        read_counter("EVENTS", events);
        read_last = cycle;

        // Slots up to s tagged by the resync are started. Those whose frame
        // would begin after resync + 1 are dropped, and the others complete.
        expect_dropped = 0;
        for (int back = 0; back <= 4; back++) begin
          slot = start - back * SLOT_CYCLES;
          if (tag_of(slot) > resync) continue;
          if (frame_start_of(slot) > resync + 1) expect_dropped++;
          else if (!port_header0.exists(frame_start_of(slot)))
            fail($sformatf("frame of slot S - %0d, begun before the resync, not sent", back));
          else expect_value($sformatf("number of the frame of slot S - %0d", back),
                            port_header0[frame_start_of(slot)][31:0], number_at(slot));
        end

        // every slot tagged between the reads starts an event, except those
        // up to s tagged after the resync
        expect_events = 0;
        for (slot = start - 8 * SLOT_CYCLES; slot <= read_last; slot += SLOT_CYCLES)
          if (tag_of(slot) > read_first && tag_of(slot) <= read_last &&
              !(slot <= start && tag_of(slot) > resync))
            expect_events++;

        // restart event in slot s + 1, the next one after it
        if (!port_header0.exists(restart_frame)) begin
          fail("no frame of slot s + 1 after the restart");
          header = '0;
        end else begin
          header = port_header0[restart_frame];
          expect_value("number of the restart event", header[31:0], number);
          expect_value("restart flag of slot s + 1", header[HDR0_RESTART_BIT], 1);
          expect_value("predicted flag of slot s + 1", header[HDR0_PREDICTED_BIT], 0);
          expect_value("crossing ID of slot s + 1", header[43:32], 0);
        end
        if (!port_header0.exists(restart_frame + SLOT_CYCLES)) begin
          fail("no frame of slot s + 2 after the restart");
        end else begin
          expect_value("number of slot s + 2", port_header0[restart_frame + SLOT_CYCLES][31:0],
                       number + 1);
          expect_value("restart flag of slot s + 2",
                       port_header0[restart_frame + SLOT_CYCLES][HDR0_RESTART_BIT], 0);
        end
        if (early_frames > 0)
          $display("round %0d: %0d frames begun between the resync and slot s + 1, %s", rounds,
                   early_frames,
                   $sformatf("the first in cycle S + %0d, event 0x%08h restart %0d predicted %0d",
                             early_start - start, early_header0[31:0],
                             early_header0[HDR0_RESTART_BIT], early_header0[HDR0_PREDICTED_BIT]));
        expect_value("DROPPED", dropped - dropped_before, expect_dropped);
        expect_value("EVENTS", events - events_before, expect_events);
        $display("round %0d: frame of slot s + 1 event 0x%08h restart %0d predicted %0d, %s",
                 rounds, header[31:0], header[HDR0_RESTART_BIT], header[HDR0_PREDICTED_BIT],
                 $sformatf("DROPPED +%0d (expected +%0d), EVENTS +%0d (expected +%0d)",
                           dropped - dropped_before, expect_dropped, events - events_before,
                           expect_events));
        expect_all_locked();
        expect_unmasked();
        rounds++;
      end
    end
    read_registers();
    finish_test(40);
  endtask

  // The model's event of the slot that starts in cycle start, null if none
  function automatic amu_event model_event_at(longint start);
    amu_event found = null;
    foreach (model.pending[i]) if (model.pending[i].slot_start == start) found = model.pending[i];
    foreach (model.flight[i]) if (model.flight[i].slot_start == start) found = model.flight[i];
    return found;
  endfunction

  // WINDOW 16 with every link silent, so the links stay unlocked and the
  // events run predicted. A resync 3, 4 or 5 cycles before a restart marker
  // in phase at m starts events again in slot A = m + 1, whose window opens
  // in A. WINDOW is raised to SLOT_CYCLES - 1 by a write accepted in A + 2.
  // The event of slot A keeps the WINDOW under which its window opened, so
  // it is tagged in A + 21 and its frame carries number 0 and the restart
  // flag. The write is read back before the next slot begins, so no other
  // window is open across it.
  task automatic test_window_write_after_resync();
    int lead[3] = '{3, 4, 5};
    int window = 16;
    int raised = SLOT_CYCLES - 1;
    longint start;
    longint marker;
    longint accepted;
    longint read_back;
    bit [31:0] data;
    bit [31:0] events;
    bit [31:0] dropped;
    bit [31:0] resyncs;
    bit [63:0] header;
    amu_event restart_event;
    watchdog_cycles = 1500000;
    watch_frame_starts();

    foreach (lead[round]) begin
      // fresh start under WINDOW 16, links silent
      traffic_enable = 0;
      tx_anchored = 0;
      next_orbit = -1;
      clear_schedule_after(cycle);
      faults.delete();
      all_links(0);
      tx_ahead = 0;
      bring_up_window(window, identity_bank(15'h0B80 + 15'(round), 1, 0));
      wait_slots(6);

      start = slot_start_ahead(3);
      marker = start - 1;
      $display("round %0d: slot A starts in %0d, resync at A - %0d, marker at A - 1", round, start,
               lead[round] + 1);
      resync_at = marker - lead[round];
      marker_at(marker);
      axil_write_at(reg_address("LNK_WINDOW"), raised, start + 2, accepted);
      expect_value("WINDOW write accepted at A +", accepted - start, 2);
      tx_window = raised;
      read_reg("LNK_WINDOW", data);
      read_back = cycle;
      expect_value("WINDOW read back", data, raised);
      if (read_back >= start + SLOT_CYCLES) fail("WINDOW read back after the next slot began");
      $display("round %0d: WINDOW %0d read back at A + %0d", round, data, read_back - start);

      // the model's event of slot A
      restart_event = model_event_at(start);
      if (restart_event == null || restart_event.ghost || restart_event.number_only) begin
        fail("the model starts no event in slot A");
        continue;
      end
      expect_value("tag of slot A at A +", restart_event.tag_cycle - start, window + LNK_DLY);

      // its frame at the ports
      while (cycle < restart_event.frame_start + OFM_FRAME_WORDS + 2) @(posedge clk);
      if (!port_header0.exists(restart_event.frame_start)) begin
        fail($sformatf("no frame begun in cycle A + %0d for slot A",
                       restart_event.frame_start - start));
      end else begin
        header = port_header0[restart_event.frame_start];
        expect_value("header word 0 of slot A", header, restart_event.frame[0][0]);
        expect_value("number of slot A", header[31:0], restart_event.number);
        expect_value("crossing ID of slot A", header[43:32], restart_event.bcid);
        expect_value("configuration ID of slot A", header[58:44], restart_event.cfg.config_id);
        expect_value("bank of slot A", header[HDR0_BANK_BIT], restart_event.bank);
        expect_value("restart flag of slot A", header[HDR0_RESTART_BIT], restart_event.restart);
        expect_value("predicted flag of slot A", header[HDR0_PREDICTED_BIT],
                     restart_event.predicted);
        $display("round %0d: frame of slot A begun at A + %0d, event 0x%08h crossing %0d %s", round,
                 restart_event.frame_start - start, header[31:0], header[43:32],
                 $sformatf("restart %0d predicted %0d", header[HDR0_RESTART_BIT],
                           header[HDR0_PREDICTED_BIT]));
      end

      // counters, each compared by the monitor
      read_counter("EVENTS", events);
      read_counter("DROPPED", dropped);
      read_counter("RESYNCS", resyncs);
      $display("round %0d: EVENTS %0d, DROPPED %0d, RESYNCS %0d", round, events, dropped, resyncs);
      read_registers();
    end
    finish_test(12);
  endtask

  // WINDOW 8 with link l at skew l mod 17. WINDOW is raised to 12 by a write
  // accepted 6 cycles before slot start S, after the window of S opened in
  // S - 8. The write is posted, so it is accepted 2 cycles after the opening
  // to keep it from reaching the link unit before it. The event of S keeps
  // WINDOW 8 and is tagged in S + 13. The window of S + 1 opens under WINDOW
  // 12 long after the write, so its frame and every later one are compared
  // with the model at the new times.
  task automatic test_window_write_open();
    int window = 8;
    int raised = 12;
    longint start;
    longint accepted;
    longint expected_start;
    bit [31:0] data;
    bit [31:0] number;
    amu_event opened_event;
    watchdog_cycles = 1500000;
    watch_frame_starts();
    all_links(1);
    foreach (link_skew[l]) link_skew[l] = l % (LNK_SKEW_MAX + 1);
    tx_ahead = LNK_SKEW_MAX - window;
    bring_up_window(window, identity_bank(15'h0BC0, 1, 0));
    tx_finish_frames = 1;
    wait_slots(LNK_RECOVER_FRAMES + 6);
    expect_all_locked();
    expect_unmasked();

    // raise WINDOW inside the open window of S
    start = slot_start_ahead(3);
    number = number_at(start);
    axil_write_at(reg_address("LNK_WINDOW"), raised, start - 6, accepted);
    expect_value("WINDOW write accepted at S -", start - accepted, 6);
    tx_window = raised;
    $display("slot S starts in %0d, WINDOW %0d written at S - %0d", start, raised,
             start - accepted);

    // the model's event of S
    while (cycle <= start) @(posedge clk);
    opened_event = model_event_at(start);
    if (opened_event == null || opened_event.ghost || opened_event.number_only) begin
      fail("the model starts no event in slot S");
      finish_test(0);
    end
    expect_value("tag of slot S at S +", opened_event.tag_cycle - start, window + LNK_DLY);

    // its frame at the ports, at the time of a tag in S + 13
    expected_start = start + window + NUM_ROWS + 2 + LATENCY_FIXED - (OFM_FRAME_WORDS - 1);
    while (cycle < frame_start_of(start + 2 * SLOT_CYCLES) + OFM_FRAME_WORDS + 2) @(posedge clk);
    if (!port_header0.exists(expected_start)) begin
      fail($sformatf("no frame begun in cycle S + %0d for slot S", expected_start - start));
    end else begin
      expect_value("header word 0 of slot S", port_header0[expected_start],
                   opened_event.frame[0][0]);
      expect_value("number of slot S", port_header0[expected_start][31:0], number);
    end
    expect_clean(number);
    expect_clean(number + 1);
    if (!port_header0.exists(frame_start_of(start + SLOT_CYCLES)))
      fail("no frame of slot S + 1 under WINDOW 12");

    read_reg("LNK_WINDOW", data);
    expect_value("WINDOW read back", data, raised);
    wait_slots(4);
    expect_all_locked();
    expect_unmasked();
    read_registers();
    finish_test(20);
  endtask

  function automatic bit link_test(string name);
    case (name)
      "relock_recovery_count", "resync_marker_mask", "early_window_marker",
          "resync_tag_after_marker", "window_write_after_resync",
          "window_write_open":
        return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_link_test(string name);
    case (name)
      "relock_recovery_count": test_relock_recovery_count();
      "resync_marker_mask": test_resync_marker_mask();
      "early_window_marker": test_early_window_marker();
      "resync_tag_after_marker": test_resync_tag_after_marker();
      "window_write_after_resync": test_window_write_after_resync();
      "window_write_open": test_window_write_open();
      default: ;
    endcase
  endtask
