package amu_model_pkg;

`include "amu_defs.vh"

  // CRC-32 AS ZLIB COMPUTES IT
  // Kept in SystemVerilog, so that a bench with the model needs no foreign
  // code. The model bench checks it against zlib.
  localparam bit [31:0] CRC32_NIBBLE[16] = '{
    32'h0000_0000, 32'h1DB7_1064, 32'h3B6E_20C8, 32'h26D9_30AC,
    32'h76DC_4190, 32'h6B6B_51F4, 32'h4DB2_6158, 32'h5005_713C,
    32'hEDB8_8320, 32'hF00F_9344, 32'hD6D6_A3E8, 32'hCB61_B38C,
    32'h9B64_C2B0, 32'h86D3_D2D4, 32'hA00A_E278, 32'hBDBD_F21C
  };

  // zlib crc32() continued over the nbytes low bytes of data, byte 0 first
  function automatic bit [31:0] crc32_word(bit [31:0] crc, bit [63:0] data, int nbytes);
    /*verilator no_inline_task*/
    bit [31:0] value = ~crc;
    for (int i = 0; i < 2 * nbytes; i++)
      value = (value >> 4) ^ CRC32_NIBBLE[value[3:0] ^ data[4*i+:4]];
    return ~value;
  endfunction

  localparam integer HIST_DEPTH = 256;
  localparam integer CNT_EVENTS = 0;
  localparam integer CNT_FRAMES = 1;
  localparam integer CNT_COMMITS = 2;
  localparam integer CNT_REFUSED_WRITE_PENDING = 3;
  localparam integer CNT_REFUSED_BUSY = 4;
  localparam integer CNT_REFUSED_TOO_LATE = 5;
  localparam integer CNT_REFUSED_CRC = 6;
  localparam integer CNT_ACCEPTS = 7;
  localparam integer CNT_RESYNCS = 8;
  localparam integer CNT_ORBIT_ERRORS = 9;
  localparam integer CNT_SATURATIONS = 10;
  localparam integer CNT_DROPPED = 11;
  localparam integer CNT_ROWS_CUT = 12;
  localparam integer CNT_REFUSED_UNCORRECTABLE = 13;
  localparam integer CNT_ECC_CORRECTED0 = 14;         // group g at 14 + 2g
  localparam integer CNT_ECC_UNCORRECTABLE0 = 15;     // group g at 15 + 2g
  localparam integer NUM_COUNTERS = 22;

  // COMMIT STATES AND OUTCOMES
  localparam integer COMMIT_IDLE = 0;
  localparam integer COMMIT_CHECKING = 1;
  localparam integer COMMIT_ARMED = 2;

  localparam integer OUTCOME_NONE = 0;
  localparam integer OUTCOME_CHECKING = 1;
  localparam integer OUTCOME_ARMED = 2;
  localparam integer OUTCOME_SWITCHED = 3;
  localparam integer OUTCOME_WRITE_PENDING = 4;
  localparam integer OUTCOME_BUSY = 5;
  localparam integer OUTCOME_TOO_LATE = 6;
  localparam integer OUTCOME_CRC_MISMATCH = 7;
  localparam integer OUTCOME_UNCORRECTABLE = 8;

  localparam bit [31:0] ECC_CTRL_RESET = 32'h0004_0001;
  localparam bit [31:0] ECC_CTRL_MASK = 32'h00FF_FF01;
  localparam integer ECC_WRITEBACK_WAIT = 2000;  // a write-back still due after scrubbing stops

  localparam integer EG_ISO_BASE = 'h3000;
  localparam integer TAU_ISO_BASE = 'h3800;
  localparam integer EG_CLUSTER_HALF = 1;
  localparam integer EG_ISO_HALF = 3;

  // SLOT AND ORBIT LENGTHS
  // Kept apart from the design's build file, so that a wrong figure there
  // shows at the ports.
`ifdef AMU_BUILD_SMALL
  localparam integer SPEC_SLOT_CROSSINGS = 4;
  localparam integer SPEC_SLOTS_PER_ORBIT = 891;
