// Column and three-column sums of one row of jet windows

module amu_jet_sums (
    clk_i,
    full_et_i,
    full_sat_i,
    outer_et_i,
    block_sum_o,
    lower_sum_o,
    upper_sum_o,
    block_sat_o
);

  `include "amu_defs.vh"

  localparam integer COL3_W = CAL_ET_W + 2;  // three towers
  localparam integer COL9_W = CAL_ET_W + 4;  // nine towers
  localparam integer OUTER_W = CAL_ET_W + 4;  // three rows by three columns
  localparam integer BLOCK_W = STRIP_SUM_W;  // nine rows by three columns

  input wire clk_i;
  input wire [WIN_FULL_ROWS*ROW_ET_W-1:0] full_et_i;  // row r is eta-4+r
  input wire [WIN_FULL_ROWS*NUM_PHI-1:0] full_sat_i;
  input wire [WIN_OUTER_ROWS*ROW_ET_W-1:0] outer_et_i;  // eta-7 to eta-5, eta+5 to eta+7
  output reg [NUM_PHI*BLOCK_W-1:0] block_sum_o;  // rows eta-4 to eta+4, columns phi-1 to phi+1
  output reg [NUM_PHI*OUTER_W-1:0] lower_sum_o;  // rows eta-7 to eta-5, columns phi-1 to phi+1
  output reg [NUM_PHI*OUTER_W-1:0] upper_sum_o;  // rows eta+5 to eta+7, columns phi-1 to phi+1
  output reg [NUM_PHI-1:0] block_sat_o;  // saturated tower in rows eta-4 to eta+4, phi-1 to phi+1

  function [COL3_W-1:0] sum3;
    input [CAL_ET_W-1:0] a;
    input [CAL_ET_W-1:0] b;
    input [CAL_ET_W-1:0] c;
    begin
      sum3 = {2'b00, a} + {2'b00, b} + {2'b00, c};
    end
  endfunction

  genvar phi;
  genvar part;

  // STAGE 1: THREE-ROW COLUMN SUMS
  wire [NUM_PHI*3*COL3_W-1:0] col_part;  // rows 3j to 3j+2 of the nine at [(phi*3+j)*COL3_W]
  wire [NUM_PHI*COL3_W-1:0] lower_col;
  wire [NUM_PHI*COL3_W-1:0] upper_col;
  wire [NUM_PHI-1:0] col_sat;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage1
      wire [WIN_FULL_ROWS*CAL_ET_W-1:0] column;
      wire [WIN_OUTER_ROWS*CAL_ET_W-1:0] outer;
      wire [WIN_FULL_ROWS-1:0] sat;
      for (part = 0; part < WIN_FULL_ROWS; part = part + 1) begin : g_full
        assign column[part*CAL_ET_W+:CAL_ET_W] = full_et_i[(part*NUM_PHI+phi)*CAL_ET_W+:CAL_ET_W];
        assign sat[part] = full_sat_i[part*NUM_PHI+phi];
      end
      for (part = 0; part < WIN_OUTER_ROWS; part = part + 1) begin : g_outer
        assign outer[part*CAL_ET_W+:CAL_ET_W] = outer_et_i[(part*NUM_PHI+phi)*CAL_ET_W+:CAL_ET_W];
      end
      for (part = 0; part < 3; part = part + 1) begin : g_part
        assign col_part[(phi*3+part)*COL3_W+:COL3_W] = sum3(
            column[(3*part)*CAL_ET_W+:CAL_ET_W],
            column[(3*part+1)*CAL_ET_W+:CAL_ET_W],
            column[(3*part+2)*CAL_ET_W+:CAL_ET_W]
        );
      end
      assign lower_col[phi*COL3_W+:COL3_W] = sum3(
          outer[0*CAL_ET_W+:CAL_ET_W], outer[1*CAL_ET_W+:CAL_ET_W], outer[2*CAL_ET_W+:CAL_ET_W]
      );
      assign upper_col[phi*COL3_W+:COL3_W] = sum3(
          outer[3*CAL_ET_W+:CAL_ET_W], outer[4*CAL_ET_W+:CAL_ET_W], outer[5*CAL_ET_W+:CAL_ET_W]
      );
      assign col_sat[phi] = |sat;
    end
  endgenerate

  reg [NUM_PHI*3*COL3_W-1:0] col_part1_q;
  reg [NUM_PHI*COL3_W-1:0] lower_col1_q;
  reg [NUM_PHI*COL3_W-1:0] upper_col1_q;
  reg [NUM_PHI-1:0] col_sat1_q;

  always @(posedge clk_i) begin
    col_part1_q  <= col_part;
    lower_col1_q <= lower_col;
    upper_col1_q <= upper_col;
    col_sat1_q   <= col_sat;
  end

  // STAGE 2: NINE-ROW COLUMNS AND OUTER THREE-COLUMN SUMS
  wire [NUM_PHI*COL9_W-1:0] col9;
  wire [NUM_PHI*OUTER_W-1:0] lower_sum;
  wire [NUM_PHI*OUTER_W-1:0] upper_sum;
  wire [NUM_PHI-1:0] sat3;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage2
      localparam integer PREV = (phi + NUM_PHI - 1) % NUM_PHI;
      localparam integer NEXT = (phi + 1) % NUM_PHI;
      assign col9[phi*COL9_W+:COL9_W] =
          {2'b00, col_part1_q[(phi*3+0)*COL3_W+:COL3_W]}
          + {2'b00, col_part1_q[(phi*3+1)*COL3_W+:COL3_W]}
          + {2'b00, col_part1_q[(phi*3+2)*COL3_W+:COL3_W]};
      assign lower_sum[phi*OUTER_W+:OUTER_W] =
          {2'b00, lower_col1_q[PREV*COL3_W+:COL3_W]}
          + {2'b00, lower_col1_q[phi*COL3_W+:COL3_W]}
          + {2'b00, lower_col1_q[NEXT*COL3_W+:COL3_W]};
      assign upper_sum[phi*OUTER_W+:OUTER_W] =
          {2'b00, upper_col1_q[PREV*COL3_W+:COL3_W]}
          + {2'b00, upper_col1_q[phi*COL3_W+:COL3_W]}
          + {2'b00, upper_col1_q[NEXT*COL3_W+:COL3_W]};
      assign sat3[phi] = col_sat1_q[PREV] | col_sat1_q[phi] | col_sat1_q[NEXT];
    end
  endgenerate

  reg [NUM_PHI*COL9_W-1:0] col9_2_q;
  reg [NUM_PHI*OUTER_W-1:0] lower2_q;
  reg [NUM_PHI*OUTER_W-1:0] upper2_q;
  reg [NUM_PHI-1:0] sat2_q;

  always @(posedge clk_i) begin
    col9_2_q <= col9;
    lower2_q <= lower_sum;
    upper2_q <= upper_sum;
    sat2_q   <= sat3;
  end

  // STAGE 3: NINE-ROW BY THREE-COLUMN BLOCKS
  // 27 towers fit BLOCK_W, so the block sum is exact.
  wire [NUM_PHI*BLOCK_W-1:0] block_sum;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage3
      localparam integer PREV = (phi + NUM_PHI - 1) % NUM_PHI;
      localparam integer NEXT = (phi + 1) % NUM_PHI;
      assign block_sum[phi*BLOCK_W+:BLOCK_W] =
          {1'b0, col9_2_q[PREV*COL9_W+:COL9_W]}
          + {1'b0, col9_2_q[phi*COL9_W+:COL9_W]}
          + {1'b0, col9_2_q[NEXT*COL9_W+:COL9_W]};
    end
  endgenerate

  always @(posedge clk_i) begin
    block_sum_o <= block_sum;
    lower_sum_o <= lower2_q;
    upper_sum_o <= upper2_q;
    block_sat_o <= sat2_q;
  end

endmodule
