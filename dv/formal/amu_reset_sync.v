// Formal model of amu_reset_sync whose first stage may resolve either way at the release.
module amu_reset_sync (
    input  wire clk_i,
    input  wire rst_ni,
    output wire rst_no
);

  localparam integer STAGES = 2;

  reg  [STAGES-1:0] release_q;

  // The value a first stage released near an edge settles to. The wire is
  // left undriven here and cut free in the sby script.
  wire              resolved;

  // STEP HISTORY
  wire              started;
  wire              clk_last;
  wire              held_last;
  wire              held;

  amu_dbg_access_step u_started (
      .d_i(1'b1),
      .q_o(started)
  );

  amu_dbg_access_step u_clk_last (
      .d_i(clk_i),
      .q_o(clk_last)
  );

  amu_dbg_access_step u_held_last (
      .d_i(held),
      .q_o(held_last)
  );

  // The reset was asserted in some step since the last rising edge, that
  // edge's own step included.
  wire              clk_rise = started & clk_i & ~clk_last;

  assign held = (~clk_rise & held_last) | ~rst_ni;

  // CHAIN
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= {STAGES{1'b0}};
    end else begin
      release_q <= {release_q[STAGES-2:0], ~held | resolved};
    end
  end

  assign rst_no = release_q[STAGES-1];

endmodule
