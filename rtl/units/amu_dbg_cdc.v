// Synchronizers between the TCK and core domains of the debug access path.
module amu_dbg_cdc (
    clk_i,
    rst_ni,
    tck_i,
    tck_rst_ni,
    dbg_disable_i,
    tck_req_i,
    core_ack_i,
    core_up_i,
    core_req_o,
    core_tck_up_o,
    core_disable_o,
    core_up_seen_o,
    tck_ack_o,
    tck_core_up_o,
    tck_disable_o
);

  localparam integer STAGES = 2;

  input wire clk_i;
  input wire rst_ni;
  input wire tck_i;
  input wire tck_rst_ni;
  input wire dbg_disable_i;
  input wire tck_req_i;
  input wire core_ack_i;
  input wire core_up_i;
  output wire core_req_o;
  output wire core_tck_up_o;
  output wire core_disable_o;
  output wire core_up_seen_o;
  output wire tck_ack_o;
  output wire tck_core_up_o;
  output wire tck_disable_o;

  wire tck_core_up_sync;
  reg  tck_core_up_q;

  // INTO THE CORE DOMAIN
  amu_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_core_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tck_req_i),
      .q_o   (core_req_o)
  );

  amu_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_core_tck_up_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tck_rst_ni),
      .q_o   (core_tck_up_o)
  );

  amu_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_core_disable_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (dbg_disable_i),
      .q_o   (core_disable_o)
  );

  // The TCK domain's view of the core side's up level comes back high
  // after a core reset, so that the core side does not take the view of
  // the time before the reset for an answer to its low level.
  amu_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_core_up_seen_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tck_core_up_sync),
      .q_o   (core_up_seen_o)
  );

  // INTO THE TCK DOMAIN
  // The answer resets high, so that after a TCK reset no request is raised
  // before the core side has shown its answer level low.
  amu_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_tck_ack_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_ni),
      .d_i   (core_ack_i),
      .q_o   (tck_ack_o)
  );

  amu_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_tck_core_up_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_ni),
      .d_i   (core_up_i),
      .q_o   (tck_core_up_sync)
  );

  // A core reset that meets the core side's up level on its way to TCK can
  // leave one TCK period of a stale high. The TCK side sees the core up
  // only after two rising edges of TCK with the level high, so it never
  // raises a request on that period.
  always @(posedge tck_i or negedge tck_rst_ni) begin
    if (!tck_rst_ni) begin
      tck_core_up_q <= 1'b0;
    end else begin
      tck_core_up_q <= tck_core_up_sync;
    end
  end

  assign tck_core_up_o = tck_core_up_sync & tck_core_up_q;

  amu_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_tck_disable_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_ni),
      .d_i   (dbg_disable_i),
      .q_o   (tck_disable_o)
  );

endmodule
