  // TOP-N HELPERS

  localparam integer TOPN_TIE_ET = 20;

  // list kinds
  localparam integer TOPN_JETS = 0;
  localparam integer TOPN_EG = 1;
  localparam integer TOPN_TAU = 2;
  localparam integer TOPN_LRJ = 3;

  // Candidates of equal ET at the end of the list, and the one that displaces the last
  typedef struct {
    jet_t tie_early;            // first row, last column, enters
    jet_t tie_last;             // middle row, the last entry of the list
    jet_t tie_displaced;        // middle row, last entry until the displacer comes
    jet_t tie_behind;           // middle row, behind the displaced one
    jet_t tie_late;             // last row, lowest column, stays out
    jet_t displacer;            // last row, one above the tie
  } topn_cases_t;

  // One bank for the four lists: identity calibration, mode 0, thresholds of
  // one count and isolation limits that every candidate meets
  function automatic amu_bank topn_bank(bit [14:0] config_id);
    amu_bank image = identity_bank(config_id, 1, 0);
    image.set(reg_address("B_EG_SEED_THR"), 1);
    image.set(reg_address("B_EG_CLUSTER_THR"), 0);
    image.set(reg_address("B_EG_HAD_MAX"), 7);
    image.set(reg_address("B_TAU_SEED_THR"), 1);
    image.set(reg_address("B_TAU_THR"), 0);
    image.set(reg_address("B_TAU_HAD_MIN"), 0);
    image.set(reg_address("B_LRJ_SEED_THR"), 1);
    image.set(reg_address("B_LRJ_THR"), 0);
    for (int b = 0; b < EG_ETA_BINS; b++)
      for (int k = 0; k < EG_ET_BINS; k++) begin
        image.set(reg_address("B_EG_ISO", b, k), 'hFFFF);
        image.set(reg_address("B_TAU_ISO", b, k), 'hFFFF);
      end
    return image;
  endfunction

  // Places a row of a layout offers. Single towers this far apart share no
  // seed comparison and no sum, so each is one candidate of its own ET.
  function automatic int topn_columns(int kind);
    case (kind)
      TOPN_JETS: return NUM_PHI / 5;
      TOPN_EG: return NUM_PHI / 2;
      TOPN_TAU: return NUM_PHI / 3;
      default: return LRJ_BLOCK_COLS / 3;
    endcase
  endfunction

  // Tower row, or block row, of row g of a layout
  function automatic int topn_row(int kind, int g);
    int rows = (kind == TOPN_LRJ) ? LRJ_BLOCK_ROWS : NUM_ROWS;
    if (g == 0) return (kind == TOPN_LRJ) ? 1 : 2;
    if (g == 1) return rows / 2;
    return (kind == TOPN_LRJ) ? rows - 1 : rows - 3;
  endfunction

  // Candidate of place i in row g, at its single tower
  function automatic jet_t topn_item(int kind, int g, int i, int et);
    jet_t item;
    item.et = et;
    item.eta = topn_row(kind, g);
    item.sat = 0;
    item.iso = (kind == TOPN_EG || kind == TOPN_TAU);
    case (kind)
      TOPN_JETS: item.phi = 5 * i + 1;
      TOPN_EG: item.phi = 2 * i + 1;
      TOPN_TAU: item.phi = 3 * i + 2;
      default: begin
        item.eta = 3 * item.eta + 1;
        item.phi = 9 * i + 4;
      end
    endcase
    return item;
  endfunction

  // Higher ET, then lower η, then lower φ
  function automatic bit topn_before(jet_t a, jet_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.eta != b.eta) return a.eta < b.eta;
    return a.phi < b.phi;
  endfunction

  function automatic bit [31:0] topn_word(jet_t item);
    return candidate(item.et, item.eta, item.phi, item.sat, item.iso);
  endfunction

  // Place of a candidate in a list, -1 when it is not listed
  function automatic int topn_index(bit [31:0] words[TOP_N], jet_t item);
    for (int i = 0; i < TOP_N; i++) if (words[i] == topn_word(item)) return i;
    return -1;
  endfunction

  // Three rows. The first holds half of the TOP_N - 3 high candidates and a
  // tie in its last place, the middle row the other highs, the last entry,
  // the entry it displaces and further ties behind them, and the last row
  // a tie at its lowest place and the displacer. Every other place holds a
  // small candidate, so each row is full.
  function automatic void topn_layout(int kind, ref jet_t intended[$], output topn_cases_t cases);
    int plan[3][NUM_PHI];
    int columns = topn_columns(kind);
    int highs = TOP_N - 3;
    int g;
    int next;
    jet_t item;

    foreach (plan[r, i]) plan[r][i] = 0;
    plan[0][columns-1] = TOPN_TIE_ET;
    plan[1][2] = TOPN_TIE_ET;
    plan[1][4] = TOPN_TIE_ET;
    plan[1][6] = TOPN_TIE_ET;
    plan[2][0] = TOPN_TIE_ET;
    plan[2][3] = TOPN_TIE_ET + 1;
    cases.tie_early = topn_item(kind, 0, columns - 1, TOPN_TIE_ET);
    cases.tie_last = topn_item(kind, 1, 2, TOPN_TIE_ET);
    cases.tie_displaced = topn_item(kind, 1, 4, TOPN_TIE_ET);
    cases.tie_behind = topn_item(kind, 1, 6, TOPN_TIE_ET);
    cases.tie_late = topn_item(kind, 2, 0, TOPN_TIE_ET);
    cases.displacer = topn_item(kind, 2, 3, TOPN_TIE_ET + 1);

    // highs, distinct and out of raster order (highs is prime to 7)
    for (int h = 0; h < highs; h++) begin
      g = (h < (highs + 1) / 2) ? 0 : 1;
      next = 0;
      while (plan[g][next] != 0) next++;
      plan[g][next] = 30 + 3 * ((7 * h + 2) % highs);
    end

    // ties behind the last entry in its own row, small candidates elsewhere
    for (int r = 0; r < 3; r++)
      for (int i = 0; i < columns; i++)
        if (plan[r][i] == 0) plan[r][i] = (r == 1 && i > 6) ? TOPN_TIE_ET : 3 + (r + i) % 5;

    clear_grid();
    intended.delete();
    for (int r = 0; r < 3; r++)
      for (int i = 0; i < columns; i++) begin
        item = topn_item(kind, r, i, plan[r][i]);
        put_tower(item.eta, item.phi, item.et);
        intended.push_back(item);
      end
  endfunction

  // Newest event the model has built, returned once the design's frame of it is in
  task automatic topn_model_event(output amu_event ev);
    while (model.frames.size() == 0) @(posedge clk);
    ev = model.frames[$];
    while (!frame_of.exists(ev.number)) @(posedge clk);
  endtask

  function automatic void topn_model_words(amu_event ev, int kind, output bit [31:0] words[TOP_N]);
    case (kind)
      TOPN_JETS: words = ev.jet_words;
      TOPN_EG: words = ev.eg_words;
      TOPN_TAU: words = ev.tau_words;
      default: words = ev.lrj_words;
    endcase
  endfunction

  // Every candidate of non-zero ET the model finds in the event. The event
  // keeps its jets and large-radius jets, and the clusters and τs are found
  // again from its rows as the model does.
  function automatic void topn_model_found(amu_event ev, int kind, ref jet_t found[$]);
    amu_jet_finder finder = new();
    jet_t all[$];
    bit [15:0] tower;
    bit [17:0] et;
    int phi;
    for (int r = 0; r < NUM_ROWS; r++)
      for (int l = 0; l < NUM_LINKS; l++)
        for (int h = 0; h < TOWERS_PER_LINK; h++) begin
          phi = 2 * l + h;
          tower = ev.raw_rows[r][l][16*h+:16];
          if (ev.cfg.tower_mask[r][phi]) tower = '0;
          et = calibrate_et(tower[8:0], r, ev.cfg);
          finder.et[r][phi] = et;
          finder.sat[r][phi] = (et == CAL_ET_MAX);
          finder.had[r][phi] = tower[TWR_HAD_LSB+:TWR_HAD_W];
        end
    case (kind)
      TOPN_JETS: all = ev.jets;
      TOPN_EG: finder.find_eg(ev.cfg, all);
      TOPN_TAU: finder.find_tau(ev.cfg, all);
      default: all = ev.lrjs;
    endcase
    found.delete();
    foreach (all[i]) if (all[i].et != 0) found.push_back(all[i]);
  endfunction

  // TOP-N TESTS

  task automatic topn_run(int kind, string name);
    jet_t intended[$];
    jet_t sorted[$];
    jet_t found[$];
    topn_cases_t cases;
    amu_event ev;
    bit [31:0] words[TOP_N];
    bit [31:0] again[TOP_N];
    int position;
    int ties = 0;
    int slot0;

    topn_layout(kind, intended, cases);
    scenario_start(topn_bank(15'h6000 + 15'(kind)));
    scenario_wait(22);
    topn_model_event(ev);
    topn_model_words(ev, kind, words);
    topn_model_found(ev, kind, found);

    // the model's candidates: more than the list keeps, five or more tied at its end
    if (found.size() < TOP_N + 3)
      fail($sformatf("%s: the model finds %0d candidates, at least %0d intended", name,
                     found.size(), TOP_N + 3));
    expect_value($sformatf("%s candidates found by the model", name), found.size(),
                 intended.size());
    foreach (found[i]) if (found[i].et == TOPN_TIE_ET) ties++;
    if (ties < 5) fail($sformatf("%s: %0d candidates of the tied ET, at least 5 intended", name, ties));
    jet_list(found, again);
    for (int i = 0; i < TOP_N; i++)
      expect_value($sformatf("%s found again, word %0d", name, i), again[i], words[i]);

    // the model's list against the layout in specification order
    foreach (intended[i]) begin
      position = sorted.size();
      while (position > 0 && topn_before(intended[i], sorted[position-1])) position--;
      sorted.insert(position, intended[i]);
    end
    for (int i = 0; i < TOP_N; i++)
      expect_value($sformatf("event 0x%08h %s %0d of the model", ev.number, name, i), words[i],
                   topn_word(sorted[i]));

    // the tie cases in the model's list
    expect_value($sformatf("%s place of the last entry", name), topn_index(words, cases.tie_last),
                 TOP_N - 1);
    if (topn_index(words, cases.tie_early) < 0)
      fail($sformatf("%s: the tie of the first row is not listed", name));
    if (topn_index(words, cases.displacer) < 0)
      fail($sformatf("%s: the displacer is not listed", name));
    if (topn_index(words, cases.tie_displaced) >= 0)
      fail($sformatf("%s: the displaced tie is still listed", name));
    if (topn_index(words, cases.tie_behind) >= 0)
      fail($sformatf("%s: the tie behind the displaced one is listed", name));
    if (topn_index(words, cases.tie_late) >= 0)
      fail($sformatf("%s: the tie of the last row is listed", name));

    // the design's list, which the sink has compared with the model already
    case (kind)
      TOPN_JETS: slot0 = OFM_JET_SLOT0;
      TOPN_EG: slot0 = OFM_EG_SLOT0;
      TOPN_TAU: slot0 = OFM_TAU_SLOT0;
      default: slot0 = OFM_LRJ_SLOT0;
    endcase
    for (int i = 0; i < TOP_N; i++)
      expect_value($sformatf("event 0x%08h %s %0d", ev.number, name, i),
                   frame_slot(frame_of[ev.number], slot0 + i), words[i]);
    scenario_end(20);
  endtask

  task automatic test_top_n_jets();
    topn_run(TOPN_JETS, "jet");
  endtask

  task automatic test_top_n_eg();
    topn_run(TOPN_EG, "e/γ");
  endtask

  task automatic test_top_n_tau();
    topn_run(TOPN_TAU, "τ");
  endtask

  task automatic test_top_n_lrj();
    topn_run(TOPN_LRJ, "large-radius jet");
  endtask

  // DISPATCH

  function automatic bit topn_test(string name);
    case (name)
      "top_n_jets", "top_n_eg", "top_n_tau", "top_n_lrj": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_topn_test(string name);
    case (name)
      "top_n_jets": test_top_n_jets();
      "top_n_eg": test_top_n_eg();
      "top_n_tau": test_top_n_tau();
      "top_n_lrj": test_top_n_lrj();
      default: ;
    endcase
  endtask
