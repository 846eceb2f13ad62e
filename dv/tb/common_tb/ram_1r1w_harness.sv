module ram_1r1w_harness #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int EXPECT_MACRO = -1
) (
    input  logic clk,
    input  logic rst,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CHUNKS = (WIDTH + 31) / 32;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model_mem        [DEPTH];
  logic              model_written    [DEPTH];
  logic              expect_valid;
  logic [ WIDTH-1:0] expect_data;
  logic [ADDR_W-1:0] last_waddr;
  int                cycle;
  int                reads_checked;
  int                same_cycle_reads;

  amu_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (!rst),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [CHUNKS*32-1:0] value;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      value[chunk*32+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  initial begin
    if (EXPECT_MACRO >= 0 && u_dut.MACRO_INDEX != EXPECT_MACRO) begin
      $error("%0dx%0d maps to macro %0d, expected %0d", DEPTH, WIDTH, u_dut.MACRO_INDEX,
             EXPECT_MACRO);
    end
    if ((EXPECT_MACRO < 0) != (DEPTH * WIDTH <= 4096)) begin
      $error("%0dx%0d flop or macro mapping is not the expected one", DEPTH, WIDTH);
    end
  end

  // STIMULUS AND MODEL
  // rdata is checked only in the cycle after a read. A read of the address
  // written in the same cycle expects the old word.
  always @(posedge clk) begin
    if (rst) begin
      we <= 1'b0;
      waddr <= '0;
      wdata <= '0;
      re <= 1'b0;
      raddr <= '0;
      last_waddr <= '0;
      expect_valid <= 1'b0;
      expect_data <= '0;
      cycle <= 0;
      errors <= 0;
      reads_checked <= 0;
      same_cycle_reads <= 0;
      done <= 1'b0;
      for (int index = 0; index < DEPTH; index++) begin
        model_written[index] <= 1'b0;
      end
    end else begin
      step();
    end
  end

  task automatic step();
    logic [ADDR_W-1:0] next_waddr;
    int                pick;

    if (expect_valid && rdata !== expect_data) begin
      errors <= errors + 1;
      $error("%0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH, cycle, rdata, expect_data);
    end else if (expect_valid) begin
      reads_checked <= reads_checked + 1;
    end

    expect_valid <= re && model_written[raddr];
    expect_data  <= model_mem[raddr];
    if (re && we && raddr == waddr) begin
      same_cycle_reads <= same_cycle_reads + 1;
    end
    if (we) begin
      model_mem[waddr] <= wdata;
      model_written[waddr] <= 1'b1;
      last_waddr <= waddr;
    end

    cycle <= cycle + 1;
    next_waddr = ADDR_W'($urandom_range(DEPTH - 1));
    pick = $urandom_range(9);
    if (cycle < DEPTH) begin
      we    <= 1'b1;
      waddr <= ADDR_W'(cycle);
      wdata <= random_data();
      re    <= 1'b0;
    end else if (cycle < cycles) begin
      we    <= ($urandom_range(1) == 0);
      waddr <= next_waddr;
      wdata <= random_data();
      re    <= ($urandom_range(4) != 0);
      if (pick < 3) begin
        raddr <= next_waddr;
      end else if (pick < 5) begin
        raddr <= we ? waddr : last_waddr;
      end else begin
        raddr <= ADDR_W'($urandom_range(DEPTH - 1));
      end
    end else begin
      we   <= 1'b0;
      re   <= 1'b0;
      done <= 1'b1;
    end
  endtask

  final begin
    $display("%0dx%0d one read one write: %0d reads checked (%0d beside a write), %0d errors",
             DEPTH, WIDTH, reads_checked, same_cycle_reads, errors);
  end

endmodule
