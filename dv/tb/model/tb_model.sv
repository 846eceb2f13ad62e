module tb_model;

  import amu_dpi_pkg::*;
  import amu_model_pkg::*;

  int errors = 0;

  task automatic expect_equal(string what, longint seen, longint expected);
    if (seen !== expected) begin
      $error("%s: expected %0d (0x%0h), seen %0d (0x%0h)", what, expected, expected, seen, seen);
      errors++;
    end
  endtask

  // Every segment out of reach, so that the highest segment is the one set
  function automatic amu_bank base_bank();
    amu_bank bank = new();
    for (int r = 0; r < NUM_ROWS; r++) begin
      for (int s = 0; s < CAL_SEGMENTS; s++) bank.set('h800 + 4 * (8 * r + s), 511);
      for (int s = 0; s < JCAL_SEGMENTS; s++) bank.set('h2000 + 4 * (16 * r + 2 * s), 'h1FFFF);
    end
    return bank;
  endfunction

  // Calibration of every ring with one segment from zero
  function automatic amu_bank_cfg flat_cfg(int tower_slope, int jet_slope);
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    for (int r = 0; r < NUM_ROWS; r++) begin
      bank.set('h800 + 4 * (8 * r), (tower_slope & 'hFFF) << 9);
      bank.set('h2000 + 4 * (16 * r), (jet_slope & 'hFFF) << 17);
    end
    bank.set('h0, 'h1234);
    cfg = new(bank);
    return cfg;
  endfunction

  function automatic amu_event blank_event(amu_bank_cfg cfg);
    amu_event ev = new();
    ev.cfg = cfg;
    ev.mask = '0;
    ev.errored = '0;
    for (int r = 0; r < NUM_ROWS; r++) for (int l = 0; l < NUM_LINKS; l++) ev.raw_rows[r][l] = 0;
    return ev;
  endfunction

  function automatic void put(amu_event ev, int eta, int phi, bit [15:0] tower);
    phi = (phi % NUM_PHI + NUM_PHI) % NUM_PHI;
    ev.raw_rows[eta][phi/2][16*(phi%2)+:16] = tower;
  endfunction

  function automatic int jets_in(amu_event ev);
    int n = 0;
    for (int i = 0; i < TOP_N; i++) if (ev.jet_words[i] != 0) n++;
    return n;
  endfunction

  // CALIBRATION
  task automatic test_calibration();
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    bank.set('h800 + 4 * (8 * 3 + 0), (0) | (256 << 9) | (0 << 21));
    bank.set('h800 + 4 * (8 * 3 + 1), (100) | (512 << 9) | (120 << 21));
    bank.set('h800 + 4 * (8 * 3 + 2), (50) | (1 << 9) | (1023 << 21));
    bank.set('h800 + 4 * (8 * 4 + 5), (20) | (300 << 9) | (2 << 21));
    cfg = new(bank);
    expect_equal("cal zero", calibrate_et(0, 3, cfg), 0);
    expect_equal("cal 511", calibrate_et(511, 3, cfg), 'h3FFFF);
    expect_equal("cal seg0", calibrate_et(10, 3, cfg), 2560);
    expect_equal("cal seg2 over seg1", calibrate_et(120, 3, cfg), 1023 * 256 + 70);
    expect_equal("cal below every bp", calibrate_et(19, 4, cfg), 0);
    expect_equal("cal seg5", calibrate_et(21, 4, cfg), 2 * 256 + 300);
    bank.set('h800 + 4 * (8 * 5), (0) | (4095 << 9) | (1023 << 21));
    cfg = new(bank);
    expect_equal("cal clamp", calibrate_et(510, 5, cfg), 'h3FFFF);
  endtask

  // 80 towers of 1 and a centre of 5 with slope 1.25
  task automatic test_slope_example();
    amu_bank_cfg cfg = flat_cfg(320, 1024);
    amu_event ev = blank_event(cfg);
    for (int e = 6; e <= 14; e++) for (int p = 30; p <= 38; p++) put(ev, e, p, 1);
    put(ev, 10, 34, 5);
    process_event(ev);
    expect_equal("slope example J", cfg.jcal_slope[10][0], 1024);
    expect_equal("slope example jets", jets_in(ev), 1);
    // 106.25 rounds to 106
    expect_equal("slope example ET", ev.jet_words[0][15:0], 106);
    expect_equal("slope example eta", ev.jet_words[0][21:16], 10);
    expect_equal("slope example phi", ev.jet_words[0][28:22], 34);
    // slope 1.5 gives 159.375 and rounds to 159
    cfg = flat_cfg(320, 1536);
    ev.cfg = cfg;
    process_event(ev);
    expect_equal("slope example 1.5", ev.jet_words[0][15:0], 159);
  endtask

  // PLATEAUS
  task automatic test_plateaus();
    amu_bank_cfg cfg = flat_cfg(256, 1024);
    amu_event ev;

    ev = blank_event(cfg);
    for (int p = 71; p <= 76; p++) put(ev, 10, p, 7);
    process_event(ev);
    expect_equal("six-tower plateau jets", jets_in(ev), 1);
    expect_equal("six-tower plateau phi", ev.jet_words[0][28:22], 4);
    // phi 71 lies outside the window of the seed at phi 4
    expect_equal("six-tower plateau ET", ev.jet_words[0][15:0], 35);

    ev = blank_event(cfg);
    for (int p = 70; p <= 73; p++) put(ev, 10, p, 9);
    process_event(ev);
    expect_equal("wrap plateau jets", jets_in(ev), 1);
    expect_equal("wrap plateau phi", ev.jet_words[0][28:22], 1);

    ev = blank_event(cfg);
    for (int p = 0; p < NUM_PHI; p++) put(ev, 5, p, 3);
    process_event(ev);
    expect_equal("ring plateau jets", jets_in(ev), 1);
    expect_equal("ring plateau phi", ev.jet_words[0][28:22], 71);
    expect_equal("ring plateau eta", ev.jet_words[0][21:16], 5);
    expect_equal("ring plateau ET", ev.jet_words[0][15:0], 27);

    // equal towers in a column: the lower row wins
    ev = blank_event(cfg);
    put(ev, 12, 40, 8);
    put(ev, 13, 40, 8);
    process_event(ev);
    expect_equal("column pair jets", jets_in(ev), 1);
    expect_equal("column pair eta", ev.jet_words[0][21:16], 13);
  endtask

  // SATURATION AND MASK
  task automatic test_saturation();
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    amu_event ev;
    for (int r = 0; r < NUM_ROWS; r++) begin
      bank.set('h800 + 4 * (8 * r), 256 << 9);
      bank.set('h2000 + 4 * (16 * r), 1024 << 17);
    end
    bank.set('h1000 + 4 * (4 * 8 + 0), 32'h0000_0400);  // ring 8, phi 10
    cfg = new(bank);
    ev = blank_event(cfg);
    put(ev, 8, 11, 511);
    put(ev, 8, 10, 511);
    process_event(ev);
    expect_equal("saturated seed jets", jets_in(ev), 1);
    expect_equal("saturated seed word", ev.jet_words[0], {2'b01, 7'd11, 6'd8, 16'hFFFF});
    expect_equal("saturated flag", ev.saturated, 1);

    ev = blank_event(cfg);
    put(ev, 8, 10, 511);
    process_event(ev);
    expect_equal("masked saturated tower", jets_in(ev) + ev.saturated, 0);
  endtask

  // PILE-UP AND ORDERING
  task automatic test_pileup_and_order();
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    amu_event ev;
    for (int r = 0; r < NUM_ROWS; r++) begin
      bank.set('h800 + 4 * (8 * r), 256 << 9);
      bank.set('h2000 + 4 * (16 * r), 1024 << 17);
    end
    bank.set('h4, 1);
    bank.set('h8, 5);
    cfg = new(bank);

    // strips: top 27, bottom 27, left 9, right 0; P = 36, J = 10 gives 0
    ev = blank_event(cfg);
    put(ev, 10, 20, 10);
    for (int p = 16; p <= 24; p++) for (int e = 3; e <= 5; e++) put(ev, e, p, 1);
    for (int p = 16; p <= 24; p++) for (int e = 15; e <= 17; e++) put(ev, e, p, 1);
    for (int e = 6; e <= 14; e++) put(ev, e, 13, 1);
    process_event(ev);
    expect_equal("subtracted to zero", jets_in(ev), 0);

    // J = 50, P = 9 + 0 + 27 = 36 with the largest strip 27 left out
    put(ev, 10, 20, 50);
    process_event(ev);
    expect_equal("pile-up jets", jets_in(ev), 1);
    expect_equal("pile-up ET", ev.jet_words[0][15:0], 14);

    // equal ET sorted by eta then phi, list truncated at TOP_N
    cfg.pus_mode = 0;
    cfg.jet_seed_thr = 0;
    ev = blank_event(cfg);
    for (int i = 0; i < TOP_N + 2; i++) put(ev, 40 % NUM_ROWS - (i % 2) * 10 + 0, 5 + 5 * i, 20);
    process_event(ev);
    expect_equal("full list", jets_in(ev), TOP_N);
    for (int i = 1; i < TOP_N; i++)
      if ({ev.jet_words[i-1][21:16], ev.jet_words[i-1][28:22]} >=
          {ev.jet_words[i][21:16], ev.jet_words[i][28:22]}) begin
        $error("list order at %0d: %08h then %08h", i, ev.jet_words[i-1], ev.jet_words[i]);
        errors++;
      end
  endtask

  // CRC AGAINST ZLIB
  // The model's CRC runs in SystemVerilog for the other benches, so it is
  // checked here against zlib word by word and over whole bank images.
  task automatic test_crc();
    bit [31:0] crc;
    bit [31:0] zlib_crc;
    bit [63:0] data;
    amu_bank bank;
    int unsigned order[$];
    int nbytes;

    expect_equal("crc check value", crc32_word(crc32_word(32'h0, 64'h3837_3635_3433_3231, 8),
                                               64'h39, 1), 32'hCBF4_3926);
    crc = 32'h0;
    zlib_crc = 32'h0;
    for (int i = 0; i < 2000; i++) begin
      data = {$urandom, $urandom};
      nbytes = (i % 3 == 0) ? 8 : (i % 3 == 1) ? 4 : $urandom_range(8);
      crc = crc32_word(crc, data, nbytes);
      zlib_crc = amu_dpi_crc32_word(zlib_crc, data, nbytes);
      if (crc !== zlib_crc) begin
        expect_equal($sformatf("crc word %0d of %0d bytes", i, nbytes), crc, zlib_crc);
        break;
      end
    end

    bank_crc_order(order);
    for (int image = 0; image < 4; image++) begin
      bank = new();
      foreach (order[i]) if ($urandom_range(3) == 0) bank.set(order[i], $urandom);
      amu_dpi_buffer_clear(1);
      foreach (order[i]) void'(amu_dpi_buffer_push_word(1, {32'h0, bank.get(order[i])}, 4));
      expect_equal("bank image crc", bank.crc(), amu_dpi_buffer_crc32(1));
    end
  endtask

  // FRAME LAYOUT AND CRC
  task automatic test_frame();
    amu_bank_cfg cfg = flat_cfg(256, 1024);
    amu_event ev = blank_event(cfg);
    bit [31:0] crc;
    ev.number = 32'hDEAD_BEEF;
    ev.bcid = 12'hABC;
    ev.bank = 1;
    ev.predicted = 1;
    ev.restart = 1;
    ev.mask = 36'h8_0000_0001;
    ev.errored = 36'h0_0000_0200;
    put(ev, 0, 0, 100);
    process_event(ev);
    expect_equal("hdr0 number", ev.frame[2][0][31:0], 32'hDEAD_BEEF);
    expect_equal("hdr0 bcid", ev.frame[2][0][43:32], 12'hABC);
    expect_equal("hdr0 config", ev.frame[3][0][58:44], 'h1234);
    expect_equal("hdr0 flags", ev.frame[0][0][63:59], 5'b11011);
    expect_equal("hdr1 masked", ev.frame[1][1][35:0], 36'h8_0000_0001);
    expect_equal("hdr1 errored link 9", ev.frame[1][1][44:36], 9'h1);
    expect_equal("hdr1 errored link 0", ev.frame[0][1][44:36], 9'h0);
    expect_equal("slot 0", ev.frame[0][2][31:0], ev.jet_words[0]);
    for (int k = 0; k < OFM_LINKS; k++) begin
      amu_dpi_buffer_clear(1);
      for (int w = 0; w < 2 + OFM_PAYLOAD_WORDS; w++)
        void'(amu_dpi_buffer_push_word(1, ev.frame[k][w], 8));
      crc = amu_dpi_buffer_crc32(1);
      expect_equal("frame crc", ev.frame[k][2+OFM_PAYLOAD_WORDS], {32'h0, crc});
    end

    // a saturated tower sets header bit 61 and CRC-word bit 32
    put(ev, 0, 0, 511);
    process_event(ev);
    expect_equal("tower saturation, header bit 61", ev.frame[1][0][61], 1);
    for (int k = 0; k < OFM_LINKS; k++)
      expect_equal("tower saturation, CRC-word bit 32", ev.frame[k][2+OFM_PAYLOAD_WORDS][63:32], 1);

    // an ET overflow alone sets bit 32 only, outside the CRC
    ev = blank_event(cfg);
    for (int r = 0; r < NUM_ROWS; r++) for (int p = 0; p < NUM_PHI; p++) put(ev, r, p, 510);
    cfg.sum_last = 63;
    process_event(ev);
    expect_equal("overflow, no saturated tower", ev.tower_saturated, 0);
    expect_equal("overflow bit of ET", ev.sum_words[0][24], 1);
    for (int k = 0; k < OFM_LINKS; k++) begin
      expect_equal("overflow, header bit 61", ev.frame[k][0][61], 0);
      expect_equal("overflow, CRC-word bits 63:32", ev.frame[k][2+OFM_PAYLOAD_WORDS][63:32], 1);
      amu_dpi_buffer_clear(1);
      for (int w = 0; w < 2 + OFM_PAYLOAD_WORDS; w++)
        void'(amu_dpi_buffer_push_word(1, ev.frame[k][w], 8));
      crc = amu_dpi_buffer_crc32(1);
      expect_equal("overflow, CRC over words 0 to 1 + P", ev.frame[k][2+OFM_PAYLOAD_WORDS][31:0],
                   crc);
    end
  endtask

  // LINK LAYER AND EVENT COUNT

  bit [31:0] link_word[NUM_LINKS];
  bit link_ctrl[NUM_LINKS];

  // One frame per link per slot, drives the model's history directly
  task automatic run_slots(amu_model model, ref longint cycle, input int slots, bit [31:0] first_number,
                           int bad_word1_link, int bad_word1_slot, int crc_link, int crc_slot,
                           input int solo_slots, ref bit [63:0] seen[$], ref bit [63:0] seen1[$]);
    longint start;
    bit [NUM_LINKS*LINK_W-1:0] data;
    bit [NUM_LINKS-1:0] ctrl;
    bit [31:0] crc[NUM_LINKS];
    int phase;
    int slot;
    bit [31:0] word;
    for (int c = 0; c < slots * SLOT_CYCLES; c++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        int position;
        // a frame may run on into the next slot
        slot = c / SLOT_CYCLES;
        phase = c % SLOT_CYCLES;
        position = phase - (LNK_WINDOW_RESET - (l % 17));
        if (position < 0 && slot > 0) begin
          slot--;
          position += SLOT_CYCLES;
        end
        ctrl[l] = 1;
        word = LNK_IDLE_WORD;
        if (slot < solo_slots && l != 0) position = -1;
        if (position == 0) word = {8'hFB, 12'h0, 12'((slot * SLOT_CROSSINGS) % ORBIT_CROSSINGS)};
        else if (position == 1) begin
          ctrl[l] = 0;
          word = first_number + slot;
          if (l == bad_word1_link && slot == bad_word1_slot) word = 32'h5555_0000;
        end else if (position >= 2 && position < NUM_ROWS + 2) begin
          ctrl[l] = 0;
          word = {16'h0, 16'(position)};
        end else if (position == NUM_ROWS + 2) begin
          ctrl[l] = 0;
          word = crc[l];
          if (l == crc_link && slot == crc_slot) word = ~word;
        end
        if (position == 0) crc[l] = 0;
        if (position >= 0 && position < NUM_ROWS + 2)
          crc[l] = amu_dpi_crc32_word(crc[l], {32'h0, word}, 4);
        data[l*LINK_W+:LINK_W] = word;
      end
      cycle++;
      model.sample_links(cycle, data, ctrl);
      model.tick(cycle);
      model.timing(cycle, 0, (c == 0 && !model.running), 0, 0);
      while (model.frames.size() > 0) begin
        amu_event ev = model.frames.pop_front();
        seen.push_back(ev.frame[0][0]);
        seen1.push_back(ev.frame[0][1]);
      end
    end
  endtask

  task automatic test_link_layer();
    amu_model model = new();
    longint cycle = 0;
    bit [63:0] seen[$];
    bit [63:0] seen1[$];
    bit [31:0] data;
    bit [31:0] care;
    model.sweep_done = 1;
    // marker in the first cycle, frames follow from slot 0
    model.timing(cycle, 1, 1, 0, 0);
    run_slots(model, cycle, 25, 1000, -1, -1, 5, 3, 0, seen, seen1);
    expect_equal("first event number", seen[0][31:0], 1000);
    expect_equal("first event restart", seen[0][63], 1);
    expect_equal("first event predicted", seen[0][60], 0);
    expect_equal("all locked", model.locked, {NUM_LINKS{1'b1}});
    // link 5 CRC error in slot 3: good count restarts, unmasked 16 frames later
    expect_equal("link 5 crc error flag", seen[3][62], 1);
    expect_equal("link 4 masked in frame 16", seen1[15][4], 1);
    expect_equal("link 4 unmasked from frame 17", seen1[16][4], 0);
    expect_equal("link 5 masked in frame 20", seen1[19][5], 1);
    expect_equal("link 5 unmasked from frame 21", seen1[20][5], 0);
    void'(model.host_read('h80C + 16 * 5, data, care));
    expect_equal("link 5 status", data[12:0], {5'd5, 1'b0, 5'd16, 2'b01});
    for (int i = 1; i < 24; i++) expect_equal("numbers", seen[i][31:0], 1000 + i);
  endtask

  task automatic test_count_reload();
    amu_model model = new();
    longint cycle = 0;
    bit [63:0] seen[$];
    bit [63:0] seen1[$];
    model.sweep_done = 1;
    model.timing(cycle, 1, 1, 0, 0);
    // one link votes 0x55550000 in slot 2 against the majority
    run_slots(model, cycle, 7, 77, 3, 2, -1, -1, 0, seen, seen1);
    expect_equal("outvoted link", seen[2][31:0], 79);
    expect_equal("outvoted link errored", seen[2][62], 1);
    expect_equal("outvoted link masked", seen1[2][3], 1);
    expect_equal("outvoted link stays locked", model.locked[3], 1);
    expect_equal("count after", seen[5][31:0], 82);

    // link 0 alone first, with a bad number: the count reloads in the third event
    model = new();
    cycle = 0;
    seen.delete();
    seen1.delete();
    model.sweep_done = 1;
    model.timing(cycle, 1, 1, 0, 0);
    run_slots(model, cycle, 6, 500, 0, 0, -1, -1, 1, seen, seen1);
    expect_equal("solo load", seen[0][31:0], 32'h5555_0000);
    expect_equal("solo next", seen[1][31:0], 32'h5555_0001);
    expect_equal("reloaded", seen[2][31:0], 502);
    expect_equal("reloaded no error", seen[2][62], 0);
    expect_equal("after reload", seen[4][31:0], 504);
  endtask

  // ORBIT MARKERS THAT MOVE THE PHASE

  localparam bit [31:0] UNIT_ROW = 32'h0001_0001;

  localparam integer WARM_SLOTS = LNK_RECOVER_FRAMES + 4;  // every link unmasked by then

  bit [32:0] tx_word[longint][NUM_LINKS];
  amu_event sent[$];

  function automatic int skew_of(int link);
    return link % (LNK_SKEW_MAX + 1);
  endfunction

  // Frames of one slot on every link, every tower at ET 1
  function automatic void send_slot(longint start, bit [31:0] number, int slot,
                                    int window = LNK_WINDOW_RESET);
    bit [31:0] word;
    bit [31:0] crc;
    longint sof;
    for (int l = 0; l < NUM_LINKS; l++) begin
      sof = start + window - skew_of(l);
      crc = 0;
      for (int w = 0; w < NUM_ROWS + 3; w++) begin
        if (w == 0) word = {LNK_SOF_CODE, 12'h0, 12'((slot * SLOT_CROSSINGS) % ORBIT_CROSSINGS)};
        else if (w == 1) word = number;
        else if (w < NUM_ROWS + 2) word = UNIT_ROW;
        else word = crc;
        if (w < NUM_ROWS + 2) crc = amu_dpi_crc32_word(crc, {32'h0, word}, 4);
        tx_word[sof+w][l] = {(w == 0), word};
      end
    end
  endfunction

  // Words after cycle m never leave, as a source that follows the new phase
  function automatic void clear_after(longint m);
    foreach (tx_word[c]) if (c > m) tx_word.delete(c);
  endfunction

  // Runs the model from cycle first to last with markers and a resync at the given cycles, and
  // a WINDOW write accepted in cycle write_cycle
  // senders idle and the sweep done, with WINDOW written when one is given
  task automatic start_links(amu_model model, int window = -1);
    sent.delete();
    tx_word.delete();
    model.sweep_done = 1;
    if (window >= 0) void'(model.host_write(0, 'h400, window, 4'hF));
  endtask

  task automatic run_cycles(amu_model model, longint first, longint last, longint markers[$],
                            longint resync = -1, longint write_cycle = -1, int write_value = 0);
    bit [NUM_LINKS*LINK_W-1:0] data;
    bit [NUM_LINKS-1:0] ctrl;
    for (longint c = first; c <= last; c++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        bit [32:0] word = {1'b1, LNK_IDLE_WORD};
        if (tx_word.exists(c)) word = tx_word[c][l];
        data[l*LINK_W+:LINK_W] = word[31:0];
        ctrl[l] = word[32];
      end
      model.sample_links(c, data, ctrl);
      model.tick(c);
      if (c == write_cycle) void'(model.host_write(c, 'h400, write_value, 4'hF));
      model.timing(c, 1, c inside {markers}, 0, c == resync);
      while (model.frames.size() > 0) sent.push_back(model.frames.pop_front());
    end
  endtask

  // Traffic from a marker in cycle 0, slots sent up to and including the one at or after last
  function automatic void send_slots(longint anchor, int first_slot, int slots,
                                     bit [31:0] first_number, int window = LNK_WINDOW_RESET);
    for (int k = 0; k < slots; k++)
      send_slot(anchor + 1 + k * SLOT_CYCLES, first_number + k, first_slot + k, window);
  endfunction

  function automatic amu_event sent_event(bit [31:0] number);
    foreach (sent[i]) if (sent[i].number == number) return sent[i];
    return null;
  endfunction

  // Rows of the frame whose latest allowed arrival is at or before the marker
  task automatic expect_rows(string what, amu_event ev, int kept);
    int wrong = 0;
    for (int r = 0; r < NUM_ROWS; r++)
      for (int l = 0; l < NUM_LINKS; l++)
        if (ev.raw_rows[r][l] != ((r < kept) ? UNIT_ROW : 32'h0)) wrong++;
    expect_equal({what, ", rows differing"}, wrong, 0);
  endtask

  // A marker at tag + 10 cuts the event, slot 0 of the new phase only uses up a number
  task automatic test_orbit_cut();
    amu_model model = new();
    amu_event ev;
    longint markers[$];
    longint m;
    longint last;
    int events_after;
    int trailers_after;
    bit [31:0] data;
    bit [31:0] care;
    bit [31:0] cut_number = 100 + WARM_SLOTS - 1;
    start_links(model);
    send_slots(0, 0, WARM_SLOTS, 100);
    markers.push_back(0);
    m = 1 + (WARM_SLOTS - 1) * SLOT_CYCLES + LNK_WINDOW_RESET + LNK_DLY + 10;
    run_cycles(model, 0, m - 1, markers);
    expect_equal("events before the marker", model.counter[CNT_EVENTS], WARM_SLOTS);

    // the source follows the marker with the next numbers
    clear_after(m);
    send_slots(m, 0, 10, cut_number + 1);
    markers.push_back(m);
    last = m + 6 * SLOT_CYCLES;
    run_cycles(model, m, last, markers);
    events_after = 0;
    trailers_after = 0;
    for (int k = 0; k < 10; k++)
      if (m + 1 + k * SLOT_CYCLES + LNK_WINDOW_RESET + NUM_ROWS + 3 <= last) trailers_after++;
    for (int k = 1; k < 10; k++)
      if (m + 1 + k * SLOT_CYCLES + LNK_WINDOW_RESET + LNK_DLY <= last) events_after++;

    ev = sent_event(cut_number);
    if (ev == null) begin
      $error("no frame of the cut event");
      errors++;
      return;
    end
    expect_equal("cut flag", ev.cut, 1);
    for (int k = 0; k < OFM_LINKS; k++) begin
      expect_equal("rows cut, header word 1 bit 45", ev.frame[k][1][45], 1);
      expect_equal("header word 1 bits 63:46", ev.frame[k][1][63:46], 0);
    end
    expect_equal("cut event, no link errored", ev.errored, 0);
    expect_equal("cut event, no link masked", ev.mask, 0);
    expect_rows("cut event", ev, int'(m - (ev.slot_start + LNK_WINDOW_RESET + 2)) + 1);

    expect_equal("no frame of slot 0", sent_event(cut_number + 1) == null, 1);
    ev = sent_event(cut_number + 2);
    if (ev == null) begin
      $error("no frame of slot 1");
      errors++;
      return;
    end
    expect_equal("slot 1 crossing ID", ev.bcid, SLOT_CROSSINGS);
    expect_equal("slot 1 not cut", ev.cut, 0);
    expect_equal("slot 1 no link masked", ev.mask, 0);
    expect_equal("slot 1 number", ev.frame[0][0][31:0], cut_number + 2);
    expect_rows("slot 1", ev, NUM_ROWS);
    expect_equal("ROWS_CUT", model.counter[CNT_ROWS_CUT], 1);
    expect_equal("EVENTS, slot 0 not counted", model.counter[CNT_EVENTS],
                 WARM_SLOTS + events_after);
    void'(model.host_read('h418, data, care));
    expect_equal("LAST_EVENT", data, cut_number + 1 + events_after);
    // the cut frame restarted the good count of every link, and slot 0 was good
    void'(model.host_read('h80C + 16 * 7, data, care));
    expect_equal("link 7 good frames after the cut", data[6:2], trailers_after);
    void'(model.host_read('h804 + 16 * 7, data, care));
    expect_equal("link 7 alignment losses", data, 0);
  endtask

  // Markers exactly in the tag cycle, in the last-row cycle and in the trailer cycle
  task automatic test_cut_edges();
    longint offsets[3] = '{LNK_WINDOW_RESET + LNK_DLY, LNK_WINDOW_RESET + NUM_ROWS + 1,
                           LNK_WINDOW_RESET + NUM_ROWS + 2};
    int kept[3] = '{4, NUM_ROWS, NUM_ROWS};
    bit cut[3] = '{1, 1, 0};
    foreach (offsets[i]) begin
      amu_model model = new();
      amu_event ev;
      longint markers[$];
      longint m;
      start_links(model);
      send_slots(0, 0, WARM_SLOTS, 200);
      markers.push_back(0);
      m = 1 + (WARM_SLOTS - 1) * SLOT_CYCLES + offsets[i];
      run_cycles(model, 0, m - 1, markers);
      clear_after(m);
      send_slots(m, 0, 4, 200 + WARM_SLOTS);
      markers.push_back(m);
      run_cycles(model, m, m + 3 * SLOT_CYCLES, markers);
      ev = sent_event(200 + WARM_SLOTS - 1);
      if (ev == null) begin
        $error("no frame of the last warm-up event, marker at phase %0d", offsets[i]);
        errors++;
        continue;
      end
      expect_equal($sformatf("cut flag, marker at phase %0d", offsets[i]), ev.cut, cut[i]);
      expect_equal($sformatf("no link errored, marker at phase %0d", offsets[i]), ev.errored, 0);
      expect_rows($sformatf("marker at phase %0d", offsets[i]), ev, kept[i]);
      expect_equal($sformatf("ROWS_CUT, marker at phase %0d", offsets[i]),
                   model.counter[CNT_ROWS_CUT], cut[i]);
    end
  endtask

  // The first marker after the sweep starts events in its slot 0, a marker after a
  // resync that moves the phase restarts them in slot 1, one that keeps it in slot 0
  task automatic test_marker_exemption();
    for (int moved = 0; moved <= 2; moved++) begin
      amu_model model = new();
      amu_event ev;
      longint markers[$];
      longint resync;
      longint m;
      longint first = 37;
      start_links(model);
      send_slots(first, 0, 4, 300);
      markers.push_back(first);
      if (moved == 0) begin
        run_cycles(model, 0, first + 4 * SLOT_CYCLES, markers);
        expect_equal("first frame after the sweep", sent[0].number, 300);
        expect_equal("first frame crossing ID", sent[0].bcid, 0);
        expect_equal("first frame restart flag", sent[0].frame[0][0][63], 1);
        continue;
      end
      resync = first + 1 + 2 * SLOT_CYCLES + SLOT_CYCLES / 2;
      m = (moved == 1) ? resync + 4 : first + 3 * SLOT_CYCLES;
      run_cycles(model, 0, m - 1, markers, resync);
      clear_after(m);
      send_slots(m, 0, 4, 303);
      markers.push_back(m);
      sent.delete();
      run_cycles(model, m, m + 5 * SLOT_CYCLES, markers, resync);
      if (sent.size() == 0) begin
        $error("no frame after the restart");
        errors++;
        continue;
      end
      ev = sent[0];
      expect_equal($sformatf("restart flag, phase moved %0d", moved == 1), ev.restart, 1);
      expect_equal($sformatf("restart crossing ID, phase moved %0d", moved == 1), ev.bcid,
                   (moved == 1) ? SLOT_CROSSINGS : 0);
      expect_equal($sformatf("restart number, phase moved %0d", moved == 1), ev.number,
                   (moved == 1) ? 304 : 303);
      // the event of slot 2 is events_after before the resync and dropped
      expect_equal($sformatf("DROPPED, phase moved %0d", moved == 1), model.counter[CNT_DROPPED],
                   1);
      expect_equal($sformatf("ROWS_CUT, phase moved %0d", moved == 1),
                   model.counter[CNT_ROWS_CUT], 0);
    end
  endtask

  // Under WINDOW 12 the window of slot 0 of the first marker after the sweep
  // opens at the marker, so links leading by 14 to 16 are seen from slot 1. A
  // restart marker in phase after a resync leaves the window as it is.
  task automatic test_first_window();
    int window = 12;
    for (int restart = 0; restart <= 1; restart++) begin
      amu_model model = new();
      longint markers[$];
      longint resync;
      longint m;
      longint first = 37;
      bit [NUM_LINKS-1:0] seen_links;
      start_links(model, window);
      markers.push_back(first);
      if (restart == 0) begin
        send_slots(first, 0, 4, 300, window);
        run_cycles(model, 0, first + 4 * SLOT_CYCLES, markers);
        if (sent.size() < 2) begin
          $error("too few frames after the first marker");
          errors++;
          continue;
        end
        for (int l = 0; l < NUM_LINKS; l++) seen_links[l] = (skew_of(l) <= window + 1);
        expect_equal("first marker, first number", sent[0].number, 300);
        expect_equal("first marker, links seen in slot 0", sent[0].checked, seen_links);
        expect_equal("first marker, links seen in slot 1", sent[1].checked, {NUM_LINKS{1'b1}});
        continue;
      end
      // Every frame is placed ahead, because the restart frames lead the marker.
      resync = first + 1 + 2 * SLOT_CYCLES + SLOT_CYCLES / 2;
      m = first + 3 * SLOT_CYCLES;
      send_slots(first, 0, 3, 300, window);
      send_slots(m, 0, 4, 303, window);
      markers.push_back(m);
      run_cycles(model, 0, m - 1, markers, resync);
      sent.delete();
      run_cycles(model, m, m + 5 * SLOT_CYCLES, markers, resync);
      if (sent.size() == 0) begin
        $error("no frame after the restart");
        errors++;
        continue;
      end
      expect_equal("restart in phase, restart flag", sent[0].restart, 1);
      expect_equal("restart in phase, number", sent[0].number, 303);
      expect_equal("restart in phase, links seen", sent[0].checked, {NUM_LINKS{1'b1}});
    end
  endtask

  // WINDOW WRITES WHILE EVENTS RUN

  // Word w of the frame that send_slot placed on link l, with its CRC made again
  function automatic void replace_word(longint start, int window, int link, int w,
                                       bit [31:0] value);
    longint sof = start + window - skew_of(link);
    bit [31:0] crc = 0;
    tx_word[sof+w][link][31:0] = value;
    for (int i = 0; i < NUM_ROWS + 2; i++)
      crc = amu_dpi_crc32_word(crc, {32'h0, tx_word[sof+i][link][31:0]}, 4);
    tx_word[sof+NUM_ROWS+2][link] = {1'b0, crc};
  endfunction

  task automatic expect_slot_flags(string what, amu_event ev, bit no_window, bit number_only,
                                   bit sof_only);
    if (ev == null) begin
      $error("%s: no record of the slot", what);
      errors++;
      return;
    end
    expect_equal({what, ", no window"}, ev.no_window, no_window);
    expect_equal({what, ", number only"}, ev.number_only, number_only);
    expect_equal({what, ", start-of-frame words only"}, ev.sof_only, sof_only);
  endtask

  // Links silent, WINDOW lowered while the window of slot s is open. The
  // window of s + 1 would open at or before the tag of s, so s + 1 has none.
  task automatic test_window_lower_refused();
    int high = (NUM_ROWS == 56) ? 75 : 21;
    int low = (NUM_ROWS == 56) ? 5 : 1;
    int s = 4;
    amu_model model = new();
    amu_event ev;
    longint markers[$];
    longint start = 1 + s * SLOT_CYCLES;
    start_links(model, high);
    markers.push_back(0);

    // small: s opens in S + 5, tag S + 26, write in S + 14, s + 1 would open in S + 25
    run_cycles(model, 0, start + 2 * SLOT_CYCLES, markers, -1, start + high - 7, low);
    expect_slot_flags("lowered before the tag, slot s + 1", model.slot_record(start + SLOT_CYCLES),
                      1, 0, 0);
    expect_equal("lowered before the tag, EVENTS up to slot s + 1", model.counter[CNT_EVENTS],
                 s + 1);
    run_cycles(model, start + 2 * SLOT_CYCLES + 1, start + 5 * SLOT_CYCLES, markers);
    ev = sent_event(s);
    if (ev == null) begin
      $error("no frame of slot s under a lowered WINDOW");
      errors++;
      return;
    end
    expect_equal("slot s keeps its tag", ev.tag_cycle - start, high + LNK_DLY);
    ev = sent_event(s + 1);
    if (ev == null) begin
      $error("no frame of slot s + 2 under a lowered WINDOW");
      errors++;
      return;
    end
    // s + 2 opens in S + 65, well after the tag of s, and takes the number after that of s
    expect_equal("next number in slot s + 2", ev.slot_start - start, 2 * SLOT_CYCLES);
    expect_equal("tag of slot s + 2", ev.tag_cycle - ev.slot_start, low + LNK_DLY);
    expect_equal("slot s + 2 predicted", ev.predicted, 1);
    expect_equal("number after s + 2", sent_event(s + 2).slot_start - start, 3 * SLOT_CYCLES);
  endtask

  // Links at skew l mod 17, WINDOW lowered after the tag of slot s. Link 5
  // sends a bad CRC and link 9 a wrong crossing ID in slot s + 1, which then
  // only uses up a number.
  task automatic lower_after_tag(string what, int high, int low, bit sof_only);
    int s = WARM_SLOTS;
    amu_model model = new();
    amu_event ev;
    longint markers[$];
    longint start = 1 + s * SLOT_CYCLES;
    longint next = start + SLOT_CYCLES;
    bit [NUM_LINKS-1:0] mask = '0;
    bit [31:0] data;
    bit [31:0] care;
    bit [31:0] crc;
    start_links(model, high);
    send_slots(0, 0, s + 1, 100, high);
    for (int k = s + 1; k < s + 5; k++) send_slot(1 + k * SLOT_CYCLES, 100 + k, k, low);
    crc = tx_word[next + low - skew_of(5) + NUM_ROWS + 2][5][31:0];
    tx_word[next + low - skew_of(5) + NUM_ROWS + 2][5][31:0] = ~crc;
    replace_word(next, low, 9, 0, {LNK_SOF_CODE, 12'h0, 12'h123});
    markers.push_back(0);

    run_cycles(model, 0, next + low + LNK_DLY, markers, -1, start + high + LNK_DLY + 3, low);
    expect_slot_flags({what, ", slot s + 1"}, model.slot_record(next), 0, 1, sof_only);
    expect_equal({what, ", EVENTS up to slot s + 1"}, model.counter[CNT_EVENTS], s + 1);
    run_cycles(model, next + low + LNK_DLY + 1, start + 5 * SLOT_CYCLES, markers);
    expect_equal({what, ", slot s + 1 sends no frame"}, sent_event(101 + s) == null, 1);
    ev = sent_event(102 + s);
    if (ev == null) begin
      $error("%s: no frame of slot s + 2", what);
      errors++;
      return;
    end
    expect_equal({what, ", slot s + 2 start"}, ev.slot_start - start, 2 * SLOT_CYCLES);
    expect_equal({what, ", slot s + 2 errored"}, ev.errored, 0);
    // an alignment loss masks link 9 in either case, the CRC error only when checked
    mask[9] = 1;
    mask[5] = !sof_only;
    expect_equal({what, ", slot s + 2 mask"}, ev.mask, mask);
    void'(model.host_read('h800 + 16 * 5, data, care));
    expect_equal({what, ", link 5 CRC errors"}, data, !sof_only);
    void'(model.host_read('h804 + 16 * 9, data, care));
    expect_equal({what, ", link 9 alignment losses"}, data, 1);
  endtask

  // small: tag of s in S + 27, of s + 1 in S + 64 (37 apart) or S + 54 (27 apart)
  task automatic test_window_lower_after_tag();
    if (NUM_ROWS == 56) begin
      lower_after_tag("WINDOW 59 lowered to 37", 59, 37, 0);
      lower_after_tag("WINDOW 59 lowered to 28", 59, 28, 1);
    end else begin
      lower_after_tag("WINDOW 22 lowered to 19", 22, 19, 0);
      lower_after_tag("WINDOW 22 lowered to 9", 22, 9, 1);
    end
  endtask

  // Links silent, WINDOW raised from below 16 after the early window of slot A
  // at an in-phase marker opened, also with a resync that restarts events there
  task automatic test_window_raise_at_marker();
    int low = (NUM_ROWS == 56) ? 12 : 1;
    int high = (NUM_ROWS == 56) ? 45 : 23;
    int k = 6;
    longint m = k * SLOT_CYCLES;
    for (int restart = 0; restart <= 1; restart++) begin
      amu_model model = new();
      amu_event ev;
      longint markers[$];
      string what = restart ? "WINDOW raised at a restart marker" : "WINDOW raised at a marker";
      start_links(model, low);
      markers.push_back(0);
      markers.push_back(m);
      // small: window of A opens in m - 14, write in m - 13
      run_cycles(model, 0, m + 4 * SLOT_CYCLES, markers, restart ? m - 3 : -1,
                 m + low - LNK_SKEW_MAX + 2, high);
      ev = null;
      foreach (sent[i]) if (sent[i].slot_start == m + 1) ev = sent[i];
      if (ev == null) begin
        $error("%s: no frame of slot A", what);
        errors++;
        continue;
      end
      expect_equal({what, ", crossing ID of A"}, ev.bcid, 0);
      expect_equal({what, ", header crossing ID of A"}, ev.frame[0][0][43:32], 0);
      expect_equal({what, ", tag of A"}, ev.tag_cycle - (m + 1), low + LNK_DLY);
      expect_equal({what, ", number of A"}, ev.number, restart ? 0 : k);
      expect_equal({what, ", restart flag of A"}, ev.restart, restart);
      ev = null;
      foreach (sent[i]) if (sent[i].slot_start == m + 1 + SLOT_CYCLES) ev = sent[i];
      if (ev == null) begin
        $error("%s: no frame of slot A + 1", what);
        errors++;
        continue;
      end
      expect_equal({what, ", crossing ID of A + 1"}, ev.bcid, SLOT_CROSSINGS);
      expect_equal({what, ", tag of A + 1"}, ev.tag_cycle - ev.slot_start, high + LNK_DLY);
    end
  endtask

  // Under WINDOW 12 a marker in the tag cycle of the last warm-up slot cuts
  // rows 4 onwards of its event. The window of slot 0 still opens at the
  // marker, so slot 0 uses up a number and slot 1 takes the next one.
  task automatic test_window_marker_at_tag();
    int window = 12;
    amu_model model = new();
    amu_event ev;
    longint markers[$];
    bit [NUM_LINKS-1:0] seen_links;
    bit [31:0] cut_number = 400 + WARM_SLOTS - 1;
    longint m = 1 + (WARM_SLOTS - 1) * SLOT_CYCLES + window + LNK_DLY;
    longint zero_tag = m + 1 + window + LNK_DLY;
    start_links(model, window);
    send_slots(0, 0, WARM_SLOTS, 400, window);
    markers.push_back(0);
    run_cycles(model, 0, m - 1, markers);
    clear_after(m);
    send_slots(m, 0, 4, cut_number + 1, window);
    markers.push_back(m);

    run_cycles(model, m, zero_tag, markers);
    ev = model.slot_record(m + 1);
    expect_slot_flags("marker at the tag, slot 0", ev, 0, 1, 0);
    for (int l = 0; l < NUM_LINKS; l++) seen_links[l] = (skew_of(l) <= window + 1);
    if (ev != null) expect_equal("marker at the tag, links seen in slot 0", ev.checked, seen_links);

    run_cycles(model, zero_tag + 1, m + 4 * SLOT_CYCLES, markers);
    ev = sent_event(cut_number);
    if (ev == null) begin
      $error("marker at the tag: no frame of the cut event");
      errors++;
      return;
    end
    expect_equal("marker at the tag, cut flag", ev.cut, 1);
    expect_equal("marker at the tag, cut event errored", ev.errored, 0);
    expect_rows("marker at the tag, cut event", ev, 4);
    expect_equal("marker at the tag, no frame of slot 0", sent_event(cut_number + 1) == null, 1);
    ev = sent_event(cut_number + 2);
    if (ev == null) begin
      $error("marker at the tag: no frame of slot 1");
      errors++;
      return;
    end
    expect_equal("marker at the tag, slot 1 start", ev.slot_start, m + 1 + SLOT_CYCLES);
    expect_equal("marker at the tag, slot 1 crossing ID", ev.bcid, SLOT_CROSSINGS);
    expect_equal("marker at the tag, slot 1 errored", ev.errored, 0);
    expect_equal("marker at the tag, slot 1 mask", ev.mask, 0);
    expect_equal("marker at the tag, ROWS_CUT", model.counter[CNT_ROWS_CUT], 1);
  endtask

  // WINDOW 22 lowered to 8 after a marker that cuts the last warm-up event and
  // before the window of slot 0 opens. Slot 0 then has no window and uses up
  // no number, so slot 1 takes the number after the cut event and every link
  // differs from it, and slot 2 reloads the count.
  task automatic test_window_lower_after_marker();
    int high = 22;
    int low = 8;
    amu_model model = new();
    amu_event ev;
    longint markers[$];
    bit [31:0] cut_number = 500 + WARM_SLOTS - 1;
    longint m = 1 + (WARM_SLOTS - 1) * SLOT_CYCLES + high + LNK_DLY + 10;
    start_links(model, high);
    send_slots(0, 0, WARM_SLOTS, 500, high);
    markers.push_back(0);
    run_cycles(model, 0, m - 1, markers);
    clear_after(m);
    send_slots(m, 0, 4, cut_number + 1, low);
    markers.push_back(m);

    // slot 0 would open in m + 7 under WINDOW 22, the write takes effect in m + 4
    run_cycles(model, m, m + 1 + SLOT_CYCLES, markers, -1, m + 3, low);
    expect_slot_flags("lowered after a marker, slot 0", model.slot_record(m + 1), 1, 0, 0);

    run_cycles(model, m + 2 + SLOT_CYCLES, m + 5 * SLOT_CYCLES, markers);
    ev = sent_event(cut_number);
    if (ev == null) begin
      $error("lowered after a marker: no frame of the cut event");
      errors++;
      return;
    end
    expect_equal("lowered after a marker, cut flag", ev.cut, 1);
    ev = null;
    foreach (sent[i]) if (sent[i].slot_start == m + 1 + SLOT_CYCLES) ev = sent[i];
    if (ev == null) begin
      $error("lowered after a marker: no frame of slot 1");
      errors++;
      return;
    end
    expect_equal("lowered after a marker, slot 1 number", ev.number, cut_number + 1);
    expect_equal("lowered after a marker, slot 1 tag", ev.tag_cycle - ev.slot_start,
                 low + LNK_DLY);
    expect_equal("lowered after a marker, slot 1 errored", ev.errored, {NUM_LINKS{1'b1}});
    ev = null;
    foreach (sent[i]) if (sent[i].slot_start == m + 1 + 2 * SLOT_CYCLES) ev = sent[i];
    if (ev == null) begin
      $error("lowered after a marker: no frame of slot 2");
      errors++;
      return;
    end
    expect_equal("lowered after a marker, slot 2 reloaded", ev.number, cut_number + 3);
    expect_equal("lowered after a marker, slot 2 errored", ev.errored, 0);
  endtask

  // Under WINDOW 0 a marker in the trailer cycle of the last warm-up event cuts
  // nothing, and slot 0 is tagged NUM_ROWS + 3 cycles after that event, so
  // only its start-of-frame words are checked. A marker one cycle earlier cuts
  // the event with no row zeroed, and slot 0 is checked as usual. Link 1 sends
  // a bad CRC in slot 0.
  task automatic test_window_zero_spacing();
    int window = 0;
    for (int cut = 0; cut <= 1; cut++) begin
      amu_model model = new();
      amu_event ev;
      longint markers[$];
      bit [31:0] data;
      bit [31:0] care;
      bit [31:0] last_number = 600 + WARM_SLOTS - 1;
      longint m = 1 + (WARM_SLOTS - 1) * SLOT_CYCLES + window + NUM_ROWS + 2 - cut;
      longint trailer = m + 1 + window - skew_of(1) + NUM_ROWS + 2;
      string what = cut ? "WINDOW 0, marker at the last row" : "WINDOW 0, marker at the trailer";
      start_links(model, window);
      send_slots(0, 0, WARM_SLOTS, 600, window);
      markers.push_back(0);
      run_cycles(model, 0, m - 1, markers);
      clear_after(m);
      send_slots(m, 0, 4, last_number + 1, window);
      tx_word[trailer][1][31:0] = ~tx_word[trailer][1][31:0];
      markers.push_back(m);

      run_cycles(model, m, m + 1 + window + LNK_DLY, markers);
      expect_slot_flags({what, ", slot 0"}, model.slot_record(m + 1), 0, 1, !cut);
      run_cycles(model, m + 2 + window + LNK_DLY, m + 4 * SLOT_CYCLES, markers);
      ev = sent_event(last_number);
      if (ev == null) begin
        $error("%s: no frame of the event before", what);
        errors++;
        continue;
      end
      expect_equal({what, ", cut flag"}, ev.cut, cut);
      expect_rows({what, ", event before"}, ev, NUM_ROWS);
      ev = sent_event(last_number + 2);
      if (ev == null) begin
        $error("%s: no frame of slot 1", what);
        errors++;
        continue;
      end
      expect_equal({what, ", slot 1 start"}, ev.slot_start, m + 1 + SLOT_CYCLES);
      expect_equal({what, ", slot 1 errored"}, ev.errored, 0);
      expect_equal({what, ", slot 1 mask"}, ev.mask, cut ? 2 : 0);
      void'(model.host_read('h800 + 16 * 1, data, care));
      expect_equal({what, ", link 1 CRC errors"}, data, cut);
    end
  endtask

  // WINDOW 75 lowered to 30 after the tag of slot s, so slot s + 1 is tagged
  // 45 cycles after it. A marker after that tag cuts both frames, and slot
  // s + 1 is then checked up to the marker. Its frame overwrites rows of s
  // that came before the marker on every link, so s is errored on every link
  // and the check of s + 1 moves no count. An opened window is tagged at least
  // 22 cycles after the window before, so the case needs NUM_ROWS above 24
  // and runs in the large build only.
  task automatic test_window_cut_spacing();
    int high = 75;
    int low = 30;
    int s = WARM_SLOTS;
    amu_model model = new();
    amu_event ev;
    longint markers[$];
    longint start = 1 + s * SLOT_CYCLES;
    longint next = start + SLOT_CYCLES;
    longint m = next + low + LNK_DLY + 3;
    if (NUM_ROWS != 56) begin
      $display("model bench: no cut slot close behind a cut event in this build");
      return;
    end
    start_links(model, high);
    send_slots(0, 0, s + 1, 700, high);
    send_slot(next, 701 + s, s + 1, low);
    markers.push_back(0);

    run_cycles(model, 0, next + low + LNK_DLY, markers, -1, start + high + LNK_DLY + 5, low);
    expect_slot_flags("cut behind a cut event, slot s + 1 at its tag", model.slot_record(next),
                      0, 1, 1);
    run_cycles(model, next + low + LNK_DLY + 1, m - 1, markers);
    clear_after(m);
    send_slots(m, 0, 4, 702 + s, low);
    markers.push_back(m);
    run_cycles(model, m, m + 1, markers);
    expect_slot_flags("cut behind a cut event, slot s + 1 after the marker",
                      model.slot_record(next), 0, 1, 0);

    run_cycles(model, m + 2, m + 4 * SLOT_CYCLES, markers);
    ev = sent_event(700 + s);
    if (ev == null) begin
      $error("cut behind a cut event: no frame of slot s");
      errors++;
      return;
    end
    expect_equal("cut behind a cut event, slot s cut", ev.cut, 1);
    expect_equal("cut behind a cut event, slot s errored", ev.errored, {NUM_LINKS{1'b1}});
    ev = sent_event(703 + s);
    if (ev == null) begin
      $error("cut behind a cut event: no frame of slot 1");
      errors++;
      return;
    end
    expect_equal("cut behind a cut event, slot 1 start", ev.slot_start, m + 1 + SLOT_CYCLES);
    expect_equal("cut behind a cut event, slot 1 errored", ev.errored, 0);
  endtask

  // E/GAMMA CLUSTERS
  task automatic test_eg();
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    amu_event ev;
    for (int r = 0; r < NUM_ROWS; r++) begin
      bank.set('h800 + 4 * (8 * r), 256 << 9);
      bank.set('h2000 + 4 * (16 * r), 1024 << 17);
    end
    bank.set('hC, 1);
    bank.set('h14, 7);
    bank.set('h3000 + 4 * (16 * 2 + 15), 3);
    cfg = new(bank);

    // three equal towers across the wrap give one seed, at phi 1
    ev = blank_event(cfg);
    for (int p = 71; p <= 73; p++) put(ev, 10, p, 7);
    process_event(ev);
    expect_equal("e/γ wrap plateau word", ev.eg_words[0], {2'b00, 1'b0, 7'd1, 6'd10, 16'd14});
    expect_equal("e/γ wrap plateau count", ev.eg_words[1], 0);

    // a ring of equal towers gives its seed at phi 71
    ev = blank_event(cfg);
    for (int p = 0; p < NUM_PHI; p++) put(ev, 5, p, 2);
    process_event(ev);
    expect_equal("e/γ ring phi", ev.eg_words[0][28:22], 71);
    expect_equal("e/γ ring count", ev.eg_words[1], 0);

    // a saturated cluster is 0xFFFF in ET bin 15, isolated at a limit of 3 with 3 around it
    ev = blank_event(cfg);
    put(ev, 9, 20, 511);
    put(ev, 11, 22, 3);
    put(ev, 30 % NUM_ROWS, 50, 12 | (3 << 9));
    process_event(ev);
    expect_equal("saturated cluster", ev.eg_words[0], {2'b01, 1'b1, 7'd20, 6'd9, 16'hFFFF});
    expect_equal("hadronic code at the limit", ev.eg_words[1][15:0], 12);
    cfg.eg_had_max = 2;
    process_event(ev);
    expect_equal("hadronic code above the limit", ev.eg_words[1][15:0], 3);
    expect_equal("hadronic code above the limit, list end", ev.eg_words[2], 0);
    cfg.eg_cluster_thr = 600;
    process_event(ev);
    expect_equal("saturated cluster under the cluster threshold", ev.eg_words[0][15:0], 16'hFFFF);
  endtask

  // TAU CANDIDATES
  function automatic bit [31:0] candidate(bit iso, bit sat, int phi, int eta, int et);
    return {1'b0, iso, sat, 7'(phi), 6'(eta), 16'(et)};
  endfunction

  task automatic test_tau();
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    amu_event ev;
    int top = NUM_ROWS - 1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      bank.set('h800 + 4 * (8 * r), 256 << 9);
      bank.set('h2000 + 4 * (16 * r), 1024 << 17);
    end
    bank.set('h24, 1);
    bank.set('h3800 + 4 * (16 * 3 + 15), 3);
    cfg = new(bank);
    expect_equal("TAU_SEED_THR decoded", cfg.tau_seed_thr, 1);
    expect_equal("TAU_ISO decoded", cfg.tau_iso[3][15], 3);

    // two equal towers two columns apart across the wrap give one seed, at phi 1
    ev = blank_event(cfg);
    put(ev, 10, 71, 7);
    put(ev, 10, 1, 7);
    process_event(ev);
    expect_equal("τ wrap pair word", ev.tau_words[0], candidate(1, 0, 1, 10, 14));
    expect_equal("τ wrap pair count", ev.tau_words[1], 0);
    expect_equal("e/γ sees two seeds there", ev.eg_words[1][15:0], 7);

    // a ring of equal towers gives its seed at phi 71
    ev = blank_event(cfg);
    for (int p = 0; p < NUM_PHI; p++) put(ev, 5, p, 2);
    process_event(ev);
    expect_equal("τ ring word", ev.tau_words[0], candidate(0, 0, 71, 5, 8));
    expect_equal("τ ring count", ev.tau_words[1], 0);

    // strict against rows above, non-strict against rows below
    ev = blank_event(cfg);
    put(ev, 8, 30, 9);
    put(ev, 10, 31, 9);
    process_event(ev);
    expect_equal("τ equal tower two rows up", ev.tau_words[0], candidate(1, 0, 31, 10, 18));
    expect_equal("τ equal tower two rows up, count", ev.tau_words[1], 0);

    // T takes the largest strip, the rest is isolation
    ev = blank_event(cfg);
    put(ev, 6, 30, 20 | (2 << 9));
    put(ev, 6, 31, 5);
    put(ev, 8, 30, 6);
    put(ev, 4, 29, 4);
    put(ev, 9, 33, 2);
    process_event(ev);
    expect_equal("τ core and strip", ev.tau_words[0], candidate(0, 0, 30, 6, 31));
    cfg.tau_iso[1][1] = 6;
    process_event(ev);
    expect_equal("τ isolation at the limit", ev.tau_words[0], candidate(1, 0, 30, 6, 31));
    cfg.tau_iso[1][1] = 5;
    cfg.tau_thr = 31;
    process_event(ev);
    expect_equal("τ at the threshold", ev.tau_words[0], candidate(0, 0, 30, 6, 31));
    cfg.tau_thr = 32;
    process_event(ev);
    expect_equal("τ under the threshold", ev.tau_words[0], 0);
    cfg.tau_thr = 0;
    cfg.tau_had_min = 2;
    process_event(ev);
    expect_equal("hadronic code at the minimum", ev.tau_words[0][15:0], 31);
    cfg.tau_had_min = 3;
    process_event(ev);
    expect_equal("hadronic code under the minimum", ev.tau_words[0], 0);
    cfg.tau_had_min = 0;
    cfg.tower_mask[6][30] = 1;
    process_event(ev);
    expect_equal("masked seed tower, next seed", ev.tau_words[0], candidate(0, 0, 30, 8, 11));
    cfg.tower_mask[6][30] = 0;

    // a saturated seed is 0xFFFF in ET bin 15, above any threshold
    ev = blank_event(cfg);
    put(ev, 15, 40, 511);
    put(ev, 18, 43, 3);
    cfg.tau_thr = 'h3FFF;
    process_event(ev);
    expect_equal("saturated τ", ev.tau_words[0], candidate(1, 1, 40, 15, 'hFFFF));
    cfg.tau_iso[3][15] = 2;
    process_event(ev);
    expect_equal("saturated τ not isolated", ev.tau_words[0], candidate(0, 1, 40, 15, 'hFFFF));
    cfg.tau_thr = 0;

    // rows outside the grid read as zero
    ev = blank_event(cfg);
    put(ev, top, 5, 10);
    put(ev, top - 2, 5, 4);
    put(ev, 0, 60, 8);
    put(ev, 1, 59, 3);
    process_event(ev);
    expect_equal("τ in the top row", ev.tau_words[0], candidate(1, 0, 5, top, 14));
    expect_equal("τ in row 0", ev.tau_words[1], candidate(1, 0, 60, 0, 11));

    // rounding halves up, and a rounded ET of 0 stays out of the list
    ev = blank_event(cfg);
    cfg.cal_slope[2][0] = 384;
    put(ev, 2, 50, 3);
    cfg.cal_slope[12][0] = 16;
    cfg.tau_seed_thr = 0;
    put(ev, 12, 20, 1);
    process_event(ev);
    expect_equal("τ ET rounded half up", ev.tau_words[0], candidate(1, 0, 50, 2, 5));
    expect_equal("τ of rounded ET 0", ev.tau_words[1], 0);
    cfg.cal_slope[2][0] = 256;
    cfg.cal_slope[12][0] = 256;
    cfg.tau_seed_thr = 1;

    // list order: ET, then lower eta, then lower phi, best TOP_N only
    ev = blank_event(cfg);
    for (int i = 0; i < TOP_N + 2; i++) put(ev, 2 + 4 * (i % 5), 5 * i, 20 + i);
    put(ev, 20, 0, 9);
    put(ev, 4, 40, 9);
    process_event(ev);
    for (int i = 0; i < TOP_N; i++)
      expect_equal($sformatf("τ list entry %0d", i), ev.tau_words[i][15:0], 20 + TOP_N + 1 - i);
    cfg.tau_seed_thr = 10;
    put(ev, 2, 35, 0);
    for (int i = 0; i < TOP_N + 2; i++) put(ev, 2 + 4 * (i % 5), 5 * i, 0);
    put(ev, 8, 10, 9);
    cfg.tau_seed_thr = 9;
    process_event(ev);
    expect_equal("equal ET, lower eta first", ev.tau_words[0], candidate(1, 0, 40, 4, 9));
    expect_equal("equal ET, then lower phi", ev.tau_words[1], candidate(1, 0, 10, 8, 9));
    expect_equal("equal ET, last", ev.tau_words[2], candidate(1, 0, 0, 20, 9));
  endtask

  // LARGE-RADIUS JETS
  function automatic int lrjs_in(amu_event ev);
    int n = 0;
    for (int i = 0; i < TOP_N; i++) if (ev.lrj_words[i] != 0) n++;
    return n;
  endfunction

  task automatic test_lrj();
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    amu_event ev;
    int last_row = (NUM_ROWS + 2) / 3 - 1;
    int et;
    for (int r = 0; r < NUM_ROWS; r++) bank.set('h800 + 4 * (8 * r), 256 << 9);
    bank.set('h30, 'hFFFF_FFFF);
    bank.set('h34, 'hFFFF_FFFF);
    expect_equal("LRJ_SEED_THR read", bank.get('h30), 'h3FFF);
    expect_equal("LRJ_THR read", bank.get('h34), 'hFFFF);
    bank.set('h30, 2);
    bank.set('h34, 5);
    cfg = new(bank);
    expect_equal("LRJ_SEED_THR decoded", cfg.lrj_seed_thr, 2);
    expect_equal("LRJ_THR decoded", cfg.lrj_thr, 5);
    expect_equal("block rows", LRJ_BLOCK_ROWS, (NUM_ROWS == 56) ? 19 : 8);
    cfg.lrj_seed_thr = 0;
    cfg.lrj_thr = 0;

    // one tower gives the seed at the centre of its block
    ev = blank_event(cfg);
    put(ev, 8, 20, 10);
    process_event(ev);
    expect_equal("lone block", ev.lrj_words[0], candidate(0, 0, 19, 7, 10));
    expect_equal("lone block, count", lrjs_in(ev), 1);

    // equal blocks in columns 23 and 1 give one seed, in column 1
    ev = blank_event(cfg);
    put(ev, 10, 69, 7);
    put(ev, 10, 5, 7);
    process_event(ev);
    expect_equal("wrap pair", ev.lrj_words[0], candidate(0, 0, 4, 10, 14));
    expect_equal("wrap pair, count", lrjs_in(ev), 1);

    // three columns apart, two seeds
    ev = blank_event(cfg);
    put(ev, 10, 30, 7);
    put(ev, 10, 39, 7);
    process_event(ev);
    expect_equal("pair three apart, first", ev.lrj_words[0], candidate(0, 0, 31, 10, 7));
    expect_equal("pair three apart, second", ev.lrj_words[1], candidate(0, 0, 40, 10, 7));

    // a block row of equal blocks gives its seed in column 23
    ev = blank_event(cfg);
    for (int c = 0; c < 24; c++) put(ev, 4, 3 * c, 2);
    process_event(ev);
    expect_equal("ring of blocks", ev.lrj_words[0], candidate(0, 0, 70, 4, 10));
    expect_equal("ring of blocks, count", lrjs_in(ev), 1);

    // strict against block rows above, non-strict against block rows below
    ev = blank_event(cfg);
    put(ev, 3, 30, 9);
    put(ev, 9, 33, 9);
    process_event(ev);
    expect_equal("equal block two rows up", ev.lrj_words[0], candidate(0, 0, 34, 10, 18));
    expect_equal("equal block two rows up, count", lrjs_in(ev), 1);
    put(ev, 18, 30, 9);
    process_event(ev);
    expect_equal("equal block three rows up", ev.lrj_words[1], candidate(0, 0, 31, 19, 9));

    // S covers exactly the 15 x 15 towers around the seed block
    ev = blank_event(cfg);
    put(ev, 22, 37, 20);
    put(ev, 15, 30, 1);
    put(ev, 14, 30, 1);
    put(ev, 15, 44, 1);
    put(ev, 29, 30, 1);
    put(ev, 29, 44, 1);
    put(ev, 30, 44, 1);
    put(ev, 22, 29, 1);
    put(ev, 22, 45, 1);
    put(ev, 22, 28, 1);
    process_event(ev);
    if (NUM_ROWS > 30)
      expect_equal("15 x 15 edges", ev.lrj_words[0], candidate(0, 0, 37, 22, 24));

    // thresholds on B and on S, both inclusive
    ev = blank_event(cfg);
    put(ev, 4, 50, 6);
    put(ev, 4, 49, 3);
    put(ev, 1, 56, 4);
    cfg.lrj_seed_thr = 9;
    cfg.lrj_thr = 13;
    process_event(ev);
    expect_equal("at both thresholds", ev.lrj_words[0], candidate(0, 0, 49, 4, 13));
    cfg.lrj_seed_thr = 10;
    process_event(ev);
    expect_equal("under the seed threshold", lrjs_in(ev), 0);
    cfg.lrj_seed_thr = 9;
    cfg.lrj_thr = 14;
    process_event(ev);
    expect_equal("under the threshold", lrjs_in(ev), 0);
    cfg.lrj_seed_thr = 0;
    cfg.lrj_thr = 0;

    // the short last block row, and block rows beyond the grid read as zero
    ev = blank_event(cfg);
    put(ev, NUM_ROWS - 1, 10, 12);
    put(ev, NUM_ROWS - 3, 13, 5);
    process_event(ev);
    expect_equal("last block row", ev.lrj_words[0],
                 candidate(0, 0, 10, 3 * last_row + 1,
                           (NUM_ROWS % 3 == 2 || NUM_ROWS % 3 == 0) ? 17 : 12));

    // rounding half up, and a rounded ET of 0 stays out
    ev = blank_event(cfg);
    cfg.cal_slope[3][0] = 320;
    put(ev, 3, 3, 1);
    put(ev, 3, 4, 1);
    cfg.cal_slope[12][0] = 100;
    put(ev, 12, 40, 1);
    process_event(ev);
    expect_equal("half rounded up", ev.lrj_words[0], candidate(0, 0, 4, 4, 3));
    expect_equal("rounded ET 0", lrjs_in(ev), 1);
    cfg.cal_slope[3][0] = 256;
    cfg.cal_slope[12][0] = 256;

    // a saturated tower in the 15 x 15 gives 0xFFFF over any threshold
    ev = blank_event(cfg);
    put(ev, 10, 22, 511);
    cfg.lrj_thr = 'hFFFF;
    process_event(ev);
    expect_equal("saturated tower", ev.lrj_words[0], candidate(0, 1, 22, 10, 'hFFFF));
    cfg.lrj_thr = 0;
    cfg.tower_mask[10][22] = 1;
    process_event(ev);
    expect_equal("masked saturated tower", lrjs_in(ev), 0);
    cfg.tower_mask[10][22] = 0;

    // the clamp sets the flag without a saturated tower
    ev = blank_event(cfg);
    for (int e = 3; e <= 17; e++) for (int p = 3; p <= 17; p++) put(ev, e, p, 509);
    put(ev, 10, 10, 510);
    process_event(ev);
    expect_equal("clamped", ev.lrj_words[0], candidate(0, 1, 10, 10, 'hFFFF));
    expect_equal("clamped, no saturated tower", ev.tower_saturated, 0);

    // a cleared bank gives only the jets around a saturated tower
    cfg = new(base_bank());
    ev = blank_event(cfg);
    put(ev, 6, 60, 300);
    put(ev, 20, 30, 511);
    process_event(ev);
    expect_equal("cleared bank", ev.lrj_words[0], candidate(0, 1, 31, 19, 'hFFFF));
    expect_equal("cleared bank, count", lrjs_in(ev), 1);

    // list order: ET, then lower eta, then lower phi, best TOP_N only
    cfg = new(bank);
    cfg.lrj_seed_thr = 0;
    cfg.lrj_thr = 0;
    ev = blank_event(cfg);
    et = 20;
    for (int r = 0; r < NUM_ROWS / 3; r += 3)
      for (int c = 0; c < 24; c += 3) begin
        put(ev, 3 * r, 3 * c, et);
        et++;
      end
    process_event(ev);
    for (int i = 0; i < TOP_N; i++)
      expect_equal($sformatf("large-radius list entry %0d", i), ev.lrj_words[i][15:0], et - 1 - i);
    ev = blank_event(cfg);
    put(ev, 12, 40, 9);
    put(ev, 3, 60, 9);
    put(ev, 3, 10, 9);
    process_event(ev);
    expect_equal("equal ET, lower eta first", ev.lrj_words[0], candidate(0, 0, 10, 4, 9));
    expect_equal("equal ET, then lower phi", ev.lrj_words[1], candidate(0, 0, 61, 4, 9));
    expect_equal("equal ET, last", ev.lrj_words[2], candidate(0, 0, 40, 13, 9));

    // random events: every listed S against the 15 x 15 towers summed directly
    for (int trial = 0; trial < 100; trial++) begin
      amu_jet_finder finder = new();
      int eta;
      int phi;
      longint sum;
      ev = blank_event(cfg);
      repeat ($urandom_range(5, 60))
        put(ev, $urandom_range(NUM_ROWS - 1), $urandom_range(NUM_PHI - 1), $urandom_range(1, 510));
      process_event(ev);
      for (int r = 0; r < NUM_ROWS; r++)
        for (int p = 0; p < NUM_PHI; p++) finder.et[r][p] = ev.tower_et[r][p];
      for (int i = 0; i < TOP_N && ev.lrj_words[i] != 0; i++) begin
        eta = ev.lrj_words[i][21:16];
        phi = ev.lrj_words[i][28:22];
        sum = (finder.box(eta - 7, eta + 7, phi - 7, phi + 7) + 128) >> 8;
        expect_equal($sformatf("random event %0d, large-radius %0d", trial, i),
                     ev.lrj_words[i][15:0], (sum > 'hFFFF) ? 'hFFFF : sum);
        expect_equal($sformatf("random event %0d, large-radius %0d eta", trial, i), eta % 3, 1);
        expect_equal($sformatf("random event %0d, large-radius %0d phi", trial, i), phi % 3, 1);
      end
    end
  endtask

  // SLOT LAYOUT AND BANK SPACE
  function automatic bit [31:0] frame_slot(amu_event ev, int i);
    return ev.frame[(i%8)/2][2+i/8] >> (32 * (i % 2));
  endfunction

  task automatic test_slots();
    amu_bank_cfg cfg = flat_cfg(256, 1024);
    amu_event ev = blank_event(cfg);
    int slots = 8 * OFM_PAYLOAD_WORDS;
    expect_equal("payload words", OFM_PAYLOAD_WORDS, (NUM_ROWS == 56) ? 7 : 4);
    expect_equal("frame words", OFM_FRAME_WORDS, (NUM_ROWS == 56) ? 10 : 7);
    cfg.sum_last = 63;
    cfg.ht_last = 63;
    for (int i = 0; i < TOP_N + 2; i++) put(ev, 3 + 7 * (i % 3), 5 * i, 30 + i);
    process_event(ev);
    expect_equal("full τ list", ev.tau_words[TOP_N-1] != 0, 1);
    expect_equal("large-radius list", ev.lrj_words[0] != 0, 1);
    for (int i = 0; i < TOP_N; i++) begin
      expect_equal($sformatf("jet slot %0d", i), frame_slot(ev, i), ev.jet_words[i]);
      expect_equal($sformatf("e/γ slot %0d", i), frame_slot(ev, TOP_N + i), ev.eg_words[i]);
      expect_equal($sformatf("τ slot %0d", i), frame_slot(ev, 2 * TOP_N + i), ev.tau_words[i]);
      expect_equal($sformatf("large-radius slot %0d", i), frame_slot(ev, 3 * TOP_N + i),
                   ev.lrj_words[i]);
    end
    for (int i = 0; i < 4; i++)
      expect_equal($sformatf("sum slot %0d", i), frame_slot(ev, 4 * TOP_N + i), ev.sum_words[i]);
    for (int i = 4 * TOP_N + 4; i < slots; i++)
      expect_equal($sformatf("spare slot %0d", i), frame_slot(ev, i), 0);
    expect_equal("spare slots", slots - 4 * TOP_N - 4, 4);
  endtask

  task automatic test_bank_space();
    int unsigned order[$];
    bit [31:0] implemented;
    amu_bank bank = new();
    bank_crc_order(order);
    expect_equal("CRC words", order.size(), CFG_CRC_WORDS);
    expect_equal("CRC words, figure", CFG_CRC_WORDS, (NUM_ROWS == 56) ? 1974 : 854);
    expect_equal("check cycles, figure", CFG_CHECK_CYCLES, (NUM_ROWS == 56) ? 1982 : 862);
    for (int i = 1; i < order.size(); i++)
      if (order[i] <= order[i-1]) begin
        $error("CRC order not ascending at %0d: 0x%04h after 0x%04h", i, order[i], order[i-1]);
        errors++;
      end
    expect_equal("last CRC word", order[order.size()-1], 'h3800 + 4 * (16 * EG_ETA_BINS - 1));
    expect_equal("TAU_SEED_THR bits", bank_word_info('h24, implemented), 1);
    expect_equal("TAU_SEED_THR mask", implemented, 'h3FF);
    expect_equal("TAU_THR bits", bank_word_info('h28, implemented), 1);
    expect_equal("TAU_THR mask", implemented, 'h3FFF);
    expect_equal("TAU_HAD_MIN bits", bank_word_info('h2C, implemented), 1);
    expect_equal("TAU_HAD_MIN mask", implemented, 'h7);
    expect_equal("LRJ_SEED_THR bits", bank_word_info('h30, implemented), 1);
    expect_equal("LRJ_SEED_THR mask", implemented, 'h3FFF);
    expect_equal("LRJ_THR bits", bank_word_info('h34, implemented), 1);
    expect_equal("LRJ_THR mask", implemented, 'hFFFF);
    expect_equal("LRJ_THR in CRC order", order[13], 'h34);
    expect_equal("CAL_SEG after the scalars", order[14], 'h800);
    expect_equal("after the scalars", bank_word_info('h38, implemented), 0);
    expect_equal("first TAU_ISO", bank_word_info('h3800, implemented), 1);
    expect_equal("TAU_ISO mask", implemented, 'hFFFF);
    expect_equal("last TAU_ISO", bank_word_info('h3800 + 4 * (16 * EG_ETA_BINS - 1), implemented), 1);
    expect_equal("after TAU_ISO", bank_word_info('h3800 + 4 * 16 * EG_ETA_BINS, implemented), 0);
    expect_equal("after EG_ISO", bank_word_info('h3000 + 4 * 16 * EG_ETA_BINS, implemented), 0);
    foreach (order[i]) bank.set(order[i], 32'hFFFF_FFFF);
    expect_equal("TAU_ISO written", bank.get('h3804), 'hFFFF);
    expect_equal("TAU_THR written", bank.get('h28), 'h3FFF);
    bank.clear();
    expect_equal("cleared bank TAU_ISO", bank.get('h3804), 0);
    expect_equal("cleared bank LRJ_THR", bank.get('h34), 0);
  endtask

  task automatic test_frame_spy_map();
    int entry;
    int word;
    int link;
    expect_equal("entry 0", frame_spy_address(0, 0, 0), 'h80000);
    expect_equal("entry 1", frame_spy_address(1, 0, 0), 'h80200);
    expect_equal("last word of entry 31", frame_spy_address(31, OFM_FRAME_WORDS - 1, 3),
                 'h80000 + 'h200 * 31 + 32 * (OFM_FRAME_WORDS - 1) + 24);
    expect_equal("last in map", frame_spy_decode('h83E00 + 32 * (OFM_FRAME_WORDS - 1) + 24, entry,
                                                 word, link), 1);
    expect_equal("last in map, entry", entry, 31);
    expect_equal("last in map, word", word, OFM_FRAME_WORDS - 1);
    expect_equal("last in map, link", link, 3);
    expect_equal("first gap word", frame_spy_decode('h80000 + 32 * OFM_FRAME_WORDS, entry, word,
                                                    link), 0);
    expect_equal("last gap word", frame_spy_decode('h801F8, entry, word, link), 0);
    expect_equal("word 15 is a gap", word, 15);
    expect_equal("past entry 31", frame_spy_decode('h84000, entry, word, link), 0);
    expect_equal("input spy", frame_spy_decode('h7FFF8, entry, word, link), 0);
  endtask

  // ENERGY SUMS
  function automatic int bin_distance(int a, int b);
    int d = (a > b) ? a - b : b - a;
    return (d > 72) ? 144 - d : d;
  endfunction

  task automatic test_sums();
    amu_bank bank = base_bank();
    amu_bank_cfg cfg;
    amu_event ev;
    real x;
    real y;
    real angle;
    real magnitude;
    int expected_bin;
    for (int r = 0; r < NUM_ROWS; r++) bank.set('h800 + 4 * (8 * r), 256 << 9);
    bank.set('h18, 63 << 8);
    bank.set('h1C, 63 << 8);
    cfg = new(bank);

    expect_equal("COS(0)", trig_cos(0), 16761248);
    expect_equal("SIN(0)", trig_sin(0), 731812);
    expect_equal("SIN(71)", trig_sin(71), -731812);

    // opposite towers cancel exactly: magnitude 0, bin 0
    ev = blank_event(cfg);
    put(ev, 3, 10, 100);
    put(ev, 7, 46, 100);
    process_event(ev);
    expect_equal("cancelling ET", ev.sum_words[0], 200);
    expect_equal("cancelling missing ET", ev.sum_words[2], 0);

    // random vectors against real arithmetic, away from the bin edges
    for (int trial = 0; trial < 200; trial++) begin
      ev = blank_event(cfg);
      x = 0.0;
      y = 0.0;
      repeat ($urandom_range(1, 6)) begin
        int phi = $urandom_range(NUM_PHI - 1);
        int eta = $urandom_range(NUM_ROWS - 1);
        int et = $urandom_range(1, 400);
        ev.raw_rows[eta][phi/2][16*(phi%2)+:9] += 9'(et);
      end
      for (int r = 0; r < NUM_ROWS; r++)
        for (int p = 0; p < NUM_PHI; p++) begin
          int et = ev.raw_rows[r][p/2][16*(p%2)+:9];
          x -= et * $cos((p + 0.5) * 5.0 * 3.14159265358979 / 180.0);
          y -= et * $sin((p + 0.5) * 5.0 * 3.14159265358979 / 180.0);
        end
      process_event(ev);
      magnitude = $sqrt(x * x + y * y);
      if (magnitude < 4.0) continue;
      angle = $atan2(y, x) * 180.0 / 3.14159265358979;
      if (angle < 0.0) angle += 360.0;
      expected_bin = int'($floor(angle / 2.5)) % 144;
      if (ev.sum_words[2][24] || magnitude > 65535.0) continue;
      if ((ev.sum_words[2][15:0] > magnitude + 1.0) || (ev.sum_words[2][15:0] < magnitude - 1.0)
          || bin_distance(ev.sum_words[2][23:16], expected_bin) > 1) begin
        $error("missing ET 0x%08h, real arithmetic %f at %f degrees", ev.sum_words[2], magnitude,
               angle);
        errors++;
      end
    end
  endtask

  initial begin
    test_calibration();
    test_slope_example();
    test_plateaus();
    test_saturation();
    test_pileup_and_order();
    test_crc();
    test_frame();
    test_link_layer();
    test_count_reload();
    test_orbit_cut();
    test_cut_edges();
    test_marker_exemption();
    test_eg();
    test_tau();
    test_first_window();
    test_window_lower_refused();
    test_window_lower_after_tag();
    test_window_raise_at_marker();
    test_window_marker_at_tag();
    test_window_lower_after_marker();
    test_window_zero_spacing();
    test_window_cut_spacing();
    test_lrj();
    test_slots();
    test_bank_space();
    test_frame_spy_map();
    test_sums();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
