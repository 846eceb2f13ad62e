// One bit held for one step of the formal global clock.
module amu_dbg_access_step (
    input  wire d_i,
    output reg  q_o
);

  initial q_o = 1'b0;

  always @($global_clock) begin
    q_o <= d_i;
  end

endmodule
