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
    reset_dut();
    wait_sweep();
    write_reg("LNK_WINDOW", window);
    tx_window = window;
    fill_shadow(identity_bank(15'h0AC0, 1, 0));
    commit(tx_base);
    wait_armed();
    start_orbit();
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

  function automatic bit link_test(string name);
    case (name)
      "relock_recovery_count", "resync_marker_mask", "early_window_marker": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_link_test(string name);
    case (name)
      "relock_recovery_count": test_relock_recovery_count();
      "resync_marker_mask": test_resync_marker_mask();
      "early_window_marker": test_early_window_marker();
      default: ;
    endcase
  endtask
