// Pile-up subtraction and jet calibration of one slot

module amu_pus_jcal (
    clk_i,
    rst_ni,
    strips_mode_i,
    slot_valid_i,
    slot_phi_i,
    slot_sum_i,
    slot_strips_i,
    slot_sat_i,
    bp_i,
    table_i,
    row_eta_i,
    cand_o
);

  `include "amu_defs.vh"

  localparam integer STRIPS = 4;
  localparam integer DIFF_W = JET_SUM_W + 1;  // J minus the strip total, signed
  localparam integer SEG_W = JCAL_BP_W + JCAL_SLOPE_W + JCAL_OFS_W;
  localparam integer SEG_SLOPE_LSB = JCAL_BP_W;
  localparam integer SEG_OFS_LSB = JCAL_BP_W + JCAL_SLOPE_W;
  localparam integer RING_W = JCAL_SEGMENTS * SEG_W;
  localparam integer INT_W = JET_SUM_W - CAL_FRAC_W;  // integer part of J'
  localparam integer SPLIT = 13;  // low part of the multiplier operand
  localparam integer HIGH_W = JET_SUM_W - SPLIT;
  localparam integer ROUND_LSB = JCAL_SLOPE_FRAC + CAL_FRAC_W;  // y is in units of 2^-18
  localparam integer Y_W = ROUND_LSB + CAND_ET_W + 4;  // y + 2^17 stays below 2^38
  localparam [CAND_ET_W-1:0] ET_MAX = {CAND_ET_W{1'b1}};

  input wire clk_i;
  input wire rst_ni;
  input wire strips_mode_i;  // stage 1
  input wire slot_valid_i;  // stage 1, row and slot valid
  input wire [PHI_W-1:0] slot_phi_i;
  input wire [JET_SUM_W-1:0] slot_sum_i;
  input wire [STRIPS*STRIP_SUM_W-1:0] slot_strips_i;
  input wire slot_sat_i;
  input wire [JCAL_SEGMENTS*JCAL_BP_W-1:0] bp_i;  // stage 3, breakpoints of the row's ring
  input wire [RING_W-1:0] table_i;  // stage 4, segments of the row's ring
  input wire [ETA_W-1:0] row_eta_i;  // stage 6
  output reg [CAND_W-1:0] cand_o;

  // STAGE 1: STRIP TOTAL AND LARGEST STRIP
  // The three lowest strips are the total less the largest one.
  wire [STRIP_SUM_W-1:0] s0 = slot_strips_i[0*STRIP_SUM_W+:STRIP_SUM_W];
  wire [STRIP_SUM_W-1:0] s1 = slot_strips_i[1*STRIP_SUM_W+:STRIP_SUM_W];
  wire [STRIP_SUM_W-1:0] s2 = slot_strips_i[2*STRIP_SUM_W+:STRIP_SUM_W];
  wire [STRIP_SUM_W-1:0] s3 = slot_strips_i[3*STRIP_SUM_W+:STRIP_SUM_W];

  wire ge01 = s0 >= s1;
  wire ge02 = s0 >= s2;
  wire ge03 = s0 >= s3;
  wire ge12 = s1 >= s2;
  wire ge13 = s1 >= s3;
  wire ge23 = s2 >= s3;
  wire [STRIPS-1:0] is_max = {
    ~ge03 & ~ge13 & ~ge23, ~ge02 & ~ge12 & ge23, ~ge01 & ge12 & ge13, ge01 & ge02 & ge03
  };
  wire [STRIP_SUM_W-1:0] strip_max = (s0 & {STRIP_SUM_W{is_max[0]}})
      | (s1 & {STRIP_SUM_W{is_max[1]}}) | (s2 & {STRIP_SUM_W{is_max[2]}})
      | (s3 & {STRIP_SUM_W{is_max[3]}});

  wire [DIFF_W-1:0] less_total = {1'b0, slot_sum_i} - {3'b000, s0} - {3'b000, s1}
      - {3'b000, s2} - {3'b000, s3};

  reg valid1_q;
  reg strips_mode1_q;
  reg [JET_SUM_W-1:0] sum1_q;
  reg [DIFF_W-1:0] less_total1_q;
  reg [STRIP_SUM_W-1:0] strip_max1_q;
  reg sat1_q;
  reg [PHI_W-1:0] phi1_q;

  always @(posedge clk_i) begin
    strips_mode1_q <= strips_mode_i;
    sum1_q         <= slot_sum_i;
    less_total1_q  <= less_total;
    strip_max1_q   <= strip_max;
    sat1_q         <= slot_sat_i;
    phi1_q         <= slot_phi_i;
  end

  // STAGE 2: SUBTRACTED SUM
  wire [DIFF_W-1:0] subtracted = less_total1_q + {{(DIFF_W - STRIP_SUM_W) {1'b0}}, strip_max1_q};
  reg [JET_SUM_W-1:0] jet_net;

  always @* begin
    if (!strips_mode1_q) begin
      jet_net = sum1_q;
    end else if (subtracted[DIFF_W-1]) begin
      jet_net = {JET_SUM_W{1'b0}};
    end else begin
      jet_net = subtracted[JET_SUM_W-1:0];
    end
  end

  reg valid2_q;
  reg [JET_SUM_W-1:0] jet_net2_q;
  reg sat2_q;
  reg [PHI_W-1:0] phi2_q;

  always @(posedge clk_i) begin
    jet_net2_q <= jet_net;
    sat2_q     <= sat1_q;
    phi2_q     <= phi1_q;
  end

  // STAGE 3: SEGMENT CHOICE
  // X >= bp*256 is tested on the integer part of J' alone, because bp*256
  // has no fraction bits.
  wire [JCAL_SEGMENTS-1:0] seg_reached;
  wire [JCAL_SEGMENTS-1:0] seg_first;

  genvar seg;
  generate
    for (seg = 0; seg < JCAL_SEGMENTS; seg = seg + 1) begin : g_seg
      assign seg_reached[seg] = {1'b0, jet_net2_q[JET_SUM_W-1:CAL_FRAC_W]}
          >= {{(INT_W + 1 - JCAL_BP_W) {1'b0}}, bp_i[seg*JCAL_BP_W+:JCAL_BP_W]};
      if (seg == JCAL_SEGMENTS - 1) begin : g_top
        assign seg_first[seg] = seg_reached[seg];
      end else begin : g_lower
        assign seg_first[seg] = seg_reached[seg] & ~|seg_reached[JCAL_SEGMENTS-1:seg+1];
      end
    end
  endgenerate

  reg valid3_q;
  reg [JCAL_SEGMENTS-1:0] pick3_q;  // one-hot, or zero below the first breakpoint
  reg [JET_SUM_W-1:0] jet_net3_q;
  reg calibrate3_q;
  reg sat3_q;
  reg [PHI_W-1:0] phi3_q;

  always @(posedge clk_i) begin
    pick3_q      <= seg_first;
    jet_net3_q   <= jet_net2_q;
    calibrate3_q <= |seg_reached & |jet_net2_q;
    sat3_q       <= sat2_q;
    phi3_q       <= phi2_q;
  end

  // STAGE 4: SEGMENT FIELDS
  // The subtraction X - bp*256 is done again on the chosen breakpoint, which
  // keeps the compare and the choice in separate cycles.
  wire [JCAL_SEGMENTS-1:0] seg_pick = pick3_q;
  reg [JCAL_BP_W-1:0] pick_bp;
  reg [JCAL_SLOPE_W-1:0] pick_slope;
  reg [JCAL_OFS_W-1:0] pick_offset;
  integer index;

  always @* begin
    pick_bp     = {JCAL_BP_W{1'b0}};
    pick_slope  = {JCAL_SLOPE_W{1'b0}};
    pick_offset = {JCAL_OFS_W{1'b0}};
    for (index = 0; index < JCAL_SEGMENTS; index = index + 1) begin
      pick_bp = pick_bp | (table_i[index*SEG_W+:JCAL_BP_W] & {JCAL_BP_W{seg_pick[index]}});
      pick_slope = pick_slope
          | (table_i[index*SEG_W+SEG_SLOPE_LSB+:JCAL_SLOPE_W] & {JCAL_SLOPE_W{seg_pick[index]}});
      pick_offset = pick_offset
          | (table_i[index*SEG_W+SEG_OFS_LSB+:JCAL_OFS_W] & {JCAL_OFS_W{seg_pick[index]}});
    end
  end

  // Without a chosen segment the breakpoint is zero and the candidate is
  // cleared by calibrate, so the difference never wraps where it is used.
  wire [INT_W-1:0] pick_over = jet_net3_q[JET_SUM_W-1:CAL_FRAC_W] - pick_bp;

  reg valid4_q;
  reg [JET_SUM_W-1:0] over4_q;  // X - bp*256
  reg [JCAL_SLOPE_W-1:0] slope4_q;
  reg [JCAL_OFS_W-1:0] offset4_q;
  reg calibrate4_q;
  reg sat4_q;
  reg [PHI_W-1:0] phi4_q;

  always @(posedge clk_i) begin
    over4_q      <= {pick_over, jet_net3_q[CAL_FRAC_W-1:0]};
    slope4_q     <= pick_slope;
    offset4_q    <= pick_offset;
    calibrate4_q <= calibrate3_q;
    sat4_q       <= sat3_q;
    phi4_q       <= phi3_q;
  end

  // STAGE 5: SPLIT PRODUCT
  // The 12 by 25 product is formed as two narrower products, split at bit
  // SPLIT of X - bp*256, and recombined in the final add to fit the cycle.
  wire [JCAL_SLOPE_W+HIGH_W-1:0] product_high = slope4_q * over4_q[JET_SUM_W-1:SPLIT];
  wire [JCAL_SLOPE_W+SPLIT-1:0] product_low = slope4_q * over4_q[SPLIT-1:0];

  reg valid5_q;
  reg [JCAL_SLOPE_W+HIGH_W-1:0] product_high5_q;
  reg [JCAL_SLOPE_W+SPLIT-1:0] product_low5_q;
  reg [JCAL_OFS_W-1:0] offset5_q;
  reg calibrate5_q;
  reg sat5_q;
  reg [PHI_W-1:0] phi5_q;

  always @(posedge clk_i) begin
    product_high5_q <= product_high;
    product_low5_q  <= product_low;
    offset5_q       <= offset4_q;
    calibrate5_q    <= calibrate4_q;
    sat5_q          <= sat4_q;
    phi5_q          <= phi4_q;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
    end else begin
      valid1_q <= slot_valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
    end
  end

  // STAGE 6: OFFSET, ROUNDING AND LIMIT
  // The rounding constant 2^17 sits in the bit below the offset. The bits
  // under 2^18 are the fraction that the floor drops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Y_W-1:0] y_round = {{(Y_W - JCAL_SLOPE_W - JET_SUM_W) {1'b0}}, product_high5_q, {SPLIT{1'b0}}}
      + {{(Y_W - JCAL_SLOPE_W - SPLIT) {1'b0}}, product_low5_q}
      + {{(Y_W - JCAL_OFS_W - ROUND_LSB) {1'b0}}, offset5_q, 1'b1, {(ROUND_LSB - 1) {1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire over_limit = |y_round[Y_W-1:ROUND_LSB+CAND_ET_W];
  wire [CAND_ET_W-1:0] et_rounded = y_round[ROUND_LSB+:CAND_ET_W];
  wire [CAND_ET_W-1:0] et_calibrated = over_limit ? ET_MAX : et_rounded;
  wire [CAND_ET_W-1:0] et = sat5_q ? ET_MAX : (calibrate5_q ? et_calibrated : {CAND_ET_W{1'b0}});
  wire keep = valid5_q & |et;
  wire et_full = &et;

  wire [CAND_W-1:0] cand = {{(CAND_W - CAND_SAT_BIT - 1) {1'b0}}, et_full, phi5_q, row_eta_i, et};

  always @(posedge clk_i) begin
    cand_o <= cand & {CAND_W{keep}};
  end

endmodule
