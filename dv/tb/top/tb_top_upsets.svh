  // UPSETS UNDER TRAFFIC
  // With +upsets, test_reconfig places single flips at random times in every
  // table group and bank, and ends once every flipped word is clean again.

  localparam int UPSET_SCRUB_PERIOD = 16;
  localparam int UPSET_GAP = 1000;          // mean cycles between flips
  localparam int UPSET_WRITE_CLEAR = 32;    // cycles after a table write before a flip
  localparam int UPSET_TRIES = 16;

  bit upsets = 0;
  bit upsets_running = 0;
  int upset_gap = UPSET_GAP;
  int upset_flips[ECC_GROUPS];
  longint upset_latency[ECC_GROUPS];        // longest flip to clean
  longint upset_placed_at[longint];         // flips the design still holds
  bit upset_words[longint];                 // every word flipped
  longint upset_write_seen = -1;

  // One sweep of a group, both banks, if every scrub read and write-back
  // waits up to a slot for its RAM
  function automatic longint upset_sweep_cycles(int group);
    return longint'(ecc_sweep_words(group)) * (UPSET_SCRUB_PERIOD + SLOT_CYCLES) +
        4 * SLOT_CYCLES;
  endfunction

  // A field write reads, merges and writes its word after the take, so a
  // flip waits until the table writes have settled.
  always @(posedge clk) if (model.table_writes_pending != 0) upset_write_seen = cycle;

  // A word leaves the comparison of every cycle once its flip is gone. A host
  // rewrite streams field after field into a word, and the RAM trails the
  // model by one field all along, so the comparison would not settle.
  always @(negedge clk) begin
    int group;
    bit b;
    int word;
    longint keys[$];
    longint latency;
    if (upsets && rst_n) begin
      keys.delete();
      foreach (upset_placed_at[key]) keys.push_back(key);
      foreach (keys[i]) begin
        model.ecc_unkey(keys[i], group, b, word);
        if (model.ecc_state(group, b, word) != 0) continue;
        latency = cycle - upset_placed_at[keys[i]];
        if (latency > upset_latency[group]) upset_latency[group] = latency;
        if (latency > upset_sweep_cycles(group))
          fail($sformatf("group %0d bank %0d word %0d clean after %0d cycles, sweep bound %0d",
                         group, b, word, latency, upset_sweep_cycles(group)));
        upset_placed_at.delete(keys[i]);
        model.ecc_watched.delete(keys[i]);
      end
    end
  end

  // A flip goes only to a word that the model and the RAM agree is clean, so
  // no granule ever holds two.
  task automatic upset_place();
    int group;
    int b;
    int word;
    longint key;
    for (int i = 0; i < UPSET_TRIES; i++) begin
      group = $urandom_range(ECC_GROUPS - 1);
      b = $urandom_range(1);
      word = $urandom_range(ecc_sweep_words(group) / 2 - 1);
      key = model.ecc_key(group, b, word);
      if (upset_placed_at.exists(key) || model.ecc_state(group, b, word) != 0 ||
          ecc_stored(group, b, word) != model.ecc_expected_stored(group, b, word))
        continue;
      ecc_place(group, b, word, $urandom_range(ecc_stored_bits(group) - 1));
      upset_placed_at[key] = cycle;
      upset_words[key] = 1;
      upset_flips[group]++;
      return;
    end
  endtask

  task automatic upset_loop();
    while (upsets_running) begin
      repeat ($urandom_range(1, 2 * upset_gap - 1)) @(posedge clk);
      if (!upsets_running) break;
      while (cycle - upset_write_seen < UPSET_WRITE_CLEAR) @(posedge clk);
      if (upsets_running) upset_place();
    end
  endtask

  task automatic upsets_begin();
    upsets = $test$plusargs("upsets");
    if (!upsets) return;
    void'($value$plusargs("upset_gap=%d", upset_gap));
    foreach (upset_flips[g]) begin
      upset_flips[g] = 0;
      upset_latency[g] = 0;
    end
    for (int g = 0; g < ECC_GROUPS; g++)
      watchdog_cycles += upset_sweep_cycles(g);
    write_reg("ECC_CTRL", (UPSET_SCRUB_PERIOD << 8) | 1);
    upsets_running = 1;
    fork
      upset_loop();
    join_none
  endtask

  // After the last flip every group gets a whole sweep, and then every word
  // flipped must hold the code of its value.
  task automatic upsets_end();
    longint wait_cycles = 0;
    int group;
    bit b;
    int word;
    int dirty = 0;
    bit [31:0] data;
    if (!upsets) return;
    upsets_running = 0;
    for (int g = 0; g < ECC_GROUPS; g++)
      if (upset_sweep_cycles(g) > wait_cycles) wait_cycles = upset_sweep_cycles(g);
    repeat (wait_cycles) @(posedge clk);
    foreach (upset_words[key]) begin
      model.ecc_unkey(key, group, b, word);
      if (ecc_stored(group, b, word) ==
          ecc_encode(group, ecc_data_of(model.bank[b], group, word)) &&
          model.ecc_state(group, b, word) == 0)
        continue;
      dirty++;
      fail($sformatf("group %0d bank %0d word %0d not clean after the last sweep", group, b,
                     word));
    end
    for (int g = 0; g < ECC_GROUPS; g++) begin
      read_reg(ecc_count_name("CORRECTED", g), data);
      if (data > upset_flips[g])
        fail($sformatf("ECC_CORRECTED(%0d) %0d above the %0d flips", g, data, upset_flips[g]));
      $display("FIGURE upsets group=%0d flips=%0d writebacks=%0d longest=%0d bound=%0d", g,
               upset_flips[g], data, upset_latency[g], upset_sweep_cycles(g));
    end
    $display("FIGURE upsets words=%0d dirty=%0d period=%0d wait=%0d", upset_words.size(), dirty,
             UPSET_SCRUB_PERIOD, wait_cycles);
  endtask
