// Tower sums: column sums by row, then scalar ET and the missing-ET vector.
module amu_sum_towers (
    clk_i,
    rst_ni,
    row_valid_i,
    row_first_i,
    row_last_i,
    row_eta_i,
    row_bank_i,
    row_data_i,
    cfg_sum_eta_i,
    vec_valid_o,
    vec_x_o,
    vec_y_o,
    et_value_o,
    et_overflow_o
);

  `include "amu_defs.vh"

  localparam integer STEP_W = 4;
  localparam integer GROUP_SHIFT = PHI_W - STEP_W;  // SUM_COL_GROUP = 2^GROUP_SHIFT
  localparam integer LAST_STEP_INDEX = SUM_COL_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INDEX[STEP_W-1:0];
  localparam integer MET_SHIFT = TRIG_FRAC + CAL_FRAC_W - VEC_FRAC;
  localparam integer MET_VEC_W = SUM_MET_ACC_W - MET_SHIFT;
  localparam integer PRODUCT_W = SUM_COL_W + TRIG_W;
  localparam integer GROUP_PRODUCT_W = PRODUCT_W + GROUP_SHIFT;
  localparam integer GROUP_COL_W = SUM_COL_W + GROUP_SHIFT;
  localparam integer GROUP_TO_TOTAL = SUM_MET_ACC_W - GROUP_PRODUCT_W;
  localparam integer ET_ROUND_W = SUM_ET_ACC_W - CAL_FRAC_W;
  localparam [SUM_ET_ACC_W-1:0] ET_HALF = 1 << (CAL_FRAC_W - 1);

  input wire clk_i;
  input wire rst_ni;
  input wire row_valid_i;
  input wire row_first_i;
  input wire row_last_i;
  input wire [ETA_W-1:0] row_eta_i;
  input wire row_bank_i;
  input wire [ROW_CAL_W-1:0] row_data_i;
  input wire [2*SUM_RANGE_W-1:0] cfg_sum_eta_i;
  output reg vec_valid_o;
  output reg [VEC_W-1:0] vec_x_o;
  output reg [VEC_W-1:0] vec_y_o;
  output reg [SUM_VAL_W-1:0] et_value_o;
  output reg et_overflow_o;

  // ROW RANGE
  wire [SUM_RANGE_W-1:0] range = cfg_sum_eta_i[row_bank_i*SUM_RANGE_W+:SUM_RANGE_W];
  wire [ETA_W-1:0] range_first = range[ETA_W-1:0];
  wire [ETA_W-1:0] range_last = range[SUM_RANGE_W-1:ETA_W];
  wire row_taken = row_valid_i && row_eta_i >= range_first && row_eta_i <= range_last;

  // COLUMN SUMS
  // After the last row the columns move down by one group a cycle, so the
  // products always read columns 0 to SUM_COL_GROUP - 1.
  reg [SUM_COL_W-1:0] column_q[0:NUM_PHI-1];
  reg read_busy_q;
  reg [STEP_W-1:0] read_step_q;
  integer phi;

  always @(posedge clk_i) begin
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin
      if (row_valid_i) begin
        column_q[phi] <= (row_first_i ? {SUM_COL_W{1'b0}} : column_q[phi])
            + (row_taken ? {{ETA_W{1'b0}}, row_data_i[phi*CTW_W+CTW_ET_LSB+:CAL_ET_W]}
            : {SUM_COL_W{1'b0}});
      end else if (read_busy_q && phi < NUM_PHI - SUM_COL_GROUP) begin
        column_q[phi] <= column_q[phi+SUM_COL_GROUP];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_step_q <= {STEP_W{1'b0}};
    end else if (row_valid_i && row_last_i) begin
      read_busy_q <= 1'b1;
      read_step_q <= {STEP_W{1'b0}};
    end else if (read_busy_q) begin
      read_busy_q <= read_step_q != LAST_STEP;
      read_step_q <= read_step_q + 1'b1;
    end
  end

  // STAGE 1: PRODUCTS
  wire [PHI_W-1:0] group_base = {read_step_q, {GROUP_SHIFT{1'b0}}};
  reg product_valid_q;
  reg product_first_q;
  reg product_last_q;
  reg signed [PRODUCT_W-1:0] product_cos_q[0:SUM_COL_GROUP-1];
  reg signed [PRODUCT_W-1:0] product_sin_q[0:SUM_COL_GROUP-1];
  reg [SUM_COL_W-1:0] product_col_q[0:SUM_COL_GROUP-1];

  genvar member;
  generate
    for (member = 0; member < SUM_COL_GROUP; member = member + 1) begin : g_member
      localparam [PHI_W-1:0] OFFSET = member;
      wire [TRIG_W-1:0] cos_value;
      wire [TRIG_W-1:0] sin_value;

      amu_sum_trig u_trig (
          .phi_i(group_base | OFFSET),
          .cos_o(cos_value),
          .sin_o(sin_value)
      );

      always @(posedge clk_i) begin
        product_cos_q[member] <= $signed({1'b0, column_q[member]}) * $signed(cos_value);
        product_sin_q[member] <= $signed({1'b0, column_q[member]}) * $signed(sin_value);
        product_col_q[member] <= column_q[member];
      end
    end
  endgenerate

  // STAGE 2: GROUP SUMS
  reg group_valid_q;
  reg group_first_q;
  reg group_last_q;
  reg signed [GROUP_PRODUCT_W-1:0] group_cos_q;
  reg signed [GROUP_PRODUCT_W-1:0] group_sin_q;
  reg [GROUP_COL_W-1:0] group_col_q;
  reg signed [GROUP_PRODUCT_W-1:0] group_cos;
  reg signed [GROUP_PRODUCT_W-1:0] group_sin;
  reg [GROUP_COL_W-1:0] group_col;
  integer index;

  always @(*) begin
    group_cos = {GROUP_PRODUCT_W{1'b0}};
    group_sin = {GROUP_PRODUCT_W{1'b0}};
    group_col = {GROUP_COL_W{1'b0}};
    for (index = 0; index < SUM_COL_GROUP; index = index + 1) begin
      group_cos = group_cos
          + {{GROUP_SHIFT{product_cos_q[index][PRODUCT_W-1]}}, product_cos_q[index]};
      group_sin = group_sin
          + {{GROUP_SHIFT{product_sin_q[index][PRODUCT_W-1]}}, product_sin_q[index]};
      group_col = group_col + {{GROUP_SHIFT{1'b0}}, product_col_q[index]};
    end
  end

  always @(posedge clk_i) begin
    group_cos_q <= group_cos;
    group_sin_q <= group_sin;
    group_col_q <= group_col;
  end

  // STAGE 3: EVENT SUMS
  // X and Y are accumulated negated, because the missing vector is minus the sum.
  reg total_valid_q;
  reg signed [SUM_MET_ACC_W-1:0] total_x_q;
  reg signed [SUM_MET_ACC_W-1:0] total_y_q;
  reg [SUM_ET_ACC_W-1:0] total_et_q;

  wire signed [SUM_MET_ACC_W-1:0] base_x = group_first_q ? $signed(
      {SUM_MET_ACC_W{1'b0}}
  ) : total_x_q;
  wire signed [SUM_MET_ACC_W-1:0] base_y = group_first_q ? $signed(
      {SUM_MET_ACC_W{1'b0}}
  ) : total_y_q;
  wire [SUM_ET_ACC_W-1:0] base_et = group_first_q ? {SUM_ET_ACC_W{1'b0}} : total_et_q;

  always @(posedge clk_i) begin
    if (group_valid_q) begin
      total_x_q  <= base_x - {{GROUP_TO_TOTAL{group_cos_q[GROUP_PRODUCT_W-1]}}, group_cos_q};
      total_y_q  <= base_y - {{GROUP_TO_TOTAL{group_sin_q[GROUP_PRODUCT_W-1]}}, group_sin_q};
      total_et_q <= base_et + {{(SUM_ET_ACC_W - GROUP_COL_W) {1'b0}}, group_col_q};
    end
  end

  // STAGE 4: VECTOR AND ROUNDED ET
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_ET_ACC_W-1:0] et_rounded = total_et_q + ET_HALF;  // fraction bits dropped
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ET_ROUND_W-1:0] et_integer = et_rounded[SUM_ET_ACC_W-1:CAL_FRAC_W];
  wire et_over = |et_integer[ET_ROUND_W-1:SUM_VAL_W];

  always @(posedge clk_i) begin
    if (total_valid_q) begin
      vec_x_o <= {
        {(VEC_W - MET_VEC_W) {total_x_q[SUM_MET_ACC_W-1]}}, total_x_q[SUM_MET_ACC_W-1:MET_SHIFT]
      };
      vec_y_o <= {
        {(VEC_W - MET_VEC_W) {total_y_q[SUM_MET_ACC_W-1]}}, total_y_q[SUM_MET_ACC_W-1:MET_SHIFT]
      };
      et_value_o <= et_over ? SUM_VAL_MAX : et_integer[SUM_VAL_W-1:0];
      et_overflow_o <= et_over;
    end
  end

  // PIPELINE CONTROL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
      group_valid_q   <= 1'b0;
      group_first_q   <= 1'b0;
      group_last_q    <= 1'b0;
      total_valid_q   <= 1'b0;
      vec_valid_o     <= 1'b0;
    end else begin
      product_valid_q <= read_busy_q;
      product_first_q <= read_busy_q && read_step_q == {STEP_W{1'b0}};
      product_last_q  <= read_busy_q && read_step_q == LAST_STEP;
      group_valid_q   <= product_valid_q;
      group_first_q   <= product_first_q;
      group_last_q    <= product_last_q;
      total_valid_q   <= group_valid_q && group_last_q;
      vec_valid_o     <= total_valid_q;
    end
  end

endmodule
