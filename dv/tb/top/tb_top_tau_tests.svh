  // TAU HELPERS

  typedef struct {
    int et;
    int eta;
    int phi;
    bit sat;
    bit iso;
  } tau_expect_t;

  function automatic bit [15:0] tau_iso_offset(int b, int k);
    return reg_address("B_TAU_ISO", b, k);
  endfunction

  function automatic amu_bank tau_bank(bit [14:0] config_id, int seed_thr, int tau_thr,
                                       int had_min, int iso);
    amu_bank image = identity_bank(config_id, 1, 0);
    image.set(reg_address("B_TAU_SEED_THR"), seed_thr);
    image.set(reg_address("B_TAU_THR"), tau_thr);
    image.set(reg_address("B_TAU_HAD_MIN"), had_min);
    for (int b = 0; b < EG_ETA_BINS; b++)
      for (int k = 0; k < EG_ET_BINS; k++) image.set(tau_iso_offset(b, k), iso);
    return image;
  endfunction

  function automatic tau_expect_t tau(int et, int eta, int phi, bit iso = 1, bit sat = 0);
    tau_expect_t item;
    item.et = et;
    item.eta = eta;
    item.phi = phi;
    item.sat = sat;
    item.iso = iso;
    return item;
  endfunction

  // Higher ET, then lower η, then lower φ
  function automatic bit tau_before(tau_expect_t a, tau_expect_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.eta != b.eta) return a.eta < b.eta;
    return a.phi < b.phi;
  endfunction

  // Every τ slot of the event's frame against the expected candidates in list order
  function automatic void check_taus(bit [31:0] number, tau_expect_t found[$]);
    tau_expect_t sorted[$];
    bit [31:0] expected;
    bit [31:0] seen;
    int position;
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return;
    end
    foreach (found[i]) begin
      position = sorted.size();
      while (position > 0 && tau_before(found[i], sorted[position-1])) position--;
      sorted.insert(position, found[i]);
    end
    for (int i = 0; i < TOP_N; i++) begin
      expected = '0;
      if (i < sorted.size())
        expected = candidate(sorted[i].et, sorted[i].eta, sorted[i].phi, sorted[i].sat,
                             sorted[i].iso);
      seen = frame_slot(frame_of[number], OFM_TAU_SLOT0 + i);
      expect_value($sformatf("event 0x%08h τ %0d", number, i), seen, expected);
    end
  endfunction

  // The three towers of each strip: N (row η + 2) and S (row η − 2) from φ − 1,
  // E (column φ + 2) and W (column φ − 2) from η − 1
  function automatic void put_strips(int eta, int phi, int seed, int north[3], int south[3],
                                     int east[3], int west[3]);
    put_tower(eta, phi, seed);
    for (int i = 0; i < 3; i++) begin
      if (north[i] != 0) put_tower(eta + 2, phi - 1 + i, north[i]);
      if (south[i] != 0) put_tower(eta - 2, phi - 1 + i, south[i]);
      if (east[i] != 0) put_tower(eta - 1 + i, phi + 2, east[i]);
      if (west[i] != 0) put_tower(eta - 1 + i, phi - 2, west[i]);
    end
  endfunction

  // Bank CRC over the implemented words in ascending address, scalars to TAU_ISO
  function automatic bit [31:0] tau_spec_crc(amu_bank image);
    int unsigned order[$];
    bit [31:0] crc = 32'h0;
    for (int i = 0; i < 14; i++) order.push_back(4 * i);
    for (int i = 0; i < NUM_ROWS * 8; i++) order.push_back('h800 + 4 * i);
    for (int r = 0; r < NUM_ROWS; r++)
      for (int w = 0; w < 3; w++) order.push_back('h1000 + 4 * (4 * r + w));
    for (int i = 0; i < NUM_ROWS * 16; i++) order.push_back('h2000 + 4 * i);
    for (int i = 0; i < EG_ETA_BINS * 16; i++) order.push_back('h3000 + 4 * i);
    for (int i = 0; i < EG_ETA_BINS * 16; i++) order.push_back('h3800 + 4 * i);
    expect_value("bank CRC words", order.size(), CFG_CRC_WORDS);
    foreach (order[i]) crc = crc32_word(crc, {32'h0, image.get(order[i])}, 4);
    return crc;
  endfunction

  // TAU TESTS

  // Equal towers two columns apart and a hard tower with small maxima two
  // towers away, each inside a row and across the φ wrap
  task automatic test_tau_tie_wrap();
    tau_expect_t expected[$];
    int none[3] = '{0, 0, 0};
    int small_north[3] = '{0, 5, 0};
    int small_east[3] = '{0, 6, 0};
    clear_grid();
    put_tower(4, 20, 10);
    put_tower(4, 22, 10);
    put_tower(4, 71, 10);
    put_tower(4, 1, 10);
    put_strips(12, 40, 40, small_north, none, small_east, none);
    put_tower(10, 38, 3);
    put_strips(12, 71, 40, small_north, none, small_east, none);
    put_tower(10, 69, 3);
    scenario_start(tau_bank(15'h3000, 1, 0, 0, 100));
    scenario_wait(22);
    expected.push_back(tau(20, 4, 22));
    expected.push_back(tau(20, 4, 1));
    expected.push_back(tau(46, 12, 40));
    expected.push_back(tau(46, 12, 71));
    check_taus(latest(), expected);
    scenario_end(20);
  endtask

  // Each strip side the largest once, then four equal strips and two equal largest
  task automatic test_tau_strips();
    tau_expect_t expected[$];
    int none[3] = '{0, 0, 0};
    int n1[3] = '{4, 3, 2};
    int s1[3] = '{0, 7, 0};
    int e1[3] = '{0, 0, 5};
    int w1[3] = '{3, 0, 0};
    int n2[3] = '{0, 3, 0};
    int s2[3] = '{2, 5, 2};
    int e2[3] = '{0, 7, 0};
    int w2[3] = '{0, 0, 5};
    int n3[3] = '{0, 5, 0};
    int s3[3] = '{3, 0, 0};
    int e3[3] = '{3, 3, 3};
    int w3[3] = '{0, 7, 0};
    int n4[3] = '{7, 0, 0};
    int s4[3] = '{0, 0, 5};
    int e4[3] = '{0, 3, 0};
    int w4[3] = '{1, 4, 4};
    int six[3] = '{0, 6, 0};
    int eight[3] = '{0, 8, 0};
    int two[3] = '{0, 2, 0};
    clear_grid();
    put_strips(5, 6, 30, n1, s1, e1, w1);
    put_strips(5, 20, 30, n2, s2, e2, w2);
    put_strips(5, 34, 30, n3, s3, e3, w3);
    put_strips(5, 48, 30, n4, s4, e4, w4);
    put_strips(16, 10, 30, six, six, six, six);
    put_strips(16, 30, 30, eight, two, two, eight);
    scenario_start(tau_bank(15'h3001, 1, 0, 0, 100));
    scenario_wait(22);
    expected.push_back(tau(39, 5, 6));
    expected.push_back(tau(39, 5, 20));
    expected.push_back(tau(39, 5, 34));
    expected.push_back(tau(39, 5, 48));
    expected.push_back(tau(36, 16, 10));
    expected.push_back(tau(38, 16, 30));
    check_taus(latest(), expected);
    scenario_end(20);
  endtask

  // Seed hadronic codes one below TAU_HAD_MIN, at it and above; a refused
  // seed still keeps its neighbours from seeding
  task automatic test_tau_had_min();
    tau_expect_t expected[$];
    clear_grid();
    put_tower(6, 10, 30, 2);
    put_tower(6, 12, 10, 7);
    put_tower(6, 30, 30, 3);
    put_tower(6, 32, 10, 0);
    put_tower(6, 50, 25, 7);
    put_tower(16, 20, 20, 0);
    put_tower(16, 21, 5, 7);
    scenario_start(tau_bank(15'h3002, 1, 0, 3, 100));
    scenario_wait(22);
    expected.push_back(tau(40, 6, 30));
    expected.push_back(tau(25, 6, 50));
    check_taus(latest(), expected);
    scenario_end(20);
  endtask

  // Isolation at the limit and one fraction LSB above, ET bins 14 and 15,
  // an ET above bin 15 and a saturated seed
  task automatic test_tau_iso_bins();
    tau_expect_t expected[$];
    amu_bank image = tau_bank(15'h3003, 10, 0, 0, 0);
    image.set(tau_iso_offset(2, 1), 4);
    image.set(tau_iso_offset(4, 14), 4);
    image.set(tau_iso_offset(4, 15), 5);
    // one raw count of ring 12 is 257
    ring_slope(image, 12, 257);
    clear_grid();
    put_tower(9, 10, 20);
    put_tower(6, 13, 4);
    put_tower(9, 40, 20);
    put_tower(6, 43, 3);
    put_tower(12, 43, 1);
    put_tower(17, 4, 200);
    put_tower(17, 2, 39);
    put_tower(20, 7, 5);
    put_tower(17, 20, 200);
    put_tower(17, 18, 40);
    put_tower(20, 23, 5);
    put_tower(17, 36, 300);
    put_tower(19, 36, 100);
    put_tower(20, 39, 5);
    put_tower(17, 52, 511);
    put_tower(20, 55, 5);
    scenario_start(image);
    scenario_wait(22);
    expected.push_back(tau(20, 9, 10, 1));
    expected.push_back(tau(20, 9, 40, 0));
    expected.push_back(tau(239, 17, 4, 0));
    expected.push_back(tau(240, 17, 20, 1));
    expected.push_back(tau(400, 17, 36, 1));
    expected.push_back(tau('hFFFF, 17, 52, 1, 1));
    check_taus(latest(), expected);
    scenario_end(20);
  endtask

  // A masked tower above the seed inside the N strip, and seeds in rows 0, 1
  // and the last two rows with their strips and isolation in the padding
  task automatic test_tau_masked_edges();
    tau_expect_t expected[$];
    int last = NUM_ROWS - 1;
    amu_bank image = tau_bank(15'h3004, 10, 0, 0, 6);
    image.set(reg_address("B_TOWER_MASK", 12, 0), 32'h4000_0000);
    clear_grid();
    put_tower(10, 30, 30);
    put_tower(12, 30, 40);
    put_tower(8, 30, 8);
    put_tower(0, 10, 25);
    put_tower(2, 10, 6);
    put_tower(1, 8, 4);
    put_tower(3, 13, 2);
    put_tower(1, 40, 25);
    put_tower(0, 42, 5);
    put_tower(3, 40, 7);
    put_tower(4, 37, 2);
    put_tower(last, 20, 25);
    put_tower(last - 2, 20, 6);
    put_tower(last - 1, 22, 4);
    put_tower(last - 3, 17, 2);
    put_tower(last - 1, 55, 25);
    put_tower(last - 3, 55, 7);
    put_tower(last, 57, 5);
    put_tower(last - 4, 52, 2);
    scenario_start(image);
    scenario_wait(22);
    expected.push_back(tau(38, 10, 30, 1));
    expected.push_back(tau(31, 0, 10, 1));
    expected.push_back(tau(32, 1, 40, 0));
    expected.push_back(tau(31, last, 20, 1));
    expected.push_back(tau(32, last - 1, 55, 0));
    check_taus(latest(), expected);
    scenario_end(20);
  endtask

  // TOP_N + 3 single-tower τs, five of them tied across the end of the list
  task automatic test_tau_top_n();
    tau_expect_t expected[$];
    int count = TOP_N + 3;
    int rows[3] = '{3, 9, 15};
    int et;
    int place;
    clear_grid();
    for (int i = 0; i < count; i++) begin
      if (i < TOP_N - 3) et = 100 - 5 * i;
      else if (i <= TOP_N + 1) et = 30;
      else et = 10;
      // scattered so that the list order differs from the raster order
      place = (7 * i + 3) % 36;
      put_tower(rows[place%3], 6 * (place / 3), et);
      expected.push_back(tau(et, rows[place%3], 6 * (place / 3)));
    end
    scenario_start(tau_bank(15'h3005, 1, 0, 0, 0));
    scenario_wait(22);
    check_taus(latest(), expected);
    scenario_end(20);
  endtask

  // Raw 511 towers before the first commit: only the saturated seeds give τs
  task automatic test_tau_cleared_bank();
    tau_expect_t expected[$];
    bit [31:0] number;
    clear_grid();
    put_tower(8, 30, 511);
    put_tower(8, 33, 100);
    put_tower(16, 60, 511, 5);
    all_links(1);
    reset_dut();
    wait_sweep();
    start_orbit();
    wait_slots(22);
    number = latest();
    expected.push_back(tau('hFFFF, 8, 30, 1, 1));
    expected.push_back(tau('hFFFF, 16, 60, 1, 1));
    check_taus(number, expected);
    expect_value("config ID", header0_for(number)[58:44], 0);
    expect_value("bank", header0_for(number)[59], 0);
    expect_value("tower saturation", header0_for(number)[61], 1);
    // the hadronic code of the second seed vetoes its cluster
    expect_value("jets", jet_count(), 2);
    expect_jet(0, 'hFFFF, 8, 30, 1);
    expect_jet(1, 'hFFFF, 16, 60, 1);
    expect_value("clusters", eg_count(number), 1);
    expect_eg(number, 0, candidate('hFFFF, 8, 30, 1, 1));
    finish_test(20);
  endtask

  // Cases for the bank tests. Bank A (TAU_THR 30) lists the seeds of 40 and
  // 20 plus a strip of 15, bank B (TAU_SEED_THR 10, TAU_HAD_MIN 2) the seeds
  // of 20 and 12, with the isolation of the first over its table entry.
  function automatic void tau_bank_grid();
    clear_grid();
    put_tower(5, 10, 20, 2);
    put_tower(5, 12, 15);
    put_tower(8, 13, 3);
    put_tower(5, 40, 12, 3);
    put_tower(15, 30, 40, 0);
  endfunction

  function automatic amu_bank tau_bank_a();
    amu_bank image = tau_bank(15'h3010, 5, 30, 0, 0);
    for (int b = 0; b < EG_ETA_BINS; b++)
      for (int k = 0; k < EG_ET_BINS; k++) image.set(tau_iso_offset(b, k), 10 + b + k);
    return image;
  endfunction

  function automatic amu_bank tau_bank_b();
    amu_bank image = tau_bank(15'h3011, 10, 0, 2, 0);
    for (int b = 0; b < EG_ETA_BINS; b++)
      for (int k = 0; k < EG_ET_BINS; k++) image.set(tau_iso_offset(b, k), 40 + 16 * b + k);
    image.set(tau_iso_offset(1, 2), 2);
    return image;
  endfunction

  function automatic void expect_bank_a_taus(bit [31:0] number);
    tau_expect_t expected[$];
    expected.push_back(tau(40, 15, 30, 1));
    expected.push_back(tau(35, 5, 10, 1));
    check_taus(number, expected);
  endfunction

  function automatic void expect_bank_b_taus(bit [31:0] number);
    tau_expect_t expected[$];
    expected.push_back(tau(35, 5, 10, 0));
    expected.push_back(tau(12, 5, 40, 1));
    check_taus(number, expected);
  endfunction

  // Adjacent events under banks with other τ thresholds and tables, then
  // TAU_ISO and the τ scalars read in both views
  task automatic test_tau_bank_switch();
    bit [31:0] number;
    bit [31:0] data;
    bit [1:0] resp;
    bit [15:0] offset;
    int et_bins[3] = '{0, 2, 15};
    amu_bank first = tau_bank_a();
    amu_bank second = tau_bank_b();
    bit [14:0] config_before;
    tau_bank_grid();
    scenario_start(first);
    scenario_wait(20);
    // a suite commits no bank that differs from the active one in CONFIG_ID alone
    config_before = model.bank[model.active].get(reg_address("B_CONFIG_ID"));
    switch_to(second, number);
    expect_value("config before the switch", header0_for(number - 1)[58:44], config_before);
    expect_value("config after the switch", header0_for(number)[58:44], 15'h3011);
    expect_bank_a_taus(number - 1);
    expect_bank_b_taus(number);

    for (int b = 0; b < EG_ETA_BINS; b++)
      foreach (et_bins[i]) begin
        offset = tau_iso_offset(b, et_bins[i]);
        axil_read(reg_address("BANK_ACTIVE") + offset, data, resp);
        expect_value($sformatf("active TAU_ISO %0d %0d", b, et_bins[i]), data, second.get(offset));
        axil_read(reg_address("BANK_SHADOW") + offset, data, resp);
        expect_value($sformatf("shadow TAU_ISO %0d %0d", b, et_bins[i]), data, first.get(offset));
      end
    axil_read(reg_address("BANK_ACTIVE") + tau_iso_offset(1, 2), data, resp);
    expect_value("active TAU_ISO 1 2", data, 2);
    axil_read(reg_address("BANK_ACTIVE") + reg_address("B_TAU_THR"), data, resp);
    expect_value("active TAU_THR", data, 0);
    axil_read(reg_address("BANK_SHADOW") + reg_address("B_TAU_THR"), data, resp);
    expect_value("shadow TAU_THR", data, 30);
    axil_read(reg_address("BANK_ACTIVE") + reg_address("B_TAU_HAD_MIN"), data, resp);
    expect_value("active TAU_HAD_MIN", data, 2);
    axil_read(reg_address("BANK_SHADOW") + reg_address("B_TAU_SEED_THR"), data, resp);
    expect_value("shadow TAU_SEED_THR", data, 5);
    scenario_end(30);
  endtask

  // Writes to the τ table and a τ scalar of a locked shadow, a CRC that
  // differs from the shadow's only in the last TAU_ISO word, then the CRC of
  // the specification's word order
  task automatic test_tau_commit_crc();
    bit [31:0] number;
    bit [31:0] data;
    bit [1:0] resp;
    int outcome;
    bit [15:0] last_word = tau_iso_offset(EG_ETA_BINS - 1, EG_ET_BINS - 1);
    amu_bank second = tau_bank_b();
    amu_bank altered;
    tau_bank_grid();
    scenario_start(tau_bank_a());
    fill_shadow(second, 0);
    altered = second.copy();
    altered.set(last_word, second.get(last_word) + 1);
    write_reg("BANK_CRC", tau_spec_crc(altered));
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);

    axil_write(reg_address("BANK_SHADOW") + tau_iso_offset(0, 0), 32'h55, resp);
    expect_value("TAU_ISO write while checking", resp, RESP_SLVERR);
    axil_write(reg_address("BANK_SHADOW") + reg_address("B_TAU_THR"), 32'h77, resp);
    expect_value("TAU_THR write while checking", resp, RESP_SLVERR);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_CRC_MISMATCH);
    read_reg("COMPUTED_CRC", data);
    expect_value("computed CRC", data, tau_spec_crc(second));
    axil_read(reg_address("BANK_SHADOW") + tau_iso_offset(0, 0), data, resp);
    expect_value("TAU_ISO after the refused write", data, second.get(tau_iso_offset(0, 0)));
    axil_read(reg_address("BANK_SHADOW") + reg_address("B_TAU_THR"), data, resp);
    expect_value("TAU_THR after the refused write", data, 0);

    write_reg("BANK_CRC", tau_spec_crc(second));
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_bank_a_taus(number - 1);
    expect_bank_b_taus(number);
    scenario_end(30);
  endtask

  // DISPATCH

  function automatic bit tau_test(string name);
    case (name)
      "tau_tie_wrap", "tau_strips", "tau_had_min", "tau_iso_bins", "tau_masked_edges",
          "tau_top_n", "tau_cleared_bank", "tau_bank_switch", "tau_commit_crc":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_tau_test(string name);
    case (name)
      "tau_tie_wrap": test_tau_tie_wrap();
      "tau_strips": test_tau_strips();
      "tau_had_min": test_tau_had_min();
      "tau_iso_bins": test_tau_iso_bins();
      "tau_masked_edges": test_tau_masked_edges();
      "tau_top_n": test_tau_top_n();
      "tau_cleared_bank": test_tau_cleared_bank();
      "tau_bank_switch": test_tau_bank_switch();
      "tau_commit_crc": test_tau_commit_crc();
      default: ;
    endcase
  endtask
