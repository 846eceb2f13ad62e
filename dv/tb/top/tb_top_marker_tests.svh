  // FIRST MARKER CLOSING AN EARLY WINDOW

  // WINDOW 12, with the first marker after the sweep two (round 0) or three
  // (round 1) cycles before a slot start of the phase the block keeps from
  // reset, so that it moves the phase and closes the window of that slot
  // while the window is still in its early part. Links 0 to 17 send a
  // start-of-frame word with the crossing ID of that slot, and a word 1,
  // into the early part. Every link then sends its frames on the marker's
  // phase, leading by 0 to 13. The held words belong to no slot, so every
  // link locks in slot 0 of the marker, the first event is not predicted,
  // and the links are unmasked from the 17th frame.
  task automatic test_first_marker_lead_cut();
    int window = 12;
    longint marker;
    longint start;
    int phase;
    bit [11:0] bcid;
    bit [31:0] first;
    bit [1:0] held;
    watchdog_cycles = 1500000;
    all_links(1);
    foreach (link_skew[l]) link_skew[l] = $urandom_range(window + 1);
    for (int round = 0; round < 2; round++) begin
      traffic_enable = 0;
      tx_anchored = 0;
      next_orbit = -1;
      clear_schedule_after(cycle);
      faults.delete();
      reset_dut();
      wait_sweep();
      write_reg("LNK_WINDOW", window);
      tx_window = window;
      fill_shadow(identity_bank(15'h0C00 + 15'(round), 1, 0), 0);

      // The phase before the first marker is not visible at the ports, so it
      // is read from the timing unit.
      // The netlist run keeps no unit hierarchy and never runs this test.
      @(negedge clk);
