// Tau local maxima of a row and their compaction into one slot per column triple.
module amu_eg_tau (
    clk_i,
    rows_i,
    row_valid_i,
    had_i,
    cluster_i,
    iso_i,
    column3_i,
    north_i,
    south_i,
    slot_o
);

  `include "amu_defs.vh"

  localparam integer ROWS = 2 * TAU_REACH + 1;  // rows eta-2 to eta+2
  localparam integer CENTRE = TAU_REACH;
  localparam integer TRIPLE = 3;

  input wire clk_i;
  input wire [ROWS*ROW_CAL_W-1:0] rows_i;  // row r is eta-2+r, full tower words
  input wire row_valid_i;  // the row's valid, three cycles after the rows
  input wire [NUM_PHI*TWR_HAD_W-1:0] had_i;  // centre row, three cycles after the rows
  input wire [NUM_PHI*EG_CLUSTER_W-1:0] cluster_i;  // from here on, three cycles after the rows
  input wire [NUM_PHI*EG_ISO_SUM_W-1:0] iso_i;
  input wire [NUM_PHI*TAU_STRIP_W-1:0] column3_i;  // rows eta-1 to eta+1
  input wire [NUM_PHI*TAU_STRIP_W-1:0] north_i;  // row eta+2, columns phi-1 to phi+1
  input wire [NUM_PHI*TAU_STRIP_W-1:0] south_i;  // row eta-2, columns phi-1 to phi+1
  output reg [TAU_SLOTS*TAU_SLOT_W-1:0] slot_o;  // four cycles after the rows

  function [CAL_ET_W-1:0] et_max;
    input [CAL_ET_W-1:0] a;
    input [CAL_ET_W-1:0] b;
    begin
      et_max = (a > b) ? a : b;
    end
  endfunction

  function [CAL_ET_W-1:0] tower;
    input [ROWS*ROW_CAL_W-1:0] rows;
    input integer row;
    input integer phi;
    begin
      tower = rows[row*ROW_CAL_W+phi*CTW_W+CTW_ET_LSB+:CAL_ET_W];
    end
  endfunction

  genvar phi;
  genvar slot;

  // STAGE 1: VERTICAL MAXIMA
  wire [NUM_PHI-1:0] centre_sat;
  wire [NUM_PHI*CAL_ET_W-1:0] centre_et;
  wire [NUM_PHI*CAL_ET_W-1:0] upper_max;  // rows eta+1 and eta+2
  wire [NUM_PHI*CAL_ET_W-1:0] lower_max;  // rows eta-1 and eta-2

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage1
      assign centre_et[phi*CAL_ET_W+:CAL_ET_W] = tower(rows_i, CENTRE, phi);
      assign centre_sat[phi] = rows_i[CENTRE*ROW_CAL_W+phi*CTW_W+CTW_SAT_BIT];
      assign upper_max[phi*CAL_ET_W+:CAL_ET_W] = et_max(
          tower(rows_i, CENTRE + 1, phi), tower(rows_i, CENTRE + 2, phi)
      );
      assign lower_max[phi*CAL_ET_W+:CAL_ET_W] = et_max(
          tower(rows_i, CENTRE - 1, phi), tower(rows_i, CENTRE - 2, phi)
      );
    end
  endgenerate

  reg [NUM_PHI-1:0] sat1_q;
  reg [NUM_PHI*CAL_ET_W-1:0] centre1_q;
  reg [NUM_PHI*CAL_ET_W-1:0] upper1_q;
  reg [NUM_PHI*CAL_ET_W-1:0] lower1_q;

  always @(posedge clk_i) begin
    sat1_q    <= centre_sat;
    centre1_q <= centre_et;
    upper1_q  <= upper_max;
    lower1_q  <= lower_max;
  end

  // STAGES 1 AND 2: CENTRE-ROW CONDITION
  wire [NUM_PHI-1:0] centre_ok;

  amu_seed_row #(
      .COLUMNS(NUM_PHI),
      .REACH  (TAU_REACH),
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
  reg [NUM_PHI-1:0] sat2_q;
  reg [NUM_PHI*CAL_ET_W-1:0] centre2_q;
  reg [NUM_PHI*CAL_ET_W-1:0] upper2_q;
  reg [NUM_PHI*CAL_ET_W-1:0] lower2_q;

  always @(posedge clk_i) begin
    ok2_q     <= centre_ok;
    sat2_q    <= sat1_q;
    centre2_q <= centre1_q;
    upper2_q  <= upper_max3;
    lower2_q  <= lower_max3;
  end

  // STAGE 3: FIVE-COLUMN TEST
  // The centre is compared with the three-column maxima of phi-1 and phi+1,
  // which together cover columns phi-2 to phi+2.
  wire [NUM_PHI-1:0] local_max;
  reg [NUM_PHI*TAU_SLOT_SEED_W-1:0] seed_et3_q;
  reg [NUM_PHI-1:0] sat3_q;
  reg [NUM_PHI-1:0] local_max3_q;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage3
      localparam integer NEXT = (phi + 1) % NUM_PHI;
      localparam integer PREV = (phi + NUM_PHI - 1) % NUM_PHI;
      wire [CAL_ET_W-1:0] e = centre2_q[phi*CAL_ET_W+:CAL_ET_W];
      wire beats_upper = (e > upper2_q[PREV*CAL_ET_W+:CAL_ET_W])
          & (e > upper2_q[NEXT*CAL_ET_W+:CAL_ET_W]);
      wire holds_lower = (e >= lower2_q[PREV*CAL_ET_W+:CAL_ET_W])
          & (e >= lower2_q[NEXT*CAL_ET_W+:CAL_ET_W]);
      assign local_max[phi] = ok2_q[phi] & beats_upper & holds_lower;

      always @(posedge clk_i) begin
        seed_et3_q[phi*TAU_SLOT_SEED_W+:TAU_SLOT_SEED_W] <= e[CAL_ET_W-1:CAL_FRAC_W];
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    local_max3_q <= local_max;
    sat3_q       <= sat2_q;
  end

  // STAGE 4: COMPACTION
  // A triple never holds two local maxima, so the fields of its columns are
  // merged with AND-OR and no priority is needed.
  wire [NUM_PHI*TAU_SLOT_W-1:0] fields;  // masked by the local maximum

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_fields
      localparam integer EAST = (phi + TAU_REACH) % NUM_PHI;
      localparam integer WEST = (phi + NUM_PHI - TAU_REACH) % NUM_PHI;
      localparam integer COLUMN_INT = phi % TRIPLE;
      localparam [TAU_SLOT_COL_W-1:0] COLUMN = COLUMN_INT[TAU_SLOT_COL_W-1:0];
      wire [TAU_STRIPS*TAU_STRIP_W-1:0] strips = {
        column3_i[WEST*TAU_STRIP_W+:TAU_STRIP_W],
        column3_i[EAST*TAU_STRIP_W+:TAU_STRIP_W],
        south_i[phi*TAU_STRIP_W+:TAU_STRIP_W],
        north_i[phi*TAU_STRIP_W+:TAU_STRIP_W]
      };
      wire [TAU_SLOT_W-1:0] word = {  // TAU_SLOT_* fields, top first
        strips,
        iso_i[phi*EG_ISO_SUM_W+:EG_ISO_SUM_W],
        cluster_i[phi*EG_CLUSTER_W+:EG_CLUSTER_W],
        had_i[phi*TWR_HAD_W+:TWR_HAD_W],
        sat3_q[phi],
        seed_et3_q[phi*TAU_SLOT_SEED_W+:TAU_SLOT_SEED_W],
        COLUMN,
        1'b1
      };
      assign fields[phi*TAU_SLOT_W+:TAU_SLOT_W] =
          word & {TAU_SLOT_W{row_valid_i & local_max3_q[phi]}};
    end

    for (slot = 0; slot < TAU_SLOTS; slot = slot + 1) begin : g_slot
      localparam integer FIRST = TRIPLE * slot;
      localparam integer COLUMNS = (NUM_PHI - FIRST < TRIPLE) ? NUM_PHI - FIRST : TRIPLE;
      wire [COLUMNS*TAU_SLOT_W-1:0] triple = fields[FIRST*TAU_SLOT_W+:COLUMNS*TAU_SLOT_W];
      wire [TAU_SLOT_W-1:0] merged;

      if (COLUMNS == 1) begin : g_one
        assign merged = triple;
      end else if (COLUMNS == 2) begin : g_two
        assign merged = triple[0+:TAU_SLOT_W] | triple[TAU_SLOT_W+:TAU_SLOT_W];
      end else begin : g_three
        assign merged = triple[0+:TAU_SLOT_W] | triple[TAU_SLOT_W+:TAU_SLOT_W]
            | triple[2*TAU_SLOT_W+:TAU_SLOT_W];
      end

      always @(posedge clk_i) begin
        slot_o[slot*TAU_SLOT_W+:TAU_SLOT_W] <= merged;
      end
    end
  endgenerate

endmodule
