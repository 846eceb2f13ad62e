// Formal model of amu_sync whose first stage may resolve either way after its input moves.
module amu_sync #(
    parameter integer             WIDTH       = 1,
    parameter integer             STAGES      = 2,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk_i,
    input  wire             rst_ni,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o
);

  localparam integer CHAIN_W = STAGES * WIDTH;

  reg  [CHAIN_W-1:0] chain_q;

  // The value a metastable first stage settles to. The wire is left
  // undriven here and cut free in the sby script, one choice per bit, per
  // instance and per step.
  wire [  WIDTH-1:0] resolved;

  // STEP HISTORY
  wire               started;
  wire               clk_last;
  wire [  WIDTH-1:0] d_last;
  wire [  WIDTH-1:0] moved_last;
  wire [  WIDTH-1:0] moved;

  amu_dbg_access_step u_started (
      .d_i(1'b1),
      .q_o(started)
  );

  amu_dbg_access_step u_clk_last (
      .d_i(clk_i),
      .q_o(clk_last)
  );

  amu_dbg_access_step u_d_last[WIDTH-1:0] (
      .d_i(d_i),
      .q_o(d_last)
  );

  amu_dbg_access_step u_moved_last[WIDTH-1:0] (
      .d_i(moved),
      .q_o(moved_last)
  );

  // A bit has moved when it changed in any step since the last rising edge,
  // that edge's own step included, because the edge sampled the value of the
  // step before it.
  wire               clk_rise = started & clk_i & ~clk_last;

  assign moved = (clk_rise ? {WIDTH{1'b0}} : moved_last) | (started ? d_i ^ d_last : {WIDTH{1'b0}});

  // CHAIN
  wire [  WIDTH-1:0] first_d = (moved & resolved) | (~moved & d_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= {STAGES{RESET_VALUE}};
    end else begin
      chain_q <= {chain_q[CHAIN_W-WIDTH-1:0], first_d};
    end
  end

  assign q_o = chain_q[CHAIN_W-1-:WIDTH];

endmodule
