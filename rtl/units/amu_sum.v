// Energy sums: ET, HT, missing ET and missing HT of every event.
module amu_sum (
    clk_i,
    rst_ni,
    cal_row_valid_i,
    cal_row_first_i,
    cal_row_last_i,
    cal_row_eta_i,
    cal_row_bank_i,
    cal_row_data_i,
    pus_row_valid_i,
    pus_row_first_i,
    pus_row_last_i,
    pus_row_eta_i,
    pus_row_cand_i,
    cfg_sum_eta_i,
    cfg_ht_eta_i,
    cfg_ht_thr_i,
    sum_valid_o,
    sum_words_o
);

  `include "amu_defs.vh"

  localparam integer SUMS_W = SUM_WORDS * CAND_W;
  localparam integer WORD_SPARE_W = CAND_W - SUM_OVF_BIT - 1;

  input wire clk_i;
  input wire rst_ni;
  input wire cal_row_valid_i;
  input wire cal_row_first_i;
  input wire cal_row_last_i;
  input wire [ETA_W-1:0] cal_row_eta_i;
  input wire cal_row_bank_i;
  input wire [ROW_CAL_W-1:0] cal_row_data_i;
  input wire pus_row_valid_i;
  input wire pus_row_first_i;
  input wire pus_row_last_i;
  input wire [ETA_W-1:0] pus_row_eta_i;
  input wire [JET_SLOTS*CAND_W-1:0] pus_row_cand_i;
  input wire [2*SUM_RANGE_W-1:0] cfg_sum_eta_i;
  input wire [2*SUM_RANGE_W-1:0] cfg_ht_eta_i;
  input wire [2*SUM_THR_W-1:0] cfg_ht_thr_i;
  output reg sum_valid_o;
  output reg [SUMS_W-1:0] sum_words_o;

  // JET ROW BANK
  // A row reaches amu_pus exactly SUM_JET_LAG cycles after it left amu_cal,
  // so the calibrated row's bank, delayed by as much, belongs to the jet row.
  reg [SUM_JET_LAG-1:0] bank_pipe_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_pipe_q <= {SUM_JET_LAG{1'b0}};
    end else begin
      bank_pipe_q <= {bank_pipe_q[SUM_JET_LAG-2:0], cal_row_bank_i};
    end
  end

  wire jet_row_bank = bank_pipe_q[SUM_JET_LAG-1];

  // TOWER SUMS
  wire met_valid;
  wire [VEC_W-1:0] met_x;
  wire [VEC_W-1:0] met_y;
  wire [SUM_VAL_W-1:0] et_value;
  wire et_overflow;

  amu_sum_towers u_towers (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_valid_i  (cal_row_valid_i),
      .row_first_i  (cal_row_first_i),
      .row_last_i   (cal_row_last_i),
      .row_eta_i    (cal_row_eta_i),
      .row_bank_i   (cal_row_bank_i),
      .row_data_i   (cal_row_data_i),
      .cfg_sum_eta_i(cfg_sum_eta_i),
      .vec_valid_o  (met_valid),
      .vec_x_o      (met_x),
      .vec_y_o      (met_y),
      .et_value_o   (et_value),
      .et_overflow_o(et_overflow)
  );

  // JET SUMS
  wire mht_valid;
  wire [VEC_W-1:0] mht_x;
  wire [VEC_W-1:0] mht_y;
  wire [SUM_VAL_W-1:0] ht_value;
  wire ht_overflow;

  amu_sum_jets u_jets (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_valid_i  (pus_row_valid_i),
      .row_first_i  (pus_row_first_i),
      .row_last_i   (pus_row_last_i),
      .row_eta_i    (pus_row_eta_i),
      .row_bank_i   (jet_row_bank),
      .row_cand_i   (pus_row_cand_i),
      .cfg_ht_eta_i (cfg_ht_eta_i),
      .cfg_ht_thr_i (cfg_ht_thr_i),
      .vec_valid_o  (mht_valid),
      .vec_x_o      (mht_x),
      .vec_y_o      (mht_y),
      .ht_value_o   (ht_value),
      .ht_overflow_o(ht_overflow)
  );

  // MAGNITUDE AND PHASE
  // Missing ET and missing HT of one event never enter in the same cycle, and
  // each vector is zero outside its valid cycle, so an OR picks the one.
  wire polar_valid;
  wire polar_is_mht;
  wire [SUM_VAL_W-1:0] polar_value;
  wire [SUM_PHASE_W-1:0] polar_phase;
  wire polar_overflow;

  amu_sum_cordic u_cordic (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (met_valid | mht_valid),
      .in_tag_i      (mht_valid),
      .in_x_i        (met_x | mht_x),
      .in_y_i        (met_y | mht_y),
      .out_valid_o   (polar_valid),
      .out_tag_o     (polar_is_mht),
      .out_value_o   (polar_value),
      .out_phase_o   (polar_phase),
      .out_overflow_o(polar_overflow)
  );

  wire [CAND_W-1:0] polar_word = {{WORD_SPARE_W{1'b0}}, polar_overflow, polar_phase, polar_value};

  // HELD WORDS
  reg  [CAND_W-1:0] et_word_q;
  reg  [CAND_W-1:0] ht_word_q;
  reg  [CAND_W-1:0] met_word_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_word_q   <= {CAND_W{1'b0}};
      ht_word_q   <= {CAND_W{1'b0}};
      met_word_q  <= {CAND_W{1'b0}};
      sum_words_o <= {SUMS_W{1'b0}};
      sum_valid_o <= 1'b0;
    end else begin
      if (met_valid) begin
        et_word_q <= {{WORD_SPARE_W{1'b0}}, et_overflow, {SUM_PHASE_W{1'b0}}, et_value};
      end
      if (mht_valid) begin
        ht_word_q <= {{WORD_SPARE_W{1'b0}}, ht_overflow, {SUM_PHASE_W{1'b0}}, ht_value};
      end
      if (polar_valid && !polar_is_mht) begin
        met_word_q <= polar_word;
      end

      sum_valid_o <= polar_valid && polar_is_mht;
      if (polar_valid && polar_is_mht) begin
        sum_words_o <= {polar_word, met_word_q, ht_word_q, et_word_q};
      end
    end
  end

endmodule
