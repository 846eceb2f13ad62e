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
        bcid = (bcid + SLOT_CROSSINGS) % ORBIT_CROSSINGS;
      end
      bcid = (bcid + SLOT_CROSSINGS) % ORBIT_CROSSINGS;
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
