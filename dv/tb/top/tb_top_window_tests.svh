  // WINDOW WRITE HELPERS

  // Start of the frame of a slot whose window opened under WINDOW window
  function automatic longint frame_start_under(longint start, int window);
    return start + window + NUM_ROWS + 2 + LATENCY_FIXED - (OFM_FRAME_WORDS - 1);
  endfunction

  // Crossing ID of a slot that starts after the latest marker
  function automatic bit [11:0] crossing_id_at(longint start);
    return slot_crossing_id((start - (next_orbit - ORBIT_CYCLES) - 1) / SLOT_CYCLES);
  endfunction

  // Number and crossing ID of the frame begun in cycle at, taken at the
  // ports. The scoreboard compares the whole frame with the model.
  function automatic void expect_frame_at(string what, longint at, bit [31:0] number,
                                          bit [11:0] bcid);
    bit [63:0] header;
    if (!port_header0.exists(at)) begin
      fail($sformatf("no frame of %s begun in cycle %0d", what, at));
      return;
    end
    header = port_header0[at];
    expect_value($sformatf("number of %s", what), header[31:0], number);
    expect_value($sformatf("crossing ID of %s", what), header[43:32], bcid);
    $display("%s: frame begun in cycle %0d, event 0x%08h crossing %0d restart %0d predicted %0d",
             what, at, header[31:0], header[43:32], header[HDR0_RESTART_BIT],
             header[HDR0_PREDICTED_BIT]);
  endfunction

  function automatic void expect_no_frame_between(longint first, longint last, string what);
    foreach (port_header0[at])
      if (at >= first && at <= last)
        fail($sformatf("frame of event 0x%08h begun in cycle %0d (%s)", port_header0[at][31:0], at,
                       what));
  endfunction

  // Fresh bring-up under WINDOW window, with the links on at skew l mod 17
  // and a committed bank, or with the links silent. Silent links leave the
  // events predicted, and those never switch a bank, so no bank is
  // committed for them.
  task automatic window_bring_up(int window, bit links, bit [14:0] config_id = '0);
    traffic_enable = 0;
    tx_anchored = 0;
    tx_finish_frames = 0;
    next_orbit = -1;
    resync_at = -1;
    clear_schedule_after(cycle);
    faults.delete();
    all_links(links);
    foreach (link_skew[l]) link_skew[l] = l % (LNK_SKEW_MAX + 1);
    tx_ahead = (window < LNK_SKEW_MAX) ? LNK_SKEW_MAX - window : 0;
    if (links) begin
      bring_up_window(window, identity_bank(config_id, 1, 0));
      return;
    end
    reset_dut();
    wait_sweep();
    write_reg("LNK_WINDOW", window);
    tx_window = window;
    start_orbit();
  endtask

  // WINDOW WRITE TESTS

  // Every link locked under WINDOW 22 (small) or 59 (large). WINDOW is
  // lowered to 19 or 37 by a write accepted two cycles before the tag of
  // slot s, so the link unit sees it one cycle after that tag. The
  // transmitters send from slot s + 1 at the new positions with their skews.
  // The tag of s + 1 comes 37 or 68 cycles after that of s, fewer than
  // NUM_ROWS + 14, so s + 1 uses up its number and starts no event, while
  // its frame is still checked on every link.
  task automatic test_window_write_lower_gap();
    int window = (NUM_ROWS == 56) ? 59 : 22;
    int lowered = (NUM_ROWS == 56) ? 37 : 19;
    longint start;
    longint next;
    longint tag;
    longint accepted;
    bit [31:0] number;
    bit [31:0] data;
    amu_event kept;
    amu_event skipped;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    watchdog_cycles = 1500000;
    watch_frame_starts();
    window_bring_up(window, 1, 15'h0C40);
    wait_slots(LNK_RECOVER_FRAMES + 4);
    expect_all_locked();
    expect_unmasked();
    read_link_counters(losses, crc_errors);

    // lower WINDOW after the tag of s
    start = slot_start_ahead(3);
    next = start + SLOT_CYCLES;
    number = number_at(start);
    tag = start + window + LNK_DLY;
    axil_write_at(reg_address("LNK_WINDOW"), lowered, tag - 2, accepted);
    expect_value("WINDOW write accepted before the tag of s by", tag - accepted, 2);
    tx_window = lowered;
    $display("slot s starts in %0d, tagged in S + %0d, WINDOW %0d written in S + %0d", start,
             tag - start, lowered, accepted - start);

    // the model's slots s and s + 1
    while (cycle <= next + lowered + LNK_DLY) @(posedge clk);
    kept = model.slot_record(start);
    skipped = model.slot_record(next);
    if (kept == null || kept.number_only) fail("the model starts no event in slot s");
    if (skipped == null) fail("the model has no record of slot s + 1");
    else begin
      expect_value("model: slot s + 1 too soon", skipped.too_soon, 1);
      expect_value("model: slot s + 1 number only", skipped.number_only, 1);
      expect_value("model: slot s + 1 tag at S + 1 +", skipped.tag_cycle - next,
                   lowered + LNK_DLY);
    end

    // frames at the ports
    while (cycle < frame_start_of(start + 5 * SLOT_CYCLES) + OFM_FRAME_WORDS + 2) @(posedge clk);
    expect_frame_at("slot s", frame_start_under(start, window), number, crossing_id_at(start));
    expect_no_frame(number + 1, "slot s + 1 too soon after s");
    expect_no_frame_between(frame_start_under(start, window) + 1,
                            frame_start_of(start + 2 * SLOT_CYCLES) - 1, "slot s + 1");
    for (int k = 2; k <= 5; k++)
      expect_frame_at($sformatf("slot s + %0d", k), frame_start_of(start + k * SLOT_CYCLES),
                      number + k, crossing_id_at(start + k * SLOT_CYCLES));
    expect_clean(number);
    for (int k = 2; k <= 5; k++) expect_clean(number + k);

    // links untouched by the write
    expect_link_counters(losses, crc_errors);
    expect_all_locked();
    expect_unmasked();
    read_reg("LNK_WINDOW", data);
    expect_value("WINDOW read back", data, lowered);
    read_registers();
    finish_test(20);
  endtask

  // Links silent, so events run predicted, under WINDOW 21 (small) or 75
  // (large), restarted at an in-phase marker. Slot s is the third slot from
  // the restart. WINDOW is lowered to 1 or 5 by a write accepted in S + 14
  // or S + 67, after the window of s opened. Under the new value the window
  // of s + 1 would open in S + 25 or S + 79, at or before the tag of s, so
  // s + 1 has no window and uses up no number. Slot s keeps WINDOW 21 or 75.
  task automatic test_window_write_lower_record();
    int window = (NUM_ROWS == 56) ? 75 : 21;
    int lowered = (NUM_ROWS == 56) ? 5 : 1;
    int offset = (NUM_ROWS == 56) ? 67 : 14;
    longint restart;
    longint marker;
    longint start;
    longint next;
    longint accepted;
    bit [31:0] data;
    amu_event kept;
    amu_event skipped;
    amu_event after;
    watchdog_cycles = 1500000;
    watch_frame_starts();
    window_bring_up(window, 0);
    wait_slots(4);

    // restart at an in-phase marker
    restart = slot_start_ahead(3);
    marker = restart - 1;
    resync_at = marker - 3;
    marker_at(marker);
    start = restart + 2 * SLOT_CYCLES;
    next = start + SLOT_CYCLES;

    // lower WINDOW inside the open window of s
    axil_write_at(reg_address("LNK_WINDOW"), lowered, start + offset, accepted);
    expect_value("WINDOW write accepted at S +", accepted - start, offset);
    tx_window = lowered;
    $display("restart in %0d, slot s starts in %0d, WINDOW %0d written in S + %0d", restart, start,
             lowered, accepted - start);

    // the model's slots s to s + 2
    while (cycle <= next) @(posedge clk);
    kept = model.slot_record(start);
    skipped = model.slot_record(next);
    if (kept == null || kept.number_only) fail("the model starts no event in slot s");
    else expect_value("model: tag of slot s at S +", kept.tag_cycle - start, window + LNK_DLY);
    if (skipped == null) fail("the model has no record of slot s + 1");
    else expect_value("model: slot s + 1 without a window", skipped.no_window, 1);
    while (cycle <= next + SLOT_CYCLES) @(posedge clk);
    after = model.slot_record(next + SLOT_CYCLES);
    if (after == null || after.number_only || after.no_window)
      fail("the model starts no event in slot s + 2");

    // frames at the ports
    while (cycle < frame_start_of(start + 3 * SLOT_CYCLES) + OFM_FRAME_WORDS + 2) @(posedge clk);
    expect_frame_at("slot s", frame_start_under(start, window), 2, crossing_id_at(start));
    expect_no_frame_between(frame_start_under(start, window) + 1,
                            frame_start_of(start + 2 * SLOT_CYCLES) - 1, "slot s + 1");
    expect_frame_at("slot s + 2", frame_start_of(start + 2 * SLOT_CYCLES), 3,
                    crossing_id_at(start + 2 * SLOT_CYCLES));
    expect_frame_at("slot s + 3", frame_start_of(start + 3 * SLOT_CYCLES), 4,
                    crossing_id_at(start + 3 * SLOT_CYCLES));
    foreach (port_header0[at])
      if (at >= frame_start_under(start, window))
        expect_value($sformatf("predicted flag of the frame begun in %0d", at),
                     port_header0[at][HDR0_PREDICTED_BIT], 1);

    read_reg("LNK_WINDOW", data);
    expect_value("WINDOW read back", data, lowered);
    read_registers();
    finish_test(4);
  endtask

  // Links silent, events predicted under WINDOW 1, and an orbit marker in
  // phase in cycle m, so that slot A = m + 1 keeps its start and its window
  // opens in m - 14. WINDOW is raised to 23 (small) or 45 (large) by a write
  // accepted in m - 10, which the link unit sees before A starts. The frame
  // of A must carry crossing ID 0, and that of A + 1 the ID of the next slot.
  // Round 0 has a resync in m - 3, so the marker restarts events in A. Round
  // 1 has none, and the events run on across the marker. The link unit sees
  // the posted write three cycles after it is accepted, and the model at
  // once, so the write is kept clear of the opening (+lead=N moves it to
  // m - N).
  task automatic test_window_write_raise_bcid();
    int window = 1;
    int raised = (NUM_ROWS == 56) ? 45 : 23;
    int lead = 10;
    longint start;
    longint marker;
    longint accepted;
    bit [31:0] number;
    bit [63:0] header;
    amu_event first;
    amu_event second;
    watchdog_cycles = 1500000;
    void'($value$plusargs("lead=%d", lead));
    watch_frame_starts();

    for (int round = 0; round < 2; round++) begin
      window_bring_up(window, 0);
      wait_slots(4);

      // marker in phase, the write between the opening of A and its start
      start = slot_start_ahead(3);
      marker = start - 1;
      if (round == 0) resync_at = marker - 3;
      next_orbit = marker;
      axil_write_at(reg_address("LNK_WINDOW"), raised, marker - lead, accepted);
      expect_value("WINDOW write accepted at m -", marker - accepted, lead);
      tx_window = raised;
      while (cycle <= marker) @(posedge clk);
      $display("round %0d: marker in %0d%s, WINDOW %0d written in m - %0d", round, marker,
               (round == 0) ? " after a resync in m - 3" : "", raised, marker - accepted);

      // the model's events of A and A + 1, each just after its tag
      while (cycle <= start + window + LNK_DLY) @(posedge clk);
      first = model_event_at(start);
      if (first == null) fail("the model starts no event in slot A");
      else expect_value("model: tag of slot A at A +", first.tag_cycle - start, window + LNK_DLY);
      while (cycle <= start + SLOT_CYCLES + raised + LNK_DLY) @(posedge clk);
      second = model_event_at(start + SLOT_CYCLES);
      if (second == null) fail("the model starts no event in slot A + 1");

      // without the resync, A takes the number after that of A - 1
      while (cycle < frame_start_of(start + SLOT_CYCLES) + OFM_FRAME_WORDS + 2) @(posedge clk);
      if (round == 0) number = 0;
      else if (!port_header0.exists(frame_start_under(start - SLOT_CYCLES, window))) begin
        fail("no frame of slot A - 1");
        number = 0;
      end else number = port_header0[frame_start_under(start - SLOT_CYCLES, window)][31:0] + 1;
      expect_frame_at("slot A", frame_start_under(start, window), number, 0);
      expect_frame_at("slot A + 1", frame_start_of(start + SLOT_CYCLES), number + 1,
                      SPEC_SLOT_CROSSINGS);
      if (port_header0.exists(frame_start_under(start, window))) begin
        header = port_header0[frame_start_under(start, window)];
        expect_value("restart flag of slot A", header[HDR0_RESTART_BIT], (round == 0));
        expect_value("predicted flag of slot A", header[HDR0_PREDICTED_BIT], 1);
      end
      if (port_header0.exists(frame_start_of(start + SLOT_CYCLES))) begin
        header = port_header0[frame_start_of(start + SLOT_CYCLES)];
        expect_value("restart flag of slot A + 1", header[HDR0_RESTART_BIT], 0);
        expect_value("predicted flag of slot A + 1", header[HDR0_PREDICTED_BIT], 1);
      end
      read_registers();
    end
    finish_test(8);
  endtask

  function automatic bit window_test(string name);
    case (name)
      "window_write_lower_gap", "window_write_lower_record", "window_write_raise_bcid": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_window_test(string name);
    case (name)
      "window_write_lower_gap": test_window_write_lower_gap();
      "window_write_lower_record": test_window_write_lower_record();
      "window_write_raise_bcid": test_window_write_raise_bcid();
      default: ;
    endcase
  endtask
