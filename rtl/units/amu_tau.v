// Hadronic tau rules, isolation and one candidate word per column triple.
module amu_tau (
    clk_i,
    rst_ni,
    tau_valid_i,
    tau_first_i,
    tau_last_i,
    tau_eta_i,
    tau_bank_i,
    tau_slot_i,
    cfg_tau_seed_thr_i,
    cfg_tau_thr_i,
    cfg_tau_had_min_i,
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
    tau_row_valid_o,
    tau_row_first_o,
    tau_row_last_o,
    tau_row_eta_o,
    tau_row_cand_o
);

  `include "amu_defs.vh"

  localparam integer SIDE_W = ETA_W + 4;  // valid, first, last, eta, bank
  localparam integer ET_BIN_W = $clog2(EG_ET_BINS);
  localparam integer BIN_ADDR_W = $clog2(EG_ETA_BINS);
  localparam integer ETA_BIN_LSB = $clog2(EG_RINGS_PER_BIN);
  localparam integer ROUND_W = TAU_ET_W - CAL_FRAC_W;
  localparam integer BIN_TOP = TAU_ET_W - EG_ET_BIN_LSB;  // T bits above the ET bin field
  localparam integer ET_BIN_LAST_INT = EG_ET_BINS - 1;
  localparam [ET_BIN_W-1:0] ET_BIN_LAST = ET_BIN_LAST_INT[ET_BIN_W-1:0];
  localparam [CAND_ET_W-1:0] ET_FULL = {CAND_ET_W{1'b1}};
  localparam integer STRIP_N = 0;
  localparam integer STRIP_S = 1;
  localparam integer STRIP_E = 2;
  localparam integer STRIP_W = 3;

  // Side stage s holds the row s + 1 cycles after the slots. The datapath
  // has exactly four stages, so TAU_DLY must stay 4 unless stages are added.
  localparam integer SIDE_THR = 1;  // threshold test on T
  localparam integer SIDE_OUT = TAU_DLY - 1;
  localparam integer SIDE_ERR = SIDE_OUT - 1;  // table error flag of the row

  input wire clk_i;
  input wire rst_ni;
  input wire tau_valid_i;
  input wire tau_first_i;
  input wire tau_last_i;
  input wire [ETA_W-1:0] tau_eta_i;
  input wire tau_bank_i;
  input wire [TAU_SLOTS*TAU_SLOT_W-1:0] tau_slot_i;
  input wire [2*TAU_SEED_THR_W-1:0] cfg_tau_seed_thr_i;
  input wire [2*TAU_THR_W-1:0] cfg_tau_thr_i;
  input wire [2*TAU_HAD_MIN_W-1:0] cfg_tau_had_min_i;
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
  output wire tau_row_valid_o;
  output wire tau_row_first_o;
  output wire tau_row_last_o;
  output wire [ETA_W-1:0] tau_row_eta_o;
  output reg [TAU_SLOTS*CAND_W-1:0] tau_row_cand_o;

  genvar slot;

  // SIDEBAND
  reg [TAU_DLY*SIDE_W-1:0] side_q;
  wire [SIDE_W-1:0] side_in = {
    tau_valid_i, tau_valid_i & tau_first_i, tau_valid_i & tau_last_i, tau_eta_i, tau_bank_i
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= {(TAU_DLY * SIDE_W) {1'b0}};
    end else begin
      side_q <= {side_q[(TAU_DLY-1)*SIDE_W-1:0], side_in};
    end
  end

  wire thr_bank = side_q[SIDE_THR*SIDE_W];
  wire [SIDE_W-1:0] side_out = side_q[SIDE_OUT*SIDE_W+:SIDE_W];

  // ISOLATION TABLE
  wire limits_uncorr;  // a limit of the row read the cycle before was uncorrectable
  wire [EG_ET_BINS*EG_ISO_W-1:0] limits;  // the row's eta bin, two cycles after the slots

  amu_eg_table u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_i            (tau_valid_i),
      .read_bank_i       (tau_bank_i),
      .read_bin_i        (tau_eta_i[ETA_BIN_LSB+:BIN_ADDR_W]),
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

  assign ecc_evt_err_o = tau_row_last_o & event_err_q;

  // BANK SCALARS
  wire [TAU_SEED_THR_W-1:0] seed_thr =
      cfg_tau_seed_thr_i[tau_bank_i*TAU_SEED_THR_W+:TAU_SEED_THR_W];
  wire [TAU_HAD_MIN_W-1:0] had_min = cfg_tau_had_min_i[tau_bank_i*TAU_HAD_MIN_W+:TAU_HAD_MIN_W];
  wire [TAU_THR_W-1:0] tau_thr = cfg_tau_thr_i[thr_bank*TAU_THR_W+:TAU_THR_W];

  wire [ETA_W-1:0] out_eta = side_q[(SIDE_OUT-1)*SIDE_W+1+:ETA_W];
  // The datapath registers have no reset, so a short core reset can leave a
  // kept slot behind. The row's valid, which is reset, clears it.
  wire out_valid = side_q[(SIDE_OUT-1)*SIDE_W+SIDE_W-1];

  generate
    for (slot = 0; slot < TAU_SLOTS; slot = slot + 1) begin : g_slot
      localparam integer PHI0_INT = 3 * slot;
      localparam [PHI_W-1:0] PHI0 = PHI0_INT[PHI_W-1:0];

      // STAGE 1: STRIP COMPARES AND SEED TESTS
      wire [TAU_SLOT_W-1:0] word = tau_slot_i[slot*TAU_SLOT_W+:TAU_SLOT_W];
      wire [TAU_STRIPS*TAU_STRIP_W-1:0] strips = word[TAU_SLOT_STRIP_LSB+:TAU_STRIPS*TAU_STRIP_W];
      wire [TAU_STRIP_W-1:0] north = strips[STRIP_N*TAU_STRIP_W+:TAU_STRIP_W];
      wire [TAU_STRIP_W-1:0] south = strips[STRIP_S*TAU_STRIP_W+:TAU_STRIP_W];
      wire [TAU_STRIP_W-1:0] east = strips[STRIP_E*TAU_STRIP_W+:TAU_STRIP_W];
      wire [TAU_STRIP_W-1:0] west = strips[STRIP_W*TAU_STRIP_W+:TAU_STRIP_W];
      wire north_ge_south = north >= south;
      wire north_ge_east = north >= east;
      wire north_ge_west = north >= west;
      wire south_ge_east = south >= east;
      wire south_ge_west = south >= west;
      wire east_ge_west = east >= west;
      wire seed_ok = word[TAU_SLOT_SEED_LSB+:TAU_SLOT_SEED_W] >= seed_thr;
      wire had_ok = word[TAU_SLOT_HAD_LSB+:TAU_HAD_MIN_W] >= had_min;

      reg keep1_q;
      reg [TAU_STRIPS-1:0] largest1_q;  // one-hot, the first of equal strips
      reg [TAU_STRIPS*TAU_STRIP_W-1:0] strips1_q;
      reg [EG_CLUSTER_W-1:0] core1_q;
      reg [EG_ISO_SUM_W-1:0] ring1_q;
      reg sat1_q;
      reg [TAU_SLOT_COL_W-1:0] column1_q;

      always @(posedge clk_i) begin
        keep1_q <= tau_valid_i & word[TAU_SLOT_VALID_BIT] & seed_ok & had_ok;
        largest1_q[STRIP_N] <= north_ge_south & north_ge_east & north_ge_west;
        largest1_q[STRIP_S] <= ~north_ge_south & south_ge_east & south_ge_west;
        largest1_q[STRIP_E] <= ~north_ge_east & ~south_ge_east & east_ge_west;
        largest1_q[STRIP_W] <= ~north_ge_west & ~south_ge_west & ~east_ge_west;
        strips1_q <= strips;
        core1_q <= word[TAU_SLOT_CORE_LSB+:EG_CLUSTER_W];
        ring1_q <= word[TAU_SLOT_RING_LSB+:EG_ISO_SUM_W];
        sat1_q <= word[TAU_SLOT_SAT_BIT];
        column1_q <= word[TAU_SLOT_COL_LSB+:TAU_SLOT_COL_W];
      end

      // STAGE 2: LARGEST STRIP AND T
      reg [TAU_STRIP_W-1:0] largest;
      integer strip;

      always @* begin
        largest = {TAU_STRIP_W{1'b0}};
        for (strip = 0; strip < TAU_STRIPS; strip = strip + 1) begin
          largest = largest | (strips1_q[strip*TAU_STRIP_W+:TAU_STRIP_W]
              & {TAU_STRIP_W{largest1_q[strip]}});
        end
      end

      reg keep2_q;
      reg [TAU_ET_W-1:0] tau_et2_q;
      reg [TAU_STRIP_W-1:0] largest2_q;
      reg [EG_ISO_SUM_W-1:0] ring2_q;
      reg sat2_q;
      reg [TAU_SLOT_COL_W-1:0] column2_q;

      always @(posedge clk_i) begin
        keep2_q <= keep1_q;
        tau_et2_q <= core1_q + {{(TAU_ET_W - TAU_STRIP_W) {1'b0}}, largest};
        largest2_q <= largest;
        ring2_q <= ring1_q;
        sat2_q <= sat1_q;
        column2_q <= column1_q;
      end

      // STAGE 3: ISOLATION ENERGY, ET BIN AND THRESHOLD
      wire [BIN_TOP-1:0] t_bin = tau_et2_q[TAU_ET_W-1:EG_ET_BIN_LSB];
      wire [ET_BIN_W-1:0] et_bin = (t_bin > {{(BIN_TOP - ET_BIN_W) {1'b0}}, ET_BIN_LAST}) ?
          ET_BIN_LAST : t_bin[ET_BIN_W-1:0];
      wire over_thr = tau_et2_q[TAU_ET_W-1:CAL_FRAC_W] >= tau_thr;

      reg keep3_q;
      reg [EG_ISO_SUM_W-1:0] iso3_q;
      reg [EG_ISO_W-1:0] limit3_q;
      reg [TAU_ET_W-1:0] tau_et3_q;
      reg sat3_q;
      reg [TAU_SLOT_COL_W-1:0] column3_q;

      always @(posedge clk_i) begin
        keep3_q <= keep2_q & (over_thr | sat2_q);
        iso3_q <= ring2_q - {{(EG_ISO_SUM_W - TAU_STRIP_W) {1'b0}}, largest2_q};
        limit3_q <= limits[et_bin*EG_ISO_W+:EG_ISO_W];
        tau_et3_q <= tau_et2_q;
        sat3_q <= sat2_q;
        column3_q <= column2_q;
      end

      // STAGE 4: ISOLATION, ROUNDING AND THE CANDIDATE WORD
      wire [EG_ISO_SUM_W-1:0] limit_scaled = {limit3_q, {CAL_FRAC_W{1'b0}}};
      wire isolated = iso3_q <= limit_scaled;
      wire [ROUND_W-1:0] et_int = tau_et3_q[TAU_ET_W-1:CAL_FRAC_W]
          + {{(ROUND_W - 1) {1'b0}}, tau_et3_q[CAL_FRAC_W-1]};  // halves up
      wire et_nonzero = sat3_q | (et_int != {ROUND_W{1'b0}});
      wire [CAND_ET_W-1:0] cand_et = sat3_q ? ET_FULL : {{(CAND_ET_W - ROUND_W) {1'b0}}, et_int};
      wire [PHI_W-1:0] phi = PHI0 + {{(PHI_W - TAU_SLOT_COL_W) {1'b0}}, column3_q};
      wire [CAND_W-1:0] cand = {1'b0, isolated, sat3_q, phi, out_eta, cand_et};

      always @(posedge clk_i) begin
        tau_row_cand_o[slot*CAND_W+:CAND_W] <= (out_valid & keep3_q & et_nonzero) ? cand
            : {CAND_W{1'b0}};
      end
    end
  endgenerate

  // OUTPUTS
  assign tau_row_valid_o = side_out[SIDE_W-1];
  assign tau_row_first_o = side_out[SIDE_W-2];
  assign tau_row_last_o  = side_out[SIDE_W-3];
  assign tau_row_eta_o   = side_out[1+:ETA_W];

endmodule
