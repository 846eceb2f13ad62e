module ram_sp_harness #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model_mem     [DEPTH];
  logic              model_written [DEPTH];
  logic              expect_valid;
  logic [ WIDTH-1:0] expect_data;
  int                cycle;
  int                reads_checked;

  amu_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (!rst),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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
  // The first DEPTH cycles write every address once, then the traffic is
  // random, with reads followed by idle cycles to check that rdata holds.
  always @(posedge clk) begin
    if (rst) begin
      en <= 1'b0;
      we <= 1'b0;
      addr <= '0;
      wdata <= '0;
      expect_valid <= 1'b0;
      expect_data <= '0;
      cycle <= 0;
      errors <= 0;
      reads_checked <= 0;
      done <= 1'b0;
      for (int index = 0; index < DEPTH; index++) begin
        model_written[index] <= 1'b0;
      end
    end else begin
      step();
    end
  end

  task automatic step();
    if (expect_valid && rdata !== expect_data) begin
      errors <= errors + 1;
      $error("%0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH, cycle, rdata, expect_data);
    end else if (expect_valid) begin
      reads_checked <= reads_checked + 1;
    end

    if (en && !we) begin
      expect_valid <= model_written[addr];
      expect_data  <= model_mem[addr];
    end else if (en && we) begin
      expect_valid <= 1'b0;
      model_mem[addr] <= wdata;
      model_written[addr] <= 1'b1;
    end

    cycle <= cycle + 1;
    if (cycle < DEPTH) begin
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= ADDR_W'(cycle);
      wdata <= random_data();
    end else if (cycle < cycles) begin
      en    <= ($urandom_range(3) != 0);
      we    <= ($urandom_range(2) == 0);
      addr  <= ADDR_W'($urandom_range(DEPTH - 1));
      wdata <= random_data();
    end else begin
      en   <= 1'b0;
      done <= 1'b1;
    end
  endtask

  final begin
    $display("%0dx%0d single port: %0d reads checked, %0d errors", DEPTH, WIDTH, reads_checked,
             errors);
  end

endmodule
