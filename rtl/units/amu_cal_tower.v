// Calibration of one tower: segment select, multiply, then add and saturate
module amu_cal_tower (
    clk_i,
    raw_et_i,
    raw_had_i,
    raw_fg_i,
    masked_i,
    segments_i,
    ctw_o
);

  `include "amu_defs.vh"

  localparam integer SEG_W = CAL_OFS_LSB + CAL_OFS_W;
  localparam integer PRODUCT_W = CAL_SLOPE_W + CAL_BP_W;
  localparam integer SUM_W = PRODUCT_W + 1;

  input wire clk_i;
  input wire [TWR_ET_W-1:0] raw_et_i;
  input wire [TWR_HAD_W-1:0] raw_had_i;
  input wire raw_fg_i;
  input wire masked_i;
  input wire [CAL_SEGMENTS*SEG_W-1:0] segments_i;
  output wire [CTW_W-1:0] ctw_o;  // add stage, registered by the caller

  // SEGMENT COMPARE AND SELECT
  // Every breakpoint is subtracted in parallel, and the borrow doubles as
  // the compare, so the selected difference needs no second subtractor.
  wire raw_zero = raw_et_i == {TWR_ET_W{1'b0}};
  wire raw_full = raw_et_i == TWR_ET_SAT;

  reg [CAL_BP_W-1:0] select_diff;
  reg [CAL_SLOPE_W-1:0] select_slope;
  reg [CAL_OFS_W-1:0] select_offset;
  reg select_found;
  reg [CAL_BP_W:0] diff;
  reg [SEG_W-1:0] segment;
  integer index;

  always @(*) begin
    select_diff   = {CAL_BP_W{1'b0}};
    select_slope  = {CAL_SLOPE_W{1'b0}};
    select_offset = {CAL_OFS_W{1'b0}};
    select_found  = 1'b0;
    for (index = 0; index < CAL_SEGMENTS; index = index + 1) begin
      segment = segments_i[index*SEG_W+:SEG_W];
      diff = {1'b0, raw_et_i} - {1'b0, segment[CAL_BP_LSB+:CAL_BP_W]};
      if (!diff[CAL_BP_W]) begin
        select_diff   = diff[CAL_BP_W-1:0];
        select_slope  = segment[CAL_SLOPE_LSB+:CAL_SLOPE_W];
        select_offset = segment[CAL_OFS_LSB+:CAL_OFS_W];
        select_found  = 1'b1;
      end
    end
  end

  reg [CAL_BP_W-1:0] cmp_diff_q;
  reg [CAL_SLOPE_W-1:0] cmp_slope_q;
  reg [CAL_OFS_W-1:0] cmp_offset_q;
  reg cmp_zero_q;
  reg cmp_full_q;
  reg [TWR_HAD_W-1:0] cmp_had_q;
  reg cmp_fg_q;

  always @(posedge clk_i) begin
    cmp_diff_q   <= select_diff;
    cmp_slope_q  <= select_slope;
    cmp_offset_q <= select_offset;
    cmp_full_q   <= raw_full & ~masked_i;
    cmp_zero_q   <= masked_i | raw_zero | ~select_found;
    cmp_had_q    <= masked_i ? {TWR_HAD_W{1'b0}} : raw_had_i;
    cmp_fg_q     <= raw_fg_i & ~masked_i;
  end

  // MULTIPLY
  reg [PRODUCT_W-1:0] mul_product_q;
  reg [CAL_OFS_W-1:0] mul_offset_q;
  reg mul_zero_q;
  reg mul_full_q;
  reg [TWR_HAD_W-1:0] mul_had_q;
  reg mul_fg_q;

  always @(posedge clk_i) begin
    mul_product_q <= cmp_slope_q * cmp_diff_q;
    mul_offset_q  <= cmp_offset_q;
    mul_zero_q    <= cmp_zero_q;
    mul_full_q    <= cmp_full_q;
    mul_had_q     <= cmp_had_q;
    mul_fg_q      <= cmp_fg_q;
  end

  // ADD AND SATURATE
  // Raw ET 511 wins over an empty segment table, as the full scale must.
  wire [SUM_W-1:0] sum = {{(SUM_W - CAL_OFS_W - CAL_FRAC_W) {1'b0}}, mul_offset_q,
                          {CAL_FRAC_W{1'b0}}} + {1'b0, mul_product_q};
  wire sum_over = sum >= {{(SUM_W - CAL_ET_W) {1'b0}}, CAL_ET_MAX};
  wire saturated = mul_full_q | (~mul_zero_q & sum_over);
  wire [CAL_ET_W-1:0] et = saturated ? CAL_ET_MAX : mul_zero_q ? {CAL_ET_W{1'b0}} : sum[CAL_ET_W-1:0];

  assign ctw_o[CTW_ET_LSB+:CAL_ET_W] = et;
  assign ctw_o[CTW_HAD_LSB+:TWR_HAD_W] = mul_had_q;
  assign ctw_o[CTW_FG_BIT] = mul_fg_q;
  assign ctw_o[CTW_SAT_BIT] = saturated;

endmodule
