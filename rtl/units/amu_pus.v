// Pile-up subtraction and jet calibration, one row of jet slots per cycle

module amu_pus (
    clk_i,
    rst_ni,
    jet_row_valid_i,
    jet_row_first_i,
    jet_row_last_i,
    jet_row_eta_i,
    jet_row_bank_i,
    jet_slot_valid_i,
    jet_slot_phi_i,
    jet_slot_sum_i,
    jet_slot_strips_i,
    jet_slot_sat_i,
    cfg_pus_mode_i,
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
    pus_row_valid_o,
    pus_row_first_o,
    pus_row_last_o,
    pus_row_eta_o,
    pus_row_cand_o
);

  `include "amu_defs.vh"

  localparam integer STAGES = PUS_DLY;
  localparam integer ETA_STAGE = STAGES - 1;  // the candidate word takes eta in the last stage
  localparam integer TABLE_STAGE = 1;  // sideband stage of the decoded ring word
  localparam integer STRIPS = 4;
  localparam integer SLOT_STRIPS_W = STRIPS * STRIP_SUM_W;
  localparam integer SEG_W = JCAL_BP_W + JCAL_SLOPE_W + JCAL_OFS_W;
  localparam integer RING_W = JCAL_SEGMENTS * SEG_W;
  localparam integer RING_ADDR_W = $clog2(NUM_ROWS);

  input wire clk_i;
  input wire rst_ni;
  input wire jet_row_valid_i;
  input wire jet_row_first_i;
  input wire jet_row_last_i;
  input wire [ETA_W-1:0] jet_row_eta_i;
  input wire jet_row_bank_i;
  input wire [JET_SLOTS-1:0] jet_slot_valid_i;
  input wire [JET_SLOTS*PHI_W-1:0] jet_slot_phi_i;
  input wire [JET_SLOTS*JET_SUM_W-1:0] jet_slot_sum_i;
  input wire [JET_SLOTS*SLOT_STRIPS_W-1:0] jet_slot_strips_i;
  input wire [JET_SLOTS-1:0] jet_slot_sat_i;
  input wire [1:0] cfg_pus_mode_i;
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
  output wire pus_row_valid_o;
  output wire pus_row_first_o;
  output wire pus_row_last_o;
  output wire [ETA_W-1:0] pus_row_eta_o;
  output wire [JET_SLOTS*CAND_W-1:0] pus_row_cand_o;

  // SIDEBAND
  reg [STAGES-1:0] valid_q;
  reg [STAGES-1:0] first_q;
  reg [STAGES-1:0] last_q;
  reg [STAGES*ETA_W-1:0] eta_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {STAGES{1'b0}};
      first_q <= {STAGES{1'b0}};
      last_q  <= {STAGES{1'b0}};
      eta_q   <= {(STAGES * ETA_W) {1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], jet_row_valid_i};
      first_q <= {first_q[STAGES-2:0], jet_row_valid_i & jet_row_first_i};
      last_q  <= {last_q[STAGES-2:0], jet_row_valid_i & jet_row_last_i};
      eta_q   <= {eta_q[(STAGES-1)*ETA_W-1:0], jet_row_eta_i};
    end
  end

  assign pus_row_valid_o = valid_q[STAGES-1];
  assign pus_row_first_o = first_q[STAGES-1];
  assign pus_row_last_o  = last_q[STAGES-1];
  assign pus_row_eta_o   = eta_q[(STAGES-1)*ETA_W+:ETA_W];

  // CALIBRATION TABLE
  wire [RING_W-1:0] ring_table;
  wire ring_uncorr;

  amu_pus_table u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_i            (jet_row_valid_i),
      .read_bank_i       (jet_row_bank_i),
      .read_ring_i       (jet_row_eta_i[RING_ADDR_W-1:0]),
      .table_o           (ring_table),
      .table_uncorr_o    (ring_uncorr),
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
  // The flag gathers the ring decodes of an event's rows and travels with
  // the sideband to the last row out.
  reg [STAGES-TABLE_STAGE-2:0] event_err_q;  // stage s + TABLE_STAGE + 1 of the sideband

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_err_q <= {(STAGES - TABLE_STAGE - 1) {1'b0}};
    end else begin
      event_err_q[STAGES-TABLE_STAGE-2:1] <= event_err_q[STAGES-TABLE_STAGE-3:0];
      if (valid_q[TABLE_STAGE]) begin
        event_err_q[0] <= (event_err_q[0] & ~first_q[TABLE_STAGE]) | ring_uncorr;
      end
    end
  end

  assign ecc_evt_err_o = pus_row_last_o & event_err_q[STAGES-TABLE_STAGE-2];

  // Breakpoints for the compare of stage 3, and the whole ring a cycle later
  // for the choice of stage 4
  wire [JCAL_SEGMENTS*JCAL_BP_W-1:0] ring_bp;
  reg [RING_W-1:0] ring_table_q;

  genvar seg;
  generate
    for (seg = 0; seg < JCAL_SEGMENTS; seg = seg + 1) begin : g_bp
      assign ring_bp[seg*JCAL_BP_W+:JCAL_BP_W] = ring_table[seg*SEG_W+:JCAL_BP_W];
    end
  endgenerate

  always @(posedge clk_i) begin
    ring_table_q <= ring_table;
  end

  // SLOTS
  wire strips_mode = cfg_pus_mode_i[jet_row_bank_i] == PUS_MODE_STRIPS[0];
  wire [ETA_W-1:0] last_eta = eta_q[(ETA_STAGE-1)*ETA_W+:ETA_W];

  genvar slot;
  generate
    for (slot = 0; slot < JET_SLOTS; slot = slot + 1) begin : g_slot
      amu_pus_jcal u_jcal (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .strips_mode_i(strips_mode),
          .slot_valid_i (jet_row_valid_i & jet_slot_valid_i[slot]),
          .slot_phi_i   (jet_slot_phi_i[slot*PHI_W+:PHI_W]),
          .slot_sum_i   (jet_slot_sum_i[slot*JET_SUM_W+:JET_SUM_W]),
          .slot_strips_i(jet_slot_strips_i[slot*SLOT_STRIPS_W+:SLOT_STRIPS_W]),
          .slot_sat_i   (jet_slot_sat_i[slot]),
          .bp_i         (ring_bp),
          .table_i      (ring_table_q),
          .row_eta_i    (last_eta),
          .cand_o       (pus_row_cand_o[slot*CAND_W+:CAND_W])
      );
    end
  endgenerate

endmodule
