// Jet sums: HT and the missing-HT vector, accumulated row by row.
module amu_sum_jets (
    clk_i,
    rst_ni,
    row_valid_i,
    row_first_i,
    row_last_i,
    row_eta_i,
    row_bank_i,
    row_cand_i,
    cfg_ht_eta_i,
    cfg_ht_thr_i,
    vec_valid_o,
    vec_x_o,
    vec_y_o,
    ht_value_o,
    ht_overflow_o
);

  `include "amu_defs.vh"

  localparam integer SLOT_W = 5;  // bits added by the 18 slots of a row
  localparam integer HALF_W = CAND_ET_W / 2;
  localparam integer PRODUCT_W = HALF_W + TRIG_W;  // half of the ET by a coefficient
  localparam integer HALF_SUM_W = PRODUCT_W + SLOT_W;
  localparam integer LOW_TO_TOTAL = SUM_MHT_ACC_W - HALF_SUM_W;
  localparam integer HIGH_TO_TOTAL = SUM_MHT_ACC_W - HALF_SUM_W - HALF_W;
  localparam integer ROW_HT_W = CAND_ET_W + SLOT_W;
  localparam integer MHT_SHIFT = TRIG_FRAC - VEC_FRAC;
  localparam integer MHT_VEC_W = SUM_MHT_ACC_W - MHT_SHIFT;

  input wire clk_i;
  input wire rst_ni;
  input wire row_valid_i;
  input wire row_first_i;
  input wire row_last_i;
  input wire [ETA_W-1:0] row_eta_i;
  input wire row_bank_i;
  // The jet's η is the row's, and its flags do not enter the sums.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [JET_SLOTS*CAND_W-1:0] row_cand_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*SUM_RANGE_W-1:0] cfg_ht_eta_i;
  input wire [2*SUM_THR_W-1:0] cfg_ht_thr_i;
  output reg vec_valid_o;
  output wire [VEC_W-1:0] vec_x_o;
  output wire [VEC_W-1:0] vec_y_o;
  output wire [SUM_VAL_W-1:0] ht_value_o;
  output wire ht_overflow_o;

  // ROW RANGE AND THRESHOLD
  wire [SUM_RANGE_W-1:0] range = cfg_ht_eta_i[row_bank_i*SUM_RANGE_W+:SUM_RANGE_W];
  wire [ETA_W-1:0] range_first = range[ETA_W-1:0];
  wire [ETA_W-1:0] range_last = range[SUM_RANGE_W-1:ETA_W];
  wire [SUM_THR_W-1:0] threshold = cfg_ht_thr_i[row_bank_i*SUM_THR_W+:SUM_THR_W];
  wire row_taken = row_valid_i && row_eta_i >= range_first && row_eta_i <= range_last;

  // STAGE 1: JETS TAKEN AND THEIR COEFFICIENTS
  reg [CAND_ET_W-1:0] jet_et_q[0:JET_SLOTS-1];
  reg [TRIG_W-1:0] jet_cos_q[0:JET_SLOTS-1];
  reg [TRIG_W-1:0] jet_sin_q[0:JET_SLOTS-1];

  // STAGE 2: HALF PRODUCTS AND ROW HT
  // Each product is formed as the products of the two halves of the ET to
  // fit the cycle. The halves are summed over the row apart and added in the
  // event sum.
  reg signed [PRODUCT_W-1:0] low_cos_q[0:JET_SLOTS-1];
  reg signed [PRODUCT_W-1:0] low_sin_q[0:JET_SLOTS-1];
  reg signed [PRODUCT_W-1:0] high_cos_q[0:JET_SLOTS-1];
  reg signed [PRODUCT_W-1:0] high_sin_q[0:JET_SLOTS-1];
  reg [ROW_HT_W-1:0] product_ht_q;
  reg [ROW_HT_W-1:0] row_ht;
  integer jet;

  genvar slot;
  generate
    for (slot = 0; slot < JET_SLOTS; slot = slot + 1) begin : g_slot
      wire [CAND_ET_W-1:0] et = row_cand_i[slot*CAND_W+CAND_ET_LSB+:CAND_ET_W];
      wire [PHI_W-1:0] phi = row_cand_i[slot*CAND_W+CAND_PHI_LSB+:PHI_W];
      wire [TRIG_W-1:0] cos_value;
      wire [TRIG_W-1:0] sin_value;
      wire signed [HALF_W:0] low_half = {1'b0, jet_et_q[slot][HALF_W-1:0]};
      wire signed [HALF_W:0] high_half = {1'b0, jet_et_q[slot][CAND_ET_W-1:HALF_W]};

      amu_sum_trig u_trig (
          .phi_i(phi),
          .cos_o(cos_value),
          .sin_o(sin_value)
      );

      always @(posedge clk_i) begin
        jet_et_q[slot]  <= (row_taken && et >= threshold) ? et : {CAND_ET_W{1'b0}};
        jet_cos_q[slot] <= cos_value;
        jet_sin_q[slot] <= sin_value;
      end

      always @(posedge clk_i) begin
        low_cos_q[slot]  <= low_half * $signed(jet_cos_q[slot]);
        low_sin_q[slot]  <= low_half * $signed(jet_sin_q[slot]);
        high_cos_q[slot] <= high_half * $signed(jet_cos_q[slot]);
        high_sin_q[slot] <= high_half * $signed(jet_sin_q[slot]);
      end
    end
  endgenerate

  always @(*) begin
    row_ht = {ROW_HT_W{1'b0}};
    for (jet = 0; jet < JET_SLOTS; jet = jet + 1) begin
      row_ht = row_ht + {{SLOT_W{1'b0}}, jet_et_q[jet]};
    end
  end

  always @(posedge clk_i) begin
    product_ht_q <= row_ht;
  end

  // STAGE 3: ROW SUMS OF EACH HALF
  reg signed [HALF_SUM_W-1:0] row_low_cos_q;
  reg signed [HALF_SUM_W-1:0] row_low_sin_q;
  reg signed [HALF_SUM_W-1:0] row_high_cos_q;
  reg signed [HALF_SUM_W-1:0] row_high_sin_q;
  reg [ROW_HT_W-1:0] row_ht_q;
  reg [HALF_SUM_W-1:0] row_low_cos;
  reg [HALF_SUM_W-1:0] row_low_sin;
  reg [HALF_SUM_W-1:0] row_high_cos;
  reg [HALF_SUM_W-1:0] row_high_sin;

  always @(*) begin
    row_low_cos  = {HALF_SUM_W{1'b0}};
    row_low_sin  = {HALF_SUM_W{1'b0}};
    row_high_cos = {HALF_SUM_W{1'b0}};
    row_high_sin = {HALF_SUM_W{1'b0}};
    for (jet = 0; jet < JET_SLOTS; jet = jet + 1) begin
      row_low_cos  = row_low_cos + {{SLOT_W{low_cos_q[jet][PRODUCT_W-1]}}, low_cos_q[jet]};
      row_low_sin  = row_low_sin + {{SLOT_W{low_sin_q[jet][PRODUCT_W-1]}}, low_sin_q[jet]};
      row_high_cos = row_high_cos + {{SLOT_W{high_cos_q[jet][PRODUCT_W-1]}}, high_cos_q[jet]};
      row_high_sin = row_high_sin + {{SLOT_W{high_sin_q[jet][PRODUCT_W-1]}}, high_sin_q[jet]};
    end
  end

  always @(posedge clk_i) begin
    row_low_cos_q  <= row_low_cos;
    row_low_sin_q  <= row_low_sin;
    row_high_cos_q <= row_high_cos;
    row_high_sin_q <= row_high_sin;
    row_ht_q       <= product_ht_q;
  end

  // STAGE 4: EVENT SUMS
  // X and Y are accumulated negated, because the missing vector is minus the sum.
  reg signed [SUM_MHT_ACC_W-1:0] total_x_q;
  reg signed [SUM_MHT_ACC_W-1:0] total_y_q;
  reg [SUM_HT_ACC_W-1:0] total_ht_q;
  reg [3:1] stage_valid_q;
  reg [3:1] stage_first_q;
  reg [3:1] stage_last_q;

  wire restart = stage_first_q[3];
  wire [SUM_MHT_ACC_W-1:0] base_x = restart ? {SUM_MHT_ACC_W{1'b0}} : total_x_q;
  wire [SUM_MHT_ACC_W-1:0] base_y = restart ? {SUM_MHT_ACC_W{1'b0}} : total_y_q;
  wire [SUM_HT_ACC_W-1:0] base_ht = restart ? {SUM_HT_ACC_W{1'b0}} : total_ht_q;
  wire [SUM_MHT_ACC_W-1:0] low_x = {{LOW_TO_TOTAL{row_low_cos_q[HALF_SUM_W-1]}}, row_low_cos_q};
  wire [SUM_MHT_ACC_W-1:0] low_y = {{LOW_TO_TOTAL{row_low_sin_q[HALF_SUM_W-1]}}, row_low_sin_q};
  wire [SUM_MHT_ACC_W-1:0] high_x = {
    {HIGH_TO_TOTAL{row_high_cos_q[HALF_SUM_W-1]}}, row_high_cos_q, {HALF_W{1'b0}}
  };
  wire [SUM_MHT_ACC_W-1:0] high_y = {
    {HIGH_TO_TOTAL{row_high_sin_q[HALF_SUM_W-1]}}, row_high_sin_q, {HALF_W{1'b0}}
  };

  always @(posedge clk_i) begin
    if (stage_valid_q[3]) begin
      total_x_q  <= base_x - low_x - high_x;
      total_y_q  <= base_y - low_y - high_y;
      total_ht_q <= base_ht + {{(SUM_HT_ACC_W - ROW_HT_W) {1'b0}}, row_ht_q};
    end
  end

  // PIPELINE CONTROL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 3'b000;
      stage_first_q <= 3'b000;
      stage_last_q  <= 3'b000;
      vec_valid_o   <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:1], row_valid_i};
      stage_first_q <= {stage_first_q[2:1], row_valid_i && row_first_i};
      stage_last_q  <= {stage_last_q[2:1], row_valid_i && row_last_i};
      vec_valid_o   <= stage_valid_q[3] && stage_last_q[3];
    end
  end

  // OUTPUTS
  assign vec_x_o = {
    {(VEC_W - MHT_VEC_W) {total_x_q[SUM_MHT_ACC_W-1]}}, total_x_q[SUM_MHT_ACC_W-1:MHT_SHIFT]
  };
  assign vec_y_o = {
    {(VEC_W - MHT_VEC_W) {total_y_q[SUM_MHT_ACC_W-1]}}, total_y_q[SUM_MHT_ACC_W-1:MHT_SHIFT]
  };
  assign ht_overflow_o = |total_ht_q[SUM_HT_ACC_W-1:SUM_VAL_W];
  assign ht_value_o = ht_overflow_o ? SUM_VAL_MAX : total_ht_q[SUM_VAL_W-1:0];

endmodule
