// e/gamma finder: seeds, clusters, isolation and one candidate slot per column pair.
module amu_eg (
    clk_i,
    rst_ni,
    win_valid_i,
    win_first_i,
    win_last_i,
    win_eta_i,
    win_bank_i,
    win_full_i,
    cfg_eg_seed_thr_i,
    cfg_eg_cluster_thr_i,
    cfg_eg_had_max_i,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    cfgbus_rerr_o,
    clear_done_o,
    ecc_scrub_en_i,
    ecc_scrub_period_i,
    ecc_corrected_o,
    ecc_writeback_o,
    ecc_uncorr_count_o,
    ecc_uncorr_bank_o,
    ecc_uncorr_word_o,
    ecc_evt_err_o,
    eg_row_valid_o,
    eg_row_first_o,
    eg_row_last_o,
    eg_row_eta_o,
    eg_row_cand_o,
    tau_valid_o,
    tau_first_o,
    tau_last_o,
    tau_eta_o,
    tau_bank_o,
    tau_slot_o
);

  `include "amu_defs.vh"

  localparam integer SIDE_W = ETA_W + 4;  // valid, first, last, eta, bank
  localparam integer ISO_ROWS = 2 * EG_ISO_REACH + 1;
  localparam integer ISO_FIRST_ROW = WIN_HALF - EG_ISO_REACH;  // in the window
  localparam integer CENTRE_ROW = WIN_HALF;
  localparam integer TAU_ROWS = 2 * TAU_REACH + 1;
  localparam integer TAU_FIRST_ROW = WIN_HALF - TAU_REACH;  // in the window
  localparam integer FIND_DLY = 3;  // rows to seeds and sums
  localparam integer ET_BIN_W = $clog2(EG_ET_BINS);
  localparam integer BIN_ADDR_W = $clog2(EG_ETA_BINS);
  localparam integer ETA_BIN_LSB = $clog2(EG_RINGS_PER_BIN);
  localparam integer SLOT_PHI_W = PHI_W - 1;
  localparam integer ROUND_W = EG_CLUSTER_W - CAL_FRAC_W;
  localparam integer BIN_TOP = EG_CLUSTER_W - EG_ET_BIN_LSB;  // C bits above the ET bin field
  localparam integer ET_BIN_LAST_INT = EG_ET_BINS - 1;
  localparam [ET_BIN_W-1:0] ET_BIN_LAST = ET_BIN_LAST_INT[ET_BIN_W-1:0];
  localparam [CAND_ET_W-1:0] ET_FULL = {CAND_ET_W{1'b1}};

  // Side stage s holds the row s + 1 cycles after the window. The datapath
  // below has exactly six stages, so EG_DLY must stay 6 unless stages are
  // added to it.
  localparam integer SIDE_READ = 1;  // table read
  localparam integer SIDE_PICK = FIND_DLY - 1;  // cluster tests and slot choice
  localparam integer SIDE_OUT = EG_DLY - 1;
  localparam integer SIDE_ERR = SIDE_OUT - 1;  // table error flag of the row
  localparam integer SIDE_TAU = TAU_PORT_DLY - 1;

  input wire clk_i;
  input wire rst_ni;
  input wire win_valid_i;
  input wire win_first_i;
  input wire win_last_i;
  input wire [ETA_W-1:0] win_eta_i;
  input wire win_bank_i;
  // Rows eta-4 and eta+4 and the fine-grain bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WIN_FULL_W-1:0] win_full_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*EG_SEED_THR_W-1:0] cfg_eg_seed_thr_i;
  input wire [2*EG_CLUSTER_THR_W-1:0] cfg_eg_cluster_thr_i;
  input wire [2*EG_HAD_MAX_W-1:0] cfg_eg_had_max_i;
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire cfgbus_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  output wire cfgbus_rvalid_o;
  output wire [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  output wire cfgbus_rerr_o;
  output wire clear_done_o;
  input wire ecc_scrub_en_i;
  input wire [ECC_PERIOD_W-1:0] ecc_scrub_period_i;
  output wire ecc_corrected_o;
  output wire ecc_writeback_o;
  output wire [ECC_COUNT_W-1:0] ecc_uncorr_count_o;
  output wire ecc_uncorr_bank_o;
  output wire [ECC_WORD_NUM_W-1:0] ecc_uncorr_word_o;
  output wire ecc_evt_err_o;
  output wire eg_row_valid_o;
  output wire eg_row_first_o;
  output wire eg_row_last_o;
  output wire [ETA_W-1:0] eg_row_eta_o;
  output reg [EG_SLOTS*CAND_W-1:0] eg_row_cand_o;
  output wire tau_valid_o;
  output wire tau_first_o;
  output wire tau_last_o;
  output wire [ETA_W-1:0] tau_eta_o;
  output wire tau_bank_o;
  output wire [TAU_SLOTS*TAU_SLOT_W-1:0] tau_slot_o;

  genvar phi;
  genvar slot;

  // SIDEBAND
  reg [EG_DLY*SIDE_W-1:0] side_q;
  wire [SIDE_W-1:0] side_in = {
    win_valid_i, win_valid_i & win_first_i, win_valid_i & win_last_i, win_eta_i, win_bank_i
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= {(EG_DLY * SIDE_W) {1'b0}};
    end else begin
      side_q <= {side_q[(EG_DLY-1)*SIDE_W-1:0], side_in};
    end
  end

  wire [SIDE_W-1:0] side_read = side_q[SIDE_READ*SIDE_W+:SIDE_W];
  wire [SIDE_W-1:0] side_pick = side_q[SIDE_PICK*SIDE_W+:SIDE_W];
  wire [SIDE_W-1:0] side_out = side_q[SIDE_OUT*SIDE_W+:SIDE_W];
  wire [SIDE_W-1:0] side_tau = side_q[SIDE_TAU*SIDE_W+:SIDE_W];

  // WINDOW ROWS
  wire [ROW_ET_W-1:0] above_et;
  wire [ROW_ET_W-1:0] centre_et;
  wire [ROW_ET_W-1:0] below_et;
  wire [NUM_PHI*TWR_HAD_W-1:0] centre_had;
  wire [ISO_ROWS*ROW_CAL_W-1:0] iso_rows = win_full_i[ISO_FIRST_ROW*ROW_CAL_W+:ISO_ROWS*ROW_CAL_W];

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_unpack
      localparam integer TOWER = phi * CTW_W;
      assign above_et[phi*CAL_ET_W+:CAL_ET_W] =
          win_full_i[(CENTRE_ROW+1)*ROW_CAL_W+TOWER+CTW_ET_LSB+:CAL_ET_W];
      assign centre_et[phi*CAL_ET_W+:CAL_ET_W] =
          win_full_i[CENTRE_ROW*ROW_CAL_W+TOWER+CTW_ET_LSB+:CAL_ET_W];
      assign below_et[phi*CAL_ET_W+:CAL_ET_W] =
          win_full_i[(CENTRE_ROW-1)*ROW_CAL_W+TOWER+CTW_ET_LSB+:CAL_ET_W];
      assign centre_had[phi*TWR_HAD_W+:TWR_HAD_W] =
          win_full_i[CENTRE_ROW*ROW_CAL_W+TOWER+CTW_HAD_LSB+:TWR_HAD_W];
    end
  endgenerate

  // SEEDS AND SUMS
  wire [NUM_PHI-1:0] seed;
  wire [NUM_PHI*EG_CLUSTER_W-1:0] cluster;
  wire [NUM_PHI*EG_ISO_SUM_W-1:0] iso;
  wire [NUM_PHI-1:0] cluster_sat;
  wire [NUM_PHI*TAU_STRIP_W-1:0] column3;
  wire [NUM_PHI*TAU_STRIP_W-1:0] north;
  wire [NUM_PHI*TAU_STRIP_W-1:0] south;

  amu_eg_seed u_seed (
      .clk_i      (clk_i),
      .above_et_i (above_et),
      .centre_et_i(centre_et),
      .below_et_i (below_et),
      .seed_thr_i (cfg_eg_seed_thr_i[win_bank_i*EG_SEED_THR_W+:EG_SEED_THR_W]),
      .seed_o     (seed)
  );

  amu_eg_sums u_sums (
      .clk_i    (clk_i),
      .rows_i   (iso_rows),
      .cluster_o(cluster),
      .iso_o    (iso),
      .sat_o    (cluster_sat),
      .column3_o(column3),
      .north_o  (north),
      .south_o  (south)
  );

  reg [NUM_PHI*TWR_HAD_W-1:0] had_q[0:FIND_DLY-1];
  integer stage;

  always @(posedge clk_i) begin
    had_q[0] <= centre_had;
    for (stage = 1; stage < FIND_DLY; stage = stage + 1) begin
      had_q[stage] <= had_q[stage-1];
    end
  end

  // TAU LOCAL MAXIMA AND SLOTS
  amu_eg_tau u_tau (
      .clk_i      (clk_i),
      .rows_i     (win_full_i[TAU_FIRST_ROW*ROW_CAL_W+:TAU_ROWS*ROW_CAL_W]),
      .row_valid_i(side_pick[SIDE_W-1]),
      .had_i      (had_q[FIND_DLY-1]),
      .cluster_i  (cluster),
      .iso_i      (iso),
      .column3_i  (column3),
      .north_i    (north),
      .south_i    (south),
      .slot_o     (tau_slot_o)
  );

  // ISOLATION TABLE
  wire limits_uncorr;  // a limit of the row read the cycle before was uncorrectable
  wire [EG_ET_BINS*EG_ISO_W-1:0] limits;  // the row's eta bin, in time for the lookup

  amu_eg_table u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_i            (side_read[SIDE_W-1]),
      .read_bank_i       (side_read[0]),
      .read_bin_i        (side_read[1+ETA_BIN_LSB+:BIN_ADDR_W]),
      .limits_o          (limits),
      .limits_uncorr_o   (limits_uncorr),
      .cfgbus_valid_i    (cfgbus_valid_i),
      .cfgbus_ready_o    (cfgbus_ready_o),
      .cfgbus_write_i    (cfgbus_write_i),
      .cfgbus_bank_i     (cfgbus_bank_i),
      .cfgbus_addr_i     (cfgbus_addr_i),
      .cfgbus_wdata_i    (cfgbus_wdata_i),
      .cfgbus_rvalid_o   (cfgbus_rvalid_o),
      .cfgbus_rdata_o    (cfgbus_rdata_o),
      .cfgbus_rerr_o     (cfgbus_rerr_o),
      .clear_done_o      (clear_done_o),
      .ecc_scrub_en_i    (ecc_scrub_en_i),
      .ecc_scrub_period_i(ecc_scrub_period_i),
      .ecc_corrected_o   (ecc_corrected_o),
      .ecc_writeback_o   (ecc_writeback_o),
      .ecc_uncorr_count_o(ecc_uncorr_count_o),
      .ecc_uncorr_bank_o (ecc_uncorr_bank_o),
      .ecc_uncorr_word_o (ecc_uncorr_word_o)
  );

  // EVENT ERROR FLAG
  // The table flags a row one cycle after its limits, which is the stage
  // before the row leaves, so the flag of the last row meets it.
  wire [SIDE_W-1:0] side_err = side_q[SIDE_ERR*SIDE_W+:SIDE_W];
  reg event_err_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_err_q <= 1'b0;
    end else if (side_err[SIDE_W-1]) begin
      event_err_q <= (event_err_q & ~side_err[SIDE_W-2]) | limits_uncorr;
    end
  end

  assign ecc_evt_err_o = eg_row_last_o & event_err_q;

  // CLUSTER TESTS
  wire pick_valid = side_pick[SIDE_W-1];
  wire pick_bank = side_pick[0];
  wire [EG_CLUSTER_THR_W-1:0] cluster_thr =
      cfg_eg_cluster_thr_i[pick_bank*EG_CLUSTER_THR_W+:EG_CLUSTER_THR_W];
  wire [EG_HAD_MAX_W-1:0] had_max = cfg_eg_had_max_i[pick_bank*EG_HAD_MAX_W+:EG_HAD_MAX_W];
  wire [NUM_PHI-1:0] keep;
  wire [NUM_PHI*CAND_ET_W-1:0] cand_et;
  wire [NUM_PHI*ET_BIN_W-1:0] et_bin;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_test
      wire [EG_CLUSTER_W-1:0] c = cluster[phi*EG_CLUSTER_W+:EG_CLUSTER_W];
      wire sat = cluster_sat[phi];
      wire [ROUND_W-1:0] c_int = c[EG_CLUSTER_W-1:CAL_FRAC_W];
      wire [ROUND_W-1:0] et_int = c_int + {{(ROUND_W - 1) {1'b0}}, c[CAL_FRAC_W-1]};  // halves up
      wire [BIN_TOP-1:0] c_bin = c[EG_CLUSTER_W-1:EG_ET_BIN_LSB];
      wire over_thr = c_int >= cluster_thr;
      wire had_ok = had_q[FIND_DLY-1][phi*TWR_HAD_W+:TWR_HAD_W] <= had_max;
      wire et_nonzero = sat | (et_int != {ROUND_W{1'b0}});

      assign keep[phi] = pick_valid & seed[phi] & had_ok & (over_thr | sat) & et_nonzero;
      assign cand_et[phi*CAND_ET_W+:CAND_ET_W] = sat ? ET_FULL :
          {{(CAND_ET_W - ROUND_W) {1'b0}}, et_int};
      assign et_bin[phi*ET_BIN_W+:ET_BIN_W] = (c_bin > {{(BIN_TOP - ET_BIN_W) {1'b0}}, ET_BIN_LAST})
          ? ET_BIN_LAST : c_bin[ET_BIN_W-1:0];
    end
  endgenerate

  // SLOT CHOICE
  // A pair of columns never holds two seeds, so the odd column's seed alone
  // chooses between them.
  reg [EG_SLOTS-1:0] slot_keep4_q;
  reg [EG_SLOTS-1:0] slot_odd4_q;
  reg [EG_SLOTS*CAND_ET_W-1:0] slot_et4_q;
  reg [EG_SLOTS*ET_BIN_W-1:0] slot_bin4_q;
  reg [EG_SLOTS*EG_ISO_SUM_W-1:0] slot_iso4_q;
  reg [EG_SLOTS-1:0] slot_sat4_q;

  generate
    for (slot = 0; slot < EG_SLOTS; slot = slot + 1) begin : g_pick
      localparam integer EVEN = 2 * slot;
      localparam integer ODD = 2 * slot + 1;
      wire odd = seed[ODD];
      wire [CAND_ET_W-1:0] even_et = cand_et[EVEN*CAND_ET_W+:CAND_ET_W];
      wire [CAND_ET_W-1:0] odd_et = cand_et[ODD*CAND_ET_W+:CAND_ET_W];
      wire [ET_BIN_W-1:0] even_bin = et_bin[EVEN*ET_BIN_W+:ET_BIN_W];
      wire [ET_BIN_W-1:0] odd_bin = et_bin[ODD*ET_BIN_W+:ET_BIN_W];
      wire [EG_ISO_SUM_W-1:0] even_iso = iso[EVEN*EG_ISO_SUM_W+:EG_ISO_SUM_W];
      wire [EG_ISO_SUM_W-1:0] odd_iso = iso[ODD*EG_ISO_SUM_W+:EG_ISO_SUM_W];

      always @(posedge clk_i) begin
        slot_keep4_q[slot] <= odd ? keep[ODD] : keep[EVEN];
        slot_odd4_q[slot] <= odd;
        slot_et4_q[slot*CAND_ET_W+:CAND_ET_W] <= odd ? odd_et : even_et;
        slot_bin4_q[slot*ET_BIN_W+:ET_BIN_W] <= odd ? odd_bin : even_bin;
        slot_iso4_q[slot*EG_ISO_SUM_W+:EG_ISO_SUM_W] <= odd ? odd_iso : even_iso;
        slot_sat4_q[slot] <= odd ? cluster_sat[ODD] : cluster_sat[EVEN];
      end
    end
  endgenerate

  // LIMIT LOOKUP
  reg [EG_SLOTS-1:0] slot_keep5_q;
  reg [EG_SLOTS-1:0] slot_odd5_q;
  reg [EG_SLOTS*CAND_ET_W-1:0] slot_et5_q;
  reg [EG_SLOTS*EG_ISO_W-1:0] slot_limit5_q;
  reg [EG_SLOTS*EG_ISO_SUM_W-1:0] slot_iso5_q;
  reg [EG_SLOTS-1:0] slot_sat5_q;

  generate
    for (slot = 0; slot < EG_SLOTS; slot = slot + 1) begin : g_limit
      wire [ET_BIN_W-1:0] bin = slot_bin4_q[slot*ET_BIN_W+:ET_BIN_W];

      always @(posedge clk_i) begin
        slot_limit5_q[slot*EG_ISO_W+:EG_ISO_W] <= limits[bin*EG_ISO_W+:EG_ISO_W];
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    slot_keep5_q <= slot_keep4_q;
    slot_odd5_q  <= slot_odd4_q;
    slot_et5_q   <= slot_et4_q;
    slot_iso5_q  <= slot_iso4_q;
    slot_sat5_q  <= slot_sat4_q;
  end

  // CANDIDATE WORDS
  wire [ETA_W-1:0] out_eta = side_q[(SIDE_OUT-1)*SIDE_W+1+:ETA_W];
  // The datapath registers have no reset, so a short core reset can leave a
  // kept slot behind. The row's valid, which is reset, clears it.
  wire out_valid = side_q[(SIDE_OUT-1)*SIDE_W+SIDE_W-1];

  generate
    for (slot = 0; slot < EG_SLOTS; slot = slot + 1) begin : g_cand
      localparam [SLOT_PHI_W-1:0] SLOT_CODE = slot;
      wire [EG_ISO_SUM_W-1:0] limit_scaled = {
        slot_limit5_q[slot*EG_ISO_W+:EG_ISO_W], {CAL_FRAC_W{1'b0}}
      };
      wire isolated = slot_iso5_q[slot*EG_ISO_SUM_W+:EG_ISO_SUM_W] <= limit_scaled;
      wire [CAND_W-1:0] cand = {
        1'b0,
        isolated,
        slot_sat5_q[slot],
        SLOT_CODE,
        slot_odd5_q[slot],
        out_eta,
        slot_et5_q[slot*CAND_ET_W+:CAND_ET_W]
      };

      always @(posedge clk_i) begin
        eg_row_cand_o[slot*CAND_W+:CAND_W] <= (out_valid & slot_keep5_q[slot]) ? cand : {CAND_W{1'b0}};
      end
    end
  endgenerate

  // OUTPUTS
  assign eg_row_valid_o = side_out[SIDE_W-1];
  assign eg_row_first_o = side_out[SIDE_W-2];
  assign eg_row_last_o  = side_out[SIDE_W-3];
  assign eg_row_eta_o   = side_out[1+:ETA_W];
  assign tau_valid_o    = side_tau[SIDE_W-1];
  assign tau_first_o    = side_tau[SIDE_W-2];
  assign tau_last_o     = side_tau[SIDE_W-3];
  assign tau_eta_o      = side_tau[1+:ETA_W];
  assign tau_bank_o     = side_tau[0];

endmodule
