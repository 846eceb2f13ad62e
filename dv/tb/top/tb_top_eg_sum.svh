  // E/GAMMA AND SUM HELPERS

  // Thresholds, table and sum ranges of a random bank, at values the random grids reach
  function automatic void random_eg_sum(amu_bank bank);
    bank.set(reg_address("B_EG_SEED_THR"), ($urandom_range(7) == 0) ? $urandom : $urandom_range(0, 40));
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
    expect_value($sformatf("event 0x%08h e/γ %0d", number, index), eg_word_of(number, index), word);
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
    bring_up(image);
    wait_slots(22);
    expect_value("clusters", eg_count(latest()), 2);
    expect_eg(latest(), 0, candidate(14, 10, 1, 0, 0));
    expect_eg(latest(), 1, candidate(10, 3, 0, 0, 1));
    finish_test(20);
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
    bring_up(image);
    wait_slots(22);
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
    finish_test(30);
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
    bring_up(image);
    wait_slots(22);
    expect_value("clusters", eg_count(latest()), 4);
    expect_eg(latest(), 0, candidate(26, 9, 40, 0, 0));
    expect_eg(latest(), 1, candidate(25, 9, 10, 0, 1));
    expect_eg(latest(), 2, candidate(20, 4, 30, 0, 1));
    expect_eg(latest(), 3, candidate(20, 16, 20, 0, 1));
    finish_test(20);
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
    bring_up(image);
    wait_slots(22);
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
    finish_test(24);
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
    bring_up(image);
    wait_slots(22);
    expect_value("clusters", eg_count(latest()), 2);
    expect_eg(latest(), 0, candidate(83, last, 50, 0, 0));
    expect_eg(latest(), 1, candidate(55, 0, 20, 0, 1));
    finish_test(20);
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
    bring_up(image);
    wait_slots(22);
    expect_value("clusters", eg_count(latest()), 1);
    expect_eg(latest(), 0, candidate(16'hFFFF, 8, 11, 1, 1));
    expect_value("saturation flag", last_header0[61], 1);
    finish_test(20);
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
    bring_up(first);
    wait_slots(20);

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
    finish_test(30);
  endtask

  // DISPATCH

  function automatic bit eg_sum_test(string name);
    case (name)
      "eg_plateau_wrap", "eg_had_max", "eg_thresholds", "eg_et_bins", "eg_eta_edges",
          "eg_saturated_masked", "eg_bank_switch":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_eg_sum_test(string name);
    case (name)
      "eg_plateau_wrap": test_eg_plateau_wrap();
      "eg_had_max": test_eg_had_max();
      "eg_thresholds": test_eg_thresholds();
      "eg_et_bins": test_eg_et_bins();
      "eg_eta_edges": test_eg_eta_edges();
      "eg_saturated_masked": test_eg_saturated_masked();
      "eg_bank_switch": test_eg_bank_switch();
      default: ;
    endcase
  endtask
