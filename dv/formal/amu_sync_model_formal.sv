// Formal check of the synchronizer model that the crossing proofs read

module amu_sync_model_formal (
    input wire clk_i,
    input wire rst_ni,
    input wire d_i
);

  localparam integer COUNT_W = 3;

  wire q;

  amu_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (q)
  );

  // STEP HISTORY
  // The levels of d_i are counted in rising edges. The current level, the
  // one before it (a pulse, when it was short) and the one before that.
  localparam integer HIST_W = 7 + 3 * COUNT_W;

  wire [HIST_W-1:0] hist_d;
  wire [HIST_W-1:0] hist_q;

  amu_dbg_access_step u_hist[HIST_W-1:0] (
      .d_i(hist_d),
      .q_o(hist_q)
  );

  wire               started = hist_q[0];
  wire               clk_last = hist_q[1];
  wire               d_last = hist_q[2];
  wire               q_last = hist_q[3];
  wire               shown_q = hist_q[4];  // q_o has shown the current level
  wire               pulse_shown_q = hist_q[5];  // q_o showed the level before while it lasted
  wire               late_q = hist_q[6];  // q_o has shown the level before since it ended
  wire [COUNT_W-1:0] edges_q = hist_q[7+:COUNT_W];
  wire [COUNT_W-1:0] pulse_q = hist_q[7+COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] prior_q = hist_q[7+2*COUNT_W+:COUNT_W];

  wire               clk_rise = started & clk_i & ~clk_last;
  wire               change = started & (d_i != d_last);
  reg  [COUNT_W-1:0] edges_d;
  reg  [COUNT_W-1:0] pulse_d;
  reg  [COUNT_W-1:0] prior_d;
  reg                shown_d;
  reg                pulse_shown_d;
  reg                late_d;

  // An edge in the step of a change counts for the level before it,
  // because it sampled the value of the step before.
  wire [COUNT_W-1:0] edges_now = edges_q + (clk_rise && edges_q != {COUNT_W{1'b1}});

  always @* begin
    edges_d       = edges_now;
    pulse_d       = pulse_q;
    prior_d       = prior_q;
    shown_d       = shown_q | (q == d_i);
    pulse_shown_d = pulse_shown_q;
    late_d        = late_q | (q != d_i);
    if (!rst_ni) begin
      edges_d = {COUNT_W{1'b0}};
      pulse_d = {COUNT_W{1'b0}};
      prior_d = {COUNT_W{1'b0}};
    end else if (change) begin
      edges_d       = {COUNT_W{1'b0}};
      pulse_d       = edges_now;
      prior_d       = pulse_q;
      shown_d       = q == d_i;
      pulse_shown_d = shown_q | (q == d_last);
      late_d        = q != d_i;
    end
  end

  assign hist_d = {prior_d, pulse_d, edges_d, late_d, pulse_shown_d, shown_d, q, d_i, clk_i, 1'b1};

  // ENVIRONMENT
  always @* begin
    if (!started) assume (!rst_ni && !clk_i);
  end

  // PROPERTIES
  // A level held over three edges is passed, a level held over two edges is
  // never lost, and a level held over three edges before a change is still
  // shown until the second edge after it. A shorter level may be seen or
  // missed.
  wire settled = edges_now >= 3 && prior_q >= 3;

  always @* begin
    if (started && rst_ni && !change) begin
      p_follow_within_three : assert (edges_now < 3 || q == d_i);
      if (edges_now < 2 && pulse_q >= 3) p_not_before_two : assert (q != d_i);
      if (settled && pulse_q >= 2) p_pulse_over_two_seen : assert (pulse_shown_q || late_q);
      c_follow_at_two : cover (clk_rise && edges_now == 2 && pulse_q >= 3 && q == d_i);
      c_follow_at_three : cover (clk_rise && edges_now == 3 && pulse_q >= 3 && q == d_i && q_last != d_i);
      c_pulse_without_edge_seen : cover (settled && pulse_q == 0 && late_q);
      c_pulse_over_edge_missed : cover (settled && pulse_q == 1 && !pulse_shown_q && !late_q);
      c_pulse_over_edge_seen_late : cover (settled && pulse_q == 1 && !pulse_shown_q && late_q);
    end
  end

endmodule
