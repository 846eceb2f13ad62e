  // E/GAMMA AND SUM HELPERS

  // Thresholds, table and sum ranges of a random bank, at values the random grids reach
  function automatic void random_eg_sum(amu_bank bank);
    bank.set(reg_address("B_EG_SEED_THR"),
             ($urandom_range(7) == 0) ? $urandom : $urandom_range(0, 40));
    bank.set(reg_address("B_EG_CLUSTER_THR"),
             ($urandom_range(7) == 0) ? $urandom : $urandom_range(0, 120));
    bank.set(reg_address("B_EG_HAD_MAX"), $urandom_range(7));
    for (int b = 0; b < EG_ETA_BINS; b++)
      for (int k = 0; k < EG_ET_BINS; k++)
        bank.set(reg_address("B_EG_ISO", b, k),
                 ($urandom_range(9) == 0) ? $urandom : $urandom_range(0, 8 + 4 * k));
    bank.set(reg_address("B_SUM_ETA"), random_range_word());
    bank.set(reg_address("B_HT_ETA"), random_range_word());
    bank.set(reg_address("B_HT_THR"), ($urandom_range(7) == 0) ? $urandom : $urandom_range(0, 200));
    random_tau(bank);
  endfunction

  // Half the banks let nearly every seed through, the rest cut harder
  function automatic void random_tau(amu_bank bank);
    case ($urandom_range(7))
      0, 1, 2, 3: begin
        bank.set(reg_address("B_TAU_SEED_THR"), $urandom_range(0, 4));
        bank.set(reg_address("B_TAU_THR"), $urandom_range(0, 20));
        bank.set(reg_address("B_TAU_HAD_MIN"), 0);
      end
      4, 5, 6: begin
        bank.set(reg_address("B_TAU_SEED_THR"), $urandom_range(2, 40));
        bank.set(reg_address("B_TAU_THR"), $urandom_range(10, 150));
        bank.set(reg_address("B_TAU_HAD_MIN"), $urandom_range(0, 4));
      end
      default: begin
        bank.set(reg_address("B_TAU_SEED_THR"), $urandom);
        bank.set(reg_address("B_TAU_THR"), $urandom);
        bank.set(reg_address("B_TAU_HAD_MIN"), $urandom);
      end
    endcase
    // A fresh image gets the whole table and a later one mostly a few
    // entries, which keeps the host writes of a commit short.
    if (!bank.word.exists(reg_address("B_TAU_ISO")) || $urandom_range(3) == 0) begin
      for (int b = 0; b < EG_ETA_BINS; b++)
        for (int k = 0; k < EG_ET_BINS; k++) bank.set(reg_address("B_TAU_ISO", b, k), random_tau_iso(k));
    end else begin
      repeat (4) begin
        int k = $urandom_range(EG_ET_BINS - 1);
        bank.set(reg_address("B_TAU_ISO", $urandom_range(EG_ETA_BINS - 1), k), random_tau_iso(k));
      end
    end
  endfunction

  // Half the banks list most large-radius seeds, the rest cut harder
  function automatic void random_lrj_thresholds(amu_bank bank);
    case ($urandom_range(7))
      0, 1, 2, 3: begin
        bank.set(reg_address("B_LRJ_SEED_THR"), $urandom_range(0, 6));
        bank.set(reg_address("B_LRJ_THR"), $urandom_range(0, 40));
      end
      4, 5, 6: begin
        bank.set(reg_address("B_LRJ_SEED_THR"), $urandom_range(4, 120));
        bank.set(reg_address("B_LRJ_THR"), $urandom_range(20, 600));
      end
      default: begin
        bank.set(reg_address("B_LRJ_SEED_THR"), $urandom);
        bank.set(reg_address("B_LRJ_THR"), $urandom);
      end
    endcase
  endfunction

  // A limit of 0 is drawn often, because a lone τ has I = 0 and sits right
  // on it.
  function automatic bit [31:0] random_tau_iso(int k);
    case ($urandom_range(9))
      0: return $urandom;
      1, 2: return 0;
      default: return $urandom_range(0, 6 + 6 * k);
    endcase
  endfunction

  // First and last ring, mostly in order and inside the grid
  function automatic bit [31:0] random_range_word();
    int first;
    int last;
    case ($urandom_range(7))
      0: return $urandom;
      1: return {16'h0, 2'b00, 6'(NUM_ROWS - 1), 2'b00, 6'h0};
      default: begin
        first = $urandom_range(NUM_ROWS - 1);
        last = $urandom_range(first, NUM_ROWS - 1);
        return {16'h0, 2'b00, 6'(last), 2'b00, 6'(first)};
      end
    endcase
  endfunction

  function automatic void put_tower(int eta, int phi, int et, int had = 0);
    grid[eta][(phi%NUM_PHI+NUM_PHI)%NUM_PHI] = {4'h0, 3'(had), 9'(et)};
  endfunction

  // Slot i of the payload of a frame
  function automatic bit [31:0] frame_slot(frame_t frame, int i);
    /*verilator no_inline_task*/
    return frame[(i%8)/2][2+i/8] >> (32 * (i % 2));
  endfunction

  function automatic bit [31:0] eg_word_of(bit [31:0] number, int index);
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return '0;
    end
    return frame_slot(frame_of[number], OFM_EG_SLOT0 + index);
  endfunction

  function automatic bit [31:0] sum_word_of(bit [31:0] number, int index);
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return '0;
    end
    return frame_slot(frame_of[number], OFM_SUM_SLOT0 + index);
  endfunction

  function automatic bit [31:0] candidate(int et, int eta, int phi, bit sat, bit iso);
    return {1'b0, iso, sat, 7'(phi), 6'(eta), 16'(et)};
  endfunction

  function automatic void expect_eg(bit [31:0] number, int index, bit [31:0] word);
    expect_value($sformatf("event 0x%08h e/γ %0d", number, index), eg_word_of(number, index),
                 word);
  endfunction

  function automatic int eg_count(bit [31:0] number);
    int n = 0;
    for (int i = 0; i < TOP_N; i++) if (eg_word_of(number, i) != 0) n++;
    return n;
  endfunction

  function automatic amu_bank eg_bank(bit [14:0] config_id, int seed_thr, int cluster_thr,
                                      int had_max, int iso);
    amu_bank image = identity_bank(config_id, 1, 0);
    image.set(reg_address("B_EG_SEED_THR"), seed_thr);
    image.set(reg_address("B_EG_CLUSTER_THR"), cluster_thr);
    image.set(reg_address("B_EG_HAD_MAX"), had_max);
    for (int b = 0; b < EG_ETA_BINS; b++)
      for (int k = 0; k < EG_ET_BINS; k++) image.set(reg_address("B_EG_ISO", b, k), iso);
    return image;
  endfunction

  // One tower segment from zero with the given slope, 8 fraction bits
  function automatic void ring_slope(amu_bank image, int ring, int slope);
    image.set(reg_address("B_CAL_SEG", ring, 7), amu_regs_cal_seg(0, slope, 0));
  endfunction

  // Number of the event whose frame came last
  function automatic bit [31:0] latest();
    return last_number;
  endfunction

  // E/GAMMA TESTS

  // Three equal towers across the wrap give one seed at the last of them
  task automatic test_eg_plateau_wrap();
    amu_bank image = eg_bank(15'h1000, 1, 0, 7, 0);
    clear_grid();
    put_tower(10, 71, 7);
    put_tower(10, 0, 7);
    put_tower(10, 1, 7);
    // a second plateau at another η, with its isolation at the table entry
    put_tower(3, 70, 5);
    put_tower(3, 71, 5);
    put_tower(3, 0, 5);
    image.set(reg_address("B_EG_ISO", 0, 0), 5);
    scenario_start(image);
    scenario_wait(22);
    expect_value("clusters", eg_count(latest()), 2);
    expect_eg(latest(), 0, candidate(14, 10, 1, 0, 0));
    expect_eg(latest(), 1, candidate(10, 3, 0, 0, 1));
    scenario_end(20);
  endtask

  // A plateau round the whole ring gives one cluster, at its highest φ
  task automatic test_eg_plateau_ring();
    amu_bank image = eg_bank(15'h1003, 1, 0, 7, 0);
    clear_grid();
    for (int phi = 0; phi < NUM_PHI; phi++) put_tower(10, phi, 7);
    scenario_start(image);
    scenario_wait(22);
    expect_value("clusters", eg_count(latest()), 1);
    expect_eg(latest(), 0, candidate(21, 10, 71, 0, 0));
    scenario_end(20);
  endtask

  // Seed hadronic code at EG_HAD_MAX kept, one above dropped; other towers' codes ignored
  task automatic test_eg_had_max();
    amu_bank image = eg_bank(15'h1001, 1, 0, 3, 100);
    int outcome;
    clear_grid();
    put_tower(12, 10, 30, 3);
    put_tower(12, 11, 4, 7);
    put_tower(11, 10, 4, 7);
    put_tower(12, 40, 31, 4);
    put_tower(5, 60, 20, 0);
    put_tower(6, 60, 5, 7);
    scenario_start(image);
    scenario_wait(22);
    expect_value("clusters", eg_count(latest()), 2);
    expect_eg(latest(), 0, candidate(38, 12, 10, 0, 1));
    expect_eg(latest(), 1, candidate(25, 5, 60, 0, 1));

    // the highest code kept when EG_HAD_MAX is 7
    fill_shadow(eg_bank(15'h1002, 1, 0, 7, 100), 0);
    commit(number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4)));
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("config", last_header0[58:44], 15'h1002);
    expect_value("clusters with every code kept", eg_count(latest()), 3);
    expect_eg(latest(), 0, candidate(38, 12, 10, 0, 1));
    expect_eg(latest(), 1, candidate(31, 12, 40, 0, 1));
    scenario_end(30);
  endtask

  // Seed and cluster thresholds at the limit and one LSB below, isolation at the table entry
  // and one LSB above
  task automatic test_eg_thresholds();
    amu_bank image = eg_bank(15'h1003, 10, 20, 7, 100);
    int b = 9 / EG_RINGS_PER_BIN;
    ring_slope(image, 12, 257);
    ring_slope(image, 17, 255);
    image.set(reg_address("B_EG_ISO", b, 1), 4);
    clear_grid();
    // isolation 4 × 256: isolated
    put_tower(9, 10, 20);
    put_tower(9, 11, 5);
    put_tower(11, 13, 4);
    // isolation 4 × 256 + 1: not isolated
    put_tower(9, 40, 20);
    put_tower(9, 41, 6);
    put_tower(11, 43, 3);
    put_tower(12, 43, 1);
    // cluster at the threshold and one LSB below
    put_tower(16, 20, 15);
    put_tower(16, 21, 5);
    put_tower(16, 50, 19);
    put_tower(17, 50, 1);
    // seed at the threshold and one below, each with an equal tower in the row before
    put_tower(4, 30, 10);
    put_tower(3, 30, 10);
    put_tower(4, 60, 9);
    put_tower(3, 60, 9);
    put_tower(3, 61, 2);
    scenario_start(image);
    scenario_wait(22);
    expect_value("clusters", eg_count(latest()), 4);
    expect_eg(latest(), 0, candidate(26, 9, 40, 0, 0));
    expect_eg(latest(), 1, candidate(25, 9, 10, 0, 1));
    expect_eg(latest(), 2, candidate(20, 4, 30, 0, 1));
    expect_eg(latest(), 3, candidate(20, 16, 20, 0, 1));
    scenario_end(20);
  endtask

  // Cluster ET on both sides of the ET bin edges, the last bin taking every ET above it
  task automatic test_eg_et_bins();
    int seed[9] = '{10, 10, 100, 100, 200, 200, 200, 200, 100};
    int above[9] = '{5, 6, 27, 28, 39, 40, 55, 56, 27};
    bit isolated[9] = '{0, 1, 1, 0, 0, 1, 1, 1, 1};
    int et[9] = '{15, 16, 127, 128, 239, 240, 255, 256, 128};
    int order[9] = '{7, 6, 5, 4, 3, 8, 2, 1, 0};
    amu_bank image = eg_bank(15'h1004, 2, 0, 7, 0);
    int count;
    ring_slope(image, 6, 255);
    for (int k = 0; k < EG_ET_BINS; k++) image.set(reg_address("B_EG_ISO", 1, k), k % 2);
    clear_grid();
    for (int i = 0; i < 9; i++) begin
      put_tower(5, 4 + 8 * i, seed[i]);
      put_tower(4, 4 + 8 * i, above[i]);
      put_tower(8, 7 + 8 * i, 1);
    end
    // 16 × 8 less one LSB
    put_tower(6, 4 + 8 * 8, 1);
    scenario_start(image);
    scenario_wait(22);
    count = (TOP_N < 9) ? TOP_N : 9;
    expect_value("clusters", eg_count(latest()), count);
    for (int i = 0; i < count; i++)
      expect_eg(latest(), i, candidate(et[order[i]], 5, 4 + 8 * order[i], 0, isolated[order[i]]));

    // the four lowest alone, for the short list of the small build
    for (int i = 3; i < 8; i++) begin
      put_tower(5, 4 + 8 * i, 0);
      put_tower(4, 4 + 8 * i, 0);
    end
    wait_slots(4);
    expect_value("clusters left", eg_count(latest()), 4);
    for (int i = 0; i < 4; i++)
      expect_eg(latest(), i, candidate(et[order[5+i]], 5, 4 + 8 * order[5+i], 0,
                                       isolated[order[5+i]]));
    scenario_end(24);
  endtask

  // Clusters in the first and last rows, the 7 × 7 reaching into the padding
  task automatic test_eg_eta_edges();
    amu_bank image = eg_bank(15'h1005, 3, 0, 7, 0);
    int last = NUM_ROWS - 1;
    image.set(reg_address("B_EG_ISO", 0, 3), 2);
    image.set(reg_address("B_EG_ISO", last / EG_RINGS_PER_BIN, 5), 2);
    clear_grid();
    put_tower(0, 20, 40);
    put_tower(1, 20, 10);
    put_tower(1, 21, 5);
    put_tower(3, 23, 2);
    put_tower(last, 50, 40);
    put_tower(last - 1, 50, 40);
    put_tower(last, 49, 3);
    put_tower(last - 3, 53, 2);
    put_tower(last - 3, 47, 1);
    scenario_start(image);
    scenario_wait(22);
    expect_value("clusters", eg_count(latest()), 2);
    expect_eg(latest(), 0, candidate(83, last, 50, 0, 0));
    expect_eg(latest(), 1, candidate(55, 0, 20, 0, 1));
    scenario_end(20);
  endtask

  // A saturated seed beside a masked saturated tower, and a masked one alone
  task automatic test_eg_saturated_masked();
    amu_bank image = eg_bank(15'h1006, 1, 0, 7, 0);
    image.set(reg_address("B_TOWER_MASK", 8, 0), 32'h0000_0400);
    image.set(reg_address("B_TOWER_MASK", 15, 1), 32'h0000_0100);
    clear_grid();
    put_tower(8, 11, 511);
    put_tower(8, 10, 511);
    put_tower(8, 12, 20);
    put_tower(7, 11, 30);
    put_tower(15, 40, 511);
    scenario_start(image);
    scenario_wait(22);
    expect_value("clusters", eg_count(latest()), 1);
    expect_eg(latest(), 0, candidate(16'hFFFF, 8, 11, 1, 1));
    expect_value("saturation flag", last_header0[61], 1);
    scenario_end(20);
  endtask

  // Adjacent events under banks with other thresholds and isolation tables
  task automatic test_eg_bank_switch();
    int outcome;
    bit [31:0] number;
    amu_bank first = eg_bank(15'h1010, 5, 0, 7, 10);
    amu_bank second = eg_bank(15'h1011, 30, 45, 2, 0);
    amu_bank third = eg_bank(15'h1012, 1, 0, 7, 4);
    clear_grid();
    put_tower(6, 10, 20);
    put_tower(9, 13, 4);
    put_tower(14, 40, 40, 2);
    put_tower(14, 41, 6);
    put_tower(11, 43, 4);
    put_tower(2, 60, 3);
    third.set(reg_address("B_EG_ISO", 1, 1), 0);
    scenario_start(first);
    scenario_wait(20);

    fill_shadow(second, 0);
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("clusters before the switch", eg_count(number - 1), 2);
    expect_eg(number - 1, 0, candidate(46, 14, 40, 0, 1));
    expect_eg(number - 1, 1, candidate(20, 6, 10, 0, 1));
    expect_value("clusters after the switch", eg_count(number), 1);
    expect_eg(number, 0, candidate(46, 14, 40, 0, 0));

    fill_shadow(third, 0);
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("clusters before the second switch", eg_count(number - 1), 1);
    expect_value("clusters after the second switch", eg_count(number), 5);
    expect_eg(number, 0, candidate(46, 14, 40, 0, 1));
    expect_eg(number, 1, candidate(20, 6, 10, 0, 0));
    expect_eg(number, 2, candidate(4, 9, 13, 0, 0));
    expect_eg(number, 3, candidate(4, 11, 43, 0, 0));
    expect_eg(number, 4, candidate(3, 2, 60, 0, 1));
    scenario_end(30);
  endtask

  // SUM TESTS

  function automatic amu_bank sum_bank(bit [14:0] config_id, int sum_first, int sum_last,
                                       int ht_first, int ht_last, int ht_thr);
    amu_bank image = identity_bank(config_id, 1, 0);
    image.set(reg_address("B_SUM_ETA"), {16'h0, 2'b00, 6'(sum_last), 2'b00, 6'(sum_first)});
    image.set(reg_address("B_HT_ETA"), {16'h0, 2'b00, 6'(ht_last), 2'b00, 6'(ht_first)});
    image.set(reg_address("B_HT_THR"), ht_thr);
    return image;
  endfunction

  function automatic bit [31:0] sum_value(int value, bit overflow = 0);
    return {7'h0, overflow, 8'h0, 16'(value)};
  endfunction

  // Commits the image for an event far enough ahead and waits for its frame
  task automatic switch_to(amu_bank image, output bit [31:0] number);
    int outcome;
    fill_shadow(image, 0);
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
  endtask

  // Every tower at 511: the sums stop at 0xFFFF with the overflow bit and never wrap
  task automatic test_sum_saturated();
    bit [31:0] number;
    amu_bank image = sum_bank(15'h2000, 0, 63, 0, 63, 0);
    clear_grid();
    foreach (grid[r, p]) grid[r][p][8:0] = TWR_ET_SAT;
    scenario_start(image);
    scenario_wait(22);
    number = latest();
    expect_value("ET", sum_word_of(number, 0), sum_value('hFFFF, 1));
    // one saturated jet at the last seed position
    expect_value("HT", sum_word_of(number, 1), sum_value('hFFFF, 0));
    // opposite columns cancel exactly
    expect_value("missing ET", sum_word_of(number, 2), sum_value(0));
    expect_value("saturation flag", last_header0[61], 1);
    read_registers();
    scenario_end(20);
  endtask

  // Towers at 510 under a unit slope: overflow alone sets CRC-word bit 32, not header bit 61
  task automatic test_sum_overflow();
    bit [31:0] number;
    amu_bank image = sum_bank(15'h2001, 0, 63, 0, 63, 0);
    clear_grid();
    foreach (grid[r, p]) grid[r][p][8:0] = 510;
    scenario_start(image);
    scenario_wait(22);
    number = latest();
    expect_value("ET", sum_word_of(number, 0), sum_value('hFFFF, 1));
    expect_value("no tower saturation flag", last_header0[61], 0);
    expect_value("saturation bit from the overflow", frame_of[number][0][OFM_FRAME_WORDS-1][32], 1);
    read_registers();

    // half the ring at 510 in one row: no overflow, no saturated tower
    clear_grid();
    for (int p = 0; p < NUM_PHI / 2; p++) grid[NUM_ROWS / 2][p][8:0] = 510;
    wait_slots(4);
    number = latest();
    expect_value("ET of half a ring", sum_word_of(number, 0), sum_value(510 * NUM_PHI / 2));
    expect_value("no saturation flag", last_header0[61], 0);
    expect_value("no saturation bit", frame_of[number][0][OFM_FRAME_WORDS-1][32], 0);
    read_registers();
    scenario_end(24);
  endtask

  // One tower of ET r + 1 in each ring r, so the ET word names the rings summed
  function automatic int ring_total(int first, int last);
    int total = 0;
    for (int r = first; r <= last && r < NUM_ROWS; r++) total += r + 1;
    return total;
  endfunction

  task automatic test_sum_ranges();
    bit [31:0] number;
    int last = NUM_ROWS - 1;
    clear_grid();
    for (int r = 0; r < NUM_ROWS; r++) put_tower(r, (11 * r) % NUM_PHI, r + 1);
    scenario_start(sum_bank(15'h2010, 0, last, 0, last, 0));
    scenario_wait(20);
    number = latest();
    expect_value("ET over every ring", sum_word_of(number, 0), sum_value(ring_total(0, last)));

    switch_to(sum_bank(15'h2011, last, last, 0, 0, 0), number);
    expect_value("ET of the last ring", sum_word_of(number, 0), sum_value(NUM_ROWS));
    expect_value("ET of the event before", sum_word_of(number - 1, 0),
                 sum_value(ring_total(0, last)));

    switch_to(sum_bank(15'h2012, 5, 4, 5, 4, 0), number);
    expect_value("ET of an empty range", sum_word_of(number, 0), sum_value(0));
    expect_value("missing ET of an empty range", sum_word_of(number, 2), sum_value(0));
    expect_value("HT of an empty range", sum_word_of(number, 1), sum_value(0));
    expect_value("missing HT of an empty range", sum_word_of(number, 3), sum_value(0));

    switch_to(sum_bank(15'h2013, 3, 63, 63, 63, 0), number);
    expect_value("ET up to ring 63", sum_word_of(number, 0), sum_value(ring_total(3, last)));
    expect_value("HT of ring 63 alone", sum_word_of(number, 1), sum_value(0));

    switch_to(sum_bank(15'h2014, 0, 0, 0, 63, 'hFFFF), number);
    expect_value("ET of ring 0", sum_word_of(number, 0), sum_value(1));
    expect_value("HT over the top threshold", sum_word_of(number, 1), sum_value(0));
    scenario_end(60);
  endtask

  // Jets of ET 40 and 39 under thresholds 40 and 39
  task automatic test_sum_ht_threshold();
    bit [31:0] number;
    clear_grid();
    put_tower(6, 10, 40);
    put_tower(14, 50, 39);
    scenario_start(sum_bank(15'h2020, 0, 63, 0, 63, 40));
    scenario_wait(20);
    number = latest();
    expect_value("jets", jet_count(), 2);
    expect_value("HT at threshold 40", sum_word_of(number, 1), sum_value(40));
    switch_to(sum_bank(15'h2021, 0, 63, 0, 63, 39), number);
    expect_value("HT at threshold 39", sum_word_of(number, 1), sum_value(79));
    expect_value("HT of the event before", sum_word_of(number - 1, 1), sum_value(40));
    switch_to(sum_bank(15'h2022, 0, 63, 7, 14, 39), number);
    expect_value("HT of the ring range 7 to 14", sum_word_of(number, 1), sum_value(39));
    scenario_end(40);
  endtask

  // Adjacent events under banks whose ranges differ
  task automatic test_sum_bank_switch();
    bit [31:0] number;
    int last = NUM_ROWS - 1;
    clear_grid();
    for (int r = 0; r < NUM_ROWS; r++) put_tower(r, (11 * r) % NUM_PHI, r + 1);
    put_tower(4, 30, 60);
    put_tower(18, 65, 50);
    scenario_start(sum_bank(15'h2030, 0, 9, 0, 9, 0));
    scenario_wait(20);
    switch_to(sum_bank(15'h2031, 10, last, 10, last, 0), number);
    expect_value("ET before the switch", sum_word_of(number - 1, 0),
                 sum_value(ring_total(0, 9) + 60));
    expect_value("ET after the switch", sum_word_of(number, 0),
                 sum_value(ring_total(10, last) + 50));
    if (sum_word_of(number - 1, 3) == sum_word_of(number, 3))
      fail("missing HT unchanged by the range switch");
    switch_to(sum_bank(15'h2032, 0, 9, 0, 9, 0), number);
    expect_value("ET after the switch back", sum_word_of(number, 0),
                 sum_value(ring_total(0, 9) + 60));
    scenario_end(40);
  endtask

  // SUM ACCURACY

  bit sum_directed = 0;
  int sum_pattern = 0;

  function automatic void accuracy_event_grid();
    if (sum_directed && $urandom_range(5) != 0) sum_directed_grid();
    else accuracy_random_grid();
  endfunction

  // Sum ranges and threshold of the event, and the frame's sum words
  function automatic void dump_sums(amu_event ev);
    $fdisplay(dump_file, "sums sum_eta %0d %0d ht_eta %0d %0d ht_thr %0d", ev.cfg.sum_first,
              ev.cfg.sum_last, ev.cfg.ht_first, ev.cfg.ht_last, ev.cfg.ht_thr);
    $fdisplay(dump_file, "sum_words %08h %08h %08h %08h", frame_slot(frame_words, OFM_SUM_SLOT0),
              frame_slot(frame_words, OFM_SUM_SLOT0 + 1),
              frame_slot(frame_words, OFM_SUM_SLOT0 + 2),
              frame_slot(frame_words, OFM_SUM_SLOT0 + 3));
  endfunction

  function automatic void clear_towers();
    foreach (grid[r, p]) grid[r][p] = {$urandom_range(127), 9'h0};
  endfunction

  function automatic void add_et(int eta, int phi, int et);
    grid[eta][(phi%NUM_PHI+NUM_PHI)%NUM_PHI][8:0] = 9'(et);
  endfunction

  // Missing vectors on and beside every bin edge, on the axes, small, cancelling and at full
  // scale. Tower angles fall on odd edges and equal neighbours on even ones.
  function automatic void sum_directed_grid();
    int kind = sum_pattern % 8;
    int step = sum_pattern / 8;
    int axes[4] = '{71, 17, 35, 53};
    int phi = step % NUM_PHI;
    int eta = $urandom_range(NUM_ROWS - 1);
    int value = $urandom_range(20, 300);
    int rows;
    sum_pattern++;
    clear_towers();
    case (kind)
      0: begin
        repeat ($urandom_range(1, 3)) add_et($urandom_range(NUM_ROWS - 1), phi, value);
      end
      1: begin
        if (step % 4 == 0) phi = axes[(step/4)%4];
        add_et(eta, phi, value);
        add_et(eta, phi + 1, value);
      end
      2: begin
        phi = $urandom_range(NUM_PHI - 1);
        add_et(eta, phi, value);
        if ($urandom_range(1)) add_et(eta, phi + 1, value + (($urandom_range(1) == 0) ? 1 : -1));
        else add_et(eta, phi + ($urandom_range(1) ? 1 : -1), $urandom_range(1, 2));
      end
      3: begin
        if ($urandom_range(2) == 0) begin
          add_et(eta, phi, value);
          add_et(eta, phi + NUM_PHI / 2, value);
        end else
          repeat ($urandom_range(1, 3))
            add_et($urandom_range(NUM_ROWS - 1), $urandom_range(NUM_PHI - 1), $urandom_range(1, 3));
      end
      4: begin
        rows = $urandom_range(2, NUM_ROWS);
        phi = $urandom_range(NUM_PHI - 1);
        for (int r = 0; r < rows; r++)
          for (int k = 0; k < NUM_PHI / 2; k++) add_et(r, phi + k, $urandom_range(150, 510));
      end
      5: add_et(eta, phi, value);
      6: begin
        add_et(eta, phi, value);
        add_et(eta, phi + WIN_HALF + 1, value);
      end
      default: begin
        if (step % 2 == 0) begin
          add_et(eta, phi, value);
          add_et(eta, phi + NUM_PHI / 2, value);
        end else
          for (int k = 0; k < NUM_PHI / 2; k += WIN_HALF + 1)
            for (int r = 0; r < NUM_ROWS; r += 2 * WIN_HALF + 1) add_et(r, phi + k, TWR_ET_SAT);
      end
    endcase
  endfunction

  // Full ranges and a low HT threshold in most banks, so that the directed events count
  function automatic amu_bank sum_accuracy_bank(bit pus_mode);
    amu_bank image = accuracy_bank(pus_mode);
    if ($urandom_range(3) != 0) begin
      image.set(reg_address("B_SUM_ETA"), {16'h0, 2'b00, 6'd63, 2'b00, 6'd0});
      image.set(reg_address("B_HT_ETA"), {16'h0, 2'b00, 6'd63, 2'b00, 6'd0});
      image.set(reg_address("B_HT_THR"), $urandom_range(0, 5));
    end
    return image;
  endfunction

  // Directed and random events under four banks, dumped for dv/scripts/accuracy.py
  task automatic test_sum_accuracy();
    string path;
    int slots = 160;
    int outcome;
    bit [31:0] number;

`ifdef AMU_BUILD_LARGE
    path = "build/test/top/large/sum_accuracy.dump";
`else
    path = "build/test/top/small/sum_accuracy.dump";
`endif
    void'($value$plusargs("dump=%s", path));
    void'($value$plusargs("slots=%d", slots));
    watchdog_cycles = 100000 + 4 * slots * SLOT_CYCLES * 2;
    dump_file = $fopen(path, "w");
    if (dump_file == 0) begin
      fail($sformatf("cannot write the dump %s", path));
      finish_test(0);
    end
    $fdisplay(dump_file, "accuracy rows %0d phi %0d top_n %0d", NUM_ROWS, NUM_PHI, TOP_N);

    accuracy_grid = 1;
    sum_directed = 1;
    bring_up(sum_accuracy_bank(1));
    fault_per_mille = 2;
    wait_slots(slots);
    for (int i = 0; i < 3; i++) begin
      fill_shadow(sum_accuracy_bank(i % 2), 0);
      number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
      commit(number);
      wait_commit_done(outcome);
      expect_value("outcome", outcome, OUTCOME_SWITCHED);
      wait_slots(slots);
    end

    $fdisplay(dump_file, "end_of_dump %0d", dumped_events);
    $fclose(dump_file);
    dump_file = 0;
    $display("accuracy dump %s, %0d events, %0d directed patterns", path, dumped_events,
             sum_pattern);
    finish_test(4 * slots);
  endtask

  // DISPATCH

  function automatic bit eg_sum_test(string name);
    case (name)
      "eg_plateau_wrap", "eg_plateau_ring", "eg_had_max", "eg_thresholds", "eg_et_bins", "eg_eta_edges",
          "eg_saturated_masked", "eg_bank_switch", "sum_saturated", "sum_overflow", "sum_ranges",
          "sum_ht_threshold", "sum_bank_switch", "sum_accuracy":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_eg_sum_test(string name);
    case (name)
      "eg_plateau_wrap": test_eg_plateau_wrap();
      "eg_plateau_ring": test_eg_plateau_ring();
      "eg_had_max": test_eg_had_max();
      "eg_thresholds": test_eg_thresholds();
      "eg_et_bins": test_eg_et_bins();
      "eg_eta_edges": test_eg_eta_edges();
      "eg_saturated_masked": test_eg_saturated_masked();
      "eg_bank_switch": test_eg_bank_switch();
      "sum_saturated": test_sum_saturated();
      "sum_overflow": test_sum_overflow();
      "sum_ranges": test_sum_ranges();
      "sum_ht_threshold": test_sum_ht_threshold();
      "sum_bank_switch": test_sum_bank_switch();
      "sum_accuracy": test_sum_accuracy();
      default: ;
    endcase
  endtask
