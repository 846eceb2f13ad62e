  // LARGE-RADIUS HELPERS

  typedef struct {
    int et;
    int eta;
    int phi;
    bit sat;
  } lrj_expect_t;

  localparam integer LRJ_LAST_ROW = LRJ_BLOCK_ROWS - 1;

  function automatic amu_bank lrj_bank(bit [14:0] config_id, int seed_thr, int lrj_thr);
    amu_bank image = identity_bank(config_id, 1, 0);
    image.set(reg_address("B_LRJ_SEED_THR"), seed_thr);
    image.set(reg_address("B_LRJ_THR"), lrj_thr);
    return image;
  endfunction

  // Jet of the seed block in block row r and block column c
  function automatic lrj_expect_t lrj(int et, int r, int c, bit sat = 0);
    lrj_expect_t item;
    item.et = et;
    item.eta = 3 * r + 1;
    item.phi = 3 * c + 1;
    item.sat = sat;
    return item;
  endfunction

  // Tower at row offset dr and column offset dc inside block (r, c)
  function automatic void put_block(int r, int c, int et, int dr = 1, int dc = 1);
    put_tower(3 * r + dr, 3 * c + dc, et);
  endfunction

  function automatic bit lrj_before(lrj_expect_t a, lrj_expect_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.eta != b.eta) return a.eta < b.eta;
    return a.phi < b.phi;
  endfunction

  function automatic bit [31:0] lrj_word_of(bit [31:0] number, int index);
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return '0;
    end
    return frame_slot(frame_of[number], OFM_LRJ_SLOT0 + index);
  endfunction

  // Every large-radius slot of the event's frame against the expected jets in list order
  function automatic void check_lrjs(bit [31:0] number, lrj_expect_t found[$]);
    lrj_expect_t sorted[$];
    bit [31:0] expected;
    int position;
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return;
    end
    foreach (found[i]) begin
      position = sorted.size();
      while (position > 0 && lrj_before(found[i], sorted[position-1])) position--;
      sorted.insert(position, found[i]);
    end
    for (int i = 0; i < TOP_N; i++) begin
      expected = '0;
      if (i < sorted.size())
        expected = candidate(sorted[i].et, sorted[i].eta, sorted[i].phi, sorted[i].sat, 0);
      expect_value($sformatf("event 0x%08h large-radius jet %0d", number, i),
                   lrj_word_of(number, i), expected);
    end
  endfunction

  // Bank CRC over the implemented words in ascending address, scalars to LRJ_THR
  function automatic bit [31:0] lrj_spec_crc(amu_bank image);
    int unsigned order[$];
    bit [31:0] crc = 32'h0;
    for (int offset = 'h0; offset <= 'h34; offset += 4) order.push_back(offset);
    for (int i = 0; i < NUM_ROWS * 8; i++) order.push_back('h800 + 4 * i);
    for (int r = 0; r < NUM_ROWS; r++)
      for (int w = 0; w < 3; w++) order.push_back('h1000 + 4 * (4 * r + w));
    for (int i = 0; i < NUM_ROWS * 16; i++) order.push_back('h2000 + 4 * i);
    for (int i = 0; i < EG_ETA_BINS * 16; i++) order.push_back('h3000 + 4 * i);
    for (int i = 0; i < EG_ETA_BINS * 16; i++) order.push_back('h3800 + 4 * i);
    expect_value("bank CRC words", order.size(), (NUM_ROWS == 56) ? 1974 : 854);
    foreach (order[i]) crc = crc32_word(crc, {32'h0, image.get(order[i])}, 4);
    return crc;
  endfunction

  // LARGE-RADIUS TESTS

  // One deposit over the corner of four blocks seeds at the block of the
  // higher block row and column, and a lone tower at the edge of its block
  // gives the jet at the block's centre tower
  task automatic test_lrj_one_deposit();
    lrj_expect_t expected[$];
    clear_grid();
    put_tower(5, 8, 10);
    put_tower(5, 9, 10);
    put_tower(6, 8, 10);
    put_tower(6, 9, 10);
    put_tower(15, 47, 33);
    scenario_start(lrj_bank(15'h5000, 1, 0));
    scenario_wait(22);
    expected.push_back(lrj(40, 2, 3));
    expected.push_back(lrj(33, 5, 15));
    check_lrjs(latest(), expected);
    scenario_end(20);
  endtask

  // Equal blocks two block columns apart give one jet at the higher column,
  // in a row and across the wrap, and three apart give two
  task automatic test_lrj_tie_columns();
    lrj_expect_t expected[$];
    clear_grid();
    put_block(2, 2, 10);
    put_block(2, 4, 10);
    put_block(2, 10, 10);
    put_block(2, 13, 10);
    put_block(5, 23, 10);
    put_block(5, 1, 10);
    scenario_start(lrj_bank(15'h5001, 1, 0));
    scenario_wait(22);
    expected.push_back(lrj(20, 2, 4));
    expected.push_back(lrj(10, 2, 10));
    expected.push_back(lrj(10, 2, 13));
    expected.push_back(lrj(20, 5, 1));
    check_lrjs(latest(), expected);
    scenario_end(20);
  endtask

  // Plateaus across block column 23/0: two and three equal blocks seed at
  // the last of them, and a plateau round the whole row seeds at column 23
  task automatic test_lrj_plateau_wrap();
    lrj_expect_t expected[$];
    clear_grid();
    put_block(0, 23, 7);
    put_block(0, 0, 7);
    put_block(3, 23, 10);
    put_block(3, 0, 10);
    put_block(3, 1, 10);
    for (int c = 0; c < LRJ_BLOCK_COLS; c++) put_block(6, c, 4);
    scenario_start(lrj_bank(15'h5002, 1, 0));
    scenario_wait(22);
    expected.push_back(lrj(14, 0, 0));
    expected.push_back(lrj(30, 3, 1));
    expected.push_back(lrj(20, 6, 23));
    check_lrjs(latest(), expected);
    scenario_end(20);
  endtask

  // Seeds in block rows 0, 1 and the last two, each with smaller blocks in
  // its 5 x 5 and the window reaching outside the grid. The seed of the last
  // block row sits in the last two tower rows (54 and 55 in the large build).
  task automatic test_lrj_eta_edges();
    lrj_expect_t expected[$];
    int last = LRJ_LAST_ROW;
    clear_grid();
    put_tower(0, 10, 20);
    put_block(2, 5, 5);
    put_block(1, 1, 4);

    put_block(1, 10, 20);
    put_block(0, 8, 6);
    put_block(3, 12, 3);

    put_tower(NUM_ROWS - 1, 49, 12);
    put_tower(NUM_ROWS - 2, 50, 8);
    put_block(last - 2, 18, 7);

    put_block(last - 1, 21, 20);
    put_tower(NUM_ROWS - 1, 70, 6);
    put_block(last - 3, 19, 2);
    scenario_start(lrj_bank(15'h5003, 1, 0));
    scenario_wait(22);
    expected.push_back(lrj(29, 0, 3));
    expected.push_back(lrj(29, 1, 10));
    expected.push_back(lrj(27, last, 16));
    expected.push_back(lrj(28, last - 1, 21));
    check_lrjs(latest(), expected);
    scenario_end(20);
  endtask

  // Every link is masked in the first 16 events after a core reset, so the
  // first event must list nothing whatever the unit held before the reset,
  // and the first event with towers must give the jet at η 1. Blocks in the
  // last two block rows of every event must not reach block row 0 of the
  // next. Checked after the reset of the bring-up and after one in traffic.
  function automatic void expect_first_events(bit [14:0] config_id, lrj_expect_t expected[$]);
    lrj_expect_t none[$];
    bit [31:0] first;
    bit [31:0] number;
    if (first_header0.size() == 0) begin
      fail("no frame after the reset");
      return;
    end
    first = first_header0[0][31:0];
    expect_value("config of the first event", first_header0[0][58:44], config_id);
    expect_value("masked links of the first event", header1_for(first)[35:0], {NUM_LINKS{1'b1}});
    check_lrjs(first, none);
    number = first;
    while (number - first < 2 * LNK_RECOVER_FRAMES && frame_of.exists(number) &&
           frame_of[number][0][1][35:0] != 0)
      number++;
    expect_value("first event with every link unmasked", number - first, LNK_RECOVER_FRAMES);
    check_lrjs(number, expected);
  endfunction

  task automatic test_lrj_first_event();
    lrj_expect_t expected[$];
    int last = LRJ_LAST_ROW;
    clear_grid();
    put_tower(1, 31, 25);
    put_tower(NUM_ROWS - 1, 31, 100);
    put_block(last - 1, 10, 90);
    expected.push_back(lrj(25, 0, 10));
    expected.push_back(lrj(190, last, 10));
    bring_up(lrj_bank(15'h5010, 1, 0));
    wait_slots(22);
    expect_first_events(15'h5010, expected);
    check_lrjs(latest(), expected);

    repeat ($urandom_range(SLOT_CYCLES)) @(posedge clk);
    reset_dut(3);
    wait_sweep();
    fill_shadow(lrj_bank(15'h5011, 1, 0));
    commit(tx_base + 32'(tx_slot) + 2);
    wait_armed();
    start_orbit();
    wait_slots(22);
    expect_first_events(15'h5011, expected);
    check_lrjs(latest(), expected);
    finish_test(20);
  endtask

  // LRJ_SEED_THR 20 and LRJ_THR 60. Ring 8 has a slope of 255, so a raw 1
  // there is one fraction LSB short of an integer. Seeds with B = 20 x 256
  // and one LSB less, then S = 60 x 256 and one LSB less, in block row 2.
  task automatic test_lrj_thresholds();
    lrj_expect_t expected[$];
    amu_bank image = lrj_bank(15'h5020, 20, 60);
    ring_slope(image, 8, 255);
    clear_grid();
    // seed at the limit, S of 68
    put_tower(7, 7, 20);
    put_tower(7, 1, 12);
    put_tower(7, 4, 12);
    put_tower(7, 10, 12);
    put_tower(7, 13, 12);
    // seed one LSB below
    put_tower(7, 25, 19);
    put_tower(8, 25, 1);
    put_tower(7, 19, 12);
    put_tower(7, 22, 12);
    put_tower(7, 28, 12);
    put_tower(7, 31, 12);
    // S at the limit
    put_tower(7, 43, 30);
    put_tower(7, 37, 8);
    put_tower(7, 40, 8);
    put_tower(7, 46, 7);
    put_tower(7, 49, 7);
    // S one LSB below, whose rounded ET would still be 60
    put_tower(7, 61, 30);
    put_tower(7, 55, 8);
    put_tower(7, 58, 8);
    put_tower(7, 64, 7);
    put_tower(7, 67, 6);
    put_tower(8, 67, 1);
    scenario_start(image);
    scenario_wait(22);
    expected.push_back(lrj(68, 2, 2));
    expected.push_back(lrj(60, 2, 14));
    check_lrjs(latest(), expected);
    scenario_end(20);
  endtask

  // S past 0xFFFF with no saturated tower, clamped with the flag set; then
  // saturated towers in a seed block and beside a larger seed block, each
  // listed with S below LRJ_THR
  task automatic test_lrj_saturation();
    lrj_expect_t expected[$];
    bit [31:0] number;
    clear_grid();
    for (int eta = 3; eta < 18; eta++) for (int phi = 6; phi < 21; phi++) put_tower(eta, phi, 300);
    for (int eta = 9; eta < 12; eta++) for (int phi = 12; phi < 15; phi++) put_tower(eta, phi, 310);
    scenario_start(lrj_bank(15'h5030, 10, 3000));
    scenario_wait(22);
    number = latest();
    expected.push_back(lrj('hFFFF, 3, 4, 1));
    check_lrjs(number, expected);
    expect_value("tower saturation flag of the clamp", header0_for(number)[HDR0_SAT_BIT], 0);

    clear_grid();
    put_tower(7, 49, 511);
    put_tower(16, 12, 510);
    put_tower(16, 13, 510);
    put_tower(16, 14, 510);
    put_tower(16, 19, 511);
    wait_slots(4);
    number = latest();
    expected.delete();
    expected.push_back(lrj('hFFFF, 2, 16, 1));
    expected.push_back(lrj('hFFFF, 5, 4, 1));
    check_lrjs(number, expected);
    expect_value("tower saturation flag", header0_for(number)[HDR0_SAT_BIT], 1);
    scenario_end(24);
  endtask

  // A link lost for one event, a masked tower and an event cut by a marker
  // that moves the phase, each through a jet's window
  task automatic test_lrj_masked_cut();
    lrj_expect_t common[$];
    lrj_expect_t expected[$];
    amu_bank image = lrj_bank(15'h5040, 1, 0);
    int r = NUM_ROWS / 6;
    int cut_row = 3 * r + 1;
    longint start;
    longint marker;
    bit [31:0] number;
    bit [31:0] next;
    // tower (4, 13) masked
    image.set(reg_address("B_TOWER_MASK", 4, 0), 32'h0000_2000);
    clear_grid();
    put_tower(4, 13, 50);
    put_tower(4, 16, 10);
    // link 30 carries φ 60 and 61
    put_tower(4, 60, 40);
    put_tower(4, 62, 5);
    put_tower(4, 64, 20);
    // rows from cut_row on are cut
    put_tower(3 * r, 31, 20);
    put_tower(3 * r + 2, 31, 30);
    put_tower(3 * r + 3, 34, 40);
    common.push_back(lrj(10, 1, 5));
    scenario_start(image);
    scenario_wait(20);

    start = slot_start_ahead(3);
    number = number_at(start);
    add_fault(start, 30, F_OFF);
    wait_slots(8);
    expect_value("link 30 masked", header1_for(number)[30], 1);
    expect_value("link 30 before", header1_for(number - 1)[30], 0);
    expected = common;
    expected.push_back(lrj(65, 1, 20));
    expected.push_back(lrj(90, r, 10));
    check_lrjs(number - 1, expected);
    expected = common;
    expected.push_back(lrj(25, 1, 21));
    expected.push_back(lrj(90, r, 10));
    check_lrjs(number, expected);

    // link 30 unmasked after 16 good frames
    wait_slots(LNK_RECOVER_FRAMES + 4);
    tx_finish_frames = 1;
    start = slot_start_ahead(7);
    number = number_at(start);
    marker = row_arrival(start, cut_row) - 1;
    next = number + ((marker > start + SLOT_CYCLES - 2) ? 3 : 2);
    marker_at(marker);
    wait_slots(6);
    expect_cut(number - 1, 0);
    expect_cut(number, 1);
    expect_cut(next, 0);
    expected = common;
    expected.push_back(lrj(65, 1, 20));
    expected.push_back(lrj(90, r, 10));
    check_lrjs(number - 1, expected);
    check_lrjs(next, expected);
    expected = common;
    expected.push_back(lrj(65, 1, 20));
    expected.push_back(lrj(20, r, 10));
    check_lrjs(number, expected);
    tx_finish_frames = 0;
    scenario_end(40);
  endtask

  // TOP_N + 3 single-block jets, five of equal ET across the end of the
  // list, placed out of raster order
  task automatic test_lrj_top_n();
    lrj_expect_t expected[$];
    int count = TOP_N + 3;
    int rows[3] = '{0, 3, 6};
    int et;
    int place;
    clear_grid();
    for (int i = 0; i < count; i++) begin
      if (i < TOP_N - 3) et = 100 - 5 * i;
      else if (i <= TOP_N + 1) et = 30;
      else et = 10;
      place = (7 * i + 3) % 24;
      put_block(rows[place%3], 3 * (place / 3), et);
      expected.push_back(lrj(et, rows[place%3], 3 * (place / 3)));
    end
    scenario_start(lrj_bank(15'h5050, 1, 0));
    scenario_wait(22);
    check_lrjs(latest(), expected);
    scenario_end(20);
  endtask

  // Raw 511 towers before the first commit: only the blocks of saturated
  // towers give large-radius jets
  task automatic test_lrj_cleared_bank();
    lrj_expect_t expected[$];
    bit [31:0] number;
    clear_grid();
    put_tower(8, 30, 511);
    put_tower(8, 36, 100);
    put_tower(16, 60, 511, 5);
    put_tower(3, 50, 200);
    all_links(1);
    reset_dut();
    wait_sweep();
    start_orbit();
    wait_slots(22);
    number = latest();
    expected.push_back(lrj('hFFFF, 2, 10, 1));
    expected.push_back(lrj('hFFFF, 5, 20, 1));
    check_lrjs(number, expected);
    expect_value("config ID", header0_for(number)[58:44], 0);
    expect_value("bank", header0_for(number)[59], 0);
    finish_test(20);
  endtask

  // Cases of the bank tests. Bank A (LRJ_SEED_THR 10, LRJ_THR 40) lists the
  // seed of 15 with S of 45, bank B (5, 0) all three seeds, bank C (16, 30)
  // the seed of 30 alone.
  function automatic void lrj_bank_grid();
    clear_grid();
    put_block(2, 2, 30);
    put_block(2, 10, 15);
    put_block(2, 8, 10);
    put_block(2, 9, 10);
    put_block(2, 11, 10);
    put_block(5, 18, 8);
  endfunction

  function automatic void expect_bank_a_lrjs(bit [31:0] number);
    lrj_expect_t expected[$];
    expected.push_back(lrj(45, 2, 10));
    check_lrjs(number, expected);
  endfunction

  function automatic void expect_bank_b_lrjs(bit [31:0] number);
    lrj_expect_t expected[$];
    expected.push_back(lrj(45, 2, 10));
    expected.push_back(lrj(30, 2, 2));
    expected.push_back(lrj(8, 5, 18));
    check_lrjs(number, expected);
  endfunction

  function automatic void expect_bank_c_lrjs(bit [31:0] number);
    lrj_expect_t expected[$];
    expected.push_back(lrj(30, 2, 2));
    check_lrjs(number, expected);
  endfunction

  // Adjacent events under banks with other large-radius thresholds
  task automatic test_lrj_bank_switch();
    bit [31:0] number;
    bit [14:0] config_before;
    lrj_bank_grid();
    scenario_start(lrj_bank(15'h5060, 10, 40));
    scenario_wait(20);
    // a suite commits no bank that differs from the active one in CONFIG_ID alone
    config_before = model.bank[model.active].get(reg_address("B_CONFIG_ID"));
    switch_to(lrj_bank(15'h5061, 5, 0), number);
    expect_value("config before the switch", header0_for(number - 1)[58:44], config_before);
    expect_value("config after the switch", header0_for(number)[58:44], 15'h5061);
    expect_bank_a_lrjs(number - 1);
    expect_bank_b_lrjs(number);
    switch_to(lrj_bank(15'h5062, 16, 30), number);
    expect_value("config after the second switch", header0_for(number)[58:44], 15'h5062);
    expect_bank_b_lrjs(number - 1);
    expect_bank_c_lrjs(number);
    scenario_end(30);
  endtask

  // LRJ_SEED_THR and LRJ_THR in the shadow and active views, with their
  // reserved bits written and read as zero
  task automatic test_lrj_scalar_views();
    bit [31:0] data;
    bit [1:0] resp;
    bit [15:0] seed_offset = reg_address("B_LRJ_SEED_THR");
    bit [15:0] thr_offset = reg_address("B_LRJ_THR");
    bit [15:0] shadow = reg_address("BANK_SHADOW");
    bit [15:0] active = reg_address("BANK_ACTIVE");
    expect_value("shadow LRJ_SEED_THR address", shadow + seed_offset, 16'h8030);
    expect_value("shadow LRJ_THR address", shadow + thr_offset, 16'h8034);
    expect_value("active LRJ_SEED_THR address", active + seed_offset, 16'hC030);
    expect_value("active LRJ_THR address", active + thr_offset, 16'hC034);
    clear_grid();
    scenario_start(lrj_bank(15'h5070, 'h1234, 'hA5C3));
    scenario_wait(4);
    fill_shadow(lrj_bank(15'h5071, 'h2ABC, 'h5A3C), 0);

    axil_read(16'hC030, data, resp);
    expect_value("active LRJ_SEED_THR", data, 'h1234);
    axil_read(16'hC034, data, resp);
    expect_value("active LRJ_THR", data, 'hA5C3);
    axil_read(16'h8030, data, resp);
    expect_value("shadow LRJ_SEED_THR", data, 'h2ABC);
    axil_read(16'h8034, data, resp);
    expect_value("shadow LRJ_THR", data, 'h5A3C);

    // reserved bits
    axil_write(16'h8030, 32'hFFFF_FFFF, resp);
    expect_value("LRJ_SEED_THR write", resp, RESP_OKAY);
    axil_read(16'h8030, data, resp);
    expect_value("LRJ_SEED_THR of all ones", data, 'h3FFF);
    axil_write(16'h8034, 32'hFFFF_FFFF, resp);
    axil_read(16'h8034, data, resp);
    expect_value("LRJ_THR of all ones", data, 'hFFFF);
    axil_write(16'h8030, 32'hFFFF_C000, resp);
    axil_read(16'h8030, data, resp);
    expect_value("LRJ_SEED_THR of reserved bits alone", data, 0);
    axil_write(16'h8034, 32'hFFFF_0000, resp);
    axil_read(16'h8034, data, resp);
    expect_value("LRJ_THR of reserved bits alone", data, 0);

    // the active view is read-only, and 0x38 is the first unbuilt offset
    axil_write(16'hC030, 32'h1, resp);
    expect_value("write to the active LRJ_SEED_THR", resp, RESP_SLVERR);
    axil_read(16'hC030, data, resp);
    expect_value("active LRJ_SEED_THR after the refused write", data, 'h1234);
    axil_read(16'h8038, data, resp);
    expect_value("read after LRJ_THR", resp, RESP_SLVERR);
    scenario_end(4);
  endtask

  // A BANK_CRC that differs from the shadow's only in LRJ_SEED_THR, then
  // only in LRJ_THR, each refused with CRC_MISMATCH, then the CRC of the
  // specification's word order
  task automatic test_lrj_commit_crc();
    bit [31:0] number;
    bit [31:0] data;
    bit [1:0] resp;
    int outcome;
    bit [15:0] offsets[2] = '{reg_address("B_LRJ_SEED_THR"), reg_address("B_LRJ_THR")};
    amu_bank second = lrj_bank(15'h5081, 5, 0);
    amu_bank altered;
    lrj_bank_grid();
    scenario_start(lrj_bank(15'h5080, 10, 40));
    fill_shadow(second, 0);
    foreach (offsets[i]) begin
      altered = second.copy();
      altered.set(offsets[i], second.get(offsets[i]) + 1);
      write_reg("BANK_CRC", lrj_spec_crc(altered));
      number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
      commit(number);
      axil_write(reg_address("BANK_SHADOW") + offsets[i], 32'h7, resp);
      expect_value("large-radius write while checking", resp, RESP_SLVERR);
      wait_commit_done(outcome);
      expect_value("outcome", outcome, OUTCOME_CRC_MISMATCH);
      read_reg("COMPUTED_CRC", data);
      expect_value("computed CRC", data, lrj_spec_crc(second));
      axil_read(reg_address("BANK_SHADOW") + offsets[i], data, resp);
      expect_value("large-radius word after the refused write", data, second.get(offsets[i]));
    end

    write_reg("BANK_CRC", lrj_spec_crc(second));
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_bank_a_lrjs(number - 1);
    expect_bank_b_lrjs(number);
    scenario_end(30);
  endtask

  // A frozen frame spy entry read whole over the spy port, every word of
  // every link, then the gap words of the entry
  task automatic test_lrj_frame_spy();
    amu_axi_burst burst;
    bit [31:0] status;
    bit [31:0] number;
    bit [19:0] base;
    int entry;
    int beat;
    lrj_bank_grid();
    bring_up(lrj_bank(15'h5090, 5, 0));
    wait_slots(22);
    write_reg_at("SPY_CTRL", 1 << SPY_CTRL_FREEZE_FRAME);
    wait_spy_frozen("FSPY_STATUS", status);
    entry = status[12:8];
    read_dbg("FSPY_EVENT", number);
    expect_bank_b_lrjs(number);
    base = 20'h80000 + 20'(32'h200 * entry);

    spy_read(base, 4 * OFM_FRAME_WORDS, burst);
    for (int w = 0; w < OFM_FRAME_WORDS; w++)
      for (int l = 0; l < OFM_LINKS; l++) begin
        beat = 4 * w + l;
        if (beat >= burst.data.size() || !frame_of.exists(number)) continue;
        expect_value($sformatf("frame spy word %0d link %0d response", w, l), burst.resp[beat],
                     AXI_OKAY);
        expect_value($sformatf("frame spy word %0d link %0d", w, l), burst.data[beat],
                     frame_of[number][l][w]);
      end

    // word OFM_FRAME_WORDS, then single beats up to word 15
    spy_read(base + 20'(32 * OFM_FRAME_WORDS), 4, burst);
    foreach (burst.resp[b]) begin
      expect_value($sformatf("gap word link %0d response", b), burst.resp[b], AXI_SLVERR);
      expect_value($sformatf("gap word link %0d data", b), burst.data[b], 0);
    end
    for (int w = OFM_FRAME_WORDS; w < 16; w++) begin
      spy_read(base + 20'(32 * w + 8 * (w % 4)), 1, burst);
      if (burst.resp.size() > 0)
        expect_value($sformatf("gap word %0d response", w), burst.resp[0], AXI_SLVERR);
    end
    // the older entry from its word 0 on
    check_frame_entry((entry + SPY_ENTRIES - 1) % SPY_ENTRIES, number - 1);
    write_reg_at("SPY_CTRL", 1 << SPY_CTRL_REARM_FRAME);
    wait_slots(4);
    dbg_finish(8);
  endtask

  // DISPATCH

  function automatic bit lrj_test(string name);
    case (name)
      "lrj_one_deposit", "lrj_tie_columns", "lrj_plateau_wrap", "lrj_eta_edges",
          "lrj_first_event", "lrj_thresholds", "lrj_saturation", "lrj_masked_cut", "lrj_top_n",
          "lrj_cleared_bank", "lrj_bank_switch", "lrj_scalar_views", "lrj_commit_crc",
          "lrj_frame_spy":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_lrj_test(string name);
    case (name)
      "lrj_one_deposit": test_lrj_one_deposit();
      "lrj_tie_columns": test_lrj_tie_columns();
      "lrj_plateau_wrap": test_lrj_plateau_wrap();
      "lrj_eta_edges": test_lrj_eta_edges();
      "lrj_first_event": test_lrj_first_event();
      "lrj_thresholds": test_lrj_thresholds();
      "lrj_saturation": test_lrj_saturation();
      "lrj_masked_cut": test_lrj_masked_cut();
      "lrj_top_n": test_lrj_top_n();
      "lrj_cleared_bank": test_lrj_cleared_bank();
      "lrj_bank_switch": test_lrj_bank_switch();
      "lrj_scalar_views": test_lrj_scalar_views();
      "lrj_commit_crc": test_lrj_commit_crc();
      "lrj_frame_spy": test_lrj_frame_spy();
      default: ;
    endcase
  endtask
