  // CHECK HELPERS

  function automatic void expect_value(string what, longint seen, longint expected);
    if (seen != expected)
      fail($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function automatic bit [63:0] header0_for(bit [31:0] number);
    if (!header0_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return '0;
    end
    return header0_of[number];
  endfunction

  function automatic bit [63:0] header1_for(bit [31:0] number);
    if (!header1_of.exists(number)) return '0;
    return header1_of[number];
  endfunction

  // Reads of every counter and status register, each compared by the monitor
  task automatic read_registers();
    bit [31:0] data;
    string names[13] = '{"EVENTS", "FRAMES", "COMMITS", "REFUSED_WRITE_PENDING", "REFUSED_BUSY",
                         "REFUSED_TOO_LATE", "REFUSED_CRC", "ACCEPTS", "RESYNCS", "ORBIT_ERRORS",
                         "SATURATIONS", "DROPPED", "ROWS_CUT"};
    int rate = accept_per_mille;
    // accept strobes would move ACCEPTS during the reads
    accept_per_mille = 0;
    repeat (8) @(posedge clk);
    read_reg("ID", data);
    expect_value("ID", data, amu_regs_offset("ID_VALUE", 0, 0));
    read_reg("BUILD", data);
    foreach (names[i]) begin
      wait_quiet();
      read_reg(names[i], data);
    end
    wait_quiet();
    read_reg("STATUS", data);
    wait_quiet();
    read_reg("COMMIT_STATUS", data);
    wait_quiet();
    read_reg("INFLIGHT", data);
    wait_quiet();
    read_reg("LNK_LOCKED_LO", data);
    wait_quiet();
    read_reg("LNK_LOCKED_HI", data);
    wait_quiet();
    read_reg("LNK_MASKED_LO", data);
    wait_quiet();
    read_reg("LNK_MASKED_HI", data);
    wait_quiet();
    read_reg("LNK_COUNT_STATUS", data);
    accept_per_mille = rate;
  endtask

  // A new image from the shadow, with fresh scalars and a few rings. Its
  // large-radius thresholds differ from those of the active bank, so that the
  // events on either side of a switch run under different ones.
  function automatic amu_bank next_image(int rings);
    amu_bank image = model.bank[!model.active].copy();
    amu_bank active = model.bank[model.active];
    random_scalars(image);
    while (image.get(reg_address("B_LRJ_SEED_THR")) == active.get(reg_address("B_LRJ_SEED_THR"))
           && image.get(reg_address("B_LRJ_THR")) == active.get(reg_address("B_LRJ_THR")))
      random_lrj_thresholds(image);
    repeat (rings) random_ring(image, $urandom_range(NUM_ROWS - 1));
    return image;
  endfunction

  function automatic amu_bank random_bank();
    amu_bank image = new();
    random_scalars(image);
    for (int r = 0; r < NUM_ROWS; r++) random_ring(image, r);
    return image;
  endfunction

  function automatic void clear_grid();
    fixed_grid = 1;
    foreach (grid[r, p]) grid[r][p] = '0;
  endfunction

  function automatic void expect_jet(int index, int et, int eta, int phi, bit sat);
    if (index >= last_jets.size()) begin
      fail("jet list short");
      return;
    end
    expect_value($sformatf("jet %0d", index), last_jets[index],
                 {2'b00, sat, 7'(phi), 6'(eta), 16'(et)});
  endfunction

  function automatic int jet_count();
    int n = 0;
    foreach (last_jets[i]) if (last_jets[i] != 0) n++;
    return n;
  endfunction

  // BASIC FLOW

  task automatic test_smoke();
    bit [63:0] header;
    bring_up(identity_bank(15'h0123, 2, 0));
    wait_slots(24);
    header = last_header0;
    expect_value("config ID", header[58:44], 15'h0123);
    expect_value("bank", header[59], 1);
    expect_value("predicted", header[60], 0);
    expect_value("header offset of LRJ_SEED_THR", reg_address("B_LRJ_SEED_THR"), 'h30);
    expect_value("header offset of LRJ_THR", reg_address("B_LRJ_THR"), 'h34);
    if (lrjs_checked == 0) fail("no large-radius jet listed");
    read_registers();
    finish_test(20);
  endtask

  task automatic test_latency();
    // figures of the latency table in interface.rst
    int table_fixed = 47;
    int table_actual = 63;
    bring_up(identity_bank(15'h0042, 1, 0), LNK_SKEW_MAX);
    wait_slots(22);
    $display("LATENCY fixed=%0d actual=%0d", latency_fixed, latency_actual);
    expect_value("fixed latency against the latency table", latency_fixed, table_fixed);
    expect_value("latency at the earliest arrival against the latency table", latency_actual,
                 table_actual);
    if (latency_fixed > LATENCY_FIXED_MAX)
      fail($sformatf("fixed latency %0d above %0d", latency_fixed, LATENCY_FIXED_MAX));
    if (latency_actual > LATENCY_MAX)
      fail($sformatf("latency %0d above %0d", latency_actual, LATENCY_MAX));
    expect_value("fixed latency against the build figure", latency_fixed, LATENCY_FIXED);
    expect_value("latency at the earliest arrival", latency_actual,
                 LATENCY_FIXED + LNK_SKEW_MAX);
    if (!latency_actual_constant) fail("latency from the last word not constant");
    finish_test(20);
  endtask

  // A link one cycle early and one a cycle late never lock
  task automatic test_window_edges();
    bit [31:0] data;
    all_links(1);
    bring_up(identity_bank(15'h0043, 1, 0));
    link_skew[0] = LNK_SKEW_MAX + 1;
    link_skew[1] = -1;
    wait_slots(22);
    wait_quiet();
    read_reg("LNK_LOCKED_LO", data);
    expect_value("links 0 and 1 unlocked", data[1:0], 2'b00);
    expect_value("links 0 and 1 masked", last_header1[0][1:0], 2'b11);
    expect_value("links 2 to 35 unmasked", last_header1[0][35:2], '0);
    finish_test(20);
  endtask

  task automatic test_throughput();
    int slots = 120;
    bring_up(random_bank());
    wait_slots(slots);
    if (frames_checked < slots - 4) fail("fewer frames than slots");
    read_registers();
    finish_test(slots - 4);
  endtask

  // RECONFIGURATION

  task automatic test_reconfig();
    int commits = 3;
    int outcome;
    int ahead;
    int switched = 0;
    longint accepted;
    amu_bank image;
    void'($value$plusargs("commits=%d", commits));
    watchdog_cycles = 60000 + commits * 40000;
    bring_up(random_bank());
    upsets_begin();
    fault_per_mille = 15;
    wait_slots(18);
    for (int i = 0; i < commits; i++) begin
      image = next_image($urandom_range(1, 6));
      fill_shadow(image, $urandom_range(3) == 0);
      if ($urandom_range(7) == 0) write_reg("BANK_CRC", image_crc(image) ^ 32'h1);
      repeat ($urandom_range(3 * SLOT_CYCLES)) @(posedge clk);
      case ($urandom_range(7))
        0: ahead = -1;                                   // already tagged
        1: ahead = $urandom_range(2, CFG_CHECK_CYCLES / SLOT_CYCLES);
        default: ahead = CFG_CHECK_CYCLES / SLOT_CYCLES + $urandom_range(2, 12);
      endcase
      axil_write_at(reg_address("COMMIT"), number_at(slot_start_ahead(ahead)), cycle + 1,
                    accepted);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(200)) @(posedge clk);
        // a second commit while the first is in progress is refused BUSY
        write_reg("COMMIT", number_at(slot_start_ahead(40)));
      end
      wait_commit_done(outcome);
      $display("commit %0d outcome %0d", i, outcome);
      if (outcome == OUTCOME_SWITCHED) switched++;
    end
    wait_slots(4);
    upsets_end();
    read_registers();
    $display("FIGURE reconfig commits=%0d switched=%0d frames=%0d taus=%0d lrjs=%0d", commits,
             switched, frames_checked, taus_checked, lrjs_checked);
    finish_test(20);
  endtask

  task automatic test_commit_too_late();
    int outcome;
    bit [31:0] number;
    bit [31:0] data;
    bit bank_before;
    scenario_start(identity_bank(15'h0001, 1, 0));
    scenario_wait(20);
    bank_before = model.active;

    // an event already tagged
    fill_shadow(identity_bank(15'h0002, 1, 0));
    number = number_at(slot_start_ahead(-1));
    commit(number);
    read_reg("COMMIT_STATUS", data);
    expect_value("outcome for a tagged event", data[2:0], OUTCOME_TOO_LATE);

    // an event tagged before the check ends
    commit(number_at(slot_start_ahead(3)));
    wait_commit_done(outcome);
    expect_value("outcome for an event tagged during the check", outcome, OUTCOME_TOO_LATE);

    // far enough ahead
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome ahead", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("bank of the named event", header0_for(number)[59], !bank_before);
    expect_value("config of the named event", header0_for(number)[58:44], 2);
    expect_value("bank of the event before", header0_for(number - 1)[59], bank_before);
    read_registers();
    scenario_end(20);
  endtask

  // Check end placed two cycles before to two cycles after the tag of the named event
  task automatic test_commit_sweep();
    int outcome;
    longint start;
    longint accepted;
    bit [31:0] number;
    int expected;
    scenario_start(identity_bank(15'h0100, 1, 0));
    scenario_wait(18);
    for (int d = -2; d <= 2; d++) begin
      fill_shadow(identity_bank(15'h0101 + 15'(d + 2), 1, 0), 0);
      start = slot_start_ahead((CFG_CHECK_CYCLES + 100) / SLOT_CYCLES + 2);
      number = number_at(start);
      axil_write_at(reg_address("COMMIT"), number, tag_of(start) - CFG_CHECK_CYCLES + d, accepted);
      expected = (accepted + CFG_CHECK_CYCLES < tag_of(start)) ? OUTCOME_SWITCHED
                                                                : OUTCOME_TOO_LATE;
      wait_commit_done(outcome);
      $display("check end %0d cycles from the tag: outcome %0d",
               accepted + CFG_CHECK_CYCLES - tag_of(start), outcome);
      expect_value($sformatf("outcome, check end at tag and %0d", d), outcome, expected);
      wait_slots(2);
      expect_value("config of the named event", header0_for(number)[58:44],
                   (expected == OUTCOME_SWITCHED) ? 15'h0101 + 15'(d + 2) :
                                                    header0_for(number - 1)[58:44]);
    end
    scenario_end(20);
  endtask

  task automatic test_commit_link_drop();
    int outcome;
    longint start;
    bit [31:0] number;
    bit bank_before;
    scenario_start(identity_bank(15'h0200, 1, 0));
    scenario_wait(20);
    bank_before = model.active;
    fill_shadow(random_bank(), 0);
    start = slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 6);
    number = number_at(start);
    for (int k = 1; k < 8; k++) add_fault(slot_start_ahead(k), 7, F_DROP, NUM_ROWS / 2);
    add_fault(start, 9, F_DROP, 3);
    add_fault(start - SLOT_CYCLES, 9, F_DROP, NUM_ROWS);
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("bank of the named event", header0_for(number)[59], !bank_before);
    expect_value("link error of the named event", header0_for(number)[62], 1);
    scenario_end(20);
  endtask

  task automatic test_resync_commit();
    int outcome;
    longint start;
    bit [31:0] number;
    bit [31:0] data;
    bring_up(identity_bank(15'h0300, 1, 0));
    wait_slots(20);
    fill_shadow(identity_bank(15'h0301, 3, 1));
    start = slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 12);
    number = number_at(start);
    commit(number);
    repeat (SLOT_CYCLES * 3 + $urandom_range(SLOT_CYCLES)) @(posedge clk);
    resync_at = cycle + 5;
    wait_slots(3);
    restart_orbit(2);
    wait_slots(2);
    wait_quiet();
    read_reg("DROPPED", data);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("config of the named event", header0_for(number)[58:44], 15'h0301);
    expect_value("config of the event before", header0_for(number - 1)[58:44], 15'h0300);
    read_registers();
    finish_test(20);
  endtask

  task automatic test_word1_error_armed();
    int outcome;
    longint start;
    bit [31:0] number;
    scenario_start(identity_bank(15'h0400, 1, 0));
    scenario_wait(20);
    fill_shadow(identity_bank(15'h0401, 1, 0), 0);
    start = slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4);
    number = number_at(start);
    commit(number);
    wait_armed();
    add_fault(start - SLOT_CYCLES, 0, F_NUMBER, 32'h0000_0004);
    add_fault(start, 0, F_NUMBER, 32'h0000_0001);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("number before", header0_for(number - 1)[31:0], number - 1);
    expect_value("masked links of the named event", header1_for(number)[35:0], 36'h1);
    expect_value("errored links of the named event", header1_for(number)[44:36], 9'h1);
    expect_value("config of the named event", header0_for(number)[58:44], 15'h0401);
    expect_value("masked links after", header1_for(number + 1)[35:0], 36'h0);
    scenario_end(20);
  endtask

  // A resync while a commit for a high event number is armed. The links pause
  // across the resync, so the count restarts predicted from zero, and zero
  // follows E in serial order. The bank must still switch at E.
  task automatic test_resync_high_number();
    int outcome;
    longint start;
    bit [31:0] number;
    int ahead;
    tx_base = 32'hB2D0_5E00 - 32'd400;
    bring_up(identity_bank(15'h0600, 1, 0));
    wait_slots(20);
    fill_shadow(identity_bank(15'h0601, 1, 0), 0);
    number = 32'hB2D0_5E00;
    commit(number);
    wait_armed();
    start = slot_start_ahead(2);
    for (int k = 0; k < 12; k++)
      for (int l = 0; l < NUM_LINKS; l++) add_fault(start + k * SLOT_CYCLES, l, F_OFF);
    resync_at = start + 5;
    while (cycle <= start + 10) @(posedge clk);
    restart_orbit(2);
    wait_slots(14);
    expect_value("predicted event keeps the old bank", header0_for(0)[58:44], 15'h0600);
    expect_value("predicted flag", header0_for(0)[60], 1);
    ahead = int'(number - number_at(slot_start_ahead(0)));
    wait_slots(ahead + 4);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    expect_value("config of the named event", header0_for(number)[58:44], 15'h0601);
    expect_value("config of the event before", header0_for(number - 1)[58:44], 15'h0600);
    finish_test(20);
  endtask

  // A resync while a frame is on the output links. That frame completes with
  // its own results, and the next event is dropped.
  task automatic test_resync_in_frame();
    longint start;
    longint frame_start;
    bit [31:0] number;
    bit [31:0] data;
    bring_up(identity_bank(15'h0700, 1, 0));
    wait_slots(20);
    start = slot_start_ahead(2);
    number = number_at(start);
    frame_start = start + tx_window + NUM_ROWS + 2 + LATENCY_FIXED - (OFM_FRAME_WORDS - 1);
    resync_at = frame_start + 2;
    while (cycle <= frame_start + OFM_FRAME_WORDS + 2) @(posedge clk);
    restart_orbit(2);
    wait_slots(8);
    if (!header0_of.exists(number)) fail("frame on the links at the resync was not completed");
    if (header0_of.exists(number + 1)) fail("event after the resync frame was sent");
    read_reg("DROPPED", data);
    $display("dropped events %0d", data);
    finish_test(10);
  endtask

  // LINKS

  task automatic test_link0_dropout();
    longint start;
    bit [31:0] number;
    scenario_start(identity_bank(15'h0500, 1, 0));
    scenario_wait(20);
    start = slot_start_ahead(2);
    number = number_at(start);
    for (int k = 0; k < 40; k++) add_fault(start + k * SLOT_CYCLES, 0, F_OFF);
    wait_slots(40 + 2 + 20);
    expect_value("link 0 lost", header1_for(number)[0], 1);
    expect_value("link 0 lost, errored", header1_for(number)[36], 1);
    expect_value("link 0 away, not errored", header1_for(number + 5)[36], 0);
    expect_value("link 0 relocked, masked", header1_for(number + 40 + 15)[0], 1);
    expect_value("link 0 back", header1_for(number + 40 + 16)[0], 0);
    scenario_end(60);
  endtask

  task automatic test_startup_solo();
    bit [63:0] header;
    all_links(1);
    for (int l = 1; l < NUM_LINKS; l++) begin
      fault_t fault;
      fault.slot = 0;
      fault.link = l;
      fault.kind = F_OFF;
      faults.push_back(fault);
    end
    begin
      fault_t fault;
      fault.slot = 0;
      fault.link = 0;
      fault.kind = F_NUMBER;
      fault.arg = 32'h0000_1000;
      faults.push_back(fault);
    end
    reset_dut();
    wait_sweep();
    fill_shadow(identity_bank(15'h0600, 1, 0));
    commit(tx_base);
    wait_armed();
    start_orbit();
    wait_slots(6);
    if (first_header0.size() < 4) fail("too few frames");
    else begin
      expect_value("first number (link 0 alone)", first_header0[0][31:0], tx_base ^ 32'h1000);
      expect_value("third number reloaded", first_header0[2][31:0], tx_base + 2);
      expect_value("fourth number", first_header0[3][31:0], tx_base + 3);
      expect_value("third event link error", first_header0[2][62], 0);
    end
    finish_test(4);
  endtask

  // Links in every state in one event
  task automatic test_header_states();
    longint start;
    bit [31:0] number;
    bit [63:0] header;
    scenario_start(identity_bank(15'h0700, 1, 0));
    scenario_wait(4);
    start = slot_start_ahead(20);
    number = number_at(start);
    for (int k = -12; k <= 0; k++) add_fault(start + k * SLOT_CYCLES, 7, F_OFF);
    add_fault(start - 5 * SLOT_CYCLES, 8, F_CRC);
    add_fault(start, 0, F_OFF);
    add_fault(start, 1, F_CRC);
    add_fault(start, 2, F_DROP, NUM_ROWS / 2);
    add_fault(start, 3, F_NUMBER, 32'h8000_0000);
    add_fault(start, 4, F_BCID);
    add_fault(start, 5, F_NO_SOF);
    add_fault(start, 6, F_ROW_CTRL, 3);
    wait_slots(24);
    header = header0_for(number);
    expect_value("link error flag", header[62], 1);
    expect_value("masked", header1_for(number)[8:0], 9'b1_1011_1001);
    expect_value("errored", header1_for(number)[44:36], 9'b0_0111_1111);
    expect_value("masked next", header1_for(number + 1)[8:0], 9'b1_1111_0111);
    expect_value("errored next", header1_for(number + 1)[44:36], 9'b0);
    scenario_end(20);
  endtask

  // JETS

  task automatic test_plateau_wrap();
    clear_grid();
    for (int p = 71; p <= 76; p++) grid[10][p%NUM_PHI][8:0] = 7;
    for (int p = 70; p <= 73; p++) grid[NUM_ROWS-4][p%NUM_PHI][8:0] = 9;
    scenario_start(identity_bank(15'h0800, 1, 0));
    scenario_wait(22);
    expect_value("jets", jet_count(), 2);
    expect_jet(0, 36, NUM_ROWS - 4, 1, 0);
    expect_jet(1, 35, 10, 4, 0);
    scenario_end(20);
  endtask

  task automatic test_plateau_ring();
    clear_grid();
    for (int p = 0; p < NUM_PHI; p++) grid[5][p][8:0] = 3;
    scenario_start(identity_bank(15'h0801, 1, 0));
    scenario_wait(22);
    expect_value("jets", jet_count(), 1);
    expect_jet(0, 27, 5, 71, 0);
    scenario_end(20);
  endtask

  task automatic test_saturated_masked();
    amu_bank image = identity_bank(15'h0900, 1, 0);
    image.set(reg_address("B_TOWER_MASK", 8, 0), 32'h0000_0400);
    clear_grid();
    grid[8][11][8:0] = 511;
    grid[8][10][8:0] = 511;
    grid[8][12][8:0] = 20;
    grid[7][11][8:0] = 30;
    scenario_start(image);
    scenario_wait(22);
    expect_value("jets", jet_count(), 1);
    expect_jet(0, 16'hFFFF, 8, 11, 1);
    expect_value("saturation flag", last_header0[61], 1);
    read_registers();
    scenario_end(20);
  endtask

  task automatic test_subtract_zero();
    clear_grid();
    // strips of 27, 27 and 9 around a centre of 10 take it to zero
    grid[10][20][8:0] = 10;
    for (int p = 16; p <= 24; p++) for (int e = 3; e <= 5; e++) grid[e][p][8:0] = 1;
    for (int p = 16; p <= 24; p++) for (int e = 15; e <= 17; e++) grid[e][p][8:0] = 1;
    for (int e = 6; e <= 14; e++) grid[e][13][8:0] = 1;
    grid[12][50][8:0] = 40;
    grid[20][60][8:0] = 25;
    scenario_start(identity_bank(15'h0A00, 5, 1));
    scenario_wait(22);
    expect_value("jets", jet_count(), 2);
    expect_jet(0, 40, 12, 50, 0);
    expect_jet(1, 25, 20, 60, 0);
    scenario_end(20);
  endtask

  // RESET AND TIMING

  task automatic test_orbit_early();
    longint marker;
    all_links(1);
    rst_n <= 0;
    jtag_trst_n <= 0;
    repeat (8) @(posedge clk);
    rst_n <= 1;
    jtag_trst_n <= 1;
    @(posedge clk);
    reset_release = cycle;
    marker = cycle + 2;
    bc_phase = int'(marker % CYCLES_PER_CROSSING);
    next_orbit = marker;
    wait_sweep();
    fill_shadow(identity_bank(15'h0B00, 1, 0));
    commit(tx_base);
    wait_armed();
    if (frames_checked != 0 || model.flight.size() != 0) fail("event started before the sweep");
    start_orbit();
    wait_slots(20);
    if (first_header0.size() == 0) fail("no frame");
    else begin
      expect_value("first crossing ID", first_header0[0][43:32], 0);
      expect_value("first restart flag", first_header0[0][63], 1);
    end
    read_registers();
    finish_test(18);
  endtask

  task automatic test_reset_midtraffic();
    bit [31:0] data;
    bit [1:0] resp;
    bring_up(random_bank());
    wait_slots(20);
    repeat ($urandom_range(SLOT_CYCLES)) @(posedge clk);
    accept_per_mille = 0;
    rst_n <= 0;
    repeat (3) @(posedge clk);
    // requests raised with the reset release, so that they are seen in its first cycle
    rst_n <= 1;
    reset_release = cycle + 1;
    fork
      axil_read(reg_address("ID"), data, resp);
      begin
        bit [1:0] write_resp;
        axil_write(reg_address("BANK_SHADOW") + reg_address("B_CONFIG_ID"), 32'h0000_0C01,
                   write_resp);
      end
    join
    expect_value("ID after reset", data, amu_regs_offset("ID_VALUE", 0, 0));
    read_reg("STATUS", data);
    expect_value("sweep done", data[0], 1);
    fill_shadow(identity_bank(15'h0C01, 1, 0));
    commit(tx_base + 32'(tx_slot) + 2);
    wait_armed();
    start_orbit();
    wait_slots(22);
    read_registers();
    finish_test(20);
  endtask

  // CALIBRATION ACCURACY

  // Tower segments ascend from a low breakpoint and the unused ones are parked at 511. Offsets
  // follow the previous segment's line with a small step, as a calibration fit would give.
  function automatic void accuracy_ring(amu_bank bank, int r);
    int used;
    int bp;
    int next;
    int slope;
    int offset;
    bit steep;
    bit [31:0] mask[CAL_MASK_WORDS];
    int phi;

    // a steep last segment in a few rings saturates towers below 511
    steep = ($urandom_range(15) == 0);
    used = $urandom_range(1, CAL_SEGMENTS);
    bp = $urandom_range(0, 3);
    offset = $urandom_range(0, 4);
    for (int s = 0; s < CAL_SEGMENTS; s++) begin
      if (s < used && bp < TWR_ET_SAT) begin
        slope = (steep && s >= 4 && s == used - 1) ? $urandom_range(900, 4095)
                                                   : $urandom_range(128, 512);
        bank.set(reg_address("B_CAL_SEG", r, s), amu_regs_cal_seg(bp, slope, offset));
        next = bp + $urandom_range(4, 120);
        offset += slope * (next - bp) / 256 + $urandom_range(0, 3) - 1;
        if (offset < 0) offset = 0;
        if (offset > 1023) offset = 1023;
        bp = next;
      end else begin
        bank.set(reg_address("B_CAL_SEG", r, s),
                 amu_regs_cal_seg(TWR_ET_SAT, $urandom_range(4095), $urandom_range(1023)));
      end
    end

    foreach (mask[w]) mask[w] = 0;
    if ($urandom_range(3) == 0)
      repeat ($urandom_range(1, 3)) begin
        phi = $urandom_range(NUM_PHI - 1);
        mask[phi/32][phi%32] = 1'b1;
      end
    foreach (mask[w]) bank.set(reg_address("B_TOWER_MASK", r, w), mask[w]);

    // jet segments beyond the last used one sit above any reachable sum, and a few rings start
    // high so that jets reach the 0xFFFF limit without a saturated tower
    used = $urandom_range(1, JCAL_SEGMENTS);
    bp = $urandom_range(0, 6);
    offset = ($urandom_range(7) == 0) ? $urandom_range(40000, 65000) : $urandom_range(0, 3);
    for (int s = 0; s < JCAL_SEGMENTS; s++) begin
      if (s < used) begin
        slope = ($urandom_range(9) == 0) ? $urandom_range(1600, 4095) : $urandom_range(600, 1600);
        bank.set(reg_address("B_JCAL_SEG0", r, s), amu_regs_jcal_seg0(bp, slope));
        bank.set(reg_address("B_JCAL_SEG1", r, s), offset);
        next = bp + $urandom_range(8, 600);
        offset += slope * (next - bp) / 1024 + $urandom_range(0, 4) - 2;
        if (offset < 0) offset = 0;
        if (offset > 'hFFFF) offset = 'hFFFF;
        bp = next;
      end else begin
        bank.set(reg_address("B_JCAL_SEG0", r, s),
                 amu_regs_jcal_seg0((1 << JCAL_BP_W) - 1, $urandom_range(4095)));
        bank.set(reg_address("B_JCAL_SEG1", r, s), $urandom_range('hFFFF));
      end
    end
  endfunction

  function automatic amu_bank accuracy_bank(bit pus_mode);
    amu_bank image = new();
    random_scalars(image);
    image.set(reg_address("B_PUS_MODE"), pus_mode);
    image.set(reg_address("B_JET_SEED_THR"), $urandom_range(0, 8));
    for (int r = 0; r < NUM_ROWS; r++) accuracy_ring(image, r);
    return image;
  endfunction

  // Sparse, dense and hot events, a few of them with saturated towers
  function automatic void accuracy_random_grid();
    int style;
    int eta;
    int phi;
    int peak;
    int reach;

    style = $urandom_range(9);
    for (int r = 0; r < NUM_ROWS; r++)
      for (int p = 0; p < NUM_PHI; p++) begin
        grid[r][p] = '0;
        grid[r][p][15:9] = $urandom;
        case (style)
          0, 1, 2, 3, 4:
            if ($urandom_range(11) == 0) grid[r][p][8:0] = $urandom_range(1, 10);
          5, 6, 7:
            grid[r][p][8:0] = ($urandom_range(19) == 0) ? $urandom_range(60, 300)
                                                        : $urandom_range(0, 60);
          default:
            grid[r][p][8:0] = ($urandom_range(3) == 0) ? $urandom_range(200, 510)
                                                       : $urandom_range(0, 120);
        endcase
      end

    if (style <= 4)
      repeat ($urandom_range(1, 8)) begin
        eta = $urandom_range(NUM_ROWS - 1);
        phi = $urandom_range(NUM_PHI - 1);
        peak = $urandom_range(20, 450);
        reach = $urandom_range(1, 2);
        for (int d = -reach; d <= reach; d++)
          for (int k = -reach; k <= reach; k++)
            if (eta + d >= 0 && eta + d < NUM_ROWS)
              grid[eta+d][(phi+k+NUM_PHI)%NUM_PHI][8:0] = $urandom_range(1, peak / 2);
        grid[eta][phi][8:0] = peak;
      end

    if ($urandom_range(5) == 0)
      repeat ($urandom_range(1, 3))
        grid[$urandom_range(NUM_ROWS - 1)][$urandom_range(NUM_PHI - 1)][8:0] = TWR_ET_SAT;
  endfunction

  // Raw ET after link masking, the event's coefficients and the jet list of the frame
  function automatic void dump_event(amu_event ev);
    string line;
    int r;
    int phi;
    bit [15:0] tower;

    $fdisplay(dump_file, "event %08h bank %0d config %0d pus_mode %0d seed_thr %0d", ev.number,
              ev.bank, ev.cfg.config_id, ev.cfg.pus_mode, ev.cfg.jet_seed_thr);
    for (r = 0; r < NUM_ROWS; r++) begin
      line = $sformatf("cal %0d", r);
      for (int s = 0; s < CAL_SEGMENTS; s++)
        line = $sformatf("%s %0d %0d %0d", line, ev.cfg.cal_bp[r][s], ev.cfg.cal_slope[r][s],
                         ev.cfg.cal_offset[r][s]);
      $fdisplay(dump_file, "%s", line);
      line = $sformatf("jcal %0d", r);
      for (int s = 0; s < JCAL_SEGMENTS; s++)
        line = $sformatf("%s %0d %0d %0d", line, ev.cfg.jcal_bp[r][s], ev.cfg.jcal_slope[r][s],
                         ev.cfg.jcal_offset[r][s]);
      $fdisplay(dump_file, "%s", line);
      $fdisplay(dump_file, "mask %0d %018h", r, ev.cfg.tower_mask[r]);
      line = $sformatf("towers %0d", r);
      for (phi = 0; phi < NUM_PHI; phi++) begin
        tower = ev.raw_rows[r][phi/TOWERS_PER_LINK][TWR_W*(phi%TOWERS_PER_LINK)+:TWR_W];
        line = $sformatf("%s %0d", line, tower[TWR_ET_LSB+:TWR_ET_W]);
      end
      $fdisplay(dump_file, "%s", line);
    end
    line = "jets";
    foreach (last_jets[i]) line = $sformatf("%s %08h", line, last_jets[i]);
    $fdisplay(dump_file, "%s", line);
    $fdisplay(dump_file, "lrj seed_thr %0d thr %0d", ev.cfg.lrj_seed_thr, ev.cfg.lrj_thr);
    line = "lrjs";
    for (int i = 0; i < TOP_N; i++)
      line = $sformatf("%s %08h", line, frame_slot(frame_words, OFM_LRJ_SLOT0 + i));
    $fdisplay(dump_file, "%s", line);
    dump_sums(ev);
    $fdisplay(dump_file, "end");
    dumped_events++;
  endfunction

  // Three banks in turn, pile-up by strips, none, then strips again, under link faults
  task automatic test_accuracy();
    string path;
    int slots = 30;
    int outcome;
    bit [31:0] number;

`ifdef AMU_BUILD_LARGE
    path = "build/test/top/large/accuracy.dump";
`else
    path = "build/test/top/small/accuracy.dump";
`endif
    void'($value$plusargs("dump=%s", path));
    void'($value$plusargs("slots=%d", slots));
    dump_file = $fopen(path, "w");
    if (dump_file == 0) begin
      fail($sformatf("cannot write the dump %s", path));
      finish_test(0);
    end
    $fdisplay(dump_file, "accuracy rows %0d phi %0d top_n %0d", NUM_ROWS, NUM_PHI, TOP_N);

    accuracy_grid = 1;
    bring_up(accuracy_bank(1));
    fault_per_mille = 4;
    for (int k = 2; k < 8; k++) add_fault(slot_start_ahead(k), 5, F_OFF);
    add_fault(slot_start_ahead(10), 11, F_CRC);
    wait_slots(slots);

    for (int i = 0; i < 2; i++) begin
      fill_shadow(accuracy_bank(i == 0 ? 0 : 1), 0);
      number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
      commit(number);
      add_fault(slot_start_ahead(2), 20 + i, F_ROW_CTRL, $urandom_range(2, NUM_ROWS + 1));
      wait_commit_done(outcome);
      expect_value("outcome", outcome, OUTCOME_SWITCHED);
      wait_slots(slots);
    end

    $fdisplay(dump_file, "end_of_dump %0d", dumped_events);
    $fclose(dump_file);
    dump_file = 0;
    $display("accuracy dump %s, %0d events", path, dumped_events);
    finish_test(3 * slots);
  endtask

  task automatic run_test(string name);
    case (name)
      "smoke": test_smoke();
      "latency": test_latency();
      "throughput": test_throughput();
      "window_edges": test_window_edges();
      "reconfig": test_reconfig();
      "commit_too_late": test_commit_too_late();
      "commit_sweep": test_commit_sweep();
      "commit_link_drop": test_commit_link_drop();
      "resync_commit": test_resync_commit();
      "word1_error_armed": test_word1_error_armed();
      "link0_dropout": test_link0_dropout();
      "startup_solo": test_startup_solo();
      "header_states": test_header_states();
      "plateau_wrap": test_plateau_wrap();
      "plateau_ring": test_plateau_ring();
      "saturated_masked": test_saturated_masked();
      "subtract_zero": test_subtract_zero();
      "orbit_early": test_orbit_early();
      "reset_midtraffic": test_reset_midtraffic();
      "accuracy": test_accuracy();
      "resync_high_number": test_resync_high_number();
      "resync_in_frame": test_resync_in_frame();
      default: run_dbg_test(name);
    endcase
  endtask
