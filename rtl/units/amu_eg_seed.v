// e/gamma seed rule with a reach of one for every centre of a row.
module amu_eg_seed (
    clk_i,
    above_et_i,
    centre_et_i,
    below_et_i,
    seed_thr_i,
    seed_o
);

  `include "amu_defs.vh"

  localparam integer GROUP = 8;  // highest-T search group
  localparam integer GROUPS = NUM_PHI / GROUP;
  localparam integer THR_LSB = CAL_FRAC_W;

  input wire clk_i;
  input wire [ROW_ET_W-1:0] above_et_i;  // row eta+1
  input wire [ROW_ET_W-1:0] centre_et_i;
  input wire [ROW_ET_W-1:0] below_et_i;  // row eta-1
  input wire [EG_SEED_THR_W-1:0] seed_thr_i;  // threshold of the row's bank
  output reg [NUM_PHI-1:0] seed_o;  // three cycles after the rows

  genvar phi;
  genvar g;

  // STAGE 1: NEIGHBOUR COMPARES
  wire [NUM_PHI-1:0] next_gt;  // e(phi) > e(phi+1)
  wire [NUM_PHI-1:0] next_eq;  // e(phi) == e(phi+1)
  wire [NUM_PHI-1:0] rows_ok;  // beats row eta+1, holds row eta-1, meets the threshold

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_stage1
      localparam integer NEXT = (phi + 1) % NUM_PHI;
      localparam integer PREV = (phi + NUM_PHI - 1) % NUM_PHI;
      wire [CAL_ET_W-1:0] e = centre_et_i[phi*CAL_ET_W+:CAL_ET_W];
      wire [CAL_ET_W-1:0] e_next = centre_et_i[NEXT*CAL_ET_W+:CAL_ET_W];
      wire beats_above = (e > above_et_i[PREV*CAL_ET_W+:CAL_ET_W])
          & (e > above_et_i[phi*CAL_ET_W+:CAL_ET_W]) & (e > above_et_i[NEXT*CAL_ET_W+:CAL_ET_W]);
      wire holds_below = (e >= below_et_i[PREV*CAL_ET_W+:CAL_ET_W])
          & (e >= below_et_i[phi*CAL_ET_W+:CAL_ET_W]) & (e >= below_et_i[NEXT*CAL_ET_W+:CAL_ET_W]);
      wire above_thr = e[CAL_ET_W-1:THR_LSB] >= seed_thr_i;

      assign next_gt[phi] = e > e_next;
      assign next_eq[phi] = e == e_next;
      assign rows_ok[phi] = beats_above & holds_below & above_thr;
    end
  endgenerate

  reg [NUM_PHI-1:0] next_gt1_q;
  reg [NUM_PHI-1:0] next_eq1_q;
  reg [NUM_PHI-1:0] rows_ok1_q;

  always @(posedge clk_i) begin
    next_gt1_q <= next_gt;
    next_eq1_q <= next_eq;
    rows_ok1_q <= rows_ok;
  end

  // STAGE 2: T AND F
  wire [NUM_PHI-1:0] row_top;  // T
  // e(phi-1) > e(phi)
  wire [NUM_PHI-1:0] prev_gt = {next_gt1_q[NUM_PHI-2:0], next_gt1_q[NUM_PHI-1]};

  assign row_top = ~prev_gt & (next_gt1_q | next_eq1_q);

  reg [NUM_PHI-1:0] top2_q;
  reg [NUM_PHI-1:0] clear_top2_q;  // T and not F
  reg [NUM_PHI-1:0] rows_ok2_q;

  always @(posedge clk_i) begin
    top2_q       <= row_top;
    clear_top2_q <= row_top & ~next_eq1_q;
    rows_ok2_q   <= rows_ok1_q;
  end

  // STAGE 3: CENTRE-ROW CONDITION
  // Without any T and not F in the row, the whole row is one plateau, and
  // its seed goes to the highest phi with T.
  wire               any_clear_top = |clear_top2_q;
  wire [ GROUPS-1:0] group_top_any;
  wire [ GROUPS-1:0] group_highest;
  wire [NUM_PHI-1:0] highest_top;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign group_top_any[g] = |top2_q[g*GROUP+:GROUP];
      if (g == GROUPS - 1) begin : g_last
        assign group_highest[g] = group_top_any[g];
      end else begin : g_inner
        assign group_highest[g] = group_top_any[g] & ~|group_top_any[GROUPS-1:g+1];
      end
    end

    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_highest
      localparam integer GROUP_END = (phi / GROUP) * GROUP + GROUP - 1;
      if (phi == GROUP_END) begin : g_end
        assign highest_top[phi] = top2_q[phi] & group_highest[phi/GROUP];
      end else begin : g_inside
        assign highest_top[phi] = top2_q[phi] & ~|top2_q[GROUP_END:phi+1]
            & group_highest[phi/GROUP];
      end
    end
  endgenerate

  wire [NUM_PHI-1:0] centre_ok = clear_top2_q | (highest_top & {NUM_PHI{~any_clear_top}});

  always @(posedge clk_i) begin
    seed_o <= centre_ok & rows_ok2_q;
  end

endmodule
