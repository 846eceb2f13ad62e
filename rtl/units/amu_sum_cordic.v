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

  localparam integer LAST = SUM_VECTOR_STEPS - 1;
  localparam integer PIPE = SUM_VECTOR_STEPS + 1;  // quadrant and steps, then the gain stage
  localparam integer TURNS = 4;  // copies of the sign of y
  localparam integer LOW_HALF = VEC_W / 2;
  localparam integer HIGH_HALF = VEC_W - LOW_HALF;
  localparam integer ADDERS = 4;  // sums and differences formed in each step
  localparam [ADDERS-1:0] STEP_CARRY = 4'b1001;  // x_up, x_down, y_up, y_down
  localparam integer FIRST_BLOCKS = 3;  // blocks of the sums of step 0
  localparam integer FIRST_BLOCK_W = 12;
  localparam integer GAIN_LOW_W = 13;
  localparam integer GAIN_HIGH_W = 12;
  localparam integer GAIN_IN_W = GAIN_LOW_W + GAIN_HIGH_W;  // a longer x always overflows
  localparam integer LOW_PRODUCT_W = GAIN_LOW_W + GAIN_FRAC;
  localparam integer HIGH_PRODUCT_W = GAIN_HIGH_W + GAIN_FRAC;
  localparam integer ROUND_SHIFT = GAIN_FRAC + VEC_FRAC;
  localparam integer UPPER_SHIFT = ROUND_SHIFT - GAIN_LOW_W;
  localparam integer MAGNITUDE_W = HIGH_PRODUCT_W - UPPER_SHIFT;
  localparam [LOW_PRODUCT_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam integer QUADRANT_ANGLE = QUADRANT_BINS << ANGLE_FRAC;
  localparam integer ANGLE_TOP_VALUE = QUADRANT_ANGLE - 1;
  localparam [ANGLE_W-1:0] ANGLE_TOP = ANGLE_TOP_VALUE[ANGLE_W-1:0];
  localparam integer BIN_W = ANGLE_W - 1 - ANGLE_FRAC;  // bin inside the quadrant
  localparam [SUM_PHASE_W-1:0] BINS_PER_QUADRANT = QUADRANT_BINS[SUM_PHASE_W-1:0];

  // atan(2^-i) in units of 2.5 degrees / 4096, step 0 in the lowest bits
  localparam [SUM_VECTOR_STEPS*ANGLE_W-1:0] ATAN_TABLE = {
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

  // QUADRANT AND STEP 0
  // The turned vector has y >= 0, so step 0 always adds y to x. Its results
  // are sums and differences of the input x and y, which are all formed at
  // once and picked by the quadrant, so that one adder lies on each path.
  wire signed [VEC_W-1:0] x_in = in_x_i;
  wire signed [VEC_W-1:0] y_in = in_y_i;
  wire signed [VEC_W-1:0] sum_xy;
  wire signed [VEC_W-1:0] sum_neg;
  wire signed [VEC_W-1:0] diff_xy;
  wire signed [VEC_W-1:0] diff_neg;

  // Each sum is cut into FIRST_BLOCKS blocks, and each block is formed for
  // every carry that the block below can give and picked by that carry. The
  // blocks are kept, because synthesis would otherwise join them into one
  // chain of the full width.
  wire [ADDERS*VEC_W-1:0] first_a = {y_in, x_in, ~x_in, x_in};
  wire [ADDERS*VEC_W-1:0] first_b = {~x_in, ~y_in, ~y_in, y_in};
  wire [ADDERS*VEC_W-1:0] first_sum;
  localparam [ADDERS*2-1:0] FIRST_CARRY = {2'd1, 2'd1, 2'd2, 2'd0};

  genvar adder;
  genvar block;
  genvar carry;
  generate
    for (adder = 0; adder < ADDERS; adder = adder + 1) begin : g_first
      wire [VEC_W-1:0] a = first_a[adder*VEC_W+:VEC_W];
      wire [VEC_W-1:0] b = first_b[adder*VEC_W+:VEC_W];
      wire [1:0] block_carry[0:FIRST_BLOCKS];

      assign block_carry[0] = FIRST_CARRY[adder*2+:2];

      for (block = 0; block < FIRST_BLOCKS; block = block + 1) begin : g_block
        localparam integer LSB = block * FIRST_BLOCK_W;
        localparam integer WIDTH = block < FIRST_BLOCKS - 1 ? FIRST_BLOCK_W : VEC_W - LSB;
        wire [WIDTH+1:0] sum[0:2];
        reg [WIDTH+1:0] picked;

        for (carry = 0; carry < 3; carry = carry + 1) begin : g_carry
          localparam [WIDTH+1:0] CARRY_IN = carry;
          (* keep *)
          wire [WIDTH+1:0] carried = {2'b00, a[LSB+:WIDTH]} + {2'b00, b[LSB+:WIDTH]} + CARRY_IN;
          assign sum[carry] = carried;
        end

        // A carry in of 2 can carry 2 out of a block.
        always @(*) begin
          case (block_carry[block])
            2'd0: picked = sum[0];
            2'd1: picked = sum[1];
            default: picked = sum[2];
          endcase
        end

        assign block_carry[block+1] = picked[WIDTH+1:WIDTH];
        assign first_sum[adder*VEC_W+LSB+:WIDTH] = picked[WIDTH-1:0];
      end
    end
  endgenerate

  assign sum_xy   = first_sum[0+:VEC_W];
  assign sum_neg  = first_sum[VEC_W+:VEC_W];
  assign diff_xy  = first_sum[2*VEC_W+:VEC_W];
  assign diff_neg = first_sum[3*VEC_W+:VEC_W];
  wire x_below = x_in[VEC_W-1];
  wire y_below = y_in[VEC_W-1];
  wire x_zero = x_in == {VEC_W{1'b0}};
  wire y_zero = y_in == {VEC_W{1'b0}};
  reg [1:0] quadrant;
  reg signed [VEC_W-1:0] x_first;
  reg signed [VEC_W-1:0] y_first;

  always @(*) begin
    if ((x_below || x_zero) && !y_below && !y_zero) begin
      quadrant = 2'd1;
      x_first  = diff_neg;
      y_first  = sum_neg;
    end else if (x_below && (y_below || y_zero)) begin
      quadrant = 2'd2;
      x_first  = sum_neg;
      y_first  = diff_xy;
    end else if (!x_below && y_below) begin
      quadrant = 2'd3;
      x_first  = diff_xy;
      y_first  = sum_xy;
    end else begin
      quadrant = 2'd0;
      x_first  = sum_xy;
      y_first  = diff_neg;
    end
  end

  // VECTORING STEPS 1 TO 9
  // Slice i holds the vector after step i. The last slice's y and turns and
  // the sign of x (never set) are not read. The sign of y is also held in
  // TURNS registers, each of which picks one quarter of the next step's
  // results. This keeps the load of each low, and it keeps the two turns as
  // separate adders with the choice after them.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [  SUM_VECTOR_STEPS*VEC_W-1:0] stage_x_q;
  reg [  SUM_VECTOR_STEPS*VEC_W-1:0] stage_y_q;
  reg [  SUM_VECTOR_STEPS*TURNS-1:0] stage_turn_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SUM_VECTOR_STEPS*ANGLE_W-1:0] stage_z_q;

  always @(posedge clk_i) begin
    stage_x_q[0+:VEC_W] <= x_first;
    stage_y_q[0+:VEC_W] <= y_first;
    stage_turn_q[0+:TURNS] <= {TURNS{y_first[VEC_W-1]}};
    stage_z_q[0+:ANGLE_W] <= ATAN_TABLE[0+:ANGLE_W];
  end

  genvar step;
  generate
    for (step = 1; step < SUM_VECTOR_STEPS; step = step + 1) begin : g_step
      wire signed [VEC_W-1:0] x_now = stage_x_q[(step-1)*VEC_W+:VEC_W];
      wire signed [VEC_W-1:0] y_now = stage_y_q[(step-1)*VEC_W+:VEC_W];
      wire signed [ANGLE_W-1:0] z_now = stage_z_q[(step-1)*ANGLE_W+:ANGLE_W];
      wire [TURNS-1:0] turn_up = stage_turn_q[(step-1)*TURNS+:TURNS];
      wire signed [VEC_W-1:0] x_shifted = x_now >>> step;
      wire signed [VEC_W-1:0] y_shifted = y_now >>> step;
      wire signed [ANGLE_W-1:0] angle = ATAN_TABLE[step*ANGLE_W+:ANGLE_W];

      wire [ADDERS*VEC_W-1:0] step_a = {y_now, y_now, x_now, x_now};
      wire [ADDERS*VEC_W-1:0] step_b = {~x_shifted, x_shifted, y_shifted, ~y_shifted};
      wire [ADDERS*VEC_W-1:0] step_sum;

      for (adder = 0; adder < ADDERS; adder = adder + 1) begin : g_adder
        wire [VEC_W-1:0] a = step_a[adder*VEC_W+:VEC_W];
        wire [VEC_W-1:0] b = step_b[adder*VEC_W+:VEC_W];
        wire [LOW_HALF:0] low = {1'b0, a[LOW_HALF-1:0]} + {1'b0, b[LOW_HALF-1:0]}
            + {{LOW_HALF{1'b0}}, STEP_CARRY[adder]};
        (* keep *) wire [HIGH_HALF-1:0] high = a[VEC_W-1:LOW_HALF] + b[VEC_W-1:LOW_HALF];
        (* keep *)
        wire [HIGH_HALF-1:0] high_carried = a[VEC_W-1:LOW_HALF] + b[VEC_W-1:LOW_HALF] + 1'b1;

        assign step_sum[adder*VEC_W+:VEC_W] = {
          low[LOW_HALF] ? high_carried : high, low[LOW_HALF-1:0]
        };
      end

      wire signed [VEC_W-1:0] x_up = step_sum[0+:VEC_W];
      wire signed [VEC_W-1:0] x_down = step_sum[VEC_W+:VEC_W];
      wire signed [VEC_W-1:0] y_up = step_sum[2*VEC_W+:VEC_W];
      wire signed [VEC_W-1:0] y_down = step_sum[3*VEC_W+:VEC_W];
      wire signed [ANGLE_W-1:0] z_up = z_now - angle;
      wire signed [ANGLE_W-1:0] z_down = z_now + angle;
      wire [VEC_W-1:0] x_next;
      wire [VEC_W-1:0] y_next;

      assign x_next[LOW_HALF-1:0] = turn_up[0] ? x_up[LOW_HALF-1:0] : x_down[LOW_HALF-1:0];
      assign x_next[VEC_W-1:LOW_HALF] = turn_up[1] ? x_up[VEC_W-1:LOW_HALF]
          : x_down[VEC_W-1:LOW_HALF];
      assign y_next[LOW_HALF-1:0] = turn_up[2] ? y_up[LOW_HALF-1:0] : y_down[LOW_HALF-1:0];
      assign y_next[VEC_W-1:LOW_HALF] = turn_up[3] ? y_up[VEC_W-1:LOW_HALF]
          : y_down[VEC_W-1:LOW_HALF];

      always @(posedge clk_i) begin
        stage_x_q[step*VEC_W+:VEC_W] <= x_next;
        stage_y_q[step*VEC_W+:VEC_W] <= y_next;
        stage_turn_q[step*TURNS+:TURNS] <= {TURNS{y_next[VEC_W-1]}};
        stage_z_q[step*ANGLE_W+:ANGLE_W] <= turn_up[3] ? z_up : z_down;
      end
    end
  endgenerate

  // PIPELINE CONTROL
  // Bit i of each pipe goes with the vector after step i, the last bit with
  // the gain stage.
  reg [  PIPE-1:0] stage_valid_q;
  reg [  PIPE-1:0] stage_tag_q;
  reg [  PIPE-1:0] stage_zero_q;
  reg [2*PIPE-1:0] stage_quadrant_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= {PIPE{1'b0}};
      stage_tag_q <= {PIPE{1'b0}};
      stage_zero_q <= {PIPE{1'b0}};
      stage_quadrant_q <= {(2 * PIPE) {1'b0}};
    end else begin
      stage_valid_q <= {stage_valid_q[PIPE-2:0], in_valid_i};
      stage_tag_q <= {stage_tag_q[PIPE-2:0], in_tag_i};
      stage_zero_q <= {stage_zero_q[PIPE-2:0], x_zero && y_zero};
      stage_quadrant_q <= {stage_quadrant_q[2*PIPE-3:0], quadrant};
    end
  end

  // GAIN PRODUCTS AND PHASE LIMIT
  // The gain is applied to the low and high parts of x apart, with the
  // rounding half in the low product. An x longer than GAIN_IN_W bits gives a
  // magnitude above 0xFFFF whatever its low bits. Only the bin bits of the
  // limited angle are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VEC_W-1:0] x_last = stage_x_q[LAST*VEC_W+:VEC_W];
  reg [ANGLE_W-1:0] z_limited;
  reg [LOW_PRODUCT_W-1:0] low_product_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ANGLE_W-1:0] z_last = stage_z_q[LAST*ANGLE_W+:ANGLE_W];
  wire [GAIN_LOW_W-1:0] x_low = x_last[GAIN_LOW_W-1:0];
  wire [GAIN_HIGH_W-1:0] x_high = x_last[GAIN_IN_W-1:GAIN_LOW_W];
  wire x_long = |x_last[VEC_W-2:GAIN_IN_W];
  reg [HIGH_PRODUCT_W-1:0] high_product_q;
  reg x_long_q;
  reg [BIN_W-1:0] bin_q;

  always @(*) begin
    if (z_last[ANGLE_W-1]) begin
      z_limited = {ANGLE_W{1'b0}};
    end else if (z_last > $signed(ANGLE_TOP)) begin
      z_limited = ANGLE_TOP;
    end else begin
      z_limited = z_last;
    end
  end

  always @(posedge clk_i) begin
    low_product_q  <= x_low * CORDIC_GAIN_INV + ROUND_HALF;
    high_product_q <= x_high * CORDIC_GAIN_INV;
    x_long_q       <= x_long;
    bin_q          <= z_limited[ANGLE_FRAC+:BIN_W];
  end

  // ROUNDED MAGNITUDE AND PHASE BIN
  // The result is left unregistered, because the caller loads it into the
  // register of its own sum. The low bits of the sum carry nothing out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_PRODUCT_W-1:0] upper = high_product_q
      + {{(HIGH_PRODUCT_W - LOW_PRODUCT_W + GAIN_LOW_W) {1'b0}},
         low_product_q[LOW_PRODUCT_W-1:GAIN_LOW_W]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAGNITUDE_W-1:0] magnitude = upper[HIGH_PRODUCT_W-1:UPPER_SHIFT];
  wire magnitude_over = x_long_q || magnitude[MAGNITUDE_W-1];
  wire [SUM_PHASE_W-1:0] last_quadrant = {
    {(SUM_PHASE_W - 2) {1'b0}}, stage_quadrant_q[2*PIPE-1-:2]
  };
  wire [SUM_PHASE_W-1:0] quadrant_base = last_quadrant * BINS_PER_QUADRANT;
  wire [SUM_PHASE_W-1:0] phase_bin = quadrant_base + {{(SUM_PHASE_W - BIN_W) {1'b0}}, bin_q};
  wire result_zero = stage_zero_q[PIPE-1];

  assign out_valid_o = stage_valid_q[PIPE-1];
  assign out_tag_o = stage_tag_q[PIPE-1];
  assign out_overflow_o = magnitude_over && !result_zero;
  assign out_value_o = result_zero ? {SUM_VAL_W{1'b0}}
      : magnitude_over ? SUM_VAL_MAX : magnitude[SUM_VAL_W-1:0];
  assign out_phase_o = result_zero ? {SUM_PHASE_W{1'b0}} : phase_bin;

endmodule