`ifndef AMU_GLS
      phase = int'(dut.u_cfg.u_timing.phase_q);
      bcid = dut.u_cfg.u_timing.bcid_q;
`endif
      start = cycle + SLOT_CYCLES - phase;
      if (start < cycle + 40) begin
        start += SLOT_CYCLES;
        bcid = (bcid + SPEC_SLOT_CROSSINGS) % ORBIT_CROSSINGS;
      end
      bcid = (bcid + SPEC_SLOT_CROSSINGS) % ORBIT_CROSSINGS;
      marker = start - 2 - round;

      // held words, in the part of the window before the slot start
      for (int l = 0; l < 18; l++) begin
        longint sof = start + window - LNK_SKEW_MAX + ((l < 9) ? 0 : 1 - round);
        place(sof, l, 1'b1, {LNK_SOF_CODE, 12'h0, bcid});
        place(sof + 1, l, 1'b0, 32'hDEAD_0000 + 32'(l));
      end

      bc_phase = int'(marker % CYCLES_PER_CROSSING);
      traffic_enable = 1;
      $display("round %0d: slot start %0d with crossing ID %0d, first marker %0d", round, start,
               bcid, marker);
      next_orbit = marker;

      // words held up to the marker
      held = '0;
      while (cycle <= marker + 1) begin
        @(negedge clk);
`ifndef AMU_GLS
        if (dut.u_lnk.g_link[0].u_rx.restart_hit_q === 1'b1) held[0] = 1;
        if (dut.u_lnk.g_link[9].u_rx.restart_hit_q === 1'b1) held[1] = 1;
`endif
      end
      if (held != 2'b11) fail($sformatf("early words held on links 0 and 9: %b", held));
      wait_slots(20);

      if (first_header0.size() < 2) begin
        fail("fewer than two frames after the first marker");
      end else begin
        first = first_header0[0][31:0];
        expect_value("number of the first event", first, number_at(marker + 1));
        expect_value("predicted flag of the first event", first_header0[0][HDR0_PREDICTED_BIT],
                     0);
        void'(header0_for(first + 16));
        expect_value("masked links in frame 16", header1_for(first + 15)[35:0],
                     {NUM_LINKS{1'b1}});
        expect_value("masked links in frame 17", header1_for(first + 16)[35:0], 0);
      end
    end
    read_registers();
    $display("cycles simulated %0d", cycle);
    finish_test(40);
  endtask

  // EARLY LOCK IN A CLOSED WINDOW

  // Each round runs under WINDOW W with link l at skew l mod 17 and a
  // marker L cycles before slot start S of the old phase, after the window
  // of S has opened. The marker moves the phase and closes that window
  // before S. Links W + L to 16 are off from slot S - 3, so they lose their
  // lock there, and each sends a lone start-of-frame word with the crossing
  // ID of S at its skew, at or before the marker. The closed window locks
  // none of them. They send nothing in slots 0 and 1 of the new phase and
  // lock in slot 2, so they are never errored, count no further alignment
  // loss and are unmasked from slot 18.
  task automatic test_early_lock_closed_window();
    int round_window[6] = '{8, 8, 8, 0, 0, 13};
    int round_lead[6] = '{3, 2, 7, 3, 12, 2};
    int window = -1;
    int lead;
    longint start;
    longint marker;
    longint slot0;
    longint poll_end;
    bit [11:0] bcid;
    bit [31:0] number;
    bit [31:0] data;
    bit [63:0] header;
    bit [NUM_LINKS-1:0] early;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    int polls;
    int polls_before;
    bit seen_lock;
    watchdog_cycles = 1500000;

    foreach (round_window[round]) begin
      lead = round_lead[round];

      // bring-up under a new WINDOW
      if (round_window[round] != window) begin
        window = round_window[round];
        traffic_enable = 0;
        tx_anchored = 0;
        tx_finish_frames = 0;
        next_orbit = -1;
        clear_schedule_after(cycle);
        faults.delete();
        all_links(1);
        foreach (link_skew[l]) link_skew[l] = l % (LNK_SKEW_MAX + 1);
        tx_ahead = LNK_SKEW_MAX - window;
        bring_up_window(window, identity_bank(15'h0B00 + 15'(window), 1, 0));
        tx_finish_frames = 1;
        wait_slots(LNK_RECOVER_FRAMES + 6);
        wait_quiet();
        read_reg("LNK_LOCKED_LO", data);
        expect_value("LOCKED_LO after the bring-up", data, 32'hFFFF_FFFF);
        expect_unmasked();
      end

      read_link_counters(losses, crc_errors);
      start  = slot_start_ahead(6);
      marker = start - lead;
      bcid   = slot_crossing_id((start - tx_anchor) / SLOT_CYCLES);
      early  = '0;
      for (int l = window + lead; l <= LNK_SKEW_MAX; l++) early[l] = 1;

      // Slot 0 of the new phase takes the transmitter index of S, so the
      // faults named for S and S + 1 fall on slots 0 and 1.
      foreach (early[l])
        if (early[l]) begin
          for (int k = 3; k >= -1; k--) add_fault(start - k * SLOT_CYCLES, l, F_OFF);
          losses[l]++;
        end
      $display("round %0d: WINDOW %0d, marker %0d cycles before slot start %0d, early links 0x%09h",
               round, window, lead, start, early);
      next_orbit = marker;

      // lone words, placed once the transmitters have moved to the new phase
      while (cycle < marker - tx_ahead) @(posedge clk);
      foreach (early[l])
        if (early[l]) place(start + window - l, l, 1'b1, {LNK_SOF_CODE, 12'h0, bcid});

      // No lock from the first word up to the window of slot 2. A read takes
      // eight cycles and the design samples it in one of them, so the reads
      // begun by the marker sample only part of the cycles from the first word.
      slot0 = marker + 1;
      poll_end = slot0 + 2 * SLOT_CYCLES + window - LNK_SKEW_MAX;
      polls = 0;
      polls_before = 0;
      seen_lock = 0;
      while (cycle < start + window - LNK_SKEW_MAX - 1) @(posedge clk);
      while (cycle + 8 < poll_end) begin
        if (cycle < marker) polls_before++;
        read_reg("LNK_LOCKED_LO", data);
        polls++;
        if ((data & early[31:0]) != 0 && !seen_lock) begin
          fail($sformatf("LOCKED_LO 0x%08h shows a link of 0x%08h locked before slot 2", data,
                         early[31:0]));
          seen_lock = 1;
        end
        if ((data | early[31:0]) != 32'hFFFF_FFFF)
          fail($sformatf("LOCKED_LO 0x%08h, the other links unlocked", data));
      end
      $display("round %0d: %0d reads of LOCKED_LO, %0d of them begun by the marker", round, polls,
               polls_before);
      if (polls_before == 0) fail("no read of LOCKED_LO begun by the marker");

      // locked in slot 2 at its own skew, still masked
      while (cycle <= tag_of(slot0 + 2 * SLOT_CYCLES)) @(posedge clk);
      wait_quiet();
      read_reg("LNK_LOCKED_LO", data);
      expect_value("LOCKED_LO after slot 2", data, 32'hFFFF_FFFF);
      foreach (early[l])
        if (early[l]) begin
          wait_quiet();
          read_at(LINK0_STATUS + 16'(16 * l), data);
          expect_value($sformatf("link %0d locked after slot 2", l), data[0], 1);
          expect_value($sformatf("link %0d masked after slot 2", l), data[1], 1);
          expect_value($sformatf("link %0d skew", l), data[12:8], l);
        end

      // never errored, unmasked after 16 good frames from slot 2
      while (cycle < frame_start_of(slot0 + 18 * SLOT_CYCLES) + OFM_FRAME_WORDS) @(posedge clk);
      number = number_at(slot0);
      expect_no_frame(number, "slot 0 of the new phase");
      for (int k = 1; k <= 18; k++) begin
        expect_clean(number + k, (k < 18) ? early : '0);
        header = header1_for(number + k);
        expect_value($sformatf("early links masked in slot %0d", k), header[35:0] & early,
                     (k < 18) ? early : '0);
      end
      expect_link_counters(losses, crc_errors);
      wait_quiet();
      read_reg("LNK_LOCKED_HI", data);
      expect_value("LOCKED_HI", data, 4'hF);
      expect_unmasked();
    end
    read_registers();
    finish_test(80);
  endtask

  // LOCK IN A BEGUN SLOT CLOSED BY A MARKER

  // WINDOW 16 or 30, link l at skew l mod 17, and a marker in cycle S + D
  // of slot start S, after the slot start and before its tag, that moves
  // the phase and closes the window of S. Links 2, 9 and 16 are off from
  // slot S - 3 and send the frame of S, whose start-of-frame word comes at
  // or before the marker, so they lock on it. Link 12 recovers from a CRC
  // error in slot S - 2, and link 6 misses its word of S before the marker.
  // The transmitters end the frames of S at the marker and send on the new
  // phase. The closed frame moves no recovery count.
  //
  // Under WINDOW 30 the window of slot 0 opens 15 cycles after the marker,
  // so LOCKED_LO is read before it. Under WINDOW 16 no read fits there, so
  // links 2, 9 and 16 send nothing in slot 0 and must lose their lock there.
  task automatic test_begun_slot_marker_lock();
    int round_window[4] = '{16, 16, 30, 30};
    int round_delay[4] = '{14, 20, 28, 34};
    int locking[3] = '{2, 9, 16};
    int recovering_link = 12;
    int lost_link = 6;
    int window = -1;
    bit read_early;
    longint start;
    longint marker;
    longint slot0;
    bit [31:0] number;
    bit [31:0] data;
    bit [63:0] header;
    bit [NUM_LINKS-1:0] locking_mask;
    bit [NUM_LINKS-1:0] watched;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    int unmasked_from;
    watchdog_cycles = 1500000;

    foreach (round_window[round]) begin

      // bring-up under a new WINDOW
      if (round_window[round] != window) begin
        window = round_window[round];
        traffic_enable = 0;
        tx_anchored = 0;
        tx_finish_frames = 0;
        next_orbit = -1;
        clear_schedule_after(cycle);
        faults.delete();
        all_links(1);
        foreach (link_skew[l]) link_skew[l] = l % (LNK_SKEW_MAX + 1);
        tx_ahead = 0;
        bring_up_window(window, identity_bank(15'h0B40 + 15'(window), 1, 0));
        wait_slots(LNK_RECOVER_FRAMES + 6);
        wait_quiet();
        read_reg("LNK_LOCKED_LO", data);
        expect_value("LOCKED_LO after the bring-up", data, 32'hFFFF_FFFF);
        expect_unmasked();
      end
      read_early = (window - LNK_SKEW_MAX > 12);

      // Slot 0 of the new phase takes the transmitter index of S + 1,
      // because S has been sent.
      read_link_counters(losses, crc_errors);
      start  = slot_start_ahead(5);
      marker = start + round_delay[round];
      locking_mask = '0;
      foreach (locking[i]) begin
        for (int k = 3; k >= 1; k--) add_fault(start - k * SLOT_CYCLES, locking[i], F_OFF);
        losses[locking[i]]++;
        if (!read_early) begin
          add_fault(start + SLOT_CYCLES, locking[i], F_OFF);
          losses[locking[i]]++;
        end
        locking_mask[locking[i]] = 1;
        if (start + window - locking[i] > marker) fail("word of a locking link after the marker");
      end
      add_fault(start - 2 * SLOT_CYCLES, recovering_link, F_CRC);
      crc_errors[recovering_link]++;
      add_fault(start, lost_link, F_NO_SOF);
      losses[lost_link]++;
      watched = locking_mask;
      watched[recovering_link] = 1;
      watched[lost_link] = 1;
      $display("round %0d: WINDOW %0d, slot start %0d, marker at slot phase %0d", round, window,
               start, round_delay[round]);
      marker_at(marker);
      slot0 = marker + 1;

      // locked from the marker, before any word of slot 0
      if (read_early) begin
        read_reg("LNK_LOCKED_LO", data);
        if (cycle >= slot0 + window - LNK_SKEW_MAX) fail("LOCKED_LO read after the window opened");
        expect_value("LOCKED_LO after the marker", data, 32'(~(32'h1 << lost_link)));
      end

      // slot 0 checked at the skew of the closed window
      while (cycle <= tag_of(slot0)) @(posedge clk);
      wait_quiet();
      read_reg("LNK_LOCKED_LO", data);
      expect_value("LOCKED_LO in slot 0", data, 32'(read_early ? '1 : ~locking_mask[31:0]));
      if (!read_early) begin
        while (cycle <= tag_of(slot0 + SLOT_CYCLES)) @(posedge clk);
        wait_quiet();
      end
      foreach (watched[l])
        if (watched[l]) begin
          wait_quiet();
          read_at(LINK0_STATUS + 16'(16 * l), data);
          expect_value($sformatf("link %0d locked", l), data[0], 1);
          expect_value($sformatf("link %0d masked", l), data[1], 1);
          expect_value($sformatf("link %0d skew", l), data[12:8], l);
          expect_value($sformatf("link %0d good frames", l), data[6:2],
                       (model.good[l] < 0) ? 0 : model.good[l]);
        end

      // masks of the frames after the marker
      while (cycle < frame_start_of(slot0 + 18 * SLOT_CYCLES) + OFM_FRAME_WORDS) @(posedge clk);
      number = number_at(slot0);
      expect_no_frame(number, "slot 0 of the new phase");
      for (int k = 1; k <= 18; k++) begin
        expect_clean(number + k, watched);
        header = header1_for(number + k);
        foreach (watched[l])
          if (watched[l]) begin
            if (l == recovering_link) unmasked_from = LNK_RECOVER_FRAMES - 1;
            else if (locking_mask[l] && !read_early) unmasked_from = LNK_RECOVER_FRAMES + 1;
            else unmasked_from = LNK_RECOVER_FRAMES;
            expect_value($sformatf("link %0d mask in slot %0d", l, k), header[l],
                         k < unmasked_from);
          end
      end
      expect_link_counters(losses, crc_errors);
      expect_unmasked();
    end
    read_registers();
    finish_test(60);
  endtask

  function automatic bit marker_test(string name);
    case (name)
      "first_marker_lead_cut", "early_lock_closed_window", "begun_slot_marker_lock": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_marker_test(string name);
    case (name)
      "first_marker_lead_cut": test_first_marker_lead_cut();
      "early_lock_closed_window": test_early_lock_closed_window();
      "begun_slot_marker_lock": test_begun_slot_marker_lock();
      default: ;
    endcase
  endtask
