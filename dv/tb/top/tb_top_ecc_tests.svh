  // TABLE CODE

  localparam bit [31:0] ECC_CTRL_FAST = 32'h0000_0101;  // scrubbing, one read a cycle
  localparam bit [31:0] ECC_CTRL_OFF = 32'h0000_0100;
  localparam integer ECC_SETTLE_LIMIT = 8;              // cycles a RAM write may trail its take

  int ecc_mismatch[longint];
  ecc_word_t ecc_last_expected[longint];
  int ecc_writebacks = 0;

  // Words of a group in both banks, as the scrubber sweeps them
  function automatic int ecc_sweep_words(int group);
    case (group)
      0: return 2 * (1 << $clog2(NUM_ROWS));
      1: return 2 * NUM_ROWS;
      default: return 2 * ECC_ISO_WORDS;
    endcase
  endfunction

  // Stored bit n of a granule, its data bits first and then its check field
  function automatic int ecc_bit_of(int group, int granule, int n);
    int k = ecc_granule_bits(group, granule);
    int field = ecc_data_bits(group);
    if (n < k) return 64 * granule + n;
    for (int i = 0; i < granule; i++) field += ecc_hamming_bits(ecc_granule_bits(group, i)) + 1;
    return field + n - k;
  endfunction

  function automatic int ecc_granule_width(int group, int granule);
    int k = ecc_granule_bits(group, granule);
    return k + ecc_hamming_bits(k) + 1;
  endfunction

  function automatic ecc_word_t ecc_stored(int group, bit bank_index, int word);
    return ecc_word_t'(ecc_peek(group, bank_index, word));
  endfunction

  // BACKDOOR
  // Every flip goes to the RAM and to the model

  task automatic ecc_place(int group, bit bank_index, int word, int index);
    ecc_flip(group, bank_index, word, index);
    model.ecc_flip(group, bank_index, word, index);
  endtask

  task automatic ecc_place_single(int group, bit bank_index, int word);
    int granule = $urandom_range(ecc_granule_count(group) - 1);
    ecc_place(group, bank_index, word,
              ecc_bit_of(group, granule, $urandom_range(ecc_granule_width(group, granule) - 1)));
  endtask

  task automatic ecc_place_double(int group, bit bank_index, int word);
    int granule = $urandom_range(ecc_granule_count(group) - 1);
    int width = ecc_granule_width(group, granule);
    int first = $urandom_range(width - 1);
    int second = (first + $urandom_range(1, width - 1)) % width;
    ecc_place(group, bank_index, word, ecc_bit_of(group, granule, first));
    ecc_place(group, bank_index, word, ecc_bit_of(group, granule, second));
  endtask

  function automatic bit ecc_scrub_allowed();
    return model.ecc_scrubbing() || model.ecc_now - model.ecc_scrub_off_at < ECC_WRITEBACK_WAIT;
  endfunction

  // A corrected word whose RAM holds its clean codeword has been written back
  function automatic bit ecc_catch_writeback(int group, bit bank_index, int word);
    if (model.ecc_state(group, bank_index, word) != 1 || !ecc_scrub_allowed()) return 0;
    if (ecc_stored(group, bank_index, word) !=
        ecc_encode(group, model.ecc_ram_data(group, bank_index, word)))
      return 0;
    model.ecc_written_back(group, bank_index, word);
    if (model.verbose)
      $display("bench: cycle %0d group %0d bank %0d word %0d written back", cycle, group,
               bank_index, word);
    ecc_writebacks++;
    return 1;
  endfunction

  // The write-back of a word can come just before a unit takes a queued
  // write into it, and the take then drops the flip in the model
  function automatic void ecc_before_take();
    int group;
    int word;
    longint offset = model.ecc_next_take();
    if (!rst_n || offset < 0) return;
    word = ecc_word_of(int'(offset), group);
    if (word >= 0) void'(ecc_catch_writeback(group, !model.active, word));
  endfunction

  // The RAM of every word the model tracks must hold the model's codeword,
  // except that the scrubber may write a corrected word back
  function automatic void ecc_watch();
    int group;
    bit b;
    int word;
    ecc_word_t stored;
    ecc_word_t clean;
    bit scrub_allowed;
    ecc_word_t expected;
    if (!rst_n || !model.sweep_done) return;

    // queued writes leave words in flux, so only write-backs are looked for
    if (model.table_writes_pending != 0) begin
      foreach (model.ecc_watched[key]) begin
        model.ecc_unkey(key, group, b, word);
        if (ecc_catch_writeback(group, b, word)) ecc_mismatch[key] = 0;
      end
      return;
    end

    scrub_allowed = ecc_scrub_allowed();
    foreach (model.ecc_watched[key]) begin
      model.ecc_unkey(key, group, b, word);
      stored = ecc_stored(group, b, word);
      expected = model.ecc_expected_stored(group, b, word);
      // a field write reaches the RAM a few cycles after its take
      if (stored == expected || !ecc_last_expected.exists(key) || ecc_last_expected[key] != expected)
      begin
        ecc_last_expected[key] = expected;
        ecc_mismatch[key] = 0;
        continue;
      end
      clean = ecc_encode(group, ecc_data_of(model.bank[b], group, word));
      if (stored == clean && scrub_allowed && model.ecc_state(group, b, word) == 1) begin
        model.ecc_written_back(group, b, word);
        if (model.verbose)
          $display("bench: cycle %0d group %0d bank %0d word %0d written back", cycle, group, b, word);
        ecc_mismatch[key] = 0;
        ecc_writebacks++;
        continue;
      end
      if (!ecc_mismatch.exists(key)) ecc_mismatch[key] = 0;
      ecc_mismatch[key]++;
      if (ecc_mismatch[key] == ECC_SETTLE_LIMIT)
        fail($sformatf("group %0d bank %0d word %0d stores 0x%0h, expected 0x%0h", group, b,
                       word, stored, expected));
    end
  endfunction

  always @(negedge clk) ecc_watch();

  // REGISTER HELPERS

  function automatic string ecc_count_name(string kind, int group);
    return $sformatf("ECC_%s_%0d", kind, group);
  endfunction

  // The count must lie between the reads the model has placed before the
  // read and those it may place until the answer
  task automatic check_uncorrectable(int group, output bit [31:0] data);
    longint low;
    longint high;
    longint ignored;
    model.ecc_uncorrectable_range(group, low, ignored);
    read_reg(ecc_count_name("UNCORRECTABLE", group), data);
    model.ecc_uncorrectable_range(group, ignored, high);
    if (data < low || data > high)
      fail($sformatf("ECC_UNCORRECTABLE(%0d) 0x%0h, expected 0x%0h to 0x%0h", group, data, low,
                     high));
  endtask

  task automatic expect_reg(string name, bit [31:0] expected);
    bit [31:0] data;
    read_reg(name, data);
    expect_value(name, data, expected);
  endtask

  task automatic ecc_clear_status();
    write_reg("ECC_STATUS", 32'hFF);
    write_reg("ECC_ERROR_ADDR", 32'h8000_0000);
  endtask

  task automatic wait_written_back(int group, bit bank_index, int word, int limit);
    longint start = cycle;
    while (model.ecc_state(group, bank_index, word) != 0 && cycle - start < limit)
      @(posedge clk);
    if (model.ecc_state(group, bank_index, word) != 0)
      fail($sformatf("group %0d bank %0d word %0d not written back within %0d cycles", group,
                     bank_index, word, limit));
  endtask

  // A sweep of the group at one read a cycle, with room for the cycles in
  // which the pipeline and the bus hold its RAMs. A new period applies from
  // the next scrub read, which can still be a reset period away.
  function automatic int ecc_sweep_limit(int group, int period = 1);
    return 2 * ecc_sweep_words(group) * period + 4 * SLOT_CYCLES + 200 + ECC_PERIOD_RESET;
  endfunction

  // Shadow words rewritten field by field with the values given
  task automatic ecc_rewrite(amu_bank values, int group, int word);
    int unsigned offsets[$];
    bit [1:0] resp;
    ecc_offsets(group, word, offsets);
    foreach (offsets[i]) begin
      axil_write(reg_address("BANK_SHADOW") + offsets[i], values.get(offsets[i]), resp);
      if (resp != RESP_OKAY) fail($sformatf("rewrite of 0x%04h refused", offsets[i]));
    end
  endtask

  // Events move to the other bank, and the words of the bank that held the
  // errors are written again once it has drained
  task automatic ecc_repair_active(int groups[$], int words[$]);
    amu_bank intended = model.bank[model.active].copy();
    amu_bank image = intended.copy();
    bit [31:0] data;
    image.set(reg_address("B_CONFIG_ID"), image.get(reg_address("B_CONFIG_ID")) ^ 15'h4000);
    suite_commit(image);
    wait_shadow_writable();
    foreach (groups[i]) ecc_rewrite(intended, groups[i], words[i]);
    read_reg("ID", data);
  endtask

  // Scenario end state: no flip left, scrubbing as after reset, status clear
  task automatic ecc_scenario_end(int min_frames);
    int group;
    bit b;
    int word;
    longint keys[$];
    write_reg("ECC_CTRL", ECC_CTRL_FAST);
    foreach (model.ecc_flipped[key]) keys.push_back(key);
    foreach (keys[i]) begin
      model.ecc_unkey(keys[i], group, b, word);
      if (model.ecc_state(group, b, word) == 2)
        fail($sformatf("group %0d bank %0d word %0d left uncorrectable", group, b, word));
      else wait_written_back(group, b, word, ecc_sweep_limit(group));
    end
    write_reg("ECC_CTRL", ECC_CTRL_RESET);
    ecc_clear_status();
    model.ecc_watched.delete();
    scenario_end(min_frames);
  endtask

  // TESTS

  // One flip in the active bank of each group, under random towers
  task automatic test_ecc_single();
    bit [31:0] data;
    fixed_grid = 0;
    scenario_start(random_bank());
    write_reg("ECC_CTRL", ECC_CTRL_FAST);
    ecc_clear_status();
    scenario_wait(22);
    for (int group = 0; group < ECC_GROUPS; group++) begin
      int word = $urandom_range(ecc_event_words(group) - 1);
      ecc_place_single(group, model.active, word);
      wait_written_back(group, model.active, word, ecc_sweep_limit(group));
      wait_slots(2);
      read_reg(ecc_count_name("CORRECTED", group), data);
      read_reg("ECC_STATUS", data);
      expect_value($sformatf("corrected bit of group %0d", group), data[2*group], 1);
      expect_value($sformatf("uncorrectable bit of group %0d", group), data[2*group+1], 0);
      read_reg("ECC_ERROR_ADDR", data);
      expect_value("ECC_ERROR_ADDR valid", data[31], 0);
    end
    if (ecc_writebacks < ECC_GROUPS) fail("write-backs not seen");
    ecc_scenario_end(20);
  endtask

  // A double error in the active CAL word of a ring that holds a masked
  // tower at raw 511: the ring reads as zero and nothing saturates
  task automatic test_ecc_cal_double();
    amu_bank image = identity_bank(15'h0E20, 1, 0);
    int ring = 8;
    bit [31:0] data;
    int groups[$];
    int words[$];
    image.set(reg_address("B_TOWER_MASK", ring, 0), 32'h0000_0800);
    clear_grid();
    grid[ring][11][8:0] = 511;
    grid[ring][20][8:0] = 40;
    grid[ring+3][40][8:0] = 30;
    scenario_start(image);
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    ecc_clear_status();
    scenario_wait(22);
    expect_value("jets before", jet_count(), 2);
    ecc_place_double(0, model.active, ring);
    wait_slots(8);
    expect_value("configuration error flag", last_header1[0][HDR1_CFGERR_BIT], 1);
    expect_value("saturation flag", last_header0[61], 0);
    expect_value("jets with the ring masked", jet_count(), 1);
    check_uncorrectable(0, data);
    read_reg("ECC_STATUS", data);
    expect_value("uncorrectable bit of CAL", data[1], 1);
    read_reg("ECC_ERROR_ADDR", data);
    expect_value("ECC_ERROR_ADDR", data, {1'b1, 4'h0, 3'd0, 3'h0, model.active, 4'h0, 16'(ring)});
    groups.push_back(0);
    words.push_back(ring);
    ecc_repair_active(groups, words);
    ecc_scenario_end(20);
  endtask

  // Double errors in the active JCAL, EG_ISO and TAU_ISO tables in turn
  task automatic test_ecc_double_tables();
    int groups[$];
    int words[$];
    bit [31:0] data;
    fixed_grid = 0;
    scenario_start(random_bank());
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    ecc_clear_status();
    scenario_wait(22);
    for (int group = 1; group < ECC_GROUPS; group++) begin
      int word = $urandom_range(ecc_event_words(group) - 1);
      ecc_place_double(group, model.active, word);
      groups.push_back(group);
      words.push_back(word);
      wait_slots(8);
      expect_value($sformatf("configuration error flag, group %0d", group),
                   last_header1[OFM_LINKS-1][HDR1_CFGERR_BIT], 1);
      check_uncorrectable(group, data);
      read_reg("ECC_STATUS", data);
      expect_value($sformatf("uncorrectable bit of group %0d", group), data[2*group+1], 1);
    end
    read_reg("ECC_ERROR_ADDR", data);
    expect_value("ECC_ERROR_ADDR group", data[26:24], 1);
    ecc_repair_active(groups, words);
    wait_slots(4);
    expect_value("flag after the repair", last_header1[0][HDR1_CFGERR_BIT], 0);
    ecc_scenario_end(20);
  endtask

  // Host and JTAG reads of a corrected and of an uncorrectable shadow word
  task automatic test_ecc_host_reads();
    amu_bank shadow;
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] corrected_address;
    bit [15:0] failing_address;
    int ring = $urandom_range(NUM_ROWS - 1);
    int jet_ring = $urandom_range(NUM_ROWS - 1);
    scenario_start(identity_bank(15'h0E30, 1, 0));
    jtag_after_reset();
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    ecc_clear_status();
    wait_shadow_writable();
    shadow = model.bank[!model.active].copy();
    corrected_address = reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", ring, 7);
    failing_address = reg_address("BANK_SHADOW") + reg_address("B_JCAL_SEG1", jet_ring, 2);
    ecc_place_single(0, !model.active, ring);
    ecc_place_double(1, !model.active, jet_ring);

    axil_read(corrected_address, data, resp);
    expect_value("host read of a corrected word", resp, RESP_OKAY);
    jtag_read(corrected_address, data, status);
    expect_value("JTAG read of a corrected word", status, DBG_ST_DONE);
    axil_read(failing_address, data, resp);
    expect_value("host read of an uncorrectable word", resp, RESP_SLVERR);
    expect_value("host read data", data, 0);
    jtag_read(failing_address, data, status);
    expect_value("JTAG read of an uncorrectable word", status, DBG_ST_FAILED);
    axil_read(active_word(failing_address), data, resp);
    expect_value("active view of the clean bank", resp, RESP_OKAY);

    check_uncorrectable(1, data);
    read_reg("ECC_STATUS", data);
    expect_value("ECC_STATUS", data[3:0], 4'b1001);
    expect_reg("ECC_ERROR_ADDR",
               {1'b1, 4'h0, 3'd1, 3'h0, !model.active, 4'h0, 16'(jet_ring)});
    write_reg("ECC_ERROR_ADDR", 32'h0000_0001);
    read_reg("ECC_ERROR_ADDR", data);
    expect_value("ECC_ERROR_ADDR after writing 0 to bit 31", data[31], 1);
    write_reg("ECC_ERROR_ADDR", 32'h8000_0000);
    expect_reg("ECC_ERROR_ADDR", 0);
    write_reg("ECC_STATUS", 32'h0000_0008);
    read_reg("ECC_STATUS", data);
    expect_value("ECC_STATUS after clearing bit 3", data[3:0], 4'b0001);

    ecc_rewrite(shadow, 1, jet_ring);
    ecc_rewrite(shadow, 0, ring);
    axil_read(failing_address, data, resp);
    expect_value("host read after the rewrite", resp, RESP_OKAY);
    ecc_scenario_end(20);
  endtask

  // A commit over one flip is taken, and over two in a granule refused
  task automatic test_ecc_commit();
    amu_bank image;
    amu_bank intended;
    bit [31:0] data;
    bit [31:0] refused;
    int outcome;
    int group = $urandom_range(ECC_GROUPS - 1);
    int word = $urandom_range(ecc_event_words(group) - 1);
    fixed_grid = 0;
    scenario_start(random_bank());
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    ecc_clear_status();

    image = next_image(2);
    fill_shadow(image, 0);
    ecc_place_single(group, !model.active, word);
    commit(number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4)));
    wait_commit_done(outcome);
    expect_value("outcome over a corrected word", outcome, OUTCOME_SWITCHED);
    wait_slots(4);

    read_reg("REFUSED_UNCORRECTABLE", refused);
    image = next_image(2);
    fill_shadow(image, 0);
    intended = model.bank[!model.active].copy();
    ecc_place_double(group, !model.active, word);
    commit(number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4)));
    wait_commit_done(outcome);
    expect_value("outcome over an uncorrectable word", outcome, OUTCOME_UNCORRECTABLE);
    expect_reg("REFUSED_UNCORRECTABLE", refused + 1);
    read_reg("COMPUTED_CRC", data);
    check_uncorrectable(group, data);

    ecc_rewrite(intended, group, word);
    read_reg("ID", data);
    commit(number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4)));
    wait_commit_done(outcome);
    expect_value("outcome after the rewrite", outcome, OUTCOME_SWITCHED);
    ecc_scenario_end(20);
  endtask

  // Field writes into an uncorrectable CAL and JCAL word merge into zero,
  // and into a corrected word keep the other fields
  task automatic test_ecc_field_write();
    amu_bank shadow;
    bit [31:0] data;
    bit [1:0] resp;
    int ring = $urandom_range(NUM_ROWS - 1);
    int unsigned offsets[$];
    scenario_start(identity_bank(15'h0E40, 1, 0));
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    ecc_clear_status();
    wait_shadow_writable();
    shadow = next_image(0);
    random_ring(shadow, ring);
    fill_shadow(shadow, 0);

    for (int group = 0; group < 2; group++) begin
      bit [15:0] field = (group == 0) ? reg_address("B_CAL_SEG", ring, 3)
                                      : reg_address("B_JCAL_SEG1", ring, 5);
      ecc_place_double(group, !model.active, ring);
      axil_write(reg_address("BANK_SHADOW") + field, 32'h0000_1234, resp);
      expect_value("field write into an uncorrectable word", resp, RESP_OKAY);
      ecc_offsets(group, ring, offsets);
      foreach (offsets[i]) begin
        axil_read(reg_address("BANK_SHADOW") + offsets[i], data, resp);
        expect_value("read after the merge", resp, RESP_OKAY);
        expect_value($sformatf("offset 0x%04h after the merge", offsets[i]), data,
                     (offsets[i] == field) ? 32'h0000_1234 : 0);
      end
    end

    ecc_rewrite(shadow, 0, ring);
    ecc_place_single(0, !model.active, ring);
    axil_write(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", ring, 1), 32'h0000_5678,
               resp);
    ecc_offsets(0, ring, offsets);
    foreach (offsets[i]) axil_read(reg_address("BANK_SHADOW") + offsets[i], data, resp);
    ecc_rewrite(shadow, 0, ring);
    ecc_rewrite(shadow, 1, ring);
    read_reg("ID", data);
    ecc_scenario_end(20);
  endtask

  // Two uncorrectable ISO words of one η bin meet in one read cycle
  task automatic test_ecc_iso_pair();
    bit [31:0] count_before;
    bit [31:0] count_after;
    int groups[$];
    int words[$];
    int bin = $urandom_range(EG_ETA_BINS - 1);
    int first = $urandom_range(EG_ET_BINS - 1);
    int second = (first + $urandom_range(1, EG_ET_BINS - 1)) % EG_ET_BINS;
    int frames_before;
    fixed_grid = 0;
    scenario_start(random_bank());
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    ecc_clear_status();
    scenario_wait(22);
    ecc_place_double(2, model.active, 16 * bin + first);
    ecc_place_double(2, model.active, 16 * bin + second);
    wait_slots(4);
    check_uncorrectable(2, count_before);
    frames_before = frames_checked;
    wait_slots(12);
    check_uncorrectable(2, count_after);
    if (count_after - count_before < 2 * EG_RINGS_PER_BIN * (frames_checked - frames_before - 2))
      fail($sformatf("ECC_UNCORRECTABLE(2) rose by %0d over %0d frames", count_after - count_before,
                     frames_checked - frames_before));
    groups.push_back(2);
    groups.push_back(2);
    words.push_back(16 * bin + first);
    words.push_back(16 * bin + second);
    ecc_repair_active(groups, words);
    ecc_scenario_end(20);
  endtask

  // Scrubbing off, on, and at a longer period
  task automatic test_ecc_scrub_ctrl();
    int word;
    scenario_start(identity_bank(15'h0E50, 1, 0));
    scenario_wait(22);
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    expect_reg("ECC_CTRL", ECC_CTRL_OFF);
    word = $urandom_range(ECC_ISO_WORDS - 1);
    ecc_place_single(3, !model.active, word);
    repeat (2 * ecc_sweep_limit(3)) @(posedge clk);
    if (model.ecc_state(3, !model.active, word) != 1) fail("written back with scrubbing off");
    write_reg("ECC_CTRL", 32'h0000_0401);
    expect_reg("ECC_CTRL", 32'h0000_0401);
    wait_written_back(3, !model.active, word, ecc_sweep_limit(3, 4));
    write_reg("ECC_CTRL", 32'hFF00_0000 | ECC_CTRL_FAST);
    expect_reg("ECC_CTRL", ECC_CTRL_FAST);
    word = $urandom_range(NUM_ROWS - 1);
    ecc_place_single(1, !model.active, word);
    wait_written_back(1, !model.active, word, ecc_sweep_limit(1));
    // a period of zero is taken as one
    write_reg("ECC_CTRL", 32'h0000_0001);
    word = $urandom_range(NUM_ROWS - 1);
    ecc_place_single(0, !model.active, word);
    wait_written_back(0, !model.active, word, ecc_sweep_limit(0));
    ecc_scenario_end(20);
  endtask

  // IRQ_STATUS bit 1 from an uncorrectable host read, with its enable
  task automatic test_ecc_irq();
    amu_bank shadow;
    bit [31:0] data;
    bit [1:0] resp;
    int word = $urandom_range(ECC_ISO_WORDS - 1);
    scenario_start(identity_bank(15'h0E60, 1, 0));
    scenario_wait(22);
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    axil_write(16'h102C, 0, resp);
    axil_write(16'h1028, 32'h3, resp);
    axil_read(16'h1028, data, resp);
    expect_value("IRQ_STATUS at start", data[1], 0);
    wait_shadow_writable();
    shadow = model.bank[!model.active].copy();
    ecc_place_double(2, !model.active, word);
    axil_read(reg_address("BANK_SHADOW") + reg_address("B_EG_ISO", word / 16, word % 16), data,
              resp);
    expect_value("read of the word", resp, RESP_SLVERR);
    repeat (4) @(posedge clk);
    axil_read(16'h1028, data, resp);
    expect_value("IRQ_STATUS bit 1", data[1], 1);
    expect_value("irq_o masked", irq, 0);
    axil_write(16'h102C, 32'h2, resp);
    repeat (2) @(posedge clk);
    expect_value("irq_o enabled", irq, 1);
    axil_write(16'h102C, 32'h1, resp);
    repeat (2) @(posedge clk);
    expect_value("irq_o with bit 0 enabled only", irq, 0);
    axil_write(16'h102C, 32'h2, resp);
    ecc_rewrite(shadow, 2, word);
    read_reg("ID", data);
    axil_write(16'h1028, 32'h2, resp);
    repeat (2) @(posedge clk);
    expect_value("irq_o after the clear", irq, 0);
    axil_read(16'h1028, data, resp);
    expect_value("IRQ_STATUS bit 1 after the clear", data[1], 0);
    axil_write(16'h102C, 0, resp);
    ecc_scenario_end(20);
  endtask

  // The new counters are copied by SNAPSHOT
  task automatic test_ecc_snapshot();
    amu_bank shadow;
    bit [31:0] data;
    bit [1:0] resp;
    int word = $urandom_range(ECC_ISO_WORDS - 1);
    bit [15:0] address;
    scenario_start(identity_bank(15'h0E70, 1, 0));
    scenario_wait(22);
    write_reg("ECC_CTRL", ECC_CTRL_OFF);
    wait_shadow_writable();
    shadow = model.bank[!model.active].copy();
    address = reg_address("BANK_SHADOW") + reg_address("B_TAU_ISO", word / 16, word % 16);
    ecc_place_double(3, !model.active, word);
    axil_read(address, data, resp);
    axil_read(address, data, resp);
    write_reg("SNAPSHOT", 1);
    axil_read(address, data, resp);
    for (int i = CNT_REFUSED_UNCORRECTABLE; i < NUM_COUNTERS; i++) begin
      read_reg(COUNTER_NAME[i], data, 0);
      read_reg(COUNTER_NAME[i], data, 1);
    end
    // reads that may or may not have counted before the copy widen the range
    read_reg("ECC_UNCORRECTABLE_3", data, 1);
    if (data < model.ecc_snapshot[CNT_ECC_UNCORRECTABLE0+6] ||
        data > model.ecc_snapshot_high[CNT_ECC_UNCORRECTABLE0+6])
      fail($sformatf("snapshot of ECC_UNCORRECTABLE(3) 0x%0h, expected 0x%0h to 0x%0h", data,
                     model.ecc_snapshot[CNT_ECC_UNCORRECTABLE0+6],
                     model.ecc_snapshot_high[CNT_ECC_UNCORRECTABLE0+6]));
    ecc_rewrite(shadow, 3, word);
    ecc_scenario_end(20);
  endtask

  // TRST in mid-scrub, then a JTAG read at once: the core keeps scrubbing
  task automatic test_ecc_trst_scrub();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    int word = $urandom_range(NUM_ROWS - 1);
    scenario_start(identity_bank(15'h0E80, 1, 0));
    scenario_wait(22);
    jtag_after_reset();
    write_reg("ECC_CTRL", ECC_CTRL_FAST);
    ecc_place_single(1, !model.active, word);
    repeat ($urandom_range(ecc_sweep_words(1))) @(posedge clk);
    jtag_trst_then_select();
    jtag_read(reg_address("BANK_SHADOW") + reg_address("B_JCAL_SEG0", word, 0), data, status);
    expect_value("JTAG read after TRST", status, DBG_ST_DONE);
    wait_written_back(1, !model.active, word, ecc_sweep_limit(1));
    read_reg(ecc_count_name("CORRECTED", 1), data);
    tms_reset_idcode();
    ecc_scenario_end(20);
  endtask

  // STANDALONE TESTS

  // Reset values, and no error from the clear or from traffic
  task automatic test_ecc_reset_clean();
    bit [31:0] data;
    bit [1:0] resp;
    all_links(1);
    reset_dut();
    wait_sweep();
    expect_reg("ECC_CTRL", ECC_CTRL_RESET);
    expect_reg("ECC_STATUS", 0);
    expect_reg("ECC_ERROR_ADDR", 0);
    for (int i = CNT_REFUSED_UNCORRECTABLE; i < NUM_COUNTERS; i++) expect_reg(COUNTER_NAME[i], 0);
    fill_shadow(random_bank());
    commit(tx_base);
    wait_armed();
    start_orbit();
    wait_slots(24);
    expect_reg("ECC_STATUS", 0);
    expect_reg("ECC_ERROR_ADDR", 0);
    for (int i = CNT_REFUSED_UNCORRECTABLE; i < NUM_COUNTERS; i++) expect_reg(COUNTER_NAME[i], 0);
    axil_read(16'h1028, data, resp);
    expect_value("IRQ_STATUS bit 1", data[1], 0);
    finish_test(20);
  endtask

  // A core reset while the scrubber may hold a write-back, and in mid-scrub
  // with a host access in the first cycle after it
  task automatic test_ecc_core_reset_scrub();
    bit [31:0] data;
    bit [1:0] resp;
    int word = $urandom_range(NUM_ROWS - 1);
    bring_up(random_bank());
    write_reg("ECC_CTRL", ECC_CTRL_FAST);
    wait_slots(4);
    ecc_place_single(0, model.active, word);
    repeat ($urandom_range(3 * ecc_sweep_words(0))) @(posedge clk);
    accept_per_mille = 0;
    rst_n <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    reset_release = cycle + 1;
    fork
      axil_read(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", word, 0), data, resp);
      begin
        bit [1:0] write_resp;
        axil_write(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", word, 1), 32'h0000_0C01,
                   write_resp);
      end
    join
    expect_value("CAL word after reset", data, 0);
    read_reg("ID", data);
    for (int b = 0; b < 2; b++)
      if (ecc_stored(0, b, word) != ecc_encode(0, ecc_data_of(model.bank[b], 0, word)))
        fail($sformatf("bank %0d CAL word %0d not cleared by the sweep", b, word));
    expect_reg("ECC_CTRL", ECC_CTRL_RESET);
    expect_reg("ECC_STATUS", 0);
    expect_reg("ECC_ERROR_ADDR", 0);
    for (int i = CNT_REFUSED_UNCORRECTABLE; i < NUM_COUNTERS; i++) expect_reg(COUNTER_NAME[i], 0);
    fill_shadow(identity_bank(15'h0E90, 1, 0));
    commit(tx_base + 32'(tx_slot) + 2);
    wait_armed();
    start_orbit();
    wait_slots(22);
    expect_reg("ECC_STATUS", 0);
    read_registers();
    finish_test(20);
  endtask

  // DISPATCH

  function automatic bit ecc_test(string name);
    case (name)
      "ecc_single", "ecc_cal_double", "ecc_double_tables", "ecc_host_reads", "ecc_commit",
          "ecc_field_write", "ecc_iso_pair", "ecc_scrub_ctrl", "ecc_irq", "ecc_snapshot",
          "ecc_trst_scrub", "ecc_reset_clean", "ecc_core_reset_scrub":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_ecc_test(string name);
    case (name)
      "ecc_single": test_ecc_single();
      "ecc_cal_double": test_ecc_cal_double();
      "ecc_double_tables": test_ecc_double_tables();
      "ecc_host_reads": test_ecc_host_reads();
      "ecc_commit": test_ecc_commit();
      "ecc_field_write": test_ecc_field_write();
      "ecc_iso_pair": test_ecc_iso_pair();
      "ecc_scrub_ctrl": test_ecc_scrub_ctrl();
      "ecc_irq": test_ecc_irq();
      "ecc_snapshot": test_ecc_snapshot();
      "ecc_trst_scrub": test_ecc_trst_scrub();
      "ecc_reset_clean": test_ecc_reset_clean();
      "ecc_core_reset_scrub": test_ecc_core_reset_scrub();
      default: ;
    endcase
  endtask