`elsif AMU_BUILD_LARGE
  localparam integer SPEC_SLOT_CROSSINGS = 9;
  localparam integer SPEC_SLOTS_PER_ORBIT = 396;
`else
`error "the model runs in the large and small builds only"
`endif

  // crossing ID of the first crossing of slot s after a marker
  function automatic bit [11:0] slot_crossing_id(longint slot);
    return 12'((slot % SPEC_SLOTS_PER_ORBIT) * SPEC_SLOT_CROSSINGS);
  endfunction

  // Large-radius blocks of 3 x 3 towers, seeds dominating 5 x 5 blocks
  localparam integer LRJ_SIDE = 3;
  localparam integer LRJ_COLUMNS = NUM_PHI / LRJ_SIDE;
  localparam integer LRJ_ROWS = (NUM_ROWS + LRJ_SIDE - 1) / LRJ_SIDE;
  localparam integer LRJ_HALF = 2;

  // Frame spy map, the same in both builds
  localparam integer FSPY_BASE = 'h80000;
  localparam integer FSPY_ENTRY = 'h200;
  localparam integer FSPY_WORD = 32;
  localparam integer FSPY_LINK = 8;
  localparam integer FSPY_ENTRIES = 32;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam integer SCALAR_WORD_MASK[CFG_SCALAR_WORDS] = '{
      'h7FFF, 'h1, 'h3FF, 'h3FF, 'h3FFF, 'h7, 'h3F3F, 'h3F3F, 'hFFFF, 'h3FF, 'h3FFF, 'h7,
      'h3FFF, 'hFFFF
  };

  typedef struct {
    int unsigned et;
    int eta;
    int phi;
    bit sat;
    bit iso;
  } jet_t;

  // a - b modulo 2^32 below 2^31
  function automatic bit serial_ge(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference;
    difference = a - b;
    return difference[31] == 1'b0;
  endfunction

  // FRAME SPY MAP

  function automatic int unsigned frame_spy_address(int entry, int word, int link);
    return FSPY_BASE + FSPY_ENTRY * entry + FSPY_WORD * word + FSPY_LINK * link;
  endfunction

  // Entry, frame word and output link of a frame spy beat. Returns 0 for an
  // address outside the frame spy or in the gap after the frame words.
  function automatic bit frame_spy_decode(int unsigned address, output int entry, output int word,
                                          output int link);
    int unsigned offset;
    entry = -1;
    word = -1;
    link = -1;
    if (address < FSPY_BASE || address >= FSPY_BASE + FSPY_ENTRIES * FSPY_ENTRY) return 1'b0;
    offset = address - FSPY_BASE;
    entry = offset / FSPY_ENTRY;
    word = (offset % FSPY_ENTRY) / FSPY_WORD;
    link = (offset % FSPY_WORD) / FSPY_LINK;
    return word < OFM_FRAME_WORDS;
  endfunction

  // BANKED SPACE MAP

  // Implemented bits of a banked offset. Returns 0 for an offset outside
  // the built part of the map.
  function automatic bit bank_word_info(int unsigned offset, output bit [31:0] implemented);
    int unsigned index;
    implemented = '0;
    if (offset[1:0] != 2'b00) return 1'b0;
    index = offset >> 2;
    if (index < CFG_SCALAR_WORDS) begin
      implemented = SCALAR_WORD_MASK[index];
      return 1'b1;
    end
    if (offset >= 'h800 && offset < 'h800 + 4 * NUM_ROWS * CAL_SEGMENTS) begin
      implemented = 32'h7FFF_FFFF;
      return 1'b1;
    end
    if (offset >= 'h1000 && offset < 'h1000 + 16 * NUM_ROWS) begin
      case ((offset >> 2) % 4)
        0, 1: implemented = 32'hFFFF_FFFF;
        2: implemented = 32'h0000_00FF;
        default: return 1'b0;
      endcase
      return 1'b1;
    end
    if (offset >= 'h2000 && offset < 'h2000 + 4 * NUM_ROWS * 2 * JCAL_SEGMENTS) begin
      implemented = (((offset - 'h2000) >> 2) % 2 == 0) ? 32'h1FFF_FFFF : 32'h0000_FFFF;
      return 1'b1;
    end
    if (offset >= EG_ISO_BASE && offset < EG_ISO_BASE + 4 * EG_ETA_BINS * EG_ET_BINS) begin
      implemented = 32'h0000_FFFF;
      return 1'b1;
    end
    if (offset >= TAU_ISO_BASE && offset < TAU_ISO_BASE + 4 * EG_ETA_BINS * EG_ET_BINS) begin
      implemented = 32'h0000_FFFF;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Offsets in the order the bank check reads them
  function automatic void bank_crc_order(ref int unsigned order[$]);
    order.delete();
    for (int i = 0; i < CFG_SCALAR_WORDS; i++) order.push_back(4 * i);
    for (int i = 0; i < NUM_ROWS * CAL_SEGMENTS; i++) order.push_back('h800 + 4 * i);
    for (int r = 0; r < NUM_ROWS; r++)
      for (int w = 0; w < CAL_MASK_WORDS; w++) order.push_back('h1000 + 4 * (4 * r + w));
    for (int i = 0; i < NUM_ROWS * 2 * JCAL_SEGMENTS; i++) order.push_back('h2000 + 4 * i);
    for (int i = 0; i < EG_ETA_BINS * EG_ET_BINS; i++) order.push_back(EG_ISO_BASE + 4 * i);
    for (int i = 0; i < EG_ETA_BINS * EG_ET_BINS; i++) order.push_back(TAU_ISO_BASE + 4 * i);
  endfunction

  // BANK CONTENT

  class amu_bank;
    bit [31:0] word[int unsigned];

    function bit [31:0] get(int unsigned offset);
      return word.exists(offset) ? word[offset] : 32'h0;
    endfunction

    function void set(int unsigned offset, bit [31:0] value);
      bit [31:0] implemented;
      if (bank_word_info(offset, implemented)) word[offset] = value & implemented;
    endfunction

    function void clear();
      word.delete();
    endfunction

    function amu_bank copy();
      amu_bank other = new();
      other.word = word;
      return other;
    endfunction

    function bit [31:0] crc();
      int unsigned order[$];
      bit [31:0] value;
      value = 32'h0;
      bank_crc_order(order);
      foreach (order[i]) value = crc32_word(value, {32'h0, get(order[i])}, 4);
      return value;
    endfunction
  endclass

`include "amu_ecc_model.svh"

  // Decoded fields of one bank, as an event sees them
  class amu_bank_cfg;
    bit [14:0] config_id;
    bit pus_mode;
    bit [9:0] jet_seed_thr;
    bit [8:0] cal_bp[NUM_ROWS][CAL_SEGMENTS];
    bit [11:0] cal_slope[NUM_ROWS][CAL_SEGMENTS];
    bit [9:0] cal_offset[NUM_ROWS][CAL_SEGMENTS];
    bit [NUM_PHI-1:0] tower_mask[NUM_ROWS];
    bit [16:0] jcal_bp[NUM_ROWS][JCAL_SEGMENTS];
    bit [11:0] jcal_slope[NUM_ROWS][JCAL_SEGMENTS];
    bit [15:0] jcal_offset[NUM_ROWS][JCAL_SEGMENTS];
    bit [9:0] eg_seed_thr;
    bit [13:0] eg_cluster_thr;
    bit [2:0] eg_had_max;
    bit [15:0] eg_iso[EG_ETA_BINS][EG_ET_BINS];
    bit [5:0] sum_first;
    bit [5:0] sum_last;
    bit [5:0] ht_first;
    bit [5:0] ht_last;
    bit [15:0] ht_thr;
    bit [9:0] tau_seed_thr;
    bit [13:0] tau_thr;
    bit [2:0] tau_had_min;
    bit [15:0] tau_iso[EG_ETA_BINS][EG_ET_BINS];
    bit [13:0] lrj_seed_thr;
    bit [15:0] lrj_thr;

    function new(amu_bank bank = null);
      bit [31:0] value;
      if (bank == null) return;
      config_id = bank.get('h0) & 'h7FFF;
      pus_mode = bank.get('h4) & 1;
      jet_seed_thr = bank.get('h8) & 'h3FF;
      eg_seed_thr = bank.get('hC) & 'h3FF;
      eg_cluster_thr = bank.get('h10) & 'h3FFF;
      eg_had_max = bank.get('h14) & 'h7;
      value = bank.get('h18);
      sum_first = value[5:0];
      sum_last = value[13:8];
      value = bank.get('h1C);
      ht_first = value[5:0];
      ht_last = value[13:8];
      ht_thr = bank.get('h20) & 'hFFFF;
      tau_seed_thr = bank.get('h24) & 'h3FF;
      tau_thr = bank.get('h28) & 'h3FFF;
      tau_had_min = bank.get('h2C) & 'h7;
      lrj_seed_thr = bank.get('h30) & 'h3FFF;
      lrj_thr = bank.get('h34) & 'hFFFF;
      for (int b = 0; b < EG_ETA_BINS; b++)
        for (int k = 0; k < EG_ET_BINS; k++) begin
          eg_iso[b][k] = bank.get(EG_ISO_BASE + 4 * (16 * b + k));
          tau_iso[b][k] = bank.get(TAU_ISO_BASE + 4 * (16 * b + k));
        end
      for (int r = 0; r < NUM_ROWS; r++) begin
        for (int s = 0; s < CAL_SEGMENTS; s++) begin
          value = bank.get('h800 + 4 * (8 * r + s));
          cal_bp[r][s] = value[8:0];
          cal_slope[r][s] = value[20:9];
          cal_offset[r][s] = value[30:21];
        end
        tower_mask[r] = {bank.get('h1000 + 4 * (4 * r + 2)) & 'hFF,
                         bank.get('h1000 + 4 * (4 * r + 1)),
                         bank.get('h1000 + 4 * (4 * r))};
        for (int s = 0; s < JCAL_SEGMENTS; s++) begin
          value = bank.get('h2000 + 4 * (16 * r + 2 * s));
          jcal_bp[r][s] = value[16:0];
          jcal_slope[r][s] = value[28:17];
          value = bank.get('h2004 + 4 * (16 * r + 2 * s));
          jcal_offset[r][s] = value[15:0];
        end
      end
    endfunction
  endclass

  // TOWER CALIBRATION

  function automatic bit [17:0] calibrate_et(bit [8:0] raw, int ring, amu_bank_cfg cfg);
    int segment;
    longint y;
    if (raw == 0) return 18'h0;
    if (raw == TWR_ET_SAT) return CAL_ET_MAX;
    segment = -1;
    for (int s = 0; s < CAL_SEGMENTS; s++) if (raw >= cfg.cal_bp[ring][s]) segment = s;
    if (segment < 0) return 18'h0;
    y = longint'(cfg.cal_offset[ring][segment]) * 256
        + longint'(cfg.cal_slope[ring][segment]) * (longint'(raw) - cfg.cal_bp[ring][segment]);
    if (y > CAL_ET_MAX) y = CAL_ET_MAX;
    return y[17:0];
  endfunction

  // JET CALIBRATION

  function automatic int unsigned calibrate_jet(longint x, int ring, amu_bank_cfg cfg);
    int segment;
    longint y;
    longint et;
    if (x <= 0) return 0;
    segment = -1;
    for (int s = 0; s < JCAL_SEGMENTS; s++)
      if (x >= longint'(cfg.jcal_bp[ring][s]) * 256) segment = s;
    if (segment < 0) return 0;
    y = longint'(cfg.jcal_offset[ring][segment]) * (longint'(1) << 18)
        + longint'(cfg.jcal_slope[ring][segment]) * (x - longint'(cfg.jcal_bp[ring][segment]) * 256);
    et = (y + (longint'(1) << 17)) >>> 18;
    if (et > 'hFFFF) et = 'hFFFF;
    return int'(et);
  endfunction

  // JET FINDER

  class amu_jet_finder;
    int unsigned et[NUM_ROWS][NUM_PHI];
    bit sat[NUM_ROWS][NUM_PHI];
    bit [2:0] had[NUM_ROWS][NUM_PHI];

    function int unsigned at(int eta, int phi);
      if (eta < 0 || eta >= NUM_ROWS) return 0;
      return et[eta][(phi % NUM_PHI + NUM_PHI) % NUM_PHI];
    endfunction

    function bit sat_at(int eta, int phi);
      if (eta < 0 || eta >= NUM_ROWS) return 0;
      return sat[eta][(phi % NUM_PHI + NUM_PHI) % NUM_PHI];
    endfunction

    function longint box(int eta0, int eta1, int phi0, int phi1);
      longint total = 0;
      for (int e = eta0; e <= eta1; e++) for (int p = phi0; p <= phi1; p++) total += at(e, p);
      return total;
    endfunction

    // Centre-row tie-break of one row, neighbours up to reach columns away
    function void row_condition(int eta, int reach, output bit centre[NUM_PHI]);
      bit t[NUM_PHI];
      bit f[NUM_PHI];
      bit any_clean;
      int highest_t;
      int unsigned e;
      any_clean = 0;
      highest_t = -1;
      for (int p = 0; p < NUM_PHI; p++) begin
        e = at(eta, p);
        t[p] = 1;
        f[p] = 0;
        for (int k = 1; k <= reach; k++) begin
          if (e < at(eta, p + k) || e < at(eta, p - k)) t[p] = 0;
          if (e == at(eta, p + k)) f[p] = 1;
        end
        if (t[p] && !f[p]) any_clean = 1;
        if (t[p]) highest_t = p;
      end
      for (int p = 0; p < NUM_PHI; p++)
        centre[p] = t[p] && (!f[p] || (!any_clean && p == highest_t));
    endfunction

    function bit is_seed(int eta, int phi, bit centre_ok, int unsigned thr, int reach);
      int unsigned e;
      e = at(eta, phi);
      if (e < thr * 256) return 0;
      if (!centre_ok) return 0;
      for (int d = 1; d <= reach; d++)
        for (int k = -reach; k <= reach; k++) begin
          if (e <= at(eta + d, phi + k)) return 0;
          if (e < at(eta - d, phi + k)) return 0;
        end
      return 1;
    endfunction

    function bit box_sat(int eta0, int eta1, int phi0, int phi1);
      for (int e = eta0; e <= eta1; e++)
        for (int p = phi0; p <= phi1; p++) if (sat_at(e, p)) return 1;
      return 0;
    endfunction

    // Jets of the event in raster order, ET 0 included
    function void find(amu_bank_cfg cfg, ref jet_t jets[$]);
      bit centre[NUM_PHI];
      longint sum;
      longint strip[4];
      longint pileup;
      longint low3;
      bit window_sat;
      jet_t jet;
      jets.delete();
      for (int eta = 0; eta < NUM_ROWS; eta++) begin
        row_condition(eta, WIN_HALF, centre);
        for (int phi = 0; phi < NUM_PHI; phi++) begin
          if (!is_seed(eta, phi, centre[phi], cfg.jet_seed_thr, WIN_HALF)) continue;
          sum = box(eta - WIN_HALF, eta + WIN_HALF, phi - WIN_HALF, phi + WIN_HALF);
          if (cfg.pus_mode) begin
            strip[0] = box(eta - WIN_REACH, eta - WIN_HALF - 1, phi - WIN_HALF, phi + WIN_HALF);
            strip[1] = box(eta + WIN_HALF + 1, eta + WIN_REACH, phi - WIN_HALF, phi + WIN_HALF);
            strip[2] = box(eta - WIN_HALF, eta + WIN_HALF, phi - WIN_REACH, phi - WIN_HALF - 1);
            strip[3] = box(eta - WIN_HALF, eta + WIN_HALF, phi + WIN_HALF + 1, phi + WIN_REACH);
            low3 = strip[0] + strip[1] + strip[2] + strip[3];
            pileup = strip[0];
            for (int i = 1; i < 4; i++) if (strip[i] > pileup) pileup = strip[i];
            pileup = low3 - pileup;
            sum = (sum > pileup) ? sum - pileup : 0;
          end
          window_sat = box_sat(eta - WIN_HALF, eta + WIN_HALF, phi - WIN_HALF, phi + WIN_HALF);
          jet.eta = eta;
          jet.phi = phi;
          jet.et = window_sat ? 'hFFFF : calibrate_jet(sum, eta, cfg);
          jet.sat = (jet.et == 'hFFFF);
          jet.iso = 0;
          jets.push_back(jet);
        end
      end
    endfunction

    // e/γ clusters of the event in raster order, ET 0 included
    function void find_eg(amu_bank_cfg cfg, ref jet_t clusters[$]);
      bit centre[NUM_PHI];
      longint cluster;
      longint isolation;
      int et_bin;
      jet_t item;
      clusters.delete();
      for (int eta = 0; eta < NUM_ROWS; eta++) begin
        row_condition(eta, EG_CLUSTER_HALF, centre);
        for (int phi = 0; phi < NUM_PHI; phi++) begin
          if (!is_seed(eta, phi, centre[phi], cfg.eg_seed_thr, EG_CLUSTER_HALF)) continue;
          cluster = box(eta - EG_CLUSTER_HALF, eta + EG_CLUSTER_HALF, phi - EG_CLUSTER_HALF,
                        phi + EG_CLUSTER_HALF);
          item.sat = box_sat(eta - EG_CLUSTER_HALF, eta + EG_CLUSTER_HALF, phi - EG_CLUSTER_HALF,
                             phi + EG_CLUSTER_HALF);
          if (had[eta][phi] > cfg.eg_had_max) continue;
          if (cluster < longint'(cfg.eg_cluster_thr) * 256 && !item.sat) continue;
          isolation = box(eta - EG_ISO_HALF, eta + EG_ISO_HALF, phi - EG_ISO_HALF,
                          phi + EG_ISO_HALF) - cluster;
          et_bin = int'(cluster >> 12);
          if (et_bin > EG_ET_BINS - 1) et_bin = EG_ET_BINS - 1;
          item.eta = eta;
          item.phi = phi;
          item.et = item.sat ? 'hFFFF : int'((cluster + 128) >> 8);
          item.iso = isolation <= longint'(cfg.eg_iso[eta/EG_RINGS_PER_BIN][et_bin]) * 256;
          clusters.push_back(item);
        end
      end
    endfunction

    // τ candidates of the event in raster order, ET 0 included
    function void find_tau(amu_bank_cfg cfg, ref jet_t taus[$]);
      bit centre[NUM_PHI];
      longint core;
      longint strip[TAU_STRIPS];
      longint energy;
      longint isolation;
      int et_bin;
      jet_t item;
      taus.delete();
      for (int eta = 0; eta < NUM_ROWS; eta++) begin
        row_condition(eta, TAU_REACH, centre);
        for (int phi = 0; phi < NUM_PHI; phi++) begin
          if (!is_seed(eta, phi, centre[phi], cfg.tau_seed_thr, TAU_REACH)) continue;
          if (had[eta][phi] < cfg.tau_had_min) continue;
          core = box(eta - 1, eta + 1, phi - 1, phi + 1);
          strip[0] = box(eta + 2, eta + 2, phi - 1, phi + 1);
          strip[1] = box(eta - 2, eta - 2, phi - 1, phi + 1);
          strip[2] = box(eta - 1, eta + 1, phi + 2, phi + 2);
          strip[3] = box(eta - 1, eta + 1, phi - 2, phi - 2);
          energy = strip[0];
          for (int i = 1; i < TAU_STRIPS; i++) if (strip[i] > energy) energy = strip[i];
          energy += core;
          item.sat = sat[eta][phi];
          if (energy < longint'(cfg.tau_thr) * 256 && !item.sat) continue;
          isolation = box(eta - EG_ISO_HALF, eta + EG_ISO_HALF, phi - EG_ISO_HALF,
                          phi + EG_ISO_HALF) - energy;
          et_bin = int'(energy >> 12);
          if (et_bin > EG_ET_BINS - 1) et_bin = EG_ET_BINS - 1;
          item.eta = eta;
          item.phi = phi;
          item.et = item.sat ? 'hFFFF : int'((energy + 128) >> 8);
          item.iso = isolation <= longint'(cfg.tau_iso[eta/EG_RINGS_PER_BIN][et_bin]) * 256;
          taus.push_back(item);
        end
      end
    endfunction

    // LARGE-RADIUS JETS

    // Block rows outside the grid read as zero blocks, and block columns wrap
    function longint block(int row, int column);
      if (row < 0 || row >= LRJ_ROWS) return 0;
      column = (column % LRJ_COLUMNS + LRJ_COLUMNS) % LRJ_COLUMNS;
      return box(LRJ_SIDE * row, LRJ_SIDE * row + LRJ_SIDE - 1, LRJ_SIDE * column,
                 LRJ_SIDE * column + LRJ_SIDE - 1);
    endfunction

    function bit block_sat(int row, int column);
      if (row < 0 || row >= LRJ_ROWS) return 0;
      column = (column % LRJ_COLUMNS + LRJ_COLUMNS) % LRJ_COLUMNS;
      return box_sat(LRJ_SIDE * row, LRJ_SIDE * row + LRJ_SIDE - 1, LRJ_SIDE * column,
                     LRJ_SIDE * column + LRJ_SIDE - 1);
    endfunction

    // Centre-row condition over the block columns of one block row
    function void block_row_condition(int row, output bit centre[LRJ_COLUMNS]);
      bit t[LRJ_COLUMNS];
      bit f[LRJ_COLUMNS];
      bit any_clean;
      int highest_t;
      longint b;
      any_clean = 0;
      highest_t = -1;
      for (int c = 0; c < LRJ_COLUMNS; c++) begin
        b = block(row, c);
        t[c] = 1;
        f[c] = 0;
        for (int k = 1; k <= LRJ_HALF; k++) begin
          if (b < block(row, c + k) || b < block(row, c - k)) t[c] = 0;
          if (b == block(row, c + k)) f[c] = 1;
        end
        if (t[c] && !f[c]) any_clean = 1;
        if (t[c]) highest_t = c;
      end
      for (int c = 0; c < LRJ_COLUMNS; c++)
        centre[c] = t[c] && (!f[c] || (!any_clean && c == highest_t));
    endfunction

    function bit is_block_seed(int row, int column, bit centre_ok, int unsigned thr);
      longint b;
      b = block(row, column);
      if (b < longint'(thr) * 256) return 0;
      if (!centre_ok) return 0;
      for (int d = 1; d <= LRJ_HALF; d++)
        for (int k = -LRJ_HALF; k <= LRJ_HALF; k++) begin
          if (b <= block(row + d, column + k)) return 0;
          if (b < block(row - d, column + k)) return 0;
        end
      return 1;
    endfunction

    // Large-radius jets of the event in raster order of the seed blocks, ET 0 included
    function void find_lrj(amu_bank_cfg cfg, ref jet_t lrjs[$]);
      bit centre[LRJ_COLUMNS];
      longint sum;
      longint et;
      jet_t item;
      lrjs.delete();
      for (int row = 0; row < LRJ_ROWS; row++) begin
        block_row_condition(row, centre);
        for (int column = 0; column < LRJ_COLUMNS; column++) begin
          if (!is_block_seed(row, column, centre[column], cfg.lrj_seed_thr)) continue;
          sum = 0;
          item.sat = 0;
          for (int d = -LRJ_HALF; d <= LRJ_HALF; d++)
            for (int k = -LRJ_HALF; k <= LRJ_HALF; k++) begin
              sum += block(row + d, column + k);
              if (block_sat(row + d, column + k)) item.sat = 1;
            end
          if (sum < longint'(cfg.lrj_thr) * 256 && !item.sat) continue;
          et = (sum + 128) >>> 8;
          if (et > 'hFFFF) et = 'hFFFF;
          item.et = item.sat ? 'hFFFF : int'(et);
          item.sat = (item.et == 'hFFFF);
          item.iso = 0;
          item.eta = LRJ_SIDE * row + 1;
          item.phi = LRJ_SIDE * column + 1;
          lrjs.push_back(item);
        end
      end
    endfunction
  endclass

  function automatic bit jet_before(jet_t a, jet_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.eta != b.eta) return a.eta < b.eta;
    return a.phi < b.phi;
  endfunction

  // Best TOP_N of non-zero ET, padded with zero words
  function automatic void jet_list(jet_t jets[$], output bit [31:0] words[TOP_N]);
    jet_t kept[$];
    jet_t item;
    int position;
    foreach (jets[i]) begin
      if (jets[i].et == 0) continue;
      position = kept.size();
      while (position > 0 && jet_before(jets[i], kept[position-1])) position--;
      kept.insert(position, jets[i]);
    end
    for (int i = 0; i < TOP_N; i++) begin
      words[i] = 32'h0;
      if (i < kept.size()) begin
        item = kept[i];
        words[i][15:0] = item.et[15:0];
        words[i][21:16] = item.eta[5:0];
        words[i][28:22] = item.phi[6:0];
        words[i][29] = item.sat;
        words[i][30] = item.iso;
      end
    end
  endfunction

  // EVENT RECORD

  class amu_event;
    longint slot_start;
    longint tag_cycle;
    longint trailer_cycle;      // latest allowed trailer arrival
    longint crc_cycle;
    longint frame_start;
    longint last_word_cycle;    // latest trailer actually received, -1 if none
    int window;
    bit window_taken;              // WINDOW fixed at the opening of the window
    bit [11:0] bcid;
    bit [31:0] number;
    bit predicted;
    bit restart;
    bit bank;
    amu_bank_cfg cfg;
    bit [NUM_LINKS-1:0] mask;
    bit [NUM_LINKS-1:0] errored;
    bit [NUM_LINKS-1:0] checked;   // SOF at its locked position, rows and trailer checked
    int position[NUM_LINKS];       // cycle of the SOF of each checked link
    bit tower_saturated;           // header word 0 bit 61
    bit saturated;                 // CRC word bit 32, towers or sum overflow
    bit built;
    bit dropped;
    bit ghost;                     // slot without an event, links checked only
    bit cut;                       // rows cut by a marker that moved the phase
    bit link_cut;                  // link checks end at cut_cycle
    longint cut_cycle;
    bit number_only;               // a number and no event, slot 0 after a phase move or too_soon
    longint window_open;           // first cycle a start-of-frame word can be seen
    bit no_window;                 // no window opened: no vote, no number, no link checked
    bit too_soon;                  // tag under NUM_ROWS + 14 cycles after the event before
    bit sof_only;                  // tag under NUM_ROWS + 4 after it: start-of-frame words only
    amu_event previous;            // the event before, for the spacing of a too_soon slot
    bit [31:0] raw_rows[NUM_ROWS][NUM_LINKS];
    bit [63:0] frame[OFM_LINKS][OFM_FRAME_WORDS];
    bit [31:0] jet_words[TOP_N];
    bit [31:0] eg_words[TOP_N];
    bit [31:0] tau_words[TOP_N];
    bit [31:0] lrj_words[TOP_N];
    bit [31:0] sum_words[OFM_SUM_SLOTS];
    bit sum_overflow;
    jet_t jets[$];                 // every jet found, for the sums and the accuracy dump
    jet_t lrjs[$];                 // every large-radius jet found
    int unsigned tower_et[NUM_ROWS][NUM_PHI];
    bit cfgerr;                    // header word 1 bit 46
    bit alt_pending;               // a flip fell while the event read its tables
    amu_event alt;                 // the event as it reads with the flip
  endclass

  function automatic void build_frame(amu_event ev);
    bit [31:0] slot[OFM_SLOTS];
    bit [63:0] header0;
    bit [31:0] crc;
    foreach (slot[i]) slot[i] = 32'h0;
    for (int i = 0; i < TOP_N; i++) slot[OFM_JET_SLOT0+i] = ev.jet_words[i];
    for (int i = 0; i < TOP_N; i++) slot[OFM_EG_SLOT0+i] = ev.eg_words[i];
    for (int i = 0; i < TOP_N; i++) slot[OFM_TAU_SLOT0+i] = ev.tau_words[i];
    for (int i = 0; i < TOP_N; i++) slot[OFM_LRJ_SLOT0+i] = ev.lrj_words[i];
    for (int i = 0; i < OFM_SUM_SLOTS; i++) slot[OFM_SUM_SLOT0+i] = ev.sum_words[i];

    header0 = '0;
    header0[31:0] = ev.number;
    header0[43:32] = ev.bcid;
    header0[58:44] = ev.cfg.config_id;
    header0[59] = ev.bank;
    header0[60] = ev.predicted;
    header0[61] = ev.tower_saturated;
    header0[62] = |ev.errored;
    header0[63] = ev.restart;

    for (int k = 0; k < OFM_LINKS; k++) begin
      ev.frame[k][0] = header0;
      ev.frame[k][1] = '0;
      ev.frame[k][1][35:0] = ev.mask;
      ev.frame[k][1][44:36] = ev.errored[9*k+:9];
      ev.frame[k][1][45] = ev.cut;
      ev.frame[k][1][HDR1_CFGERR_BIT] = ev.cfgerr;
      for (int p = 0; p < OFM_PAYLOAD_WORDS; p++)
        ev.frame[k][2+p] = {slot[8*p+2*k+1], slot[8*p+2*k]};
      crc = 32'h0;
      for (int w = 0; w < 2 + OFM_PAYLOAD_WORDS; w++)
        crc = crc32_word(crc, ev.frame[k][w], 8);
      ev.frame[k][2+OFM_PAYLOAD_WORDS] = {31'h0, ev.saturated, crc};
    end
  endfunction

  // ENERGY SUMS

  localparam integer VECTOR_STEPS = 10;
  localparam longint ATAN_STEP[VECTOR_STEPS] = '{
      73728, 43524, 22997, 11674, 5859, 2933, 1467, 733, 367, 183
  };
  localparam longint GAIN_INVERSE = 636751;
  localparam longint PHASE_CLAMP = 147455;

  // round(v × 2^24), halves away from zero
  function automatic longint trig_entry(real value);
    real scaled = value * 16777216.0;
    return (scaled >= 0.0) ? longint'($floor(scaled + 0.5)) : -longint'($floor(-scaled + 0.5));
  endfunction

  function automatic longint trig_cos(int phi);
    return trig_entry($cos((phi + 0.5) * 5.0 * 3.14159265358979323846 / 180.0));
  endfunction

  function automatic longint trig_sin(int phi);
    return trig_entry($sin((phi + 0.5) * 5.0 * 3.14159265358979323846 / 180.0));
  endfunction

  function automatic bit in_range(int eta, bit [5:0] first, bit [5:0] last);
    return eta >= first && eta <= last;
  endfunction

  // Magnitude and phase bin of a vector in units of 1/256
  function automatic void vector_reduce(longint x, longint y, output longint magnitude,
                                        output int phase);
    int quadrant;
    longint xi;
    longint yi;
    longint zi;
    longint x_next;
    if (x == 0 && y == 0) begin
      magnitude = 0;
      phase = 0;
      return;
    end
    if (x > 0 && y >= 0) begin
      quadrant = 0;
      xi = x;
      yi = y;
    end else if (x <= 0 && y > 0) begin
      quadrant = 1;
      xi = y;
      yi = -x;
    end else if (x < 0 && y <= 0) begin
      quadrant = 2;
      xi = -x;
      yi = -y;
    end else begin
      quadrant = 3;
      xi = -y;
      yi = x;
    end
    zi = 0;
    for (int i = 0; i < VECTOR_STEPS; i++) begin
      if (yi >= 0) begin
        x_next = xi + (yi >>> i);
        yi = yi - (xi >>> i);
        zi = zi + ATAN_STEP[i];
      end else begin
        x_next = xi - (yi >>> i);
        yi = yi + (xi >>> i);
        zi = zi - ATAN_STEP[i];
      end
      xi = x_next;
    end
    magnitude = (xi * GAIN_INVERSE + (longint'(1) << 27)) >>> 28;
    if (zi < 0) zi = 0;
    if (zi > PHASE_CLAMP) zi = PHASE_CLAMP;
    phase = 36 * quadrant + int'(zi >>> 12);
  endfunction

  function automatic bit [31:0] sum_word(longint value, int phase, output bit overflow);
    bit [31:0] word;
    overflow = value > 'hFFFF;
    word = '0;
    word[15:0] = overflow ? 16'hFFFF : 16'(value);
    word[23:16] = 8'(phase);
    word[24] = overflow;
    return word;
  endfunction

  // ET, HT, missing ET and missing HT words of an event
  function automatic void energy_sums(amu_event ev);
    longint total;
    longint column[NUM_PHI];
    longint ht;
    longint x_sum;
    longint y_sum;
    longint magnitude;
    int phase;
    bit overflow[OFM_SUM_SLOTS];
    amu_bank_cfg cfg = ev.cfg;

    total = 0;
    foreach (column[p]) column[p] = 0;
    for (int r = 0; r < NUM_ROWS; r++)
      if (in_range(r, cfg.sum_first, cfg.sum_last))
        for (int p = 0; p < NUM_PHI; p++) begin
          total += ev.tower_et[r][p];
          column[p] += ev.tower_et[r][p];
        end
    ev.sum_words[0] = sum_word((total + 128) >>> 8, 0, overflow[0]);

    x_sum = 0;
    y_sum = 0;
    for (int p = 0; p < NUM_PHI; p++) begin
      x_sum -= column[p] * trig_cos(p);
      y_sum -= column[p] * trig_sin(p);
    end
    vector_reduce(x_sum >>> 24, y_sum >>> 24, magnitude, phase);
    ev.sum_words[2] = sum_word(magnitude, phase, overflow[2]);

    ht = 0;
    x_sum = 0;
    y_sum = 0;
    foreach (ev.jets[i])
      if (ev.jets[i].et >= cfg.ht_thr && in_range(ev.jets[i].eta, cfg.ht_first, cfg.ht_last))
      begin
        ht += ev.jets[i].et;
        x_sum -= longint'(ev.jets[i].et) * trig_cos(ev.jets[i].phi);
        y_sum -= longint'(ev.jets[i].et) * trig_sin(ev.jets[i].phi);
      end
    ev.sum_words[1] = sum_word(ht, 0, overflow[1]);
    vector_reduce(x_sum >>> 16, y_sum >>> 16, magnitude, phase);
    ev.sum_words[3] = sum_word(magnitude, phase, overflow[3]);

    ev.sum_overflow = overflow[0] || overflow[1] || overflow[2] || overflow[3];
  endfunction

  // Towers, the four lists, sums and frame of an event whose rows are in place
  function automatic void process_event(amu_event ev);
    amu_jet_finder finder = new();
    jet_t clusters[$];
    jet_t taus[$];
    bit [15:0] tower;
    int phi;
    bit [17:0] et;
    ev.tower_saturated = 0;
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
          ev.tower_et[r][phi] = et;
          if (et == CAL_ET_MAX) ev.tower_saturated = 1;
        end
    finder.find(ev.cfg, ev.jets);
    jet_list(ev.jets, ev.jet_words);
    finder.find_eg(ev.cfg, clusters);
    jet_list(clusters, ev.eg_words);
    finder.find_tau(ev.cfg, taus);
    jet_list(taus, ev.tau_words);
    finder.find_lrj(ev.cfg, ev.lrjs);
    jet_list(ev.lrjs, ev.lrj_words);
    energy_sums(ev);
    ev.saturated = ev.tower_saturated || ev.sum_overflow;
    build_frame(ev);
    ev.built = 1;
  endfunction

`include "amu_dbg_regs.svh"

  // CHIP MODEL

  class amu_model;
    // Timing
    bit sweep_done;
    bit running;
    bit anchored;
    longint anchor;
    bit first_marker;
    int strobes_since_marker;
    longint number_only_slot;      // start of a slot that uses up a number and starts no event
    longint window_limit_slot;     // start of the slot whose window opens at its marker
    int window;
    longint opened_slot;           // start of a slot whose window opened before it
    int opened_window;             // WINDOW in force at that opening
    bit opened_refused;            // that window was not opened
    longint last_window_tag;       // tag cycle of the latest window, -1 after a phase move
    amu_event last_started;        // latest event, dropped ones included

    // Link history, one entry per cycle
    bit [31:0] hist_data[HIST_DEPTH][NUM_LINKS];
    bit [NUM_LINKS-1:0] hist_ctrl[HIST_DEPTH];
    longint hist_cycle[HIST_DEPTH];

    // Link state
    bit [NUM_LINKS-1:0] locked;
    bit [NUM_LINKS-1:0] masked;
    bit [NUM_LINKS-1:0] last_mask;
    int skew[NUM_LINKS];
    int good[NUM_LINKS];
    longint loss_cycle[NUM_LINKS];  // lock position of the latest alignment loss
    int link_crc_errors[NUM_LINKS];
    int link_align_losses[NUM_LINKS];
    int link_masked_events[NUM_LINKS];

    // Event count
    bit count_loaded;
    bit [31:0] count;
    bit [31:0] predicted_next;
    bit vote_missed;
    bit [31:0] missed_vote;
    bit restart_pending;
    bit [31:0] last_event;

    // Banks and commit
    amu_bank bank[2];
    bit active;
    int commit_state;
    int outcome;
    bit [31:0] commit_event;
    longint check_end;
    bit [31:0] bank_crc;
    bit [31:0] computed_crc;
    bit entered_valid;
    bit [31:0] last_entered;
    bit late_in_check;             // an entered event of E or later since the commit was taken
    int inflight[2];
    bit locked_at_start;           // lock and BUSY of a write accepted in this cycle
    int refusal_due[longint];      // commit refusals by the cycle they are entered
    int last_refusal;              // refusal of the latest COMMIT write, or OUTCOME_NONE
    int table_writes_pending;      // banked table writes accepted and not yet taken by a unit
    bit table_writes_tracked = 1;  // the bench reports every take of a table write
    bit [31:0] counter[NUM_COUNTERS];

    // Events between slot start and last frame word
    amu_event pending[$];
    amu_event flight[$];
    amu_event frames[$];
    amu_event ghosts[$];
    amu_event windowless[$];       // latest slots without a window
    amu_dbg_regs dbg = new();
    bit verbose;

`include "amu_ecc_chip.svh"

    function new();
      bank[0] = new();
      bank[1] = new();
      reset();
    endfunction

    function void reset();
      sweep_done = 0;
      running = 0;
      anchored = 0;
      first_marker = 1;
      number_only_slot = -1;
      window_limit_slot = -1;
      strobes_since_marker = 0;
      window = LNK_WINDOW_RESET;
      opened_slot = -1;
      opened_refused = 0;
      last_window_tag = -1;
      last_started = null;
      foreach (hist_cycle[i]) hist_cycle[i] = -1;
      locked = '0;
      masked = '1;
      last_mask = '1;
      foreach (skew[l]) begin
        skew[l] = 0;
        good[l] = 0;
        loss_cycle[l] = -1;
        link_crc_errors[l] = 0;
        link_align_losses[l] = 0;
        link_masked_events[l] = 0;
      end
      count_loaded = 0;
      count = 0;
      predicted_next = 0;
      vote_missed = 0;
      restart_pending = 1;
      last_event = 0;
      bank[0].clear();
      bank[1].clear();
      active = 0;
      commit_state = COMMIT_IDLE;
      outcome = OUTCOME_NONE;
      bank_crc = 0;
      computed_crc = 0;
      entered_valid = 0;
      late_in_check = 0;
      inflight[0] = 0;
      inflight[1] = 0;
      locked_at_start = 0;
      refusal_due.delete();
      last_refusal = OUTCOME_NONE;
      table_writes_pending = 0;
      foreach (counter[i]) counter[i] = 0;
      ecc_reset();
      dbg.reset();
      pending.delete();
      flight.delete();
      frames.delete();
      ghosts.delete();
      windowless.delete();
    endfunction

    function void bump(int index);
      if (counter[index] != 32'hFFFF_FFFF) counter[index]++;
    endfunction

    function bit shadow_locked();
      return commit_state != COMMIT_IDLE || inflight[!active] != 0;
    endfunction

    // PIN SAMPLES

    function void sample_links(longint cycle, bit [NUM_LINKS*LINK_W-1:0] data,
                               bit [NUM_LINKS-1:0] ctrl);
      int slot;
      slot = int'(cycle % HIST_DEPTH);
      for (int l = 0; l < NUM_LINKS; l++) hist_data[slot][l] = data[l*LINK_W+:LINK_W];
      hist_ctrl[slot] = ctrl;
      hist_cycle[slot] = cycle;
    endfunction

    function bit word_at(longint cycle, int link, output bit [31:0] data);
      int slot;
      slot = int'(cycle % HIST_DEPTH);
      if (cycle < 0 || hist_cycle[slot] != cycle) begin
        data = LNK_IDLE_WORD;
        return 1'b1;
      end
      data = hist_data[slot][link];
      return hist_ctrl[slot][link];
    endfunction

    // Timing inputs sampled in this cycle, after tick()
    function void timing(longint cycle, bit bc, bit orbit, bit accept, bit resync);
      if (!sweep_done) return;
      if (bc) strobes_since_marker++;
      if (accept) bump(CNT_ACCEPTS);
      if (orbit) begin
        if (!first_marker && (!bc || strobes_since_marker != ORBIT_CROSSINGS))
          bump(CNT_ORBIT_ERRORS);
        first_marker = 0;
        strobes_since_marker = 0;
        // The model has no phase before the first marker after the sweep, so
        // that marker never counts as a move and starts events in its slot 0.
        // No slot precedes it either, so the window of that slot 0 opens at
        // the marker as after a move.
        if (anchored && (cycle + 1 - anchor) % SLOT_CYCLES != 0) phase_move(cycle, resync);
        else if (!anchored) window_limit_slot = cycle + 1;
        // window of slot 0 opening at the marker
        if (window_limit_slot == cycle + 1 && window < LNK_SKEW_MAX) begin
          opened_slot = cycle + 1;
          opened_window = window;
          opened_refused = !window_opens(cycle, cycle + 1 + window + LNK_DLY);
        end
        anchor = cycle + 1;
        anchored = 1;
        running = 1;
      end
      if (resync) do_resync(cycle);
    endfunction

    // Marker in cycle m that moves the phase
    function void phase_move(longint m, bit resync);
      // Old-phase windows not yet tagged start no event. A slot that has
      // begun still checks the start-of-frame words that came by the marker.
      foreach (pending[i]) early_checks(pending[i], m);
      pending.delete();
      foreach (flight[i]) cut(flight[i], m, resync);
      foreach (ghosts[i]) cut(ghosts[i], m, resync);
      number_only_slot = m + 1;
      window_limit_slot = m + 1;
      // The window of slot 0 is never refused, also when the window before
      // is tagged in cycle m. Later windows are compared with that of slot 0.
      last_window_tag = -1;

      // A slot too soon after an event that this marker cut has its frame
      // checked as usual up to the marker.
      foreach (ghosts[i])
        if (ghosts[i].sof_only && ghosts[i].previous != null && ghosts[i].previous.link_cut)
          ghosts[i].sof_only = 0;
      if (verbose) $display("model: cycle %0d marker moves the phase", m);
    endfunction

    // Rows after the marker read as zero and the trailer goes unchecked. An
    // event dropped by a resync, also one in cycle m, keeps no cut flag, and
    // a frame cut by an earlier marker stays cut there.
    // Start-of-frame words up to cycle m in a begun window that the marker
    // closes. A locked link is checked at its position and an unlocked one
    // may lock, but the window takes no vote and moves no recovery count.
    function void early_checks(amu_event ev, longint m);
      bit [31:0] data;
      bit ctrl;
      longint latest;
      longint position;
      latest = ev.slot_start + ev.window;
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (locked[l]) begin
          position = latest - skew[l];
          if (position > m || position < ev.window_open) continue;
          ctrl = word_at(position, l, data);
          if (!sof_ok(ctrl, data, ev.bcid)) align_lost(l, position);
          continue;
        end

        // earliest word with the expected crossing ID
        for (int k = LNK_SKEW_MAX; k >= 0; k--) begin
          position = latest - k;
          if (position > m || position < ev.window_open) continue;
          ctrl = word_at(position, l, data);
          if (sof_ok(ctrl, data, ev.bcid)) begin
            locked[l] = 1;
            skew[l] = k;
            if (verbose) $display("model: cycle %0d link %0d locks at skew %0d in a closed window",
                                  m, l, k);
            break;
          end
        end
      end
    endfunction

    function void align_lost(int l, longint position);
      locked[l] = 0;
      masked[l] = 1;
      good[l] = 0;
      loss_cycle[l] = position;
      if (link_align_losses[l] < 'hFFFF) link_align_losses[l]++;
    endfunction

    function void cut(amu_event ev, longint m, bit resync);
      if (ev.tag_cycle > m || ev.trailer_cycle <= m || ev.link_cut) return;
      ev.link_cut = 1;
      ev.cut_cycle = m;
      if (!resync && !ev.ghost && !ev.number_only && !ev.dropped) ev.cut = 1;
      if (verbose)
        $display("model: cycle %0d cut slot of cycle %0d%s", m, ev.slot_start,
                 ev.cut ? $sformatf(", event 0x%08h", ev.number) : "");
    endfunction

    function void do_resync(longint cycle);
      amu_event keep[$];
      bump(CNT_RESYNCS);
      running = 0;
      first_marker = 1;
      // slots already begun keep their link checks but start no event
      foreach (pending[i]) pending[i].ghost = 1;
      foreach (flight[i]) begin
        if (flight[i].frame_start > cycle + 1) begin
          flight[i].dropped = 1;
          bump(CNT_DROPPED);
        end
      end
      foreach (frames[i]) if (!frames[i].dropped) keep.push_back(frames[i]);
      frames = keep;
      count_loaded = 0;
      predicted_next = 0;
      vote_missed = 0;
      restart_pending = 1;
      entered_valid = 0;
      late_in_check = 0;
    endfunction

    // CYCLE STEP

    function void set_window(amu_event ev, int value);
      ev.window = value;
      ev.tag_cycle = ev.slot_start + value + LNK_DLY;
      ev.trailer_cycle = ev.slot_start + value + NUM_ROWS + 2;
      ev.crc_cycle = ev.trailer_cycle + LATENCY_FIXED;
      ev.frame_start = ev.crc_cycle - (OFM_FRAME_WORDS - 1);
    endfunction

    // WINDOW RULES
    // Openings and tag cycles are those of the slots as the model places them.

    // A window in cycle opening, tagged in cycle tag, opens unless the window
    // before it is tagged in that cycle or later
    function bit window_opens(longint opening, longint tag);
      if (opening <= last_window_tag) return 0;
      last_window_tag = tag;
      return 1;
    endfunction

    // An opened window keeps its WINDOW, and its tag cycle is measured
    // against that of the event before. Only the start-of-frame words of a
    // slot close behind it are checked, unless a marker cut that event.
    function void take_window(amu_event ev, int value);
      longint gap;
      set_window(ev, value);
      ev.window_taken = 1;
      if (last_started == null) return;
      ev.previous = last_started;
      gap = ev.tag_cycle - last_started.tag_cycle;
      ev.too_soon = gap < NUM_ROWS + 14;
      ev.sof_only = gap < NUM_ROWS + 4 && !last_started.link_cut;
      if (verbose && ev.too_soon)
        $display("model: slot of cycle %0d tagged %0d cycles after the event before%s",
                 ev.slot_start, gap, ev.sof_only ? ", start-of-frame words only" : "");
    endfunction

    // A slot without a window takes no vote and no number, and checks no link
    function void drop_window(amu_event ev);
      ev.no_window = 1;
      ev.number_only = 0;
      ev.window_taken = 1;
      windowless.push_back(ev);
      if (windowless.size() > 16) void'(windowless.pop_front());
      if (verbose) $display("model: slot of cycle %0d has no window", ev.slot_start);
    endfunction

    // The model's record of the slot that starts in cycle start, null when gone
    function amu_event slot_record(longint start);
      foreach (pending[i]) if (pending[i].slot_start == start) return pending[i];
      foreach (ghosts[i]) if (ghosts[i].slot_start == start) return ghosts[i];
      foreach (flight[i]) if (flight[i].slot_start == start) return flight[i];
      foreach (windowless[i]) if (windowless[i].slot_start == start) return windowless[i];
      return null;
    endfunction

    function void tick(longint cycle);
      amu_event ev;
      amu_event keep[$];
      longint opening;

      ecc_tick(cycle);

      // A retire, check end or switch of this cycle acts on writes from the
      // next cycle, and a refusal due now gives way to this cycle's decision.
      locked_at_start = shadow_locked();
      if (refusal_due.exists(cycle)) begin
        refuse(refusal_due[cycle]);
        refusal_due.delete(cycle);
      end

      // window of the next slot opening in this one
      if (anchored && window < LNK_SKEW_MAX &&
          (cycle + LNK_SKEW_MAX - window - anchor) % SLOT_CYCLES == 0 &&
          opened_slot != cycle + LNK_SKEW_MAX - window) begin
        opened_slot = cycle + LNK_SKEW_MAX - window;
        opened_window = window;
        opened_refused = !window_opens(cycle, cycle + LNK_SKEW_MAX + LNK_DLY);
      end

      // slot start; while not running the links are still checked
      if (anchored && cycle >= anchor && (cycle - anchor) % SLOT_CYCLES == 0) begin
        ev = new();
        ev.ghost = !running;
        ev.number_only = running && cycle == number_only_slot;
        ev.slot_start = cycle;
        // the window of the slot that begins at a marker opens no earlier
        // than the marker
        ev.window_open = (cycle == window_limit_slot) ? cycle - 1 : -1;
        ev.bcid = slot_crossing_id((cycle - anchor) / SLOT_CYCLES);
        // A window that opened before the slot keeps the WINDOW of that
        // cycle. One still to open takes the value at its opening below.
        if (cycle == opened_slot) begin
          set_window(ev, opened_window);
          if (opened_refused) drop_window(ev);
          else take_window(ev, opened_window);
        end else begin
          set_window(ev, window);
        end
        if (!ev.no_window) pending.push_back(ev);
      end

      // Window opening within its own slot. A slot whose opening cycle has
      // gone by without one, because WINDOW was lowered, has no window.
      foreach (pending[i])
        if (!pending[i].window_taken) begin
          opening = pending[i].slot_start + window - LNK_SKEW_MAX;
          if (cycle == opening && window_opens(cycle, cycle + LNK_SKEW_MAX + LNK_DLY))
            take_window(pending[i], window);
          else if (cycle >= opening) drop_window(pending[i]);
        end
      foreach (pending[i]) if (!pending[i].no_window) keep.push_back(pending[i]);
      pending = keep;
      keep.delete();

      // Tag. A slot too soon after the event before uses up a number and
      // starts no event.
      while (pending.size() > 0 && pending[0].window_taken && pending[0].tag_cycle == cycle) begin
        ev = pending.pop_front();
        if (ev.too_soon && !ev.ghost) ev.number_only = 1;
        header(ev);
        if (ev.ghost || ev.number_only) begin
          ghosts.push_back(ev);
        end else begin
          tag(ev);
          flight.push_back(ev);
        end
      end
      while (ghosts.size() > 0 && cycle == ghosts[0].trailer_cycle + 1) begin
        ev = ghosts.pop_front();
        if (!ev.sof_only) trailer(ev);
      end

      // check end
      if (commit_state == COMMIT_CHECKING && cycle == check_end) begin
        computed_crc = ecc_view(!active, 0).crc();
        if (ecc_shadow_uncorrectable()) begin
          commit_state = COMMIT_IDLE;
          refuse(OUTCOME_UNCORRECTABLE);
        end else if (computed_crc != bank_crc) begin
          commit_state = COMMIT_IDLE;
          refuse(OUTCOME_CRC_MISMATCH);
        end else if (late_in_check) begin
          commit_state = COMMIT_IDLE;
          refuse(OUTCOME_TOO_LATE);
        end else begin
          commit_state = COMMIT_ARMED;
          outcome = OUTCOME_ARMED;
        end
      end

      // rows and trailer
      foreach (flight[i]) begin
        if (!flight[i].built && cycle == flight[i].trailer_cycle + 1) begin
          trailer(flight[i]);
          process_event(flight[i]);
          if (flight[i].alt_pending) ecc_build_alternative(flight[i]);
          if (!flight[i].dropped) frames.push_back(flight[i]);
        end
      end

      // drain
      foreach (flight[i]) begin
        if (cycle == flight[i].crc_cycle) begin
          inflight[flight[i].bank]--;
          if (!flight[i].dropped) begin
            bump(CNT_FRAMES);
            if (flight[i].saturated) bump(CNT_SATURATIONS);
            if (flight[i].cut) bump(CNT_ROWS_CUT);
          end
        end
      end
      foreach (flight[i]) if (cycle < flight[i].crc_cycle) keep.push_back(flight[i]);
      flight = keep;
    endfunction

    // A refusal leaves a commit in progress alone
    function void refuse(int code);
      outcome = code;
      case (code)
        OUTCOME_WRITE_PENDING: bump(CNT_REFUSED_WRITE_PENDING);
        OUTCOME_BUSY: bump(CNT_REFUSED_BUSY);
        OUTCOME_TOO_LATE: bump(CNT_REFUSED_TOO_LATE);
        OUTCOME_CRC_MISMATCH: bump(CNT_REFUSED_CRC);
        OUTCOME_UNCORRECTABLE: bump(CNT_REFUSED_UNCORRECTABLE);
        default: ;
      endcase
    endfunction

    // LINK HEADER, EVENT NUMBER AND MASK

    function bit sof_ok(bit ctrl, bit [31:0] data, bit [11:0] bcid);
      return ctrl && data[31:24] == LNK_SOF_CODE && data[23:0] == {12'h0, bcid};
    endfunction

    function void header(amu_event ev);
      bit [31:0] data;
      bit ctrl;
      bit [31:0] word1[NUM_LINKS];
      bit [NUM_LINKS-1:0] voter;
      bit [NUM_LINKS-1:0] align_loss;
      bit [NUM_LINKS-1:0] mismatch;
      int ones[32];
      int voters;
      bit [31:0] vote;
      longint latest;

      voter = '0;
      align_loss = '0;
      mismatch = '0;
      latest = ev.slot_start + ev.window;
      for (int l = 0; l < NUM_LINKS; l++) begin
        ev.position[l] = -1;
        if (locked[l]) begin
          // A start-of-frame position before the window of this slot is not
          // seen. The link neither votes nor is checked, and keeps its lock
          // and recovery count.
          if (latest - skew[l] < ev.window_open) continue;
          ctrl = word_at(latest - skew[l], l, data);
          if (sof_ok(ctrl, data, ev.bcid)) begin
            voter[l] = 1;
          end else begin
            align_loss[l] = 1;
            align_lost(l, latest - skew[l]);
          end
        end else begin
          for (int k = LNK_SKEW_MAX; k >= 0; k--) begin
            if (latest - k < ev.window_open) continue;
            ctrl = word_at(latest - k, l, data);
            if (sof_ok(ctrl, data, ev.bcid)) begin
              locked[l] = 1;
              skew[l] = k;
              voter[l] = 1;
              break;
            end
          end
        end
        if (voter[l]) begin
          ev.position[l] = int'(latest - skew[l] - ev.slot_start);
          void'(word_at(latest - skew[l] + 1, l, word1[l]));
        end
      end

      // a slot without an event takes no vote and no number check
      if (ev.ghost) begin
        ev.checked = voter;
        ev.mask = masked | align_loss | ~locked;
        ev.errored = align_loss;
        return;
      end

      // vote
      voters = 0;
      foreach (ones[b]) ones[b] = 0;
      for (int l = 0; l < NUM_LINKS; l++)
        if (voter[l]) begin
          voters++;
          for (int b = 0; b < 32; b++) ones[b] += word1[l][b];
        end
      for (int b = 0; b < 32; b++) vote[b] = (2 * ones[b] > voters);

      if (!count_loaded) begin
        if (voters > 0) begin
          count_loaded = 1;
          count = vote;
          vote_missed = 0;
        end
      end else begin
        count = count + 1;
        if (voters == 0) vote_missed = 0;
        else if (vote == count) vote_missed = 0;
        else if (vote_missed && vote == missed_vote + 1) begin
          count = vote;
          vote_missed = 0;
        end else begin
          vote_missed = 1;
          missed_vote = vote;
        end
      end

      ev.checked = voter;
      ev.mask = masked | align_loss | ~locked;
      ev.errored = align_loss;
      if (ev.number_only) begin
        if (!count_loaded) predicted_next++;
        return;
      end

      if (count_loaded) begin
        ev.number = count;
        ev.predicted = 0;
        for (int l = 0; l < NUM_LINKS; l++)
          if (voter[l] && word1[l] != count) begin
            mismatch[l] = 1;
            if (link_align_losses[l] < 'hFFFF) link_align_losses[l]++;
          end
      end else begin
        ev.number = predicted_next;
        predicted_next++;
        ev.predicted = 1;
      end
      last_event = ev.number;
      ev.restart = restart_pending;
      restart_pending = 0;

      ev.checked = voter;
      ev.mask = masked | mismatch | align_loss | ~locked;
      ev.errored = align_loss | mismatch;
      last_mask = ev.mask;
      for (int l = 0; l < NUM_LINKS; l++)
        if (ev.mask[l] && link_masked_events[l] < 'hFFFF) link_masked_events[l]++;
      for (int l = 0; l < NUM_LINKS; l++) if (mismatch[l]) good[l] = -1;
    endfunction

    function void tag(amu_event ev);
      if (!ev.predicted) begin
        if (commit_state == COMMIT_ARMED && serial_ge(ev.number, commit_event)) begin
          active = !active;
          commit_state = COMMIT_IDLE;
          outcome = OUTCOME_SWITCHED;
          bump(CNT_COMMITS);
        end
        entered_valid = 1;
        last_entered = ev.number;
        if (commit_state == COMMIT_CHECKING && serial_ge(ev.number, commit_event))
          late_in_check = 1;
      end
      ev.bank = active;
      ev.cfg = new(bank[active]);
      ecc_tag(ev);
      if (verbose)
        $display("model: cycle %0d tag event 0x%08h%s bank %0d mask 0x%09h", ev.tag_cycle,
                 ev.number, ev.predicted ? " predicted" : "", active, ev.mask);
      inflight[active]++;
      bump(CNT_EVENTS);
      ev.previous = null;
      last_started = ev;
    endfunction

    // ROWS AND TRAILER

    // Word w of a slot's frames is checked unless its latest allowed arrival
    // comes after the marker that cut the slot
    function bit word_kept(amu_event ev, int w);
      return !ev.link_cut || ev.slot_start + ev.window + w <= ev.cut_cycle;
    endfunction

    function void trailer(amu_event ev);
      bit [31:0] data;
      bit ctrl;
      bit missing;
      bit [31:0] crc;
      longint sof;
      longint last_word;

      ev.last_word_cycle = -1;
      for (int r = 0; r < NUM_ROWS; r++)
        for (int l = 0; l < NUM_LINKS; l++) ev.raw_rows[r][l] = 32'h0;

      for (int l = 0; l < NUM_LINKS; l++) begin
        if (!ev.checked[l]) begin
          if (!locked[l]) good[l] = 0;
          continue;
        end
        sof = ev.slot_start + ev.position[l];
        missing = 0;
        crc = 32'h0;
        for (int w = 0; w < NUM_ROWS + 2; w++) begin
          if (!word_kept(ev, w)) break;
          ctrl = word_at(sof + w, l, data);
          crc = crc32_word(crc, {32'h0, data}, 4);
          if (w >= 2) begin
            if (ctrl) missing = 1;
            else if (!ev.mask[l]) ev.raw_rows[w-2][l] = data;
          end
        end
        last_word = sof + NUM_ROWS + 2;
        if (last_word > ev.last_word_cycle) ev.last_word_cycle = last_word;

        // a cut frame is never good, and only errors before the marker count
        if (ev.link_cut) begin
          if (missing) begin
            ev.errored[l] = 1;
            masked[l] = 1;
          end
          good[l] = 0;
          continue;
        end

        ctrl = word_at(sof + NUM_ROWS + 2, l, data);
        if (ctrl) missing = 1;
        if (data != crc && link_crc_errors[l] < 'hFFFF) link_crc_errors[l]++;
        if (missing || data != crc) begin
          ev.errored[l] = 1;
          masked[l] = 1;
          good[l] = 0;
        end else if (good[l] < 0 || loss_cycle[l] > sof) begin
          // A marker can settle a later window's alignment loss before this
          // trailer, and the link may have locked again since. The frame
          // began before that loss, so it is not good.
          good[l] = 0;
        end else begin
          if (good[l] < LNK_RECOVER_FRAMES) good[l]++;
          if (good[l] == LNK_RECOVER_FRAMES) masked[l] = 0;
        end
      end
    endfunction

    // HOST PORT

    function bit [1:0] host_write(longint cycle, bit [15:0] address, bit [31:0] data,
                                  bit [3:0] strobe);
      bit [31:0] implemented;
      if (strobe != 4'hF) return RESP_SLVERR;
      if (address >= 'h1000 && address < 'h2000) return dbg.host_write(address, data);
      if (address >= 'h8000 && address < 'hC000) begin
        if (!bank_word_info(address - 'h8000, implemented)) return RESP_SLVERR;
        if (locked_at_start) return RESP_SLVERR;
        ecc_table_write(address - 'h8000, table_writes_tracked && address - 'h8000 >= 'h800);
        bank[!active].set(address - 'h8000, data);
        // the tables are held in the units and go through the write queue
        if (table_writes_tracked && address - 'h8000 >= 'h800) table_writes_pending++;
        return RESP_OKAY;
      end
      if (address >= 'hC000) return RESP_SLVERR;
      case (address)
        'h010: begin
          commit(cycle, data);
          return RESP_OKAY;
        end
        'h014: begin
          if (locked_at_start) return RESP_SLVERR;
          bank_crc = data;
          return RESP_OKAY;
        end
        'h020: begin
          if (data[0]) ecc_take_snapshot();
          return RESP_OKAY;
        end
        'h024: begin
          ecc_host_write_ctrl(data);
          return RESP_OKAY;
        end
        'h028: begin
          ecc_host_write_status(data);
          return RESP_OKAY;
        end
        'h02C: begin
          ecc_host_write_addr(data);
          return RESP_OKAY;
        end
        // The link unit takes this posted write some cycles after the port
        // accepts it, so the model is exact only for writes accepted clear of
        // a window's opening and of the cycles that the window rules compare.
        'h400: begin
          window = data[6:0];
          return RESP_OKAY;
        end
        default: return RESP_SLVERR;
      endcase
    endfunction

    // A unit took a banked table write from the bus. The bench reports the
    // take of cycle t before the host writes of cycle t + 1, so that a COMMIT
    // finds the queue as it stood at the start of its cycle. A bridge write
    // reaches the model at an estimated cycle, possibly after its take, so
    // the count can dip below zero until then.
    function void table_write_taken();
      table_writes_pending--;
      ecc_table_write_taken();
    endfunction

    // A refusal shows from cycle + 3, as any write to amu_cfg
    function void commit(longint cycle, bit [31:0] number);
      last_refusal = OUTCOME_NONE;
      if (table_writes_pending > 0) last_refusal = OUTCOME_WRITE_PENDING;
      else if (locked_at_start) last_refusal = OUTCOME_BUSY;
      else if (entered_valid && serial_ge(last_entered, number)) last_refusal = OUTCOME_TOO_LATE;
      if (last_refusal != OUTCOME_NONE) begin
        refusal_due[cycle+2] = last_refusal;
        return;
      end
      commit_state = COMMIT_CHECKING;
      outcome = OUTCOME_CHECKING;
      commit_event = number;
      late_in_check = 0;
      check_end = cycle + CFG_CHECK_CYCLES;
      ecc_check_start(cycle);
      if (verbose)
        $display("model: cycle %0d commit for 0x%08h, check ends in cycle %0d", cycle, number,
                 check_end);
    endfunction

    // Expected read data, and the bits of it that the model predicts
    function bit [1:0] host_read(bit [15:0] address, output bit [31:0] data,
                                 output bit [31:0] care);
      bit [31:0] implemented;
      data = 32'h0;
      care = '1;
      if (address >= 'h1000 && address < 'h2000) return dbg.host_read(address, data, care);
      if (address >= 'h8000) begin
        if (!bank_word_info(address & 'h3FFF, implemented)) return RESP_SLVERR;
        if (ecc_read_fails(address)) return RESP_SLVERR;
        data = (address >= 'hC000) ? bank[active].get(address - 'hC000)
                                   : bank[!active].get(address - 'h8000);
        return RESP_OKAY;
      end
      if (address >= 'h040 && address < 'h040 + 4 * NUM_COUNTERS && address[1:0] == 0) begin
        data = counter[(address - 'h40) >> 2];
        if (!ecc_counter_exact((address - 'h40) >> 2)) care = 0;
        return RESP_OKAY;
      end
      if (address >= 'h0C0 && address < 'h0C0 + 4 * NUM_COUNTERS && address[1:0] == 0) begin
        int index = (address - 'hC0) >> 2;
        care = 0;
        if (index >= CNT_REFUSED_UNCORRECTABLE && ecc_snapshot_known[index]) begin
          data = ecc_snapshot[index];
          care = '1;
        end
        return RESP_OKAY;
      end
      if (address >= 'h800 && address < 'h800 + 16 * NUM_LINKS && address[1:0] == 0) begin
        int l = (address - 'h800) >> 4;
        case (address[3:2])
          0: data = link_crc_errors[l];
          1: data = link_align_losses[l];
          2: data = link_masked_events[l];
          3: begin
            data = {19'h0, skew[l][4:0], 1'b0, good[l] < 0 ? 5'd0 : 5'(good[l]), masked[l],
                    locked[l]};
            if (!locked[l]) care = 32'h7F;
          end
        endcase
        return RESP_OKAY;
      end
      if (address >= 'hC00 && address < 'hC00 + 16 * NUM_LINKS && address[3:2] != 3 &&
          address[1:0] == 0) begin
        care = 0;
        return RESP_OKAY;
      end
      case (address)
        'h000: data = 32'h414D_5543;
        'h004: data = {8'h0, 8'(TOP_N), 8'(SLOT_CYCLES), 8'(NUM_ROWS)};
        'h008:
        data = {26'h0, 2'(commit_state), !shadow_locked(), active, running, sweep_done};
        'h00C: data = outcome;
        'h010: care = 0;
        'h014: data = bank_crc;
        'h018: data = computed_crc;
        'h01C: data = {20'h0, 4'(inflight[1]), 4'h0, 4'(inflight[0])};
        'h020: data = 0;
        'h024: data = ecc_ctrl;
        'h028: ecc_host_read_status(data, care);
        'h02C: ecc_host_read_addr(data, care);
        'h400: data = window;
        'h404: data = locked[31:0];
        'h408: data = locked[35:32];
        'h40C: data = last_mask[31:0];
        'h410: data = last_mask[35:32];
        'h414: data = count_loaded;
        'h418: data = last_event;
        default: begin
          return RESP_SLVERR;
        end
      endcase
      return RESP_OKAY;
    endfunction
  endclass

endpackage
