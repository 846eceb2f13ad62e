module tb_sync;

  localparam int WIDTH = 4;
  localparam int STAGES = 3;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'hA;
  localparam int STEPS = 2000;

  logic             clk;
  logic             rst_n = 1'b1;
  logic             rst_sync_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic [WIDTH-1:0] history    [STAGES];
  int               errors;

  amu_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  amu_sync #(
      .WIDTH      (WIDTH),
      .STAGES     (STAGES),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_sync_n),
      .d_i   (d),
      .q_o   (q)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic expect_value(input string what, input logic [WIDTH-1:0] actual,
                              input logic [WIDTH-1:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, expected);
    end
  endtask

  initial begin
    errors = 0;
    d = '0;

    // RESET ASSERTION AND RELEASE
    // The reset falls before the first clock edge. From a random start a
    // synchronizer output drawn low has no edge, so the stages behind it take
    // their reset value only at the first clock edge.
    #1 rst_n = 1'b0;
    #1 expect_value("reset before the first edge", WIDTH'(rst_sync_n), '0);
    if (!$test$plusargs("random_start"))
      expect_value("sync output in reset before the first edge", q, RESET_VALUE);
    @(posedge clk);
    #1 expect_value("reset after the first edge", WIDTH'(rst_sync_n), '0);
    expect_value("sync output in reset", q, RESET_VALUE);
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1 expect_value("one edge after release", WIDTH'(rst_sync_n), '0);
    @(posedge clk);
    #1 expect_value("two edges after release", WIDTH'(rst_sync_n), 1);

    // ASYNCHRONOUS ASSERTION MID-CYCLE
    #1 rst_n = 1'b0;
    #1 expect_value("assert between edges", WIDTH'(rst_sync_n), '0);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1 expect_value("second release", WIDTH'(rst_sync_n), 1);

    // DATA DELAY
    for (int index = 0; index < STAGES; index++) history[index] = RESET_VALUE;
    for (int step = 0; step < STEPS; step++) begin
      d = WIDTH'($urandom);
      @(posedge clk);
      for (int index = STAGES - 1; index > 0; index--) history[index] = history[index-1];
      history[0] = d;
      #1 expect_value("sync output", q, history[STAGES-1]);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
