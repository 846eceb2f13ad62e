// Jet seed rule for every window centre of one row

module amu_jet_seed (
    clk_i,
    full_et_i,
    seed_thr_i,
    seed_o
);

  `include "amu_defs.vh"

  localparam integer REACH = WIN_HALF;
  localparam integer CENTRE_ROW = WIN_HALF;
  localparam integer THR_LSB = CAL_FRAC_W;

  input wire clk_i;
  input wire [WIN_FULL_ROWS*ROW_ET_W-1:0] full_et_i;  // row r is eta-4+r, ET only
  input wire [JET_SEED_THR_W-1:0] seed_thr_i;  // threshold of the row's bank
  output reg [NUM_PHI-1:0] seed_o;

  function [CAL_ET_W-1:0] et_max;
    input [CAL_ET_W-1:0] a;
    input [CAL_ET_W-1:0] b;
    begin
      et_max = (a > b) ? a : b;
    end
  endfunction

  // The four compares of a column run side by side and a one-hot select
  // follows, because two compare-select levels in a row miss the clock.
  function [CAL_ET_W-1:0] et_max4;
    input [CAL_ET_W-1:0] a;
    input [CAL_ET_W-1:0] b;
    input [CAL_ET_W-1:0] c;
    input [CAL_ET_W-1:0] d;
    reg a_ge_b;
    reg a_ge_c;
    reg a_ge_d;
    reg b_ge_c;
    reg b_ge_d;
    reg c_ge_d;
    begin
      a_ge_b = a >= b;
      a_ge_c = a >= c;
      a_ge_d = a >= d;
      b_ge_c = b >= c;
      b_ge_d = b >= d;
      c_ge_d = c >= d;
      et_max4 = (a & {CAL_ET_W{a_ge_b & a_ge_c & a_ge_d}})
          | (b & {CAL_ET_W{~a_ge_b & b_ge_c & b_ge_d}})
          | (c & {CAL_ET_W{~a_ge_c & ~b_ge_c & c_ge_d}})
          | (d & {CAL_ET_W{~a_ge_d & ~b_ge_d & ~c_ge_d}});
    end
  endfunction

  function [CAL_ET_W-1:0] tower;
    input [WIN_FULL_ROWS*ROW_ET_W-1:0] rows;
    input integer row;
    input integer phi;
    begin
      tower = rows[(row*NUM_PHI+phi)*CAL_ET_W+:CAL_ET_W];
    end
  endfunction

  genvar phi;
  genvar k;

  // STAGE 1: THRESHOLD AND VERTICAL MAXIMA
  wire [NUM_PHI-1:0] above_thr;
  wire [NUM_PHI*CAL_ET_W-1:0] centre_et;
  wire [NUM_PHI*CAL_ET_W-1:0] upper_max;  // rows eta+1 to eta+4
  wire [NUM_PHI*CAL_ET_W-1:0] lower_max;  // rows eta-4 to eta-1

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage1
      wire [CAL_ET_W-1:0] e = tower(full_et_i, CENTRE_ROW, phi);
      assign centre_et[phi*CAL_ET_W+:CAL_ET_W] = e;
      assign above_thr[phi] = e[CAL_ET_W-1:THR_LSB] >= seed_thr_i;

      wire [CAL_ET_W-1:0] above1 = tower(full_et_i, CENTRE_ROW + 1, phi);
      wire [CAL_ET_W-1:0] above2 = tower(full_et_i, CENTRE_ROW + 2, phi);
      wire [CAL_ET_W-1:0] above3 = tower(full_et_i, CENTRE_ROW + 3, phi);
      wire [CAL_ET_W-1:0] above4 = tower(full_et_i, CENTRE_ROW + 4, phi);
      wire [CAL_ET_W-1:0] below1 = tower(full_et_i, CENTRE_ROW - 1, phi);
      wire [CAL_ET_W-1:0] below2 = tower(full_et_i, CENTRE_ROW - 2, phi);
      wire [CAL_ET_W-1:0] below3 = tower(full_et_i, CENTRE_ROW - 3, phi);
      wire [CAL_ET_W-1:0] below4 = tower(full_et_i, CENTRE_ROW - 4, phi);
      assign upper_max[phi*CAL_ET_W+:CAL_ET_W] = et_max4(above1, above2, above3, above4);
      assign lower_max[phi*CAL_ET_W+:CAL_ET_W] = et_max4(below1, below2, below3, below4);
    end
  endgenerate

  reg [NUM_PHI-1:0] thr1_q;
  reg [NUM_PHI*CAL_ET_W-1:0] centre1_q;
  reg [NUM_PHI*CAL_ET_W-1:0] upper1_q;
  reg [NUM_PHI*CAL_ET_W-1:0] lower1_q;

  always @(posedge clk_i) begin
    thr1_q    <= above_thr;
    centre1_q <= centre_et;
    upper1_q  <= upper_max;
    lower1_q  <= lower_max;
  end

  // STAGES 1 AND 2: CENTRE-ROW CONDITION
  wire [NUM_PHI-1:0] centre_ok;

  amu_seed_row #(
      .COLUMNS(NUM_PHI),
      .REACH  (REACH),
      .WIDTH  (CAL_ET_W)
  ) u_seed_row (
      .clk_i      (clk_i),
      .values_i   (centre_et),
      .centre_ok_o(centre_ok)
  );

  // STAGE 2: THREE-COLUMN MAXIMA
  wire [NUM_PHI*CAL_ET_W-1:0] upper_pair;  // columns phi and phi+1
  wire [NUM_PHI*CAL_ET_W-1:0] lower_pair;
  wire [NUM_PHI*CAL_ET_W-1:0] upper_max3;  // columns phi-1 to phi+1
  wire [NUM_PHI*CAL_ET_W-1:0] lower_max3;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage2
      localparam integer NEXT = (phi + 1) % NUM_PHI;
      localparam integer PREV = (phi + NUM_PHI - 1) % NUM_PHI;
      assign upper_pair[phi*CAL_ET_W+:CAL_ET_W] = et_max(
          upper1_q[phi*CAL_ET_W+:CAL_ET_W], upper1_q[NEXT*CAL_ET_W+:CAL_ET_W]
      );
      assign lower_pair[phi*CAL_ET_W+:CAL_ET_W] = et_max(
          lower1_q[phi*CAL_ET_W+:CAL_ET_W], lower1_q[NEXT*CAL_ET_W+:CAL_ET_W]
      );
      assign upper_max3[phi*CAL_ET_W+:CAL_ET_W] = et_max(
          upper_pair[PREV*CAL_ET_W+:CAL_ET_W], upper_pair[phi*CAL_ET_W+:CAL_ET_W]
      );
      assign lower_max3[phi*CAL_ET_W+:CAL_ET_W] = et_max(
          lower_pair[PREV*CAL_ET_W+:CAL_ET_W], lower_pair[phi*CAL_ET_W+:CAL_ET_W]
      );
    end
  endgenerate

  reg [NUM_PHI-1:0] ok2_q;
  reg [NUM_PHI*CAL_ET_W-1:0] centre2_q;
  reg [NUM_PHI*CAL_ET_W-1:0] upper2_q;
  reg [NUM_PHI*CAL_ET_W-1:0] lower2_q;

  always @(posedge clk_i) begin
    ok2_q     <= centre_ok & thr1_q;
    centre2_q <= centre1_q;
    upper2_q  <= upper_max3;
    lower2_q  <= lower_max3;
  end

  // STAGE 3: NINE-COLUMN TEST
  // The nine-column maximum is never formed, the centre is compared with the
  // three three-column maxima instead, which is the same depth of logic.
  wire [NUM_PHI-1:0] seed;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage3
      wire [CAL_ET_W-1:0] e = centre2_q[phi*CAL_ET_W+:CAL_ET_W];
      wire [2:0] beats_upper;
      wire [2:0] holds_lower;
      for (k = 0; k < 3; k = k + 1) begin : g_third
        localparam integer COLUMN = (phi + NUM_PHI + (k - 1) * 3) % NUM_PHI;
        assign beats_upper[k] = e > upper2_q[COLUMN*CAL_ET_W+:CAL_ET_W];
        assign holds_lower[k] = e >= lower2_q[COLUMN*CAL_ET_W+:CAL_ET_W];
      end
      assign seed[phi] = ok2_q[phi] & &beats_upper & &holds_lower;
    end
  endgenerate

  always @(posedge clk_i) begin
    seed_o <= seed;
  end

endmodule
