// Centre-row condition of the seed rules over one row, with wrap.
module amu_seed_row #(
    parameter integer COLUMNS = 72,
    parameter integer REACH   = 2,
    parameter integer WIDTH   = 18
) (
    input  wire                     clk_i,
    input  wire [COLUMNS*WIDTH-1:0] values_i,    // column c at c*WIDTH
    output wire [      COLUMNS-1:0] centre_ok_o  // one cycle after the values
);

  localparam integer GROUP = 8;  // highest-T search group
  localparam integer GROUPS = (COLUMNS + GROUP - 1) / GROUP;

  genvar column;
  genvar k;
  genvar g;

  // PAIRS
  // Pair (c, c+k) is compared once and serves T and F of both columns.
  wire [COLUMNS*REACH-1:0] pair_gt;  // bit c*REACH+k-1: v(c) > v(c+k)
  wire [COLUMNS*REACH-1:0] pair_eq;  // bit c*REACH+k-1: v(c) == v(c+k)

  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_pair
      for (k = 1; k <= REACH; k = k + 1) begin : g_k
        localparam integer NEXT = (column + k) % COLUMNS;
        wire [WIDTH-1:0] here = values_i[column*WIDTH+:WIDTH];
        wire [WIDTH-1:0] there = values_i[NEXT*WIDTH+:WIDTH];
        assign pair_gt[column*REACH+k-1] = here > there;
        assign pair_eq[column*REACH+k-1] = here == there;
      end
    end
  endgenerate

  // STAGE 1: T AND F
  wire [COLUMNS-1:0] row_top;  // T
  wire [COLUMNS-1:0] row_tie;  // F

  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_top
      wire [REACH-1:0] not_below_next;
      wire [REACH-1:0] not_below_prev;
      for (k = 1; k <= REACH; k = k + 1) begin : g_k
        localparam integer PREV = (column + COLUMNS - k) % COLUMNS;
        assign not_below_next[k-1] = pair_gt[column*REACH+k-1] | pair_eq[column*REACH+k-1];
        assign not_below_prev[k-1] = ~pair_gt[PREV*REACH+k-1];
      end
      assign row_top[column] = &not_below_next & &not_below_prev;
      assign row_tie[column] = |pair_eq[column*REACH+:REACH];
    end
  endgenerate

  reg [COLUMNS-1:0] top1_q;
  reg [COLUMNS-1:0] tie1_q;

  always @(posedge clk_i) begin
    top1_q <= row_top;
    tie1_q <= row_tie;
  end

  // STAGE 2: CENTRE-ROW CONDITION
  // When no column of the row has T without F, the condition goes to the
  // highest column with T, so a plateau round the whole ring still gives one.
  wire [COLUMNS-1:0] clear_top = top1_q & ~tie1_q;
  wire               any_clear_top = |clear_top;
  wire [ GROUPS-1:0] group_top_any;
  wire [ GROUPS-1:0] group_highest;
  wire [COLUMNS-1:0] highest_top;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam integer GROUP_LAST = (g == GROUPS - 1) ? COLUMNS - 1 : g * GROUP + GROUP - 1;
      assign group_top_any[g] = |top1_q[GROUP_LAST:g*GROUP];
      if (g == GROUPS - 1) begin : g_last
        assign group_highest[g] = group_top_any[g];
      end else begin : g_inner
        assign group_highest[g] = group_top_any[g] & ~|group_top_any[GROUPS-1:g+1];
      end
    end

    for (column = 0; column < COLUMNS; column = column + 1) begin : g_highest
      localparam integer GROUP_END = (column / GROUP == GROUPS - 1) ? COLUMNS - 1
          : (column / GROUP) * GROUP + GROUP - 1;
      if (column == GROUP_END) begin : g_end
        assign highest_top[column] = top1_q[column] & group_highest[column/GROUP];
      end else begin : g_inside
        assign highest_top[column] = top1_q[column] & ~|top1_q[GROUP_END:column+1]
            & group_highest[column/GROUP];
      end
    end
  endgenerate

  assign centre_ok_o = clear_top | (highest_top & {COLUMNS{~any_clear_top}});

endmodule
