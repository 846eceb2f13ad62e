module tb_sum;

  import amu_model_pkg::trig_cos;
  import amu_model_pkg::trig_sin;
  import amu_model_pkg::vector_reduce;
  import amu_model_pkg::sum_word;
  import amu_model_pkg::in_range;

  `include "amu_defs.vh"

  localparam int GAP_MIN = 14;
  localparam int RESET_CYCLES = 4;
  localparam int ERROR_SHOWN = 20;
  localparam int ET_MAX = 'h3FFFF;
  localparam int JET_MAX = 'hFFFF;
  localparam int SUM_LATENCY = NUM_ROWS - 1 + SUM_JET_LAG + SUM_DLY;  // row 0 to sum words
  localparam int SLOT_PHI = NUM_PHI / JET_SLOTS;
  localparam real DEGREE = 3.14159265358979323846 / 180.0;

  // DUT
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b1;
  logic                        cal_valid = 1'b0;
  logic                        cal_first = 1'b0;
  logic                        cal_last = 1'b0;
  logic [           ETA_W-1:0] cal_eta = '0;
  logic                        cal_bank = 1'b0;
  logic [       ROW_CAL_W-1:0] cal_data = '0;
  logic                        jet_valid = 1'b0;
  logic                        jet_first = 1'b0;
  logic                        jet_last = 1'b0;
  logic [           ETA_W-1:0] jet_eta = '0;
  logic [JET_SLOTS*CAND_W-1:0] jet_cand = '0;
  logic [   2*SUM_RANGE_W-1:0] sum_eta = '0;
  logic [   2*SUM_RANGE_W-1:0] ht_eta = '0;
  logic [     2*SUM_THR_W-1:0] ht_thr = '0;
  logic                        sum_valid;
  logic [SUM_WORDS*CAND_W-1:0] sum_words;

  always #1.25 clk = ~clk;
  // the reset falls before the first clock edge, so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  amu_sum u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cal_row_valid_i(cal_valid),
      .cal_row_first_i(cal_first),
      .cal_row_last_i (cal_last),
      .cal_row_eta_i  (cal_eta),
      .cal_row_bank_i (cal_bank),
      .cal_row_data_i (cal_data),
      .pus_row_valid_i(jet_valid),
      .pus_row_first_i(jet_first),
      .pus_row_last_i (jet_last),
      .pus_row_eta_i  (jet_eta),
      .pus_row_cand_i (jet_cand),
      .cfg_sum_eta_i  (sum_eta),
      .cfg_ht_eta_i   (ht_eta),
      .cfg_ht_thr_i   (ht_thr),
      .sum_valid_o    (sum_valid),
      .sum_words_o    (sum_words)
  );

  // EVENTS
  typedef struct packed {
    bit [5:0]  sum_first;
    bit [5:0]  sum_last;
    bit [5:0]  ht_first;
    bit [5:0]  ht_last;
    bit [15:0] ht_thr;
  } params_t;

  class sum_event;
    string                name;
    bit                   bank;
    params_t              params;
    int                   gap;  // empty cycles before row 0
    int                   boundary;  // phase-bin edge aimed at, or -1
    bit      [ CTW_W-1:0] tower[NUM_ROWS][NUM_PHI];
    bit      [CAND_W-1:0] cand [NUM_ROWS][JET_SLOTS];
    bit      [CAND_W-1:0] words[SUM_WORDS];
    longint               start;
    longint               due;

    function new(string name);
      this.name = name;
      bank = 1'b0;
      gap = -1;
      boundary = -1;
      params = '{
          sum_first: 0,
          sum_last: NUM_ROWS - 1,
          ht_first: 0,
          ht_last: NUM_ROWS - 1,
          ht_thr: 0
      };
      foreach (tower[eta, phi]) tower[eta][phi] = '0;
      foreach (cand[eta, slot]) cand[eta][slot] = '0;
    endfunction

    // The hadronic code and fine-grain bit are random, because the sums must ignore them.
    function void set_tower(int eta, int phi, int et);
      bit [CTW_W-1:0] word;
      word = CTW_W'($urandom) & ~(CTW_W'(1) << CTW_SAT_BIT);
      word[CTW_ET_LSB+:CAL_ET_W] = CAL_ET_W'(et);
      word[CTW_SAT_BIT] = et == ET_MAX;
      if (et == 0) word = '0;
      tower[eta][phi] = word;
    endfunction

    function int tower_et(int eta, int phi);
      return int'(tower[eta][phi][CTW_ET_LSB+:CAL_ET_W]);
    endfunction

    // A jet takes the slot of its column group; returns 0 when that slot is taken.
    function bit add_jet(int eta, int phi, int et);
      int slot;
      bit [CAND_W-1:0] word;
      slot = phi / SLOT_PHI;
      if (cand[eta][slot] != 0 || et == 0) return 1'b0;
      word = '0;
      word[CAND_ET_LSB+:CAND_ET_W] = CAND_ET_W'(et);
      word[CAND_ETA_LSB+:ETA_W] = ETA_W'(eta);
      word[CAND_PHI_LSB+:PHI_W] = PHI_W'(phi);
      word[CAND_SAT_BIT] = et == JET_MAX;
      cand[eta][slot] = word;
      return 1'b1;
    endfunction

    // Places a jet in the first row from eta0 on whose slot is free
    function void place_jet(int eta0, int phi, int et);
      for (int step = 0; step < NUM_ROWS; step++)
      if (add_jet((eta0 + step) % NUM_ROWS, phi, et)) return;
    endfunction
  endclass

  // EXPECTED WORDS
  longint cos_table[NUM_PHI];
  longint sin_table[NUM_PHI];
  int quadrant_hits[2][6];  // per vector: quadrants 0 to 3, axis, zero
  int lsb_hits[2];  // x and y both within one LSB, not zero
  int edge_sides[2][3];  // bin above the edge, below it, neither
  int overflow_hits[SUM_WORDS];

  function automatic int quadrant_of(longint x, longint y);
    if (x == 0 && y == 0) return 5;
    if (x == 0 || y == 0) return 4;
    if (x > 0 && y > 0) return 0;
    if (x < 0 && y > 0) return 1;
    if (x < 0 && y < 0) return 2;
    return 3;
  endfunction

  // Missing ET vector in units of 1/256
  function automatic void met_vector(sum_event ev, output longint x, output longint y,
                                     output longint total);
    longint column[NUM_PHI];
    longint x_sum;
    longint y_sum;
    total = 0;
    foreach (column[phi]) column[phi] = 0;
    for (int eta = 0; eta < NUM_ROWS; eta++)
    if (in_range(eta, ev.params.sum_first, ev.params.sum_last))
      for (int phi = 0; phi < NUM_PHI; phi++) begin
        column[phi] += ev.tower_et(eta, phi);
        total += ev.tower_et(eta, phi);
      end
    x_sum = 0;
    y_sum = 0;
    for (int phi = 0; phi < NUM_PHI; phi++) begin
      x_sum -= column[phi] * cos_table[phi];
      y_sum -= column[phi] * sin_table[phi];
    end
    x = x_sum >>> 24;
    y = y_sum >>> 24;
  endfunction

  // Missing HT vector in units of 1/256
  function automatic void mht_vector(sum_event ev, output longint x, output longint y,
                                     output longint ht);
    longint x_sum;
    longint y_sum;
    ht = 0;
    x_sum = 0;
    y_sum = 0;
    for (int eta = 0; eta < NUM_ROWS; eta++)
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      bit [CAND_W-1:0] word;
      longint et;
      int phi;
      word = ev.cand[eta][slot];
      et   = longint'(word[CAND_ET_LSB+:CAND_ET_W]);
      phi  = int'(word[CAND_PHI_LSB+:PHI_W]);
      if (word != 0 && et >= ev.params.ht_thr && in_range(
              eta, ev.params.ht_first, ev.params.ht_last
          )) begin
        ht += et;
        x_sum -= et * cos_table[phi];
        y_sum -= et * sin_table[phi];
      end
    end
    x = x_sum >>> 16;
    y = y_sum >>> 16;
  endfunction

  function automatic longint met_magnitude(sum_event ev);
    longint x, y, total, magnitude;
    int phase;
    met_vector(ev, x, y, total);
    vector_reduce(x, y, magnitude, phase);
    return magnitude;
  endfunction

  function automatic longint mht_magnitude(sum_event ev);
    longint x, y, ht, magnitude;
    int phase;
    mht_vector(ev, x, y, ht);
    vector_reduce(x, y, magnitude, phase);
    return magnitude;
  endfunction

  function automatic void expect_words(sum_event ev);
    longint x, y, total, ht, magnitude;
    int phase;
    bit overflow[SUM_WORDS];
    met_vector(ev, x, y, total);
    ev.words[0] = sum_word((total + 128) >>> 8, 0, overflow[0]);
    vector_reduce(x, y, magnitude, phase);
    ev.words[2] = sum_word(magnitude, phase, overflow[2]);
    quadrant_hits[0][quadrant_of(x, y)]++;
    if ((x != 0 || y != 0) && x >= -1 && x <= 1 && y >= -1 && y <= 1) lsb_hits[0]++;
    mht_vector(ev, x, y, ht);
    ev.words[1] = sum_word(ht, 0, overflow[1]);
    vector_reduce(x, y, magnitude, phase);
    ev.words[3] = sum_word(magnitude, phase, overflow[3]);
    quadrant_hits[1][quadrant_of(x, y)]++;
    if ((x != 0 || y != 0) && x >= -1 && x <= 1 && y >= -1 && y <= 1) lsb_hits[1]++;
    if (ev.boundary >= 0)
      for (int vector = 0; vector < 2; vector++) begin
        int phase_seen = int'(ev.words[2+vector][SUM_PHASE_LSB+:SUM_PHASE_W]);
        if (phase_seen == ev.boundary) edge_sides[vector][0]++;
        else if (phase_seen == (ev.boundary + SUM_PHASE_BINS - 1) % SUM_PHASE_BINS)
          edge_sides[vector][1]++;
        else edge_sides[vector][2]++;
      end
    foreach (overflow[word]) if (overflow[word]) overflow_hits[word]++;
  endfunction

  // STIMULUS
  sum_event plan                [$];
  params_t  bank_params         [2];
  bit       random_banks = 1'b1;
  int       gap_fixed = -1;

  function automatic params_t full_range(int thr = 0);
    return
    '{
        sum_first: 0,
        sum_last: NUM_ROWS - 1,
        ht_first: 0,
        ht_last: NUM_ROWS - 1,
        ht_thr: 16'(thr)
    }
    ;
  endfunction

  function automatic bit [5:0] random_ring();
    case ($urandom % 4)
      0: return 6'(0);
      1: return 6'(NUM_ROWS - 1);
      2: return 6'($urandom);
      default: return 6'($urandom % NUM_ROWS);
    endcase
  endfunction

  function automatic params_t random_params();
    params_t params;
    params.sum_first = random_ring();
    params.sum_last  = random_ring();
    params.ht_first  = random_ring();
    params.ht_last   = random_ring();
    if ($urandom % 3 != 0) begin
      if (params.sum_first > params.sum_last) params.sum_first = params.sum_last;
      if (params.ht_first > params.ht_last) params.ht_first = params.ht_last;
    end
    case ($urandom % 4)
      0: params.ht_thr = 0;
      1: params.ht_thr = 16'($urandom % 64);
      2: params.ht_thr = 16'($urandom % 2000);
      default: params.ht_thr = 16'($urandom);
    endcase
    return params;
  endfunction

  function automatic void add(sum_event ev);
    if (random_banks) ev.bank = 1'($urandom);
    plan.push_back(ev);
  endfunction

  function automatic int random_tower_et();
    case ($urandom % 16)
      0: return ET_MAX;
      1, 2: return 1 + $urandom % 4;
      3, 4: return 256 * ($urandom % 64);
      5: return $urandom % (ET_MAX + 1);
      default: return $urandom % 8192;
    endcase
  endfunction

  function automatic int random_jet_et();
    case ($urandom % 32)
      0: return JET_MAX;
      1, 2: return 1 + $urandom % JET_MAX;
      3, 4, 5, 6: return 1 + $urandom % 4;
      7, 8, 9, 10, 11, 12: return 1 + $urandom % 3000;
      default: return 1 + $urandom % 300;
    endcase
  endfunction

  // Jets are a quarter as dense as towers
  function automatic void fill_random(sum_event ev, int density);
    foreach (ev.tower[eta, phi])
    if ($urandom % 100 < density) ev.set_tower(eta, phi, random_tower_et());
    foreach (ev.cand[eta, slot])
    if ($urandom % 400 < density)
      void'(ev.add_jet(eta, slot * SLOT_PHI + $urandom % SLOT_PHI, random_jet_et()));
  endfunction

  // Two jets in the columns either side of the direction opposite to the wanted
  // missing vector, so that their sum points at angle_deg + 180.
  function automatic void jets_at_angle(sum_event ev, real angle_deg, real magnitude, int eta);
    real direction;
    real below;
    real weight_a;
    real weight_b;
    int  phi_a;
    int  phi_b;
    direction = angle_deg + 180.0;
    while (direction >= 360.0) direction -= 360.0;
    while (direction < 0.0) direction += 360.0;
    phi_a = int'($floor((direction - 2.5) / 5.0));
    if (phi_a < 0) phi_a += NUM_PHI;
    phi_b = (phi_a + 1) % NUM_PHI;
    below = direction - ((phi_a + 0.5) * 5.0);
    if (below < 0.0) below += 360.0;
    weight_a = magnitude * $sin((5.0 - below) * DEGREE) / $sin(5.0 * DEGREE);
    weight_b = magnitude * $sin(below * DEGREE) / $sin(5.0 * DEGREE);
    void'(ev.add_jet(eta, phi_a, int'(weight_a)));
    void'(ev.add_jet(eta + 1, phi_b, int'(weight_b)));
  endfunction

  // The same with two tower columns, in units of 1/256
  function automatic void towers_at_angle(sum_event ev, real angle_deg, real magnitude, int eta);
    real direction;
    real below;
    int  phi_a;
    direction = angle_deg + 180.0;
    while (direction >= 360.0) direction -= 360.0;
    while (direction < 0.0) direction += 360.0;
    phi_a = int'($floor((direction - 2.5) / 5.0));
    if (phi_a < 0) phi_a += NUM_PHI;
    below = direction - ((phi_a + 0.5) * 5.0);
    if (below < 0.0) below += 360.0;
    ev.set_tower(eta, phi_a, int'(magnitude * $sin((5.0 - below) * DEGREE) / $sin(5.0 * DEGREE)));
    ev.set_tower(eta, (phi_a + 1) % NUM_PHI, int'(magnitude * $sin(below * DEGREE) / $sin(
                 5.0 * DEGREE)));
  endfunction

  // CORDIC: axes, every bin boundary from both sides, small and full-scale vectors
  function automatic void plan_cordic(int random_events);
    sum_event ev;
    int pair_phi[4] = '{35, 53, 71, 17};  // sums pointing at 180, 270, 0 and 90 degrees
    real offsets[4] = '{-0.02, -0.002, 0.002, 0.02};

    ev = new("zero");
    add(ev);

    foreach (pair_phi[axis]) begin
      int magnitudes[4] = '{1, 100, 40000, JET_MAX};
      foreach (magnitudes[index]) begin
        for (int skew = 0; skew < 2; skew++) begin
          int phi_a = pair_phi[axis];
          int phi_b = (pair_phi[axis] + 1) % NUM_PHI;
          ev = new($sformatf("axis %0d magnitude %0d skew %0d", axis, magnitudes[index], skew));
          void'(ev.add_jet(2, phi_a, magnitudes[index]));
          void'(ev.add_jet(3, phi_b, magnitudes[index] - skew));
          ev.set_tower(2, phi_a, magnitudes[index] * 4 - skew);
          ev.set_tower(3, phi_b, magnitudes[index] * 4);
          add(ev);
        end
      end
    end

    for (int boundary = 0; boundary < SUM_PHASE_BINS; boundary++) begin
      foreach (offsets[side]) begin
        real angle = boundary * 2.5 + offsets[side];
        ev = new($sformatf("boundary %0d offset %0.3f", boundary, offsets[side]));
        ev.boundary = boundary;
        jets_at_angle(ev, angle, 30000.0 + ($urandom % 30000), 1 + $urandom % (NUM_ROWS - 2));
        towers_at_angle(ev, angle, 100000.0 + ($urandom % 150000), $urandom % NUM_ROWS);
        add(ev);
      end
    end

    // one-LSB and other tiny vectors
    for (int index = 0; index < 64; index++) begin
      ev = new($sformatf("tiny %0d", index));
      for (int count = 0; count <= $urandom % 3; count++) begin
        ev.set_tower($urandom % NUM_ROWS, $urandom % NUM_PHI, 1 + $urandom % 3);
        ev.place_jet($urandom % NUM_ROWS, $urandom % NUM_PHI, 1 + $urandom % 2);
      end
      add(ev);
    end

    // Three equal entries 120 degrees apart cancel up to the table rounding,
    // which leaves vectors of a few LSB in either sign.
    for (int phi = 0; phi < NUM_PHI / 3; phi++) begin
      int weights[3] = '{1, 997, 21845};
      foreach (weights[index]) begin
        ev = new($sformatf("cancelling triple phi %0d weight %0d", phi, weights[index]));
        for (int part = 0; part < 3; part++) begin
          void'(ev.add_jet(part, phi + part * NUM_PHI / 3, weights[index]));
          ev.set_tower(part, phi + part * NUM_PHI / 3, weights[index] * 12);
        end
        add(ev);
      end
    end

    // Jets of three columns whose sum misses zero by at most one LSB in x and
    // y. The search keeps the first few of each (x, y).
    begin
      int columns[4][3] = '{'{0, 25, 47}, '{3, 30, 50}, '{10, 33, 61}, '{5, 29, 53}};
      int found  [3][3];
      foreach (found[i, j]) found[i][j] = 0;
      foreach (columns[set]) begin
        int  a = columns[set][0];
        int  b = columns[set][1];
        int  c = columns[set][2];
        real det = real'(cos_table[a]) * sin_table[b] - real'(cos_table[b]) * sin_table[a];
        for (int third = 1; third <= JET_MAX; third++) begin
          real rhs_x = -real'(cos_table[c]) * third;
          real rhs_y = -real'(sin_table[c]) * third;
          longint first = longint'((rhs_x * sin_table[b] - rhs_y * cos_table[b]) / det);
          longint second = longint'((real'(cos_table[a]) * rhs_y - real'(sin_table[a]) * rhs_x) / det);
          longint x;
          longint y;
          if (first < 1 || first > JET_MAX || second < 1 || second > JET_MAX) continue;
          x = -(first * cos_table[a] + second * cos_table[b] + third * cos_table[c]) >>> 16;
          y = -(first * sin_table[a] + second * sin_table[b] + third * sin_table[c]) >>> 16;
          if (x < -1 || x > 1 || y < -1 || y > 1 || (x == 0 && y == 0)) continue;
          if (found[x+1][y+1] >= 3) continue;
          found[x+1][y+1]++;
          ev = new($sformatf("one-LSB jets %0d %0d %0d", first, second, third));
          void'(ev.add_jet(0, a, int'(first)));
          void'(ev.add_jet(1, b, int'(second)));
          void'(ev.add_jet(2, c, third));
          add(ev);
        end
      end
    end

    // full scale: every tower or jet of one half ring at its maximum
    for (int half = 0; half < 4; half++) begin
      ev = new($sformatf("full scale half %0d", half));
      for (int step = 0; step < NUM_PHI / 2; step++) begin
        int phi = (half * NUM_PHI / 4 + step) % NUM_PHI;
        for (int eta = 0; eta < NUM_ROWS; eta++) begin
          ev.set_tower(eta, phi, ET_MAX);
          void'(ev.add_jet(eta, phi, JET_MAX));
        end
      end
      add(ev);
    end
    ev = new("full scale one column");
    for (int eta = 0; eta < NUM_ROWS; eta++) begin
      ev.set_tower(eta, 7, ET_MAX);
      void'(ev.add_jet(eta, 7, JET_MAX));
    end
    add(ev);

    for (int index = 0; index < random_events; index++) begin
      ev = new($sformatf("quadrant %0d", index));
      fill_random(ev, 1 + $urandom % 4);
      add(ev);
    end
  endfunction

  // Every row of the six columns around phi 0 at one tower value
  function automatic sum_event met_column_event(int value);
    sum_event ev;
    ev = new($sformatf("missing ET columns of %0d", value));
    for (int eta = 0; eta < NUM_ROWS; eta++)
    for (int phi = NUM_PHI - 3; phi < NUM_PHI + 3; phi++) ev.set_tower(eta, phi % NUM_PHI, value);
    return ev;
  endfunction

  function automatic sum_event mht_pair_event(int second);
    sum_event ev;
    ev = new($sformatf("missing HT pair 65535 and %0d", second));
    void'(ev.add_jet(0, 0, JET_MAX));
    void'(ev.add_jet(1, 0, second));
    return ev;
  endfunction

  function automatic void plan_overflow();
    sum_event ev;
    int low;
    int high;

    // ET alone: balanced rows, then one tower to cross 65535.5
    for (int extra = 7; extra <= 8; extra++) begin
      ev = new($sformatf("ET boundary extra %0d", extra));
      for (int phi = 0; phi < NUM_PHI; phi++) ev.set_tower(0, phi, 233015);
      ev.set_tower(1, 5, extra);
      add(ev);
    end

    // HT alone: opposite jets of equal ET
    for (int missing = 0; missing <= 1; missing++) begin
      ev = new($sformatf("HT boundary less %0d", missing));
      void'(ev.add_jet(0, 0, 16384));
      void'(ev.add_jet(0, 36, 16384));
      void'(ev.add_jet(1, 4, 16384));
      void'(ev.add_jet(1, 40, 16384 - missing));
      add(ev);
    end

    // Missing ET over 0xFFFF needs ET over it too, so the search finds the
    // magnitude boundary with ET already overflowing.
    low  = 0;
    high = ET_MAX;
    if (met_magnitude(met_column_event(high)) > JET_MAX) begin
      while (high - low > 1) begin
        int middle = (low + high) / 2;
        if (met_magnitude(met_column_event(middle)) > JET_MAX) high = middle;
        else low = middle;
      end
      add(met_column_event(low));
      add(met_column_event(high));
    end else begin
      $display("NOTE: no missing ET overflow reachable from six columns");
    end

    low  = 0;
    high = JET_MAX;
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      if (mht_magnitude(mht_pair_event(middle)) > JET_MAX) high = middle;
      else low = middle;
    end
    add(mht_pair_event(low));
    add(mht_pair_event(high));

    // one jet at the maximum in every column, magnitude next to 0xFFFF
    for (int phi = 0; phi < NUM_PHI; phi++) begin
      ev = new($sformatf("single jet at the maximum, phi %0d", phi));
      void'(ev.add_jet(phi % NUM_ROWS, phi, JET_MAX));
      add(ev);
    end

    // no wrap: every tower and every jet slot at its maximum
    ev = new("all at the maximum");
    foreach (ev.tower[eta, phi]) ev.set_tower(eta, phi, ET_MAX);
    foreach (ev.cand[eta, slot])
    void'(ev.add_jet(eta, slot * SLOT_PHI + (eta + slot) % SLOT_PHI, JET_MAX));
    add(ev);
    ev = new("all at the maximum, balanced jets");
    foreach (ev.tower[eta, phi]) ev.set_tower(eta, phi, ET_MAX);
    foreach (ev.cand[eta, slot]) void'(ev.add_jet(eta, slot * SLOT_PHI, JET_MAX));
    add(ev);
    ev = new("one column at the maximum");
    for (int eta = 0; eta < NUM_ROWS; eta++) ev.set_tower(eta, 40, ET_MAX);
    add(ev);
  endfunction

  function automatic void plan_ranges();
    sum_event ev;
    int pairs[11][2] = '{
        '{0, NUM_ROWS - 1},
        '{0, 0},
        '{NUM_ROWS - 1, NUM_ROWS - 1},
        '{1, 0},
        '{NUM_ROWS - 1, 0},
        '{5, 4},
        '{0, 63},
        '{63, 63},
        '{NUM_ROWS - 1, 63},
        '{1, NUM_ROWS - 2},
        '{NUM_ROWS / 2, NUM_ROWS / 2 + 1}
    };
    foreach (pairs[index]) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        int first = pairs[index][0];
        int last = pairs[index][1];
        int edges[4] = '{first - 1, first, last, last + 1};
        ev = new($sformatf("range %0d to %0d", first, last));
        ev.params.sum_first = 6'(first);
        ev.params.sum_last = 6'(last);
        ev.params.ht_first = 6'(pairs[(index+repeat_index)%11][0]);
        ev.params.ht_last = 6'(pairs[(index+repeat_index)%11][1]);
        for (int phi = 0; phi < NUM_PHI; phi++) begin
          ev.set_tower(0, phi, 1 + $urandom % 5000);
          ev.set_tower(NUM_ROWS - 1, phi, 1 + $urandom % 5000);
        end
        fill_random(ev, 3);
        foreach (edges[edge_index]) begin
          int eta = edges[edge_index];
          if (eta >= 0 && eta < NUM_ROWS) begin
            ev.place_jet(eta, $urandom % NUM_PHI, 1 + $urandom % 3000);
            ev.set_tower(eta, $urandom % NUM_PHI, 1 + $urandom % ET_MAX);
          end
        end
        edges = '{
            ev.params.ht_first - 1,
            ev.params.ht_first,
            ev.params.ht_last,
            ev.params.ht_last + 1
        };
        foreach (edges[edge_index]) begin
          int eta = edges[edge_index];
          if (eta >= 0 && eta < NUM_ROWS)
            ev.place_jet(eta, $urandom % NUM_PHI, 1 + $urandom % 3000);
        end
        add(ev);
      end
    end

    // HT threshold: jets one below, equal and one above
    for (int index = 0; index < 12; index++) begin
      int thr;
      case (index)
        0: thr = 0;
        1: thr = 1;
        2: thr = JET_MAX;
        3: thr = JET_MAX - 1;
        default: thr = 2 + $urandom % (JET_MAX - 3);
      endcase
      ev = new($sformatf("threshold %0d", thr));
      ev.params.ht_thr = 16'(thr);
      for (int delta = -1; delta <= 1; delta++)
      for (int count = 0; count < 2; count++)
      if (thr + delta > 0 && thr + delta <= JET_MAX)
        ev.place_jet($urandom % NUM_ROWS, $urandom % NUM_PHI, thr + delta);
      fill_random(ev, 1);
      add(ev);
    end
  endfunction

  // Adjacent events on alternate banks whose ranges and threshold differ
  function automatic void plan_banks(int events);
    sum_event ev;
    random_banks = 1'b0;
    for (int index = 0; index < events; index++) begin
      ev = new($sformatf("bank switch %0d", index));
      ev.bank = 1'(index);
      ev.params = random_params();
      if (index % 8 == 0) ev.params = index % 16 == 0 ? full_range(0) : '{0, 0, 1, 0, 16'hFFFF};
      fill_random(ev, 2 + $urandom % 10);
      for (int eta = 0; eta < NUM_ROWS; eta++)
      ev.place_jet(
          eta, $urandom % NUM_PHI,
          (ev.params.ht_thr + $urandom % 3) > JET_MAX ? JET_MAX : ev.params.ht_thr + $urandom % 3);
      add(ev);
    end
    random_banks = 1'b1;
  endfunction

  function automatic void plan_random(int events);
    sum_event ev;
    params_t  params[2];
    params[0] = random_params();
    params[1] = random_params();
    for (int index = 0; index < events; index++) begin
      ev = new($sformatf("random %0d", index));
      ev.bank = 1'($urandom);
      if ($urandom % 5 == 0) params[ev.bank] = random_params();
      ev.params = params[ev.bank];
      case ($urandom % 4)
        0: fill_random(ev, 1 + $urandom % 3);
        1: fill_random(ev, 10 + $urandom % 40);
        2: fill_random(ev, 90 + $urandom % 11);
        default: fill_random(ev, $urandom % 10);
      endcase
      plan.push_back(ev);
    end
  endfunction

  // DRIVER AND MONITOR
  // One process drives and checks. Outputs are read at the clock edge before
  // the DUT updates them, and inputs set here are sampled at the next edge,
  // so a row set in cycle c is the DUT's row of cycle c + 1.
  longint cycle = 0;
  int errors = 0;
  int events_checked = 0;
  bit running = 1'b0;
  bit finished = 1'b0;
  bit words_known = 1'b0;
  bit [SUM_WORDS*CAND_W-1:0] words_held;
  longint bank_busy_until[2] = '{-1, -1};
  longint next_start = 0;
  longint last_row_end = -100;
  bit armed = 1'b0;
  int plan_index = 0;
  int gap = -1;  // empty cycles before the next event, drawn once
  int delayed = 0;  // events held back for a busy bank
  int overlap_cycles = 0;  // jet row of one event beside a tower row of the next
  sum_event in_flight[$];  // launched, jet rows or sum words still to come
  sum_event tower_event;

  function automatic void report_error(string text);
    errors++;
    if (errors <= ERROR_SHOWN) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic string word_text(bit [CAND_W-1:0] word);
    return $sformatf(
        "%08h (value %0d phase %0d overflow %b)",
        word,
        word[SUM_VAL_LSB+:SUM_VAL_W],
        word[SUM_PHASE_LSB+:SUM_PHASE_W],
        word[SUM_OVF_BIT]
    );
  endfunction

  task automatic check_outputs();
    sum_event due_event;
    due_event = null;
    foreach (in_flight[index]) if (in_flight[index].due == cycle) due_event = in_flight[index];
    if (sum_valid !== 1'b0 && sum_valid !== 1'b1) report_error("sum_valid_o unknown");
    if (sum_valid === 1'b1 && due_event == null) report_error("sum_valid_o without an event due");
    if (due_event != null) begin
      if (sum_valid !== 1'b1) begin
        report_error($sformatf("no sum_valid_o for event '%s'", due_event.name));
      end else begin
        string names[SUM_WORDS] = '{"ET", "HT", "missing ET", "missing HT"};
        for (int word = 0; word < SUM_WORDS; word++)
        if (sum_words[word*CAND_W+:CAND_W] !== due_event.words[word])
          report_error($sformatf(
                       "event '%s' bank %0d: %s word %s, expected %s",
                       due_event.name,
                       due_event.bank,
                       names[word],
                       word_text(
                           sum_words[word*CAND_W+:CAND_W]
                       ),
                       word_text(
                           due_event.words[word]
                       )
                       ));
      end
      events_checked++;
      words_held  = sum_words;
      words_known = 1'b1;
    end else if (words_known && sum_words !== words_held) begin
      report_error("sum words changed between events");
    end
    while (in_flight.size() != 0 && in_flight[0].due <= cycle) void'(in_flight.pop_front());
  endtask

  function automatic bit bank_free(sum_event ev, longint now);
    return now > bank_busy_until[ev.bank] || bank_params[ev.bank] == ev.params;
  endfunction

  task automatic set_bank(bit bank, params_t params);
    bank_params[bank] = params;
    sum_eta[bank*SUM_RANGE_W+:SUM_RANGE_W] <= {params.sum_last, params.sum_first};
    ht_eta[bank*SUM_RANGE_W+:SUM_RANGE_W] <= {params.ht_last, params.ht_first};
    ht_thr[bank*SUM_THR_W+:SUM_THR_W] <= params.ht_thr;
  endtask

  task automatic drive_rows(longint row_cycle);
    bit [ROW_CAL_W-1:0] data;
    bit [JET_SLOTS*CAND_W-1:0] cands;
    sum_event jet_event;
    sum_event tower_now;

    // tower rows
    tower_now = tower_event;
    cal_valid <= 1'b0;
    cal_first <= 1'b0;
    cal_last  <= 1'b0;
    cal_eta   <= ETA_W'($urandom);
    cal_bank  <= 1'($urandom);
    cal_data  <= '0;
    if (tower_event != null) begin
      int eta = int'(row_cycle - tower_event.start);
      for (int phi = 0; phi < NUM_PHI; phi++) data[phi*CTW_W+:CTW_W] = tower_event.tower[eta][phi];
      cal_valid <= 1'b1;
      cal_first <= eta == 0;
      cal_last  <= eta == NUM_ROWS - 1;
      cal_eta   <= ETA_W'(eta);
      cal_bank  <= tower_event.bank;
      cal_data  <= data;
      if (eta == NUM_ROWS - 1) begin
        last_row_end = row_cycle;
        tower_event  = null;
      end
    end

    // jet rows, SUM_JET_LAG after the tower row of the same eta
    jet_event = null;
    foreach (in_flight[index])
      if (row_cycle >= in_flight[index].start + SUM_JET_LAG &&
          row_cycle < in_flight[index].start + SUM_JET_LAG + NUM_ROWS)
        jet_event = in_flight[index];
    jet_valid <= 1'b0;
    jet_first <= 1'b0;
    jet_last  <= 1'b0;
    jet_eta   <= ETA_W'($urandom);
    jet_cand  <= '0;
    if (jet_event != null) begin
      int eta = int'(row_cycle - jet_event.start - SUM_JET_LAG);
      if (tower_now != null && tower_now != jet_event) overlap_cycles++;
      for (int slot = 0; slot < JET_SLOTS; slot++)
      cands[slot*CAND_W+:CAND_W] = jet_event.cand[eta][slot];
      jet_valid <= 1'b1;
      jet_first <= eta == 0;
      jet_last  <= eta == NUM_ROWS - 1;
      jet_eta   <= ETA_W'(eta);
      jet_cand  <= cands;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (running) begin
      longint row_cycle;
      row_cycle = cycle + 1;
      check_outputs();

      // launch: parameters of the next event's bank first, then its rows
      if (tower_event == null && plan_index < plan.size()) begin
        sum_event ev;
        ev = plan[plan_index];
        if (!armed && gap < 0)
          gap = ev.gap >= 0 ? ev.gap : gap_fixed >= 0 ? gap_fixed : GAP_MIN + $urandom % 26;
        if (!armed && bank_free(ev, cycle)) begin
          set_bank(ev.bank, ev.params);
          armed = 1'b1;
          next_start = last_row_end + gap + 1;
          if (next_start < row_cycle + 1) next_start = row_cycle + 1;
        end
        if (armed && row_cycle >= next_start) begin
          if (row_cycle > last_row_end + gap + 1 && plan_index != 0) delayed++;
          ev.start = row_cycle;
          ev.due = row_cycle + SUM_LATENCY;
          bank_busy_until[ev.bank] = ev.due;
          in_flight.push_back(ev);
          tower_event = ev;
          armed = 1'b0;
          gap = -1;
          plan_index++;
        end
      end
      drive_rows(row_cycle);
      if (plan_index == plan.size() && tower_event == null && in_flight.size() == 0)
        finished <= 1'b1;
    end else if (rst_n && !sum_valid) begin
      drive_rows(cycle + 1);
    end else if (rst_n) begin
      report_error("sum_valid_o high before any event");
    end
  end

  // MAIN
  initial begin
    string mode;
    int events;
    longint watchdog;
    mode = "random";
    events = 200;
    watchdog = 2_000_000;
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("gap=%d", gap_fixed));
    void'($value$plusargs("watchdog=%d", watchdog));
    for (int phi = 0; phi < NUM_PHI; phi++) begin
      cos_table[phi] = trig_cos(phi);
      sin_table[phi] = trig_sin(phi);
    end
    bank_params[0] = '{0, 0, 0, 0, 0};
    bank_params[1] = '{0, 0, 0, 0, 0};

    case (mode)
      "cordic": plan_cordic(events);
      "overflow": plan_overflow();
      "ranges": plan_ranges();
      "banks": plan_banks(events);
      "random": plan_random(events);
      default: $fatal(1, "unknown mode %s", mode);
    endcase
    foreach (plan[index]) expect_words(plan[index]);
    $display("sum: %0d events planned in mode %s", plan.size(), mode);

    fork
      begin
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog: no end after %0d cycles", watchdog);
      end
    join_none

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    running <= 1'b1;
    wait (finished);
    repeat (SUM_DLY) @(posedge clk);

    $display("sum: %0d events checked, overflow ET %0d HT %0d missing ET %0d missing HT %0d",
             events_checked, overflow_hits[0], overflow_hits[1], overflow_hits[2],
             overflow_hits[3]);
    for (int vector = 0; vector < 2; vector++)
    $display(
        "sum: %s vectors, quadrants %0d %0d %0d %0d, axis %0d, zero %0d",
        vector == 0 ? "missing ET" : "missing HT",
        quadrant_hits[vector][0],
        quadrant_hits[vector][1],
        quadrant_hits[vector][2],
        quadrant_hits[vector][3],
        quadrant_hits[vector][4],
        quadrant_hits[vector][5]
    );
    for (int vector = 0; vector < 2; vector++)
    $display(
        "sum: %s, %0d within one LSB, bin edges %0d above %0d below %0d elsewhere",
        vector == 0 ? "missing ET" : "missing HT",
        lsb_hits[vector],
        edge_sides[vector][0],
        edge_sides[vector][1],
        edge_sides[vector][2]
    );
    $display(
        "sum: %0d events delayed for a busy bank, %0d cycles of jet and tower rows of two events",
        delayed, overlap_cycles);
    if (events_checked != plan.size()) report_error("not every event checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
