// Reset synchronizer, asserted asynchronously and released on clk_i.
module amu_reset_sync (
    input  wire clk_i,
    input  wire rst_ni,
    output wire rst_no
);

  localparam integer STAGES = 2;

  // The last flop drives asynchronous resets downstream, as intended.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] release_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= {STAGES{1'b0}};
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = release_q[STAGES-1];

endmodule
