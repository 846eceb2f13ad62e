module tb_ram;

  localparam int SP_CONFIGS = 9;
  localparam int TWO_PORT_CONFIGS = 6;
  localparam int DEFAULT_CYCLES = 20000;
  localparam int WATCHDOG_MARGIN = 10000;

  logic                        clk;
  logic                        rst = 1'b1;
  int                          cycles;
  int                          watchdog;
  logic [      SP_CONFIGS-1:0] sp_done;
  int                          sp_errors      [      SP_CONFIGS];
  logic [TWO_PORT_CONFIGS-1:0] two_port_done;
  int                          two_port_errors[TWO_PORT_CONFIGS];

  // SINGLE PORT
  // Shapes cover both flop sizes around the limit and every macro of the
  // choice rule: 0 128x64, 1 256x32, 2 64x256, 3 256x256, 4 2048x39.
  ram_sp_harness #(
      .DEPTH(128),
      .WIDTH(32),
      .EXPECT_MACRO(-1)
  ) u_sp_0 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[0]),
      .errors(sp_errors[0])
  );
  ram_sp_harness #(
      .DEPTH(100),
      .WIDTH(40),
      .EXPECT_MACRO(-1)
  ) u_sp_1 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[1]),
      .errors(sp_errors[1])
  );
  ram_sp_harness #(
      .DEPTH(128),
      .WIDTH(320),
      .EXPECT_MACRO(0)
  ) u_sp_2 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[2]),
      .errors(sp_errors[2])
  );
  ram_sp_harness #(
      .DEPTH(64),
      .WIDTH(512),
      .EXPECT_MACRO(2)
  ) u_sp_3 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[3]),
      .errors(sp_errors[3])
  );
  ram_sp_harness #(
      .DEPTH(600),
      .WIDTH(36),
      .EXPECT_MACRO(0)
  ) u_sp_4 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[4]),
      .errors(sp_errors[4])
  );
  ram_sp_harness #(
      .DEPTH(512),
      .WIDTH(256),
      .EXPECT_MACRO(3)
  ) u_sp_5 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[5]),
      .errors(sp_errors[5])
  );
  ram_sp_harness #(
      .DEPTH(256),
      .WIDTH(20),
      .EXPECT_MACRO(1)
  ) u_sp_6 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[6]),
      .errors(sp_errors[6])
  );
  ram_sp_harness #(
      .DEPTH(4096),
      .WIDTH(39),
      .EXPECT_MACRO(4)
  ) u_sp_7 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[7]),
      .errors(sp_errors[7])
  );
  ram_sp_harness #(
      .DEPTH(40),
      .WIDTH(110),
      .EXPECT_MACRO(0)
  ) u_sp_8 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(sp_done[8]),
      .errors(sp_errors[8])
  );

  // ONE READ ONE WRITE
  // Macro indexes: 0 32x46, 1 64x64, 2 128x64.
  ram_1r1w_harness #(
      .DEPTH(64),
      .WIDTH(32),
      .EXPECT_MACRO(-1)
  ) u_two_port_0 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(two_port_done[0]),
      .errors(two_port_errors[0])
  );
  ram_1r1w_harness #(
      .DEPTH(64),
      .WIDTH(64),
      .EXPECT_MACRO(-1)
  ) u_two_port_1 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(two_port_done[1]),
      .errors(two_port_errors[1])
  );
  ram_1r1w_harness #(
      .DEPTH(100),
      .WIDTH(70),
      .EXPECT_MACRO(2)
  ) u_two_port_2 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(two_port_done[2]),
      .errors(two_port_errors[2])
  );
  ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(200),
      .EXPECT_MACRO(0)
  ) u_two_port_3 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(two_port_done[3]),
      .errors(two_port_errors[3])
  );
  ram_1r1w_harness #(
      .DEPTH(200),
      .WIDTH(64),
      .EXPECT_MACRO(2)
  ) u_two_port_4 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(two_port_done[4]),
      .errors(two_port_errors[4])
  );
  ram_1r1w_harness #(
      .DEPTH(64),
      .WIDTH(100),
      .EXPECT_MACRO(1)
  ) u_two_port_5 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(two_port_done[5]),
      .errors(two_port_errors[5])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    repeat (2) @(posedge clk);
    rst <= 1'b0;
  end

  // WATCHDOG AND VERDICT
  always @(posedge clk) begin
    int total;
    if (rst) begin
      watchdog <= 0;
    end else begin
      watchdog <= watchdog + 1;
      if (&sp_done && &two_port_done) begin
        total = 0;
        for (int index = 0; index < SP_CONFIGS; index++) total += sp_errors[index];
        for (int index = 0; index < TWO_PORT_CONFIGS; index++) total += two_port_errors[index];
        if (total == 0) begin
          $display("TEST PASSED");
        end else begin
          $display("TEST FAILED: %0d errors", total);
        end
        $finish;
      end else if (watchdog > cycles + WATCHDOG_MARGIN) begin
        $error("watchdog: %0d cycles without completion", watchdog);
        $finish;
      end
    end
  end

endmodule
