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
  localparam integer GROUP_COL_W = SUM_COL_W + GROUP_SHIFT;
  localparam integer PART_ACC_W = PART_SUM_W + STEP_W;
  localparam integer TOTAL_LOW_W = PART_ACC_W / 2;
  localparam integer TOTAL_HIGH_W = PART_ACC_W - TOTAL_LOW_W;
  localparam integer ET_LOW_W = SUM_ET_ACC_W / 2;
  localparam integer ET_HIGH_W = SUM_ET_ACC_W - ET_LOW_W;
  localparam integer SPLIT = 28;  // low and high sums of the event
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

  // READ WINDOWS
  // Each product of a column with a coefficient part reads a copy of columns
  // 0 to SUM_COL_GROUP - 1 of its own (the low COS part reads the column sums
  // themselves), which keeps the load on each column bit and its product
  // digits low. The copies follow the column sums while these are summed or
  // read, and each loads another value when idle, so that synthesis finds no
  // twins to merge.
  reg [SUM_COL_W-1:0] window_cos_high_q[0:SUM_COL_GROUP-1];
  reg [SUM_COL_W-1:0] window_sin_low_q[0:SUM_COL_GROUP-1];
  reg [SUM_COL_W-1:0] window_sin_high_q[0:SUM_COL_GROUP-1];
  reg [SUM_COL_W-1:0] window_next[0:SUM_COL_GROUP-1];

  always @(*) begin
    for (phi = 0; phi < SUM_COL_GROUP; phi = phi + 1) begin
      window_next[phi] = row_first_q ? {{ETA_W{1'b0}}, row_et_q[phi]}
          : column_q[phi] + {{ETA_W{1'b0}}, row_et_q[phi]};
      if (!row_valid_q && phi < NUM_PHI - SUM_COL_GROUP) begin
        window_next[phi] = column_q[phi+SUM_COL_GROUP];
      end else if (!row_valid_q) begin
        window_next[phi] = {SUM_COL_W{1'b0}};
      end
    end
  end

  always @(posedge clk_i) begin
    for (phi = 0; phi < SUM_COL_GROUP; phi = phi + 1) begin
      window_cos_high_q[phi] <= row_valid_q || read_busy_q ? window_next[phi] : {SUM_COL_W{1'b0}};
      window_sin_low_q[phi]  <= window_next[phi];
      window_sin_high_q[phi] <= row_valid_q || read_busy_q ? window_next[phi] : {SUM_COL_W{1'b1}};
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

  // STAGE FLAGS
  reg product_valid_q;
  reg product_first_q;
  reg product_last_q;
  reg half_valid_q;
  reg half_first_q;
  reg half_last_q;
  reg part_valid_q;
  reg part_first_q;
  reg part_last_q;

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
        wire signed [PART_W:0] cos_low_piece = {1'b0, column_q[member][part*PART_W+:PART_W]};
        wire signed [PART_W:0] cos_high_piece = {
          1'b0, window_cos_high_q[member][part*PART_W+:PART_W]
        };
        wire signed [PART_W:0] sin_low_piece = {
          1'b0, window_sin_low_q[member][part*PART_W+:PART_W]
        };
        wire signed [PART_W:0] sin_high_piece = {
          1'b0, window_sin_high_q[member][part*PART_W+:PART_W]
        };

        always @(posedge clk_i) begin
          part_cos_q[LOW]   <= cos_low_piece * cos_low;
          part_cos_q[LOW+1] <= cos_high_piece * cos_high;
          part_sin_q[LOW]   <= sin_low_piece * sin_low;
          part_sin_q[LOW+1] <= sin_high_piece * sin_high;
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
  // 2^COEF_LOW_W. Below that bit only the low coefficient parts add up, so
  // the sum is split there, and its upper part is formed for both carries of
  // the lower part and picked by it. The upper parts are kept, because
  // synthesis would otherwise join the parts into one chain. Entry
  // a * PARTS + p holds part p of X (a = 0) or Y (a = 1).
  localparam integer PART_HIGH_W = PART_SUM_W - COEF_LOW_W;
  localparam [PART_HIGH_W-1:0] PART_HIGH_ONE = 1;
  reg signed [PART_SUM_W-1:0] part_sum_cos_q[0:PARTS-1];
  reg signed [PART_SUM_W-1:0] part_sum_sin_q[0:PARTS-1];
  reg [GROUP_COL_W-1:0] part_col_q;
  wire [2*PARTS*PART_SUM_W-1:0] part_sum;

  genvar sum_index;
  genvar coef_part;
  genvar half_index;
  generate
    for (sum_index = 0; sum_index < 2 * PARTS; sum_index = sum_index + 1) begin : g_part_sum
      localparam integer PLACE = sum_index % PARTS;
      wire [COEF_LOW_W-1:0] low_terms[0:HALVES-1];
      wire [PART_HIGH_W-1:0] high_terms[0:KINDS*HALVES-1];

      for (coef_part = 0; coef_part < KINDS; coef_part = coef_part + 1) begin : g_coef
        for (half_index = 0; half_index < HALVES; half_index = half_index + 1) begin : g_half
          localparam integer ENTRY = (half_index * PARTS + PLACE) * KINDS + coef_part;
          localparam integer TERM = coef_part * HALVES + half_index;
          wire [HALF_SUM_W-1:0] value = sum_index < PARTS ? half_cos_q[ENTRY] : half_sin_q[ENTRY];
          // The low sum takes its bits from value, so those of weighed are not read.
          /* verilator lint_off UNUSEDSIGNAL */
          wire [PART_SUM_W-1:0] weighed = {
            {(PART_SUM_W - HALF_SUM_W) {value[HALF_SUM_W-1]}}, value
          } << (coef_part * COEF_LOW_W);
          /* verilator lint_on UNUSEDSIGNAL */

          assign high_terms[TERM] = weighed[PART_SUM_W-1:COEF_LOW_W];
          if (coef_part == 0) begin : g_low
            assign low_terms[half_index] = value[COEF_LOW_W-1:0];
          end
        end
      end

      wire [COEF_LOW_W:0] low = {1'b0, low_terms[0]} + {1'b0, low_terms[1]};
      (* keep *)
      wire [PART_HIGH_W-1:0] high = high_terms[0] + high_terms[1] + high_terms[2] + high_terms[3];
      (* keep *)
      wire [PART_HIGH_W-1:0] high_carried = high_terms[0] + high_terms[1] + high_terms[2]
          + high_terms[3] + PART_HIGH_ONE;

      assign part_sum[sum_index*PART_SUM_W+:PART_SUM_W] = {
        low[COEF_LOW_W] ? high_carried : high, low[COEF_LOW_W-1:0]
      };
    end
  endgenerate

  always @(posedge clk_i) begin
    for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
      part_sum_cos_q[part_index] <= part_sum[part_index*PART_SUM_W+:PART_SUM_W];
      part_sum_sin_q[part_index] <= part_sum[(PARTS+part_index)*PART_SUM_W+:PART_SUM_W];
    end
    part_col_q <= {1'b0, half_col_q[0]} + {1'b0, half_col_q[1]};
  end

  // STAGE 4: EVENT SUMS OF EACH PART
  // X and Y are accumulated negated, because the missing vector is minus the
  // sum. Each sum is split in two halves, and its upper half is formed for
  // both carries and picked by the carry of the lower half. The upper halves
  // are kept, because synthesis would otherwise join the halves into one
  // chain of the full width. Entry a * PARTS + p holds part p of X (a = 0) or
  // Y (a = 1).
  reg total_done_q;
  reg sums_done_q;
  reg signed [PART_ACC_W-1:0] total_cos_q[0:PARTS-1];
  reg signed [PART_ACC_W-1:0] total_sin_q[0:PARTS-1];
  reg [SUM_ET_ACC_W-1:0] total_et_q;
  wire [2*PARTS*PART_ACC_W-1:0] total_next;

  genvar total_index;
  generate
    for (total_index = 0; total_index < 2 * PARTS; total_index = total_index + 1) begin : g_total
      wire [PART_SUM_W-1:0] term = total_index < PARTS ? part_sum_cos_q[total_index%PARTS]
          : part_sum_sin_q[total_index%PARTS];
      wire [PART_ACC_W-1:0] total = total_index < PARTS ? total_cos_q[total_index%PARTS]
          : total_sin_q[total_index%PARTS];
      wire [PART_ACC_W-1:0] a = part_first_q ? {PART_ACC_W{1'b0}} : total;
      wire [PART_ACC_W-1:0] b = ~{{(PART_ACC_W - PART_SUM_W) {term[PART_SUM_W-1]}}, term};
      wire [TOTAL_LOW_W:0] low = {1'b0, a[TOTAL_LOW_W-1:0]} + {1'b0, b[TOTAL_LOW_W-1:0]} + 1'b1;
      (* keep *)
      wire [TOTAL_HIGH_W-1:0] high = a[PART_ACC_W-1:TOTAL_LOW_W] + b[PART_ACC_W-1:TOTAL_LOW_W];
      (* keep *)
      wire [TOTAL_HIGH_W-1:0] high_carried = a[PART_ACC_W-1:TOTAL_LOW_W]
          + b[PART_ACC_W-1:TOTAL_LOW_W] + 1'b1;

      assign total_next[total_index*PART_ACC_W+:PART_ACC_W] = {
        low[TOTAL_LOW_W] ? high_carried : high, low[TOTAL_LOW_W-1:0]
      };
    end
  endgenerate

  wire [SUM_ET_ACC_W-1:0] et_base = part_first_q ? {SUM_ET_ACC_W{1'b0}} : total_et_q;
  wire [ET_LOW_W:0] et_low = {1'b0, et_base[ET_LOW_W-1:0]} + {1'b0, part_col_q[ET_LOW_W-1:0]};
  wire [ET_HIGH_W-1:0] col_high = {
    {(SUM_ET_ACC_W - GROUP_COL_W) {1'b0}}, part_col_q[GROUP_COL_W-1:ET_LOW_W]
  };
  (* keep *) wire [ET_HIGH_W-1:0] et_high = et_base[SUM_ET_ACC_W-1:ET_LOW_W] + col_high;
  (* keep *)
  wire [ET_HIGH_W-1:0] et_high_carried = et_base[SUM_ET_ACC_W-1:ET_LOW_W] + col_high + 1'b1;

  always @(posedge clk_i) begin
    if (part_valid_q) begin
      for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
        total_cos_q[part_index] <= total_next[part_index*PART_ACC_W+:PART_ACC_W];
        total_sin_q[part_index] <= total_next[(PARTS+part_index)*PART_ACC_W+:PART_ACC_W];
      end
      total_et_q <= {et_low[ET_LOW_W] ? et_high_carried : et_high, et_low[ET_LOW_W-1:0]};
    end
  end

  // STAGE 5: LOW AND HIGH SUMS
  // Part p weighs p * PART_W bits, its place in the column sum. The split sums
  // are registered here and joined by their carries in stage 6.
  wire [PARTS*PART_ACC_W-1:0] parts_x;
  wire [PARTS*PART_ACC_W-1:0] parts_y;
  wire [MET_VEC_W-1:0] event_x;
  wire [MET_VEC_W-1:0] event_y;

  genvar place;
  generate
    for (place = 0; place < PARTS; place = place + 1) begin : g_place
      assign parts_x[place*PART_ACC_W+:PART_ACC_W] = total_cos_q[place];
      assign parts_y[place*PART_ACC_W+:PART_ACC_W] = total_sin_q[place];
    end
  endgenerate

  amu_sum_split #(
      .TERMS(PARTS),
      .TERM_W(PART_ACC_W),
      .SUM_W(SUM_MET_ACC_W),
      .SPLIT(SPLIT),
      .DROP(MET_SHIFT),
      .COLUMNS(PARTS),
      .COLUMN_STEP(PART_W),
      .ROW_STEP(0)
  ) u_split_x (
      .clk_i(clk_i),
      .terms_i(parts_x),
      .sum_o(event_x)
  );

  amu_sum_split #(
      .TERMS(PARTS),
      .TERM_W(PART_ACC_W),
      .SUM_W(SUM_MET_ACC_W),
      .SPLIT(SPLIT),
      .DROP(MET_SHIFT),
      .COLUMNS(PARTS),
      .COLUMN_STEP(PART_W),
      .ROW_STEP(0)
  ) u_split_y (
      .clk_i(clk_i),
      .terms_i(parts_y),
      .sum_o(event_y)
  );

  // STAGE 6: VECTOR AND ROUNDED ET
  // The vector outputs are zero but in the cycle of vec_valid_o, so that the
  // caller can merge them with the jet vector by an OR.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_ET_ACC_W-1:0] et_rounded = total_et_q + ET_HALF;  // fraction bits dropped
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ET_ROUND_W-1:0] et_integer = et_rounded[SUM_ET_ACC_W-1:CAL_FRAC_W];
  wire et_over = |et_integer[ET_ROUND_W-1:SUM_VAL_W];

  always @(posedge clk_i) begin
    if (sums_done_q) begin
      vec_x_o <= {{(VEC_W - MET_VEC_W) {event_x[MET_VEC_W-1]}}, event_x};
      vec_y_o <= {{(VEC_W - MET_VEC_W) {event_y[MET_VEC_W-1]}}, event_y};
      et_value_o <= et_over ? SUM_VAL_MAX : et_integer[SUM_VAL_W-1:0];
      et_overflow_o <= et_over;
    end else begin
      vec_x_o <= {VEC_W{1'b0}};
      vec_y_o <= {VEC_W{1'b0}};
    end
  end

  // PIPELINE CONTROL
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
      total_done_q    <= 1'b0;
      sums_done_q     <= 1'b0;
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
      total_done_q    <= part_valid_q && part_last_q;
      sums_done_q     <= total_done_q;
      vec_valid_o     <= sums_done_q;
    end
  end

endmodule
