// Cluster sums, isolation energies, tau strips and saturation for every centre of a row.
module amu_eg_sums (
    clk_i,
    rows_i,
    cluster_o,
    iso_o,
    sat_o,
    column3_o,
    north_o,
    south_o
);

  `include "amu_defs.vh"

  localparam integer ROWS = 2 * EG_ISO_REACH + 1;  // rows eta-3 to eta+3
  localparam integer BELOW3 = 0;
  localparam integer BELOW2 = 1;
  localparam integer BELOW1 = 2;
  localparam integer CENTRE = 3;
  localparam integer ABOVE1 = 4;
  localparam integer ABOVE2 = 5;
  localparam integer ABOVE3 = 6;
  localparam integer COLUMN3_W = CAL_ET_W + 2;  // three towers
  localparam integer RING4_W = CAL_ET_W + 2;  // four towers
  localparam integer COLUMN7_W = CAL_ET_W + 3;  // seven towers
  localparam integer RING12_W = CAL_ET_W + 4;  // twelve towers

  input wire clk_i;
  input wire [ROWS*ROW_CAL_W-1:0] rows_i;  // row r is eta-3+r, full tower words
  output reg [NUM_PHI*EG_CLUSTER_W-1:0] cluster_o;  // three cycles after the rows
  output reg [NUM_PHI*EG_ISO_SUM_W-1:0] iso_o;
  output reg [NUM_PHI-1:0] sat_o;
  output reg [NUM_PHI*TAU_STRIP_W-1:0] column3_o;  // rows eta-1 to eta+1 of column phi
  output reg [NUM_PHI*TAU_STRIP_W-1:0] north_o;  // row eta+2, columns phi-1 to phi+1
  output reg [NUM_PHI*TAU_STRIP_W-1:0] south_o;  // row eta-2, columns phi-1 to phi+1

  genvar phi;
  genvar row;

  // STAGE 1: COLUMN SUMS
  // The 7 x 7 sum less the 3 x 3 sum is the outer columns of the 7 x 7
  // plus the four outer rows of the three centre columns, so no subtraction
  // is made.
  reg [NUM_PHI*COLUMN3_W-1:0] column3_q;  // rows eta-1 to eta+1
  reg [NUM_PHI*RING4_W-1:0] ring4_q;  // rows eta-3, eta-2, eta+2, eta+3
  reg [NUM_PHI-1:0] column_sat_q;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage1
      wire [ROWS*COLUMN3_W-1:0] et;  // widened to the column sums
      wire [ROWS-1:0] sat;

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam integer TOWER = row * ROW_CAL_W + phi * CTW_W;
        assign et[row*COLUMN3_W+:COLUMN3_W] = {2'd0, rows_i[TOWER+CTW_ET_LSB+:CAL_ET_W]};
        assign sat[row] = rows_i[TOWER+CTW_SAT_BIT];
      end

      wire [COLUMN3_W-1:0] column3 = et[BELOW1*COLUMN3_W+:COLUMN3_W]
          + et[CENTRE*COLUMN3_W+:COLUMN3_W] + et[ABOVE1*COLUMN3_W+:COLUMN3_W];
      wire [RING4_W-1:0] ring4 = et[BELOW3*COLUMN3_W+:COLUMN3_W]
          + et[BELOW2*COLUMN3_W+:COLUMN3_W] + et[ABOVE2*COLUMN3_W+:COLUMN3_W]
          + et[ABOVE3*COLUMN3_W+:COLUMN3_W];

      always @(posedge clk_i) begin
        column3_q[phi*COLUMN3_W+:COLUMN3_W] <= column3;
        ring4_q[phi*RING4_W+:RING4_W] <= ring4;
        column_sat_q[phi] <= sat[BELOW1] | sat[CENTRE] | sat[ABOVE1];
      end
    end
  endgenerate

  // STAGE 2: THREE-COLUMN SUMS
  reg [NUM_PHI*EG_CLUSTER_W-1:0] cluster2_q;
  reg [NUM_PHI*COLUMN7_W-1:0] column7_q;
  reg [NUM_PHI*RING12_W-1:0] ring12_q;
  reg [NUM_PHI-1:0] sat2_q;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage2
      localparam integer NEXT = (phi + 1) % NUM_PHI;
      localparam integer PREV = (phi + NUM_PHI - 1) % NUM_PHI;
      wire [COLUMN3_W-1:0] column3_prev = column3_q[PREV*COLUMN3_W+:COLUMN3_W];
      wire [COLUMN3_W-1:0] column3_here = column3_q[phi*COLUMN3_W+:COLUMN3_W];
      wire [COLUMN3_W-1:0] column3_next = column3_q[NEXT*COLUMN3_W+:COLUMN3_W];
      wire [  RING4_W-1:0] ring4_prev = ring4_q[PREV*RING4_W+:RING4_W];
      wire [  RING4_W-1:0] ring4_here = ring4_q[phi*RING4_W+:RING4_W];
      wire [  RING4_W-1:0] ring4_next = ring4_q[NEXT*RING4_W+:RING4_W];

      always @(posedge clk_i) begin
        cluster2_q[phi*EG_CLUSTER_W+:EG_CLUSTER_W] <= {2'd0, column3_prev}
            + {2'd0, column3_here} + {2'd0, column3_next};
        column7_q[phi*COLUMN7_W+:COLUMN7_W] <= {1'b0, column3_here} + {1'b0, ring4_here};
        ring12_q[phi*RING12_W+:RING12_W] <= {2'd0, ring4_prev} + {2'd0, ring4_here}
            + {2'd0, ring4_next};
        sat2_q[phi] <= column_sat_q[PREV] | column_sat_q[phi] | column_sat_q[NEXT];
      end
    end
  endgenerate

  // STAGE 3: ISOLATION
  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage3
      localparam integer MINUS3 = (phi + NUM_PHI - 3) % NUM_PHI;
      localparam integer MINUS2 = (phi + NUM_PHI - 2) % NUM_PHI;
      localparam integer PLUS2 = (phi + 2) % NUM_PHI;
      localparam integer PLUS3 = (phi + 3) % NUM_PHI;
      localparam integer PAD7 = EG_ISO_SUM_W - COLUMN7_W;
      localparam integer PAD12 = EG_ISO_SUM_W - RING12_W;

      always @(posedge clk_i) begin
        iso_o[phi*EG_ISO_SUM_W+:EG_ISO_SUM_W] <=
            {{PAD7{1'b0}}, column7_q[MINUS3*COLUMN7_W+:COLUMN7_W]}
            + {{PAD7{1'b0}}, column7_q[MINUS2*COLUMN7_W+:COLUMN7_W]}
            + {{PAD7{1'b0}}, column7_q[PLUS2*COLUMN7_W+:COLUMN7_W]}
            + {{PAD7{1'b0}}, column7_q[PLUS3*COLUMN7_W+:COLUMN7_W]}
            + {{PAD12{1'b0}}, ring12_q[phi*RING12_W+:RING12_W]};
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    cluster_o <= cluster2_q;
    sat_o     <= sat2_q;
  end

  // TAU STRIPS
  // The east and west strips of phi are the three-row columns of phi+2 and
  // phi-2, so only one column sum per phi is carried to the output.
  reg [NUM_PHI*TAU_STRIP_W-1:0] north1_q;
  reg [NUM_PHI*TAU_STRIP_W-1:0] south1_q;
  reg [NUM_PHI*TAU_STRIP_W-1:0] column3_2q;
  reg [NUM_PHI*TAU_STRIP_W-1:0] north2_q;
  reg [NUM_PHI*TAU_STRIP_W-1:0] south2_q;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_strip
      localparam integer NEXT = (phi + 1) % NUM_PHI;
      localparam integer PREV = (phi + NUM_PHI - 1) % NUM_PHI;
      localparam integer PAD = TAU_STRIP_W - CAL_ET_W;
      wire [TAU_STRIP_W-1:0] north_prev = {{PAD{1'b0}},
          rows_i[ABOVE2*ROW_CAL_W+PREV*CTW_W+CTW_ET_LSB+:CAL_ET_W]};
      wire [TAU_STRIP_W-1:0] north_here = {{PAD{1'b0}},
          rows_i[ABOVE2*ROW_CAL_W+phi*CTW_W+CTW_ET_LSB+:CAL_ET_W]};
      wire [TAU_STRIP_W-1:0] north_next = {{PAD{1'b0}},
          rows_i[ABOVE2*ROW_CAL_W+NEXT*CTW_W+CTW_ET_LSB+:CAL_ET_W]};
      wire [TAU_STRIP_W-1:0] south_prev = {{PAD{1'b0}},
          rows_i[BELOW2*ROW_CAL_W+PREV*CTW_W+CTW_ET_LSB+:CAL_ET_W]};
      wire [TAU_STRIP_W-1:0] south_here = {{PAD{1'b0}},
          rows_i[BELOW2*ROW_CAL_W+phi*CTW_W+CTW_ET_LSB+:CAL_ET_W]};
      wire [TAU_STRIP_W-1:0] south_next = {{PAD{1'b0}},
          rows_i[BELOW2*ROW_CAL_W+NEXT*CTW_W+CTW_ET_LSB+:CAL_ET_W]};

      always @(posedge clk_i) begin
        north1_q[phi*TAU_STRIP_W+:TAU_STRIP_W] <= north_prev + north_here + north_next;
        south1_q[phi*TAU_STRIP_W+:TAU_STRIP_W] <= south_prev + south_here + south_next;
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    column3_2q <= column3_q;
    north2_q   <= north1_q;
    south2_q   <= south1_q;
    column3_o  <= column3_2q;
    north_o    <= north2_q;
    south_o    <= south2_q;
  end

endmodule
