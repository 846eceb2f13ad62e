// Magnitude and phase bin of a missing vector, one vector a cycle.
module amu_sum_cordic (
    clk_i,
    rst_ni,
    in_valid_i,
    in_tag_i,
    in_x_i,
    in_y_i,
    out_valid_o,
    out_tag_o,
    out_value_o,
    out_phase_o,
    out_overflow_o
);

  `include "amu_defs.vh"

  localparam integer STAGES = CORDIC_STEPS / CORDIC_STEPS_PER_STAGE;
  localparam integer MAG_W = VEC_W - 1;  // x stays positive
  localparam integer PRODUCT_W = MAG_W + GAIN_FRAC;
  localparam integer ROUND_SHIFT = GAIN_FRAC + VEC_FRAC;
  localparam [PRODUCT_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam integer QUADRANT_ANGLE = QUADRANT_BINS << ANGLE_FRAC;
  localparam integer ANGLE_TOP_VALUE = QUADRANT_ANGLE - 1;
  localparam [ANGLE_W-1:0] ANGLE_TOP = ANGLE_TOP_VALUE[ANGLE_W-1:0];
  localparam integer BIN_W = ANGLE_W - 1 - ANGLE_FRAC;  // bin inside the quadrant
  localparam [SUM_PHASE_W-1:0] BINS_PER_QUADRANT = QUADRANT_BINS[SUM_PHASE_W-1:0];

  // atan(2^-i) in units of 2.5 degrees / 4096, step 0 in the lowest bits
  localparam [CORDIC_STEPS*ANGLE_W-1:0] ATAN_TABLE = {
    19'd46,
    19'd92,
    19'd183,
    19'd367,
    19'd733,
    19'd1467,
    19'd2933,
    19'd5859,
    19'd11674,
    19'd22997,
    19'd43524,
    19'd73728
  };

  input wire clk_i;
  input wire rst_ni;
  input wire in_valid_i;
  input wire in_tag_i;
  input wire [VEC_W-1:0] in_x_i;
  input wire [VEC_W-1:0] in_y_i;
  output wire out_valid_o;
  output wire out_tag_o;
  output wire [SUM_VAL_W-1:0] out_value_o;
  output wire [SUM_PHASE_W-1:0] out_phase_o;
  output wire out_overflow_o;

  // QUADRANT
  // The vector is turned by a multiple of 90 degrees so that x > 0 and y >= 0.
  wire signed [VEC_W-1:0] x_in = in_x_i;
  wire signed [VEC_W-1:0] y_in = in_y_i;
  wire signed [VEC_W-1:0] x_neg = -x_in;
  wire signed [VEC_W-1:0] y_neg = -y_in;
  wire x_below = x_in[VEC_W-1];
  wire y_below = y_in[VEC_W-1];
  wire x_zero = x_in == {VEC_W{1'b0}};
  wire y_zero = y_in == {VEC_W{1'b0}};
  reg [1:0] quadrant;
  reg signed [VEC_W-1:0] x_start;
  reg signed [VEC_W-1:0] y_start;

  always @(*) begin
    if ((x_below || x_zero) && !y_below && !y_zero) begin
      quadrant = 2'd1;
      x_start  = y_in;
      y_start  = x_neg;
    end else if (x_below && (y_below || y_zero)) begin
      quadrant = 2'd2;
      x_start  = x_neg;
      y_start  = y_neg;
    end else if (!x_below && y_below) begin
      quadrant = 2'd3;
      x_start  = y_neg;
      y_start  = x_in;
    end else begin
      quadrant = 2'd0;
      x_start  = x_in;
      y_start  = y_in;
    end
  end

  // VECTORING STAGES
  // Slice 0 is the quadrant register, slice s + 1 the output of stage s.
  // The last stage's y and the sign of x (never set) are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [(STAGES+1)*VEC_W-1:0] stage_x_q;
  reg [(STAGES+1)*VEC_W-1:0] stage_y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [(STAGES+1)*ANGLE_W-1:0] stage_z_q;
  reg [STAGES+1:0] stage_valid_q;
  reg [STAGES+1:0] stage_tag_q;
  reg [STAGES+1:0] stage_zero_q;
  reg [2*(STAGES+1)-1:0] stage_quadrant_q;
  wire [CORDIC_STEPS*VEC_W-1:0] step_x;  // slice i after step i
  wire [CORDIC_STEPS*VEC_W-1:0] step_y;
  wire [CORDIC_STEPS*ANGLE_W-1:0] step_z;
  integer stage;

  genvar step;
  generate
    for (step = 0; step < CORDIC_STEPS; step = step + 1) begin : g_step
      localparam integer STAGE = step / CORDIC_STEPS_PER_STAGE;
      wire signed [  VEC_W-1:0] x_now;
      wire signed [  VEC_W-1:0] y_now;
      wire signed [ANGLE_W-1:0] z_now;

      if (step % CORDIC_STEPS_PER_STAGE == 0) begin : g_registered
        assign x_now = stage_x_q[STAGE*VEC_W+:VEC_W];
        assign y_now = stage_y_q[STAGE*VEC_W+:VEC_W];
        assign z_now = stage_z_q[STAGE*ANGLE_W+:ANGLE_W];
      end else begin : g_chained
        assign x_now = step_x[(step-1)*VEC_W+:VEC_W];
        assign y_now = step_y[(step-1)*VEC_W+:VEC_W];
        assign z_now = step_z[(step-1)*ANGLE_W+:ANGLE_W];
      end

      wire signed [VEC_W-1:0] x_shifted = x_now >>> step;
      wire signed [VEC_W-1:0] y_shifted = y_now >>> step;
      wire signed [ANGLE_W-1:0] angle = ATAN_TABLE[step*ANGLE_W+:ANGLE_W];
      wire turn_up = y_now[VEC_W-1];

      // Both turns are formed and one is picked by the sign, which comes last.
      wire signed [VEC_W-1:0] x_up = x_now - y_shifted;
      wire signed [VEC_W-1:0] x_down = x_now + y_shifted;
      wire signed [VEC_W-1:0] y_up = y_now + x_shifted;
      wire signed [VEC_W-1:0] y_down = y_now - x_shifted;
      wire signed [ANGLE_W-1:0] z_up = z_now - angle;
      wire signed [ANGLE_W-1:0] z_down = z_now + angle;

      assign step_x[step*VEC_W+:VEC_W] = turn_up ? x_up : x_down;
      assign step_y[step*VEC_W+:VEC_W] = turn_up ? y_up : y_down;
      assign step_z[step*ANGLE_W+:ANGLE_W] = turn_up ? z_up : z_down;
    end
  endgenerate

  always @(posedge clk_i) begin
    stage_x_q[0+:VEC_W]   <= x_start;
    stage_y_q[0+:VEC_W]   <= y_start;
    stage_z_q[0+:ANGLE_W] <= {ANGLE_W{1'b0}};
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin
      stage_x_q[stage*VEC_W+:VEC_W] <= step_x[(stage*CORDIC_STEPS_PER_STAGE-1)*VEC_W+:VEC_W];
      stage_y_q[stage*VEC_W+:VEC_W] <= step_y[(stage*CORDIC_STEPS_PER_STAGE-1)*VEC_W+:VEC_W];
      stage_z_q[stage*ANGLE_W+:ANGLE_W] <= step_z[(stage*CORDIC_STEPS_PER_STAGE-1)*ANGLE_W+:ANGLE_W];
    end
  end

  // GAIN AND PHASE BIN
  wire [MAG_W-1:0] x_final = stage_x_q[STAGES*VEC_W+:MAG_W];
  wire signed [ANGLE_W-1:0] z_final = stage_z_q[STAGES*ANGLE_W+:ANGLE_W];
  wire [1:0] final_quadrant = stage_quadrant_q[2*STAGES+:2];
  // The limit keeps z' positive and below the quadrant's top, and the rounding
  // drops the product's fraction bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ANGLE_W-1:0] z_limited;
  reg [PRODUCT_W-1:0] gain_product_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SUM_PHASE_W-1:0] gain_phase_q;

  always @(*) begin
    if (z_final[ANGLE_W-1]) begin
      z_limited = {ANGLE_W{1'b0}};
    end else if (z_final > $signed(ANGLE_TOP)) begin
      z_limited = ANGLE_TOP;
    end else begin
      z_limited = z_final;
    end
  end

  wire [BIN_W-1:0] quadrant_bin = z_limited[ANGLE_FRAC+:BIN_W];
  wire [SUM_PHASE_W-1:0] phase_bin = {{(SUM_PHASE_W - 2) {1'b0}}, final_quadrant} * BINS_PER_QUADRANT
      + {{(SUM_PHASE_W - BIN_W) {1'b0}}, quadrant_bin};

  always @(posedge clk_i) begin
    gain_product_q <= x_final * CORDIC_GAIN_INV + ROUND_HALF;
    gain_phase_q   <= phase_bin;
  end

  // ROUNDED MAGNITUDE
  // The result is left unregistered, because the caller loads it into the
  // register of its own sum.
  wire [PRODUCT_W-ROUND_SHIFT-1:0] magnitude = gain_product_q[PRODUCT_W-1:ROUND_SHIFT];
  wire magnitude_over = |magnitude[PRODUCT_W-ROUND_SHIFT-1:SUM_VAL_W];
  wire result_zero = stage_zero_q[STAGES+1];

  assign out_valid_o = stage_valid_q[STAGES+1];
  assign out_tag_o = stage_tag_q[STAGES+1];
  assign out_overflow_o = magnitude_over && !result_zero;
  assign out_value_o = result_zero ? {SUM_VAL_W{1'b0}}
      : magnitude_over ? SUM_VAL_MAX : magnitude[SUM_VAL_W-1:0];
  assign out_phase_o = result_zero ? {SUM_PHASE_W{1'b0}} : gain_phase_q;

  // PIPELINE CONTROL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= {(STAGES + 2) {1'b0}};
      stage_tag_q <= {(STAGES + 2) {1'b0}};
      stage_zero_q <= {(STAGES + 2) {1'b0}};
      stage_quadrant_q <= {(2 * (STAGES + 1)) {1'b0}};
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES:0], in_valid_i};
      stage_tag_q <= {stage_tag_q[STAGES:0], in_tag_i};
      stage_zero_q <= {stage_zero_q[STAGES:0], x_zero && y_zero};
      stage_quadrant_q <= {stage_quadrant_q[2*STAGES-1:0], quadrant};
    end
  end

endmodule
