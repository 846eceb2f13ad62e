// Multi-flop synchronizer for signals from another clock domain.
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

  reg [CHAIN_W-1:0] chain_q;

  // Each bit is synchronized on its own, so a multi-bit d_i must be
  // Gray coded or held stable across the transfer by the sender.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= {STAGES{RESET_VALUE}};
    end else begin
      chain_q <= {chain_q[CHAIN_W-WIDTH-1:0], d_i};
    end
  end

  assign q_o = chain_q[CHAIN_W-1-:WIDTH];

endmodule
