  // ORBIT MARKER HELPERS

  localparam bit [15:0] ROWS_CUT_LIVE = 16'h0070;
  localparam bit [15:0] ROWS_CUT_SNAPSHOT = 16'h00F0;
  localparam integer HDR1_CUT_BIT = 45;
  localparam integer RECORD_CUT_BIT = 36;
  localparam bit [15:0] LINK0_STATUS = 16'h080C;
  localparam integer ORBIT_STROBES = 3564;  // crossing strobes from one marker to the next
  localparam integer MASKED_FRAMES = 16;    // frames of a link that locks in slot 0 sent masked
  localparam integer HDR0_LINK_ERROR_BIT = 62;

  // The marker is sampled in cycle at, and the transmitters restart their slots at it
  task automatic marker_at(longint at);
    if (at < cycle + 3) fail($sformatf("marker planned for cycle %0d is late", at));
    next_orbit = at;
    while (cycle <= at) @(posedge clk);
  endtask

  function automatic longint row_arrival(longint start, int row);
    return start + tx_window + 2 + row;
  endfunction

  function automatic longint trailer_of(longint start);
    return start + tx_window + NUM_ROWS + 2;
  endfunction

  function automatic longint frame_start_of(longint start);
    return trailer_of(start) + LATENCY_FIXED - (OFM_FRAME_WORDS - 1);
  endfunction

  task automatic read_at(bit [15:0] address, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(address, data, resp);
    if (resp != RESP_OKAY) fail($sformatf("read of 0x%04h refused", address));
  endtask

  task automatic read_counter(string name, output bit [31:0] data);
    wait_quiet();
    read_reg(name, data);
  endtask

  task automatic read_rows_cut(output bit [31:0] data);
    wait_quiet();
    read_at(ROWS_CUT_LIVE, data);
  endtask

  // Rows cut flag on every output link, with bits 63:46 of header word 1 zero
  function automatic void expect_cut(bit [31:0] number, bit cut);
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return;
    end
    for (int k = 0; k < OFM_LINKS; k++) begin
      expect_value($sformatf("rows cut flag of event 0x%08h on link %0d", number, k),
                   frame_of[number][k][1][HDR1_CUT_BIT], cut);
      expect_value($sformatf("header word 1 bits 63:46 of event 0x%08h on link %0d", number, k),
                   frame_of[number][k][1][63:46], 0);
    end
  endfunction

  // No link masked or errored in the frame, apart from links still recovering
  function automatic void expect_clean(bit [31:0] number, bit [NUM_LINKS-1:0] recovering = '0);
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return;
    end
    expect_value($sformatf("link error flag of event 0x%08h", number),
                 frame_of[number][0][0][HDR0_LNKERR_BIT], 0);
    for (int k = 0; k < OFM_LINKS; k++) begin
      expect_value($sformatf("masked links of event 0x%08h", number),
                   frame_of[number][k][1][35:0] & ~recovering, 0);
      expect_value($sformatf("errored links of event 0x%08h on link %0d", number, k),
                   frame_of[number][k][1][44:36], 0);
    end
  endfunction

  function automatic void expect_no_frame(bit [31:0] number, string why);
    if (header0_of.exists(number)) fail($sformatf("frame of event 0x%08h sent (%s)", number, why));
  endfunction

  function automatic int jets_of(bit [31:0] number);
    int n = 0;
    if (!frame_of.exists(number)) return -1;
    for (int i = 0; i < TOP_N; i++) if (frame_slot(frame_of[number], i) != 0) n++;
    return n;
  endfunction

  function automatic void expect_jet_at(bit [31:0] number, int index, int eta, int phi);
    bit [31:0] word;
    if (!frame_of.exists(number)) return;
    word = frame_slot(frame_of[number], index);
    expect_value($sformatf("jet %0d of event 0x%08h, eta", index, number), word[21:16], eta);
    expect_value($sformatf("jet %0d of event 0x%08h, phi", index, number), word[28:22], phi);
  endfunction

  // Per-link alignment losses and CRC errors
  task automatic read_link_counters(output int losses[NUM_LINKS], output int crc_errors[NUM_LINKS]);
    bit [31:0] data;
    for (int l = 0; l < NUM_LINKS; l++) begin
      read_reg("ALIGN_LOSSES", data, l);
      losses[l] = data;
      read_reg("CRC_ERRORS", data, l);
      crc_errors[l] = data;
    end
  endtask

  task automatic expect_link_counters(int losses[NUM_LINKS], int crc_errors[NUM_LINKS]);
    int now_losses[NUM_LINKS];
    int now_crc[NUM_LINKS];
    read_link_counters(now_losses, now_crc);
    for (int l = 0; l < NUM_LINKS; l++) begin
      expect_value($sformatf("alignment losses of link %0d", l), now_losses[l], losses[l]);
      expect_value($sformatf("CRC errors of link %0d", l), now_crc[l], crc_errors[l]);
    end
  endtask

  task automatic expect_unmasked();
    bit [31:0] data;
    wait_quiet();
    read_reg("LNK_MASKED_LO", data);
    expect_value("MASKED_LO", data, 0);
    wait_quiet();
    read_reg("LNK_MASKED_HI", data);
    expect_value("MASKED_HI", data, 0);
  endtask

  // Towers in every fifth row over a random grid, so that a cut always removes energy
  function automatic void striped_grid();
    random_grid();
    for (int r = 0; r < NUM_ROWS; r += 5) grid[r][(11*r+3)%NUM_PHI][8:0] = 9'(60 + r);
    fixed_grid = 1;
  endfunction

  // ORBIT MARKER TESTS

  // Markers that move the phase in and at the end of an event. The first
  // lets the transmitters finish the frames they have begun, the second cuts
  // them at the marker, so that idle words follow. In the first, link 9
  // relocks two slots before the cut and must count 16 good frames from slot
  // 0 on. The third comes in the cycle of the last row and cuts no row, the
  // fourth in the trailer cycle and cuts nothing. Where the old slot n + 1
  // has begun by the marker (small build), the links number slot 0 n + 2 and
  // the count is reloaded in slot 1.
  task automatic test_orbit_cut();
    longint start;
    longint marker;
    bit [31:0] number;
    bit [31:0] next;
    bit [31:0] rows_cut;
    bit [31:0] rows_cut_before;
    bit [31:0] data;
    bit [63:0] header;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    int row;
    bit cut;
    bit [NUM_LINKS-1:0] recovering;
    striped_grid();
    scenario_start(random_bank());
    scenario_wait(20);
    read_rows_cut(rows_cut_before);
    // an earlier scenario of a suite may have cut events
    if (scenario == "") expect_value("ROWS_CUT before any cut", rows_cut_before, 0);
    for (int round = 0; round < 4; round++) begin
      tx_finish_frames = (round != 1);
      striped_grid();
      wait_slots(18);
      read_link_counters(losses, crc_errors);
      read_rows_cut(rows_cut_before);
      start = slot_start_ahead(7);
      number = number_at(start);
      recovering = '0;
      if (round == 0) begin
        for (int k = 6; k >= 3; k--) add_fault(start - k * SLOT_CYCLES, 9, F_OFF);
        recovering[9] = 1;
        // the dropout itself is one alignment loss
        losses[9]++;
      end
      case (round)
        0: marker = row_arrival(start, NUM_ROWS / 2) - 1;
        1: begin
          // slot n + 1 not yet begun
          row = $urandom_range(LNK_DLY - 1, NUM_ROWS - 1);
          marker = row_arrival(start, row) - 1;
          if (marker > start + SLOT_CYCLES - 3) marker = start + SLOT_CYCLES - 3;
        end
        2: marker = row_arrival(start, NUM_ROWS - 1);
        default: marker = trailer_of(start);
      endcase
      cut  = (round != 3);
      next = number + ((marker > start + SLOT_CYCLES - 2) ? 3 : 2);
      $display("round %0d: event 0x%08h, marker in cycle %0d at slot phase %0d, next event 0x%08h",
               round, number, marker, marker - start, next);
      marker_at(marker);
      wait_slots(6);
      if (cut) begin
        wait_quiet();
        read_at(LINK0_STATUS, data);
        if (data[6:2] == LNK_RECOVER_FRAMES) fail("link 0 counts the cut frame as good");
      end
      expect_cut(number - 1, 0);
      expect_cut(number, cut);
      for (bit [31:0] skipped = number + 1; skipped != next; skipped++) begin
        expect_no_frame(skipped, "slot 0 of the new phase");
      end
      expect_cut(next, 0);
      header = header0_for(next);
      expect_value("crossing ID after the marker", header[43:32], SPEC_SLOT_CROSSINGS);
      expect_clean(number - 1, recovering);
      expect_clean(number, recovering);
      for (int i = 0; i < 3; i++) expect_clean(next + i, recovering);
      read_rows_cut(rows_cut);
      expect_value("ROWS_CUT after the marker", rows_cut, rows_cut_before + cut);
      expect_link_counters(losses, crc_errors);
      if (round == 0) begin
        wait_slots(14);
        header = header1_for(number + 16);
        expect_value("link 9 masked 15 slots after slot 0", header[9], 1);
        header = header1_for(number + 17);
        expect_value("link 9 back after 16 good frames", header[9], 0);
      end
      expect_unmasked();
    end
    // snapshot of the new counter
    wait_quiet();
    write_reg("SNAPSHOT", 1);
    read_at(ROWS_CUT_SNAPSHOT, data);
    expect_value("ROWS_CUT snapshot", data, rows_cut);
    fixed_grid = 0;
    tx_finish_frames = 0;
    wait_slots(4);
    read_registers();
    scenario_end(60);
  endtask

  // A marker at tag + 10 of event n. Under WINDOW 16 it starts slot 0 32
  // cycles after the slot start of n. With +window=14 it starts it 30 cycles
  // after, on a crossing strobe, and WINDOW 14 is written before the first
  // marker after the sweep.
  task automatic test_orbit_move_numbering();
    int window = LNK_WINDOW_RESET;
    longint start;
    longint marker;
    bit [31:0] number;
    bit [31:0] data;
    bit [31:0] commits;
    bit [63:0] header;
    bit [63:0] earlier;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    int outcome;
    void'($value$plusargs("window=%d", window));
    // the transmitters place a start-of-frame word at most one cycle before its slot
    all_links(1);
    foreach (link_skew[l]) if (link_skew[l] > window + 1) link_skew[l] = window + 1;
    reset_dut();
    wait_sweep();
    if (window != LNK_WINDOW_RESET) begin
      write_reg("LNK_WINDOW", window);
      tx_window = window;
    end
    fill_shadow(identity_bank(15'h0E00, 1, 0));
    commit(tx_base);
    wait_armed();
    start_orbit();
    tx_finish_frames = 1;
    wait_slots(20);
    wait_quiet();
    read_reg("LNK_COUNT_STATUS", data);
    expect_value("count loaded", data[0], 1);

    for (int round = 0; round < 2; round++) begin
      read_link_counters(losses, crc_errors);
      read_counter("COMMITS", commits);
      if (round == 0) begin
        start  = slot_start_ahead(2);
        number = number_at(start);
      end else begin
        // a commit for the number that slot 0 uses up
        fill_shadow(identity_bank(15'h0E01, 1, 0), 0);
        start  = slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 6);
        number = number_at(start);
        commit(number + 1);
        wait_armed();
      end
      marker = tag_of(start) + 10;
      expect_value("new slot 0 past the old slot start", marker + 1 - start, window + 16);
      if (window == 14)
        expect_value("marker on a crossing strobe", (marker - bc_phase) % CYCLES_PER_CROSSING, 0);
      marker_at(marker);
      wait_slots(8);

      expect_cut(number, 1);
      expect_no_frame(number + 1, "slot 0 of the new phase");
      header = header0_for(number + 2);
      expect_value("number after slot 0", header[31:0], number + 2);
      expect_value("crossing ID of slot 1", header[43:32], SPEC_SLOT_CROSSINGS);
      expect_value("predicted flag after slot 0", header[HDR0_PREDICTED_BIT], 0);
      expect_cut(number + 2, 0);
      for (int i = 0; i <= 4; i++) if (i != 1) expect_clean(number + i);
      expect_link_counters(losses, crc_errors);
      expect_unmasked();
      read_counter("COMMITS", data);
      if (round == 0) begin
        expect_value("COMMITS without a commit", data, commits);
      end else begin
        wait_commit_done(outcome);
        expect_value("outcome of the commit for the used-up number", outcome, OUTCOME_SWITCHED);
        expect_value("COMMITS", data, commits + 1);
        earlier = header0_for(number);
        expect_value("config of event n", earlier[58:44], 15'h0E00);
        expect_value("config of event n + 2", header[58:44], 15'h0E01);
        expect_value("bank flipped at n + 2", header[HDR0_BANK_BIT], !earlier[HDR0_BANK_BIT]);
      end
      wait_slots(4);
    end
    read_registers();
    finish_test(30);
  endtask

  // Reset released at ten phases of the free-running slot counter. Every
  // link is off in slot 0, so event 0 is predicted. With +window=W every
  // round runs under WINDOW W, written before the marker.
  task automatic test_sweep_first_marker();
    int window = LNK_WINDOW_RESET;
    longint marker;
    longint first_start;
    longint expected_start;
    int offset;
    int frames_before;
    bit [63:0] header;
    watchdog_cycles = 1500000;
    void'($value$plusargs("window=%d", window));
    all_links(1);
    // the transmitters place a start-of-frame word at most one cycle before its slot
    foreach (link_skew[l]) if (link_skew[l] > window + 1) link_skew[l] = window + 1;
    for (int round = 0; round < 10; round++) begin
      traffic_enable = 0;
      tx_anchored = 0;
      next_orbit = -1;
      clear_schedule_after(cycle);
      faults.delete();
      reset_dut();
      wait_sweep();
      tx_window = LNK_WINDOW_RESET;
      if (window != LNK_WINDOW_RESET) begin
        write_reg("LNK_WINDOW", window);
        tx_window = window;
      end
      for (int l = 0; l < NUM_LINKS; l++) begin
        fault_t fault;
        fault.slot = tx_slot;
        fault.link = l;
        fault.kind = F_OFF;
        faults.push_back(fault);
      end
      offset = $urandom_range(SLOT_CYCLES - 1);
      marker = cycle + 20 + offset;
      bc_phase = int'(marker % CYCLES_PER_CROSSING);
      traffic_enable = 1;
      frames_before = frames_checked;
      marker_at(marker);
      while (frames_checked == frames_before && cycle < marker + 3 * SLOT_CYCLES) @(posedge clk);
      first_start = frame_start;
      wait_slots(3);
      $display("round %0d: marker %0d cycles after the reset release", round,
               marker - reset_release);
      if (first_header0.size() < 2) begin
        fail($sformatf("round %0d: too few frames after the first marker", round));
        continue;
      end
      header = first_header0[0];
      expect_value("number of the first event", header[31:0], 0);
      expect_value("crossing ID of the first event", header[43:32], 0);
      expect_value("predicted flag of the first event", header[HDR0_PREDICTED_BIT], 1);
      expect_value("restart flag of the first event", header[HDR0_RESTART_BIT], 1);
      expected_start = frame_start_of(marker + 1);
      expect_value("first frame in the slot of the marker", first_start, expected_start);
      expect_value("crossing ID of the second event", first_header0[1][43:32], SPEC_SLOT_CROSSINGS);
      expect_value("restart flag of the second event", first_header0[1][HDR0_RESTART_BIT], 0);
    end
    finish_test(20);
  endtask

  // A resync drops event D, whose late rows carry large towers, and the
  // restart marker four cycles later moves the phase. The events around the
  // restart carry one small tower, so any energy of D shows as a second jet.
  // Then a resync and a marker that moves the phase in one cycle, four cycles
  // before the latest trailer of event n: nothing is cut, so the input spy
  // keeps no cut flag for n, and the next marker restarts in its slot 0. The
  // marker comes late enough for the frames of n to end before those of the
  // new slot 0 begin. With +overlap it comes at tag + 8 of n instead, so that
  // in the large build the frames of slot 0 begin before the latest trailer
  // of n. With +truncate the transmitters end the frames of n at that marker.
  // Either way the link checks of n end at the marker.
  task automatic test_resync_then_phase_marker();
    longint start;
    longint resync;
    longint marker;
    bit [31:0] number;
    bit [31:0] restart_number;
    bit [31:0] dropped_before;
    bit [31:0] dropped;
    bit [31:0] rows_cut_before;
    bit [31:0] rows_cut;
    bit [63:0] header;
    bit [31:0] status;
    amu_axi_burst burst;
    int entry;
    watchdog_cycles = 1500000;
    clear_grid();
    put_tower(2, 5, 20);
    bring_up(identity_bank(15'h0F00, 1, 0));
    tx_finish_frames = 1;
    wait_slots(20);
    read_counter("DROPPED", dropped_before);
    start  = slot_start_ahead(3);
    number = number_at(start);
    // after the frame of D - 1 has begun and D is tagged
    resync = frame_start_of(start - SLOT_CYCLES);
    if (resync <= tag_of(start)) resync = tag_of(start) + 1;
    marker = resync + 4;
    while (cycle < start - 10) @(posedge clk);
    for (int r = NUM_ROWS - 12; r < NUM_ROWS; r++) put_tower(r, 3 * r, 300);
    resync_at = resync;
    $display("event D 0x%08h, slot start %0d, resync at slot phase %0d, marker at %0d", number,
             start, resync - start, marker - start);
    marker_at(marker);
    // slot 0 has been sent; the restart slot and later ones carry the small tower only
    clear_grid();
    put_tower(2, 5, 20);
    restart_number = number_at(marker + 1 + SLOT_CYCLES);
    wait_slots(6);
    read_counter("DROPPED", dropped);
    expect_value("DROPPED", dropped, dropped_before + 1);
    expect_no_frame(number, "event D dropped");
    if (!header0_of.exists(number - 1)) fail("frame of D - 1 begun before the resync not sent");
    expect_no_frame(number_at(marker + 1), "slot 0 after the restart marker");
    header = header0_for(restart_number);
    expect_value("restart flag in slot 1", header[HDR0_RESTART_BIT], 1);
    expect_value("crossing ID of the restart event", header[43:32], SPEC_SLOT_CROSSINGS);
    expect_cut(restart_number, 0);
    expect_value("jets of the restart event", jets_of(restart_number), 1);
    expect_jet_at(restart_number, 0, 2, 5);
    header = header0_for(restart_number + 1);
    expect_value("restart flag after", header[HDR0_RESTART_BIT], 0);

    // resync and marker together
    wait_slots(10);
    read_counter("DROPPED", dropped_before);
    read_rows_cut(rows_cut_before);
    start = slot_start_ahead(3);
    number = number_at(start);
    resync = $test$plusargs("overlap") ? tag_of(start) + 8 : trailer_of(start) - 4;
    if ($test$plusargs("truncate")) tx_finish_frames = 0;
    resync_at = resync;
    $display("event 0x%08h, resync and marker in cycle %0d", number, resync);
    marker_at(resync);
    marker = tx_anchor + ((cycle - tx_anchor) / SLOT_CYCLES + 2) * SLOT_CYCLES - 1;
    marker_at(marker);
    restart_number = number_at(marker + 1);
    wait_slots(6);
    read_counter("DROPPED", dropped);
    if (dropped == dropped_before) fail("no event dropped by the resync");
    read_rows_cut(rows_cut);
    expect_value("ROWS_CUT after a resync with a marker", rows_cut, rows_cut_before);
    expect_no_frame(number, "event in its rows at the resync");
    for (bit [31:0] seen = number - 3; seen != restart_number + 3; seen++) begin
      if (frame_of.exists(seen)) expect_cut(seen, 0);
    end
    header = header0_for(restart_number);
    expect_value("restart flag in slot 0 of the next marker", header[HDR0_RESTART_BIT], 1);
    expect_value("crossing ID of the restart event", header[43:32], 0);
    write_reg_at("SPY_CTRL", 1 << SPY_CTRL_FREEZE_INPUT);
    wait_spy_frozen("ISPY_STATUS", status);
    if (!spy_inputs.exists(number) || spy_inputs[number].entry < 0) begin
      fail("event of the resync not in the input spy reference");
    end else begin
      entry = spy_inputs[number].entry;
      expect_value("cut flag in the model", spy_inputs[number].record[2][RECORD_CUT_BIT], 0);
      check_input_entry(entry, number);
      spy_read(20'(SPY_IN_ENTRY_BYTES * entry + SPY_IN_RECORD_OFFSET + 16), 1, burst);
      if (burst.data.size() == 1)
        expect_value("record word 2 bit 36 with the resync", burst.data[0][RECORD_CUT_BIT], 0);
    end
    read_registers();
    dbg_finish(20);
  endtask

  // A marker at tag + 5 of event n, and the input spy frozen on n
  task automatic test_ispy_cut_record();
    longint start;
    longint marker;
    longint accepted;
    bit [31:0] number;
    bit [31:0] status;
    bit [31:0] data;
    amu_axi_burst burst;
    int raw_rows;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    tx_finish_frames = 1;
    wait_slots(36);
    start = slot_start_ahead(3);
    number = number_at(start);
    marker = tag_of(start) + 5;
    ispy_stop_number = number;
    ispy_stop_set = 1;
    next_orbit = marker;
    // SPY_CTRL taken between the tagged and the error record of n
    axil_write_at(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_FREEZE_INPUT, marker + 2, accepted);
    wait_spy_frozen("ISPY_STATUS", status);
    expect_value("input spy named by SPY_CTRL", status[SPY_STATUS_LANE_BIT], 0);
    read_dbg("ISPY_EVENT", data);
    expect_value("input spy event", data, number);
    if (spy_inputs.exists(number)) begin
      // rows after the marker that carried data words, as the links sent them
      raw_rows = 0;
      for (int r = NUM_ROWS - 1; row_arrival(start, r) > marker; r--) begin
        if (spy_inputs[number].ctrl[r] == '0 && spy_inputs[number].rows[r][0] != 0) raw_rows++;
      end
      $display("%0d rows after the marker hold data words", raw_rows);
      if (raw_rows == 0) fail("no data word after the marker, the raw record is not exercised");
      expect_value("cut flag in the model", spy_inputs[number].record[2][RECORD_CUT_BIT], 1);
    end
    check_input_entry(status[12:8], number);
    spy_read(20'(SPY_IN_ENTRY_BYTES * status[12:8] + SPY_IN_RECORD_OFFSET + 16), 1, burst);
    if (burst.data.size() == 1) begin
      expect_value("record word 2 bit 36", burst.data[0][RECORD_CUT_BIT], 1);
      expect_value("record word 2 bits 63:37", burst.data[0][63:37], 0);
    end
    wait_slots(4);
    expect_cut(number, 1);
    read_registers();
    dbg_finish(30);
  endtask

  // A resync at trailer + 20 of a cut event drops its frame, and the input
  // spy keeps the cut flag, read after the restart from an older entry
  task automatic test_cut_then_resync();
    longint start;
    longint marker;
    longint resync;
    bit [31:0] number;
    bit [31:0] dropped_before;
    bit [31:0] dropped;
    bit [31:0] rows_cut_before;
    bit [31:0] rows_cut;
    bit [31:0] status;
    amu_axi_burst burst;
    int entry;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    tx_finish_frames = 1;
    wait_slots(36);
    read_counter("DROPPED", dropped_before);
    read_rows_cut(rows_cut_before);
    start = slot_start_ahead(3);
    number = number_at(start);
    marker = tag_of(start) + 5;
    resync = trailer_of(start) + 20;
    next_orbit = marker;
    resync_at = resync;
    while (cycle <= resync + 5) @(posedge clk);
    restart_orbit(2);
    wait_slots(4);
    read_counter("DROPPED", dropped);
    expect_value("DROPPED", dropped, dropped_before + 1);
    read_rows_cut(rows_cut);
    expect_value("ROWS_CUT", rows_cut, rows_cut_before);
    expect_no_frame(number, "cut event dropped by the resync");

    write_reg_at("SPY_CTRL", 1 << SPY_CTRL_FREEZE_INPUT);
    wait_spy_frozen("ISPY_STATUS", status);
    if (!spy_inputs.exists(number) || spy_inputs[number].entry < 0) begin
      fail("cut event not in the input spy reference");
    end else begin
      entry = spy_inputs[number].entry;
      expect_value("cut flag in the model", spy_inputs[number].record[2][RECORD_CUT_BIT], 1);
      check_input_entry(entry, number);
      spy_read(20'(SPY_IN_ENTRY_BYTES * entry + SPY_IN_RECORD_OFFSET + 16), 1, burst);
      if (burst.data.size() == 1)
        expect_value("record word 2 bit 36 after the resync", burst.data[0][RECORD_CUT_BIT], 1);
    end
    read_registers();
    dbg_finish(20);
  endtask

  // A commit armed for n and a marker in the tag cycle of n. Towers in rows
  // 1, 3, 4, 12 and NUM_ROWS - 3 give five jets, of which the cut event keeps
  // the two of rows 1 and 3.
  task automatic test_marker_in_tag_cycle();
    longint start;
    longint marker;
    bit [31:0] number;
    bit [31:0] events_before;
    bit [31:0] events_after;
    bit [31:0] commits;
    bit [31:0] data;
    bit [31:0] status;
    bit [63:0] header;
    bit [63:0] earlier;
    int outcome;
    watchdog_cycles = 1500000;
    clear_grid();
    put_tower(1, 10, 50);
    put_tower(3, 40, 40);
    put_tower(4, 60, 45);
    put_tower(12, 30, 60);
    put_tower(NUM_ROWS - 3, 50, 70);
    bring_up(identity_bank(15'h0D00, 1, 0));
    tx_finish_frames = 1;
    wait_slots(4);
    write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_COMMIT, XTRIG_OUT_FREEZE_FRAME);
    wait_slots(16);
    fill_shadow(identity_bank(15'h0D01, 1, 0), 0);
    start  = slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 6);
    number = number_at(start);
    commit(number);
    wait_armed();
    read_counter("COMMITS", commits);
    fspy_stop_number = number;
    fspy_stop_set = 1;
    marker = tag_of(start);
    next_orbit = marker;
    // no other tag between the two reads
    while (cycle < marker - 30) @(posedge clk);
    read_reg("EVENTS", events_before);
    while (cycle < marker + 25) @(posedge clk);
    read_reg("EVENTS", events_after);
    expect_value("EVENTS over the tag of n and slot 0", events_after, events_before + 1);
    wait_commit_done(outcome);
    expect_value("commit outcome", outcome, OUTCOME_SWITCHED);
    read_counter("COMMITS", data);
    expect_value("COMMITS", data, commits + 1);
    wait_slots(3);

    header = header0_for(number);
    expect_value("config of n", header[58:44], 15'h0D01);
    earlier = header0_for(number - 1);
    expect_value("bank of n", header[HDR0_BANK_BIT], !earlier[HDR0_BANK_BIT]);
    expect_value("config of n - 1", earlier[58:44], 15'h0D00);
    expect_cut(number - 1, 0);
    expect_cut(number, 1);
    expect_clean(number);
    expect_value("jets of n - 1", jets_of(number - 1), 5);
    expect_value("jets of n, rows 4 onwards zero", jets_of(number), 2);
    expect_jet_at(number, 0, 1, 10);
    expect_jet_at(number, 1, 3, 40);
    expect_no_frame(number + 1, "slot 0 of the new phase");
    header = header0_for(number + 2);
    expect_value("config of n + 2", header[58:44], 15'h0D01);
    expect_value("jets of n + 2", jets_of(number + 2), 5);

    // lane 1 froze the frame spy on the switching event
    wait_spy_frozen("FSPY_STATUS", status);
    expect_value("frame spy named by lane 1", status[SPY_STATUS_LANE_BIT], 1);
    read_dbg("FSPY_EVENT", data);
    expect_value("frame spy event", data, number);
    check_frame_entry(status[12:8], number);
    read_registers();
    dbg_finish(20);
  endtask

  // Two markers that move the phase, the first at tag + 5 of event n. The
  // second comes 4 cycles later, before the first's cut has closed, then 9
  // cycles later, before the tag of the first's slot 0, so that slot starts
  // nothing. With +after_tag it comes WINDOW + 9 cycles later instead, once
  // that slot has used up a number, and in the large build still in the
  // rows of n. The rows of n stay cut at the first marker.
  task automatic orbit_two_markers_at(bit after_tag);
    longint start;
    longint first;
    longint second;
    bit [31:0] number;
    bit [31:0] next;
    bit [31:0] rows_cut;
    bit [31:0] rows_cut_before;
    bit [63:0] header;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    int gap[$];
    if (after_tag) gap = '{LNK_WINDOW_RESET + 9, LNK_WINDOW_RESET + 9};
    else gap = '{4, 9};
    striped_grid();
    scenario_start(random_bank());
    scenario_wait(20);
    foreach (gap[round]) begin
      tx_finish_frames = (round == 0);
      striped_grid();
      wait_slots(18);
      read_link_counters(losses, crc_errors);
      read_rows_cut(rows_cut_before);
      start  = slot_start_ahead(3);
      number = number_at(start);
      first  = tag_of(start) + 5;
      second = first + gap[round];
      $display("round %0d: event 0x%08h, markers at slot phase %0d and %0d", round, number,
               first - start, second - start);
      marker_at(first);
      marker_at(second);
      next = number_at(second + 1 + SLOT_CYCLES);
      wait_slots(6);
      expect_cut(number - 1, 0);
      expect_cut(number, 1);
      for (bit [31:0] skipped = number + 1; skipped != next; skipped++)
        expect_no_frame(skipped, "slot 0 of either marker");
      expect_cut(next, 0);
      header = header0_for(next);
      expect_value("number after the second marker", header[31:0], next);
      expect_value("crossing ID after the second marker", header[43:32], SPEC_SLOT_CROSSINGS);
      expect_clean(number);
      for (int i = 0; i < 3; i++) expect_clean(next + i);
      read_rows_cut(rows_cut);
      expect_value("ROWS_CUT after two markers", rows_cut, rows_cut_before + 1);
      expect_link_counters(losses, crc_errors);
      expect_unmasked();
    end
    fixed_grid = 0;
    tx_finish_frames = 0;
    wait_slots(4);
    read_registers();
    scenario_end(40);
  endtask

  // WINDOW 12 and transmitters run ahead, so that a link may lead by 16. A
  // marker at tag + 10 of event n moves the phase, and the window of its
  // slot 0 would open 3 cycles before it. Links 0 to 8 lead by 16 and 9 to
  // 17 by 14, so that their start-of-frame words of slot 0 come before the
  // marker, links 18 to 26 by 13, in the marker's cycle. Links 0, 9 and 18
  // are off from slot n - 2 to n, so that slot 0 brings their first frame,
  // and links 1, 10 and 19 recover from a CRC error in slot n - 2. Links 18
  // and 19 count slot 0 as a good frame, the others count from slot 1.
  task automatic test_orbit_move_window_early();
    int window = 12;
    int returning[3] = '{0, 9, 18};
    int recovering_links[3] = '{1, 10, 19};
    longint start;
    longint marker;
    bit [31:0] number;
    bit [31:0] data;
    bit [63:0] header;
    bit [NUM_LINKS-1:0] recovering;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    all_links(1);
    foreach (link_skew[l]) begin
      if (l < 9) link_skew[l] = LNK_SKEW_MAX;
      else if (l < 18) link_skew[l] = window + 2;
      else if (l < 27) link_skew[l] = window + 1;
      else link_skew[l] = $urandom_range(window);
      link_on[l] = (l >= 18);
    end
    tx_ahead = LNK_SKEW_MAX - window;
    reset_dut();
    wait_sweep();
    write_reg("LNK_WINDOW", window);
    tx_window = window;
    fill_shadow(identity_bank(15'h0E80, 1, 0));
    commit(tx_base);
    wait_armed();
    start_orbit();
    tx_finish_frames = 1;
    wait_slots(2);
    for (int l = 0; l < 18; l++) link_on[l] = 1;
    wait_slots(22);
    wait_quiet();
    read_reg("LNK_LOCKED_LO", data);
    expect_value("links 0 to 31 locked", data, 32'hFFFF_FFFF);
    expect_unmasked();

    for (int round = 0; round < 2; round++) begin
      read_link_counters(losses, crc_errors);
      start  = slot_start_ahead(5);
      number = number_at(start);
      marker = tag_of(start) + 10;
      recovering = '0;
      foreach (returning[i]) begin
        for (int k = 2; k >= 0; k--) add_fault(start - k * SLOT_CYCLES, returning[i], F_OFF);
        recovering[returning[i]] = 1;
        losses[returning[i]]++;
      end
      foreach (recovering_links[i]) begin
        add_fault(start - 2 * SLOT_CYCLES, recovering_links[i], F_CRC);
        recovering[recovering_links[i]] = 1;
        crc_errors[recovering_links[i]]++;
      end
      $display("round %0d: event 0x%08h, marker in cycle %0d, slot 0 window from %0d", round,
               number, marker, marker + 1 + window - LNK_SKEW_MAX);
      marker_at(marker);
      wait_slots(6);
      expect_cut(number, 1);
      expect_no_frame(number + 1, "slot 0 of the new phase");
      expect_cut(number + 2, 0);
      for (int i = 2; i <= 4; i++) expect_clean(number + i, recovering);
      expect_link_counters(losses, crc_errors);
      wait_slots(16);
      header = header1_for(number + 17);
      foreach (recovering[l])
        if (recovering[l])
          expect_value($sformatf("link %0d masked 16 frames after slot 0", l), header[l], l < 18);
      header = header1_for(number + 18);
      foreach (recovering[l])
        if (recovering[l])
          expect_value($sformatf("link %0d masked 16 frames after slot 1", l), header[l], 0);
      expect_unmasked();
    end
    read_registers();
    finish_test(40);
  endtask

  // Frames of count slots from slot0, each after its CRC word
  task automatic check_orbit_slots(longint slot0, int count);
    longint start;
    longint expected_start;
    bit [31:0] number;
    int orbit_slot;
    int crossing;
    for (int s = 0; s < count; s++) begin
      start = slot0 + longint'(s) * SLOT_CYCLES;
      expected_start = frame_start_of(start);
      number = number_at(start);
      orbit_slot = s % SPEC_SLOTS_PER_ORBIT;
      crossing = orbit_slot * SPEC_SLOT_CROSSINGS;
      while (cycle <= expected_start + OFM_FRAME_WORDS) @(posedge clk);

      if (last_number != number || frame_start != expected_start || !frame_of.exists(number)) begin
        fail($sformatf("slot %0d: no frame of event 0x%08h from cycle %0d (last 0x%08h from %0d)",
                       s, number, expected_start, last_number, frame_start));
        continue;
      end
      for (int k = 0; k < OFM_LINKS; k++) begin
        expect_value($sformatf("crossing ID of slot %0d on link %0d", s, k),
                     frame_of[number][k][0][43:32], crossing);
        expect_value($sformatf("rows cut flag of slot %0d on link %0d", s, k),
                     frame_of[number][k][1][HDR1_CUT_BIT], 0);
        expect_value($sformatf("errored links of slot %0d on link %0d", s, k),
                     frame_of[number][k][1][44:36], 0);
        expect_value($sformatf("masked links of slot %0d on link %0d", s, k),
                     frame_of[number][k][1][35:0],
                     (s < MASKED_FRAMES) ? {NUM_LINKS{1'b1}} : '0);
      end
      expect_value($sformatf("link error flag of slot %0d", s),
                   frame_of[number][0][0][HDR0_LINK_ERROR_BIT], 0);
      if (orbit_slot == SPEC_SLOTS_PER_ORBIT - 1)
        expect_value($sformatf("crossing ID of the last slot, slot %0d", s),
                     frame_of[number][0][0][43:32], ORBIT_STROBES - SPEC_SLOT_CROSSINGS);
    end
  endtask

  // Counters, locks and masks as read before the in-place marker
  task automatic expect_orbit_steady(string when, bit [31:0] orbit_errors, bit [31:0] rows_cut,
                                     int losses[NUM_LINKS], int crc_errors[NUM_LINKS]);
    bit [31:0] data;
    read_counter("ORBIT_ERRORS", data);
    expect_value($sformatf("ORBIT_ERRORS %s", when), data, orbit_errors);
    read_rows_cut(data);
    expect_value($sformatf("ROWS_CUT %s", when), data, rows_cut);
    expect_link_counters(losses, crc_errors);
    expect_all_locked();
    expect_unmasked();
  endtask

  // Two orbits from the first marker, the third marker left out. The towers
  // are held at zero to keep the run short, as only the headers matter.
  task automatic test_orbit_crossing_ids();
    localparam integer TAIL_SLOTS = 4;
    longint first;
    longint second;
    longint slot0;
    bit [31:0] orbit_errors;
    bit [31:0] rows_cut;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    expect_value("slots times crossings per slot", SPEC_SLOTS_PER_ORBIT * SPEC_SLOT_CROSSINGS,
                 ORBIT_STROBES);
    clear_grid();
    bring_up(identity_bank(15'h0F10, 1, 0));
    slot0  = tx_anchor;
    first  = slot0 - 1;
    second = first + longint'(ORBIT_STROBES) * CYCLES_PER_CROSSING;
    $display("markers in cycles %0d and %0d, none in %0d", first, second,
             second + longint'(ORBIT_STROBES) * CYCLES_PER_CROSSING);

    fork
      check_orbit_slots(slot0, 2 * SPEC_SLOTS_PER_ORBIT + TAIL_SLOTS);
      begin
        wait_slots(LNK_RECOVER_FRAMES + 2);
        read_counter("ORBIT_ERRORS", orbit_errors);
        read_rows_cut(rows_cut);
        read_link_counters(losses, crc_errors);
        expect_all_locked();
        expect_unmasked();

        // in-place marker, then none
        marker_at(second);
        next_orbit = -1;
        wait_slots(6);
        expect_orbit_steady("after the marker one orbit on", orbit_errors, rows_cut, losses,
                            crc_errors);
      end
    join

    expect_orbit_steady("after the missing marker", orbit_errors, rows_cut, losses, crc_errors);
    read_registers();
    finish_test(2 * SPEC_SLOTS_PER_ORBIT + TAIL_SLOTS);
  endtask

  function automatic bit orbit_test(string name);
    case (name)
      "orbit_cut", "orbit_move_numbering", "sweep_first_marker", "resync_then_phase_marker",
          "ispy_cut_record", "cut_then_resync", "marker_in_tag_cycle", "orbit_two_markers",
          "orbit_two_markers_after_tag",
          "orbit_move_window_early", "orbit_crossing_ids":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic test_orbit_two_markers();
    orbit_two_markers_at($test$plusargs("after_tag"));
  endtask

  task automatic test_orbit_two_markers_after_tag();
    orbit_two_markers_at(1);
  endtask

  task automatic run_orbit_test(string name);
    case (name)
      "orbit_cut": test_orbit_cut();
      "orbit_move_numbering": test_orbit_move_numbering();
      "sweep_first_marker": test_sweep_first_marker();
      "resync_then_phase_marker": test_resync_then_phase_marker();
      "ispy_cut_record": test_ispy_cut_record();
      "cut_then_resync": test_cut_then_resync();
      "marker_in_tag_cycle": test_marker_in_tag_cycle();
      "orbit_two_markers": test_orbit_two_markers();
      "orbit_two_markers_after_tag": test_orbit_two_markers_after_tag();
      "orbit_move_window_early": test_orbit_move_window_early();
      "orbit_crossing_ids": test_orbit_crossing_ids();
      default: ;
    endcase
  endtask
