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
  localparam integer PART_W = 8;
  localparam integer PARTS = SUM_COL_W / PART_W;
  localparam integer COEF_LOW_W = 13;
  localparam integer COEF_HIGH_W = TRIG_W - COEF_LOW_W;
  localparam integer KINDS = 2;  // low and high part of the coefficient
  localparam integer PRODUCT_W = PART_W + COEF_LOW_W + 1;
  localparam integer HALVES = 2;
  localparam integer HALF_MEMBERS = SUM_COL_GROUP / HALVES;
  localparam integer HALF_SHIFT = GROUP_SHIFT - 1;  // bits added by the members of a half
  localparam integer HALF_SUM_W = PRODUCT_W + HALF_SHIFT;
  localparam integer HALF_COL_W = SUM_COL_W + HALF_SHIFT;
  localparam integer PART_SUM_W = PART_W + TRIG_W + GROUP_SHIFT;
  localparam integer GROUP_PRODUCT_W = SUM_COL_W + TRIG_W + GROUP_SHIFT;
  localparam integer PART_TO_GROUP = GROUP_PRODUCT_W - PART_SUM_W;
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

  // ROW REGISTER
  // The towers of a row out of range are zeroed here, so that the column
  // sums see no range logic.
  reg row_valid_q;
  reg row_first_q;
  reg row_last_q;
  reg [CAL_ET_W-1:0] row_et_q[0:NUM_PHI-1];
  integer phi;

  always @(posedge clk_i) begin
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin
      row_et_q[phi] <= row_taken ? row_data_i[phi*CTW_W+CTW_ET_LSB+:CAL_ET_W] : {CAL_ET_W{1'b0}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_first_q <= 1'b0;
      row_last_q  <= 1'b0;
    end else begin
      row_valid_q <= row_valid_i;
      row_first_q <= row_valid_i && row_first_i;
      row_last_q  <= row_valid_i && row_last_i;
    end
  end

  // COLUMN SUMS
  // After the last row the columns move down by one group a cycle, so the
  // products always read columns 0 to SUM_COL_GROUP - 1. The first row is
  // chosen after the adder, which keeps its wide select off the carry chain.
  reg [SUM_COL_W-1:0] column_q[0:NUM_PHI-1];
  reg read_busy_q;
  reg [STEP_W-1:0] read_step_q;

  always @(posedge clk_i) begin
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin
      if (row_valid_q) begin
        column_q[phi] <= row_first_q ? {{ETA_W{1'b0}}, row_et_q[phi]}
            : column_q[phi] + {{ETA_W{1'b0}}, row_et_q[phi]};
      end else if (read_busy_q && phi < NUM_PHI - SUM_COL_GROUP) begin
        column_q[phi] <= column_q[phi+SUM_COL_GROUP];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_step_q <= {STEP_W{1'b0}};
    end else if (row_last_q) begin
      read_busy_q <= 1'b1;
      read_step_q <= {STEP_W{1'b0}};
    end else if (read_busy_q) begin
      read_busy_q <= read_step_q != LAST_STEP;
      read_step_q <= read_step_q + 1'b1;
    end
  end

  // COEFFICIENTS
  // The coefficients of the next group are looked up a cycle ahead, so that
  // the table is off the product path.
  wire [STEP_W-1:0] next_step = read_busy_q ? read_step_q + 1'b1 : {STEP_W{1'b0}};
  wire [PHI_W-1:0] next_base = {next_step, {GROUP_SHIFT{1'b0}}};
  reg [TRIG_W-1:0] coef_cos_q[0:SUM_COL_GROUP-1];
  reg [TRIG_W-1:0] coef_sin_q[0:SUM_COL_GROUP-1];

  // STAGE 1: PART PRODUCTS
  // Each column sum is cut into PARTS parts of PART_W bits and each
  // coefficient into a low and a high part, and every pair is multiplied on
  // its own to keep the carry chains short. Entry (m * PARTS + p) * KINDS + k
  // holds part p of member m by coefficient part k.
  reg signed [PRODUCT_W-1:0] part_cos_q[0:SUM_COL_GROUP*PARTS*KINDS-1];
  reg signed [PRODUCT_W-1:0] part_sin_q[0:SUM_COL_GROUP*PARTS*KINDS-1];
  reg [SUM_COL_W-1:0] product_col_q[0:SUM_COL_GROUP-1];

  genvar member;
  genvar part;
  generate
    for (member = 0; member < SUM_COL_GROUP; member = member + 1) begin : g_member
      localparam [PHI_W-1:0] OFFSET = member;
      wire [TRIG_W-1:0] cos_value;
      wire [TRIG_W-1:0] sin_value;
      wire signed [COEF_LOW_W:0] cos_low = {1'b0, coef_cos_q[member][COEF_LOW_W-1:0]};
      wire signed [COEF_LOW_W:0] sin_low = {1'b0, coef_sin_q[member][COEF_LOW_W-1:0]};
      wire signed [COEF_LOW_W:0] cos_high = {
        {(COEF_LOW_W + 1 - COEF_HIGH_W) {coef_cos_q[member][TRIG_W-1]}},
        coef_cos_q[member][TRIG_W-1:COEF_LOW_W]
      };
      wire signed [COEF_LOW_W:0] sin_high = {
        {(COEF_LOW_W + 1 - COEF_HIGH_W) {coef_sin_q[member][TRIG_W-1]}},
        coef_sin_q[member][TRIG_W-1:COEF_LOW_W]
      };

      amu_sum_trig u_trig (
          .phi_i(next_base | OFFSET),
          .cos_o(cos_value),
          .sin_o(sin_value)
      );

      always @(posedge clk_i) begin
        coef_cos_q[member] <= cos_value;
        coef_sin_q[member] <= sin_value;
        product_col_q[member] <= column_q[member];
      end

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        localparam integer LOW = (member * PARTS + part) * KINDS;
        wire signed [PART_W:0] piece = {1'b0, column_q[member][part*PART_W+:PART_W]};

        always @(posedge clk_i) begin
          part_cos_q[LOW]   <= piece * cos_low;
          part_cos_q[LOW+1] <= piece * cos_high;
          part_sin_q[LOW]   <= piece * sin_low;
          part_sin_q[LOW+1] <= piece * sin_high;
        end
      end
    end
  endgenerate

  // STAGE 2: SUMS OVER HALF THE GROUP
  // Entry (h * PARTS + p) * KINDS + k holds the sum of part p by coefficient
  // part k over the members of half h.
  localparam integer HALF_ENTRIES = HALVES * PARTS * KINDS;
  reg signed [HALF_SUM_W-1:0] half_cos_q[0:HALF_ENTRIES-1];
  reg signed [HALF_SUM_W-1:0] half_sin_q[0:HALF_ENTRIES-1];
  reg [HALF_COL_W-1:0] half_col_q[0:HALVES-1];
  reg [HALF_SUM_W-1:0] half_cos[0:HALF_ENTRIES-1];
  reg [HALF_SUM_W-1:0] half_sin[0:HALF_ENTRIES-1];
  reg [HALF_COL_W-1:0] half_col[0:HALVES-1];
  integer half;
  integer entry;
  integer index;
  integer part_index;

  // Product entry of the given member of the half that a half entry sums
  function automatic integer half_product(input integer half_entry, input integer member_index);
    half_product = (half_entry / (PARTS * KINDS) * HALF_MEMBERS + member_index) * PARTS * KINDS
        + half_entry % (PARTS * KINDS);
  endfunction

  always @(*) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      half_col[half] = {HALF_COL_W{1'b0}};
      for (index = half * HALF_MEMBERS; index < (half + 1) * HALF_MEMBERS; index = index + 1) begin
        half_col[half] = half_col[half] + {{HALF_SHIFT{1'b0}}, product_col_q[index]};
      end
    end
    for (entry = 0; entry < HALF_ENTRIES; entry = entry + 1) begin
      half_cos[entry] = {HALF_SUM_W{1'b0}};
      half_sin[entry] = {HALF_SUM_W{1'b0}};
      for (index = 0; index < HALF_MEMBERS; index = index + 1) begin
        half_cos[entry] = half_cos[entry] +
            {{HALF_SHIFT{part_cos_q[half_product(entry, index)][PRODUCT_W-1]}},
             part_cos_q[half_product(entry, index)]};
        half_sin[entry] = half_sin[entry] +
            {{HALF_SHIFT{part_sin_q[half_product(entry, index)][PRODUCT_W-1]}},
             part_sin_q[half_product(entry, index)]};
      end
    end
  end

  always @(posedge clk_i) begin
    for (entry = 0; entry < HALF_ENTRIES; entry = entry + 1) begin
      half_cos_q[entry] <= half_cos[entry];
      half_sin_q[entry] <= half_sin[entry];
    end
    for (half = 0; half < HALVES; half = half + 1) begin
      half_col_q[half] <= half_col[half];
    end
  end

  // STAGE 3: SUMS OF EACH PART OVER THE GROUP
  // Both halves and both coefficient parts, the high part weighing
  // 2^COEF_LOW_W.
  reg signed [PART_SUM_W-1:0] part_sum_cos_q[0:PARTS-1];
  reg signed [PART_SUM_W-1:0] part_sum_sin_q[0:PARTS-1];
  reg [GROUP_COL_W-1:0] part_col_q;
  reg [PART_SUM_W-1:0] part_sum_cos[0:PARTS-1];
  reg [PART_SUM_W-1:0] part_sum_sin[0:PARTS-1];

  function automatic [PART_SUM_W-1:0] part_term(input [HALF_SUM_W-1:0] value, input integer kind);
    part_term = {{(PART_SUM_W - HALF_SUM_W) {value[HALF_SUM_W-1]}}, value} << (kind * COEF_LOW_W);
  endfunction

  always @(*) begin
    for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
      part_sum_cos[part_index] = {PART_SUM_W{1'b0}};
      part_sum_sin[part_index] = {PART_SUM_W{1'b0}};
      for (half = 0; half < HALVES; half = half + 1) begin
        for (index = 0; index < KINDS; index = index + 1) begin
          entry = (half * PARTS + part_index) * KINDS + index;
          part_sum_cos[part_index] = part_sum_cos[part_index] + part_term(half_cos_q[entry], index);
          part_sum_sin[part_index] = part_sum_sin[part_index] + part_term(half_sin_q[entry], index);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
      part_sum_cos_q[part_index] <= part_sum_cos[part_index];
      part_sum_sin_q[part_index] <= part_sum_sin[part_index];
    end
    part_col_q <= {1'b0, half_col_q[0]} + {1'b0, half_col_q[1]};
  end

  // STAGE 4: GROUP SUMS
  // The parts are weighed by their place in the column sum.
  reg signed [GROUP_PRODUCT_W-1:0] group_cos_q;
  reg signed [GROUP_PRODUCT_W-1:0] group_sin_q;
  reg [GROUP_COL_W-1:0] group_col_q;
  reg [GROUP_PRODUCT_W-1:0] group_cos;
  reg [GROUP_PRODUCT_W-1:0] group_sin;

  always @(*) begin
    group_cos = {GROUP_PRODUCT_W{1'b0}};
    group_sin = {GROUP_PRODUCT_W{1'b0}};
    for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
      group_cos = group_cos + ({{PART_TO_GROUP{part_sum_cos_q[part_index][PART_SUM_W-1]}},
                                part_sum_cos_q[part_index]} << (part_index * PART_W));
      group_sin = group_sin + ({{PART_TO_GROUP{part_sum_sin_q[part_index][PART_SUM_W-1]}},
                                part_sum_sin_q[part_index]} << (part_index * PART_W));
    end
  end

  always @(posedge clk_i) begin
    group_cos_q <= group_cos;
    group_sin_q <= group_sin;
    group_col_q <= part_col_q;
  end

  // STAGE 5: EVENT SUMS
  // X and Y are accumulated negated, because the missing vector is minus the sum.
  reg group_valid_q;
  reg group_first_q;
  reg group_last_q;
  reg total_valid_q;
  reg signed [SUM_MET_ACC_W-1:0] total_x_q;
  reg signed [SUM_MET_ACC_W-1:0] total_y_q;
  reg [SUM_ET_ACC_W-1:0] total_et_q;

  // The first group is chosen after the adders, which keeps its wide select
  // off the carry chains.
  wire [SUM_MET_ACC_W-1:0] group_x = {
    {GROUP_TO_TOTAL{group_cos_q[GROUP_PRODUCT_W-1]}}, group_cos_q
  };
  wire [SUM_MET_ACC_W-1:0] group_y = {
    {GROUP_TO_TOTAL{group_sin_q[GROUP_PRODUCT_W-1]}}, group_sin_q
  };
  wire [SUM_ET_ACC_W-1:0] group_et = {{(SUM_ET_ACC_W - GROUP_COL_W) {1'b0}}, group_col_q};
  wire [SUM_MET_ACC_W-1:0] first_x = -group_x;
  wire [SUM_MET_ACC_W-1:0] first_y = -group_y;
  wire [SUM_MET_ACC_W-1:0] next_x = total_x_q - group_x;
  wire [SUM_MET_ACC_W-1:0] next_y = total_y_q - group_y;
  wire [SUM_ET_ACC_W-1:0] next_et = total_et_q + group_et;

  always @(posedge clk_i) begin
    if (group_valid_q) begin
      total_x_q  <= group_first_q ? first_x : next_x;
      total_y_q  <= group_first_q ? first_y : next_y;
      total_et_q <= group_first_q ? group_et : next_et;
    end
  end

  // STAGE 6: VECTOR AND ROUNDED ET
  // The vector outputs are zero but in the cycle of vec_valid_o, so that the
  // caller can merge them with the jet vector by an OR.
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
    end else begin
      vec_x_o <= {VEC_W{1'b0}};
      vec_y_o <= {VEC_W{1'b0}};
    end
  end

  // PIPELINE CONTROL
  reg product_valid_q;
  reg product_first_q;
  reg product_last_q;
  reg half_valid_q;
  reg half_first_q;
  reg half_last_q;
  reg part_valid_q;
  reg part_first_q;
  reg part_last_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
      half_valid_q    <= 1'b0;
      half_first_q    <= 1'b0;
      half_last_q     <= 1'b0;
      part_valid_q    <= 1'b0;
      part_first_q    <= 1'b0;
      part_last_q     <= 1'b0;
      group_valid_q   <= 1'b0;
      group_first_q   <= 1'b0;
      group_last_q    <= 1'b0;
      total_valid_q   <= 1'b0;
      vec_valid_o     <= 1'b0;
    end else begin
      product_valid_q <= read_busy_q;
      product_first_q <= read_busy_q && read_step_q == {STEP_W{1'b0}};
      product_last_q  <= read_busy_q && read_step_q == LAST_STEP;
      half_valid_q    <= product_valid_q;
      half_first_q    <= product_first_q;
      half_last_q     <= product_last_q;
      part_valid_q    <= half_valid_q;
      part_first_q    <= half_first_q;
      part_last_q     <= half_last_q;
      group_valid_q   <= part_valid_q;
      group_first_q   <= part_first_q;
      group_last_q    <= part_last_q;
      total_valid_q   <= group_valid_q && group_last_q;
      vec_valid_o     <= total_valid_q;
    end
  end

endmodule
