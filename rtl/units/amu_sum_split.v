// Sum of weighed terms, formed below and above one bit and joined a cycle later.
module amu_sum_split #(
    parameter integer TERMS       = 4,
    parameter integer TERM_W      = 16,
    parameter integer SUM_W       = 32,
    parameter integer SPLIT       = 16,
    parameter integer DROP        = 0,   // low bits left out of sum_o
    parameter integer COLUMNS     = 2,   // terms a row
    parameter integer COLUMN_STEP = 8,   // weight between neighbouring terms of a row, in bits
    parameter integer ROW_STEP    = 8    // weight between rows, in bits
) (
    input  wire                    clk_i,
    input  wire [TERMS*TERM_W-1:0] terms_i,  // signed, term 0 lowest
    output wire [  SUM_W-DROP-1:0] sum_o
);

  localparam integer CARRY_W = $clog2(TERMS);  // carries of the low sum
  localparam integer LOW_SUM_W = SPLIT + CARRY_W;
  localparam integer HIGH_SUM_W = SUM_W - SPLIT;

  // LOW AND HIGH SUMS
  // Term t is shifted by (t % COLUMNS) * COLUMN_STEP + (t / COLUMNS) * ROW_STEP.
  // The sums below and above bit SPLIT are formed apart, so that no carry
  // chain runs the full width, and the low sum keeps its carries.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LOW_SUM_W-1:0] low_q;  // bits below DROP unused
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HIGH_SUM_W-1:0] high_q;
  reg [LOW_SUM_W-1:0] low;
  reg [HIGH_SUM_W-1:0] high;
  reg [SUM_W-1:0] term;
  integer index;

  always @(*) begin
    low  = {LOW_SUM_W{1'b0}};
    high = {HIGH_SUM_W{1'b0}};
    for (index = 0; index < TERMS; index = index + 1) begin
      term = {
        {(SUM_W - TERM_W) {terms_i[index*TERM_W+TERM_W-1]}}, terms_i[index*TERM_W+:TERM_W]
      } << (index % COLUMNS * COLUMN_STEP + index / COLUMNS * ROW_STEP);
      low = low + {{CARRY_W{1'b0}}, term[SPLIT-1:0]};
      high = high + term[SUM_W-1:SPLIT];
    end
  end

  always @(posedge clk_i) begin
    low_q  <= low;
    high_q <= high;
  end

  // CARRY JOIN
  wire [HIGH_SUM_W-1:0] carry = {{(HIGH_SUM_W - CARRY_W) {1'b0}}, low_q[LOW_SUM_W-1:SPLIT]};

  assign sum_o = {high_q + carry, low_q[SPLIT-1:DROP]};

endmodule
