// Proof harness of amu_ecc_ram_sp: user reads against a reference memory under stored-bit flips

module amu_ecc_scrub_formal #(
    parameter int RAMS   = 2,
    parameter int DEPTH  = 2,
    parameter int DATA_W = 8,
    parameter bit DATA   = 1'b0  // the read data property, else the port properties
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [       RAMS-1:0] en_i,
    input logic [       RAMS-1:0] we_i,
    input logic [RAMS*$clog2(DEPTH)-1:0] addr_i,
    input logic [RAMS*DATA_W-1:0] wdata_i,
    input logic                   scrub_start_i,
    input logic                   scrub_en_i,
    input logic [           15:0] scrub_period_i
);

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam int WORD_W = ecc_word_w(DATA_W);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int RAM_W = (RAMS > 1) ? $clog2(RAMS) : 1;
  localparam int REF_DATA_W = DATA_W;
  localparam int REF_CHECK_W = ecc_granule_check_w(DATA_W) - 1;
  localparam int REF_WORD_W = WORD_W;

  `include "amu_ecc_ref.svh"

  // DESIGN
  logic [RAMS*ADDR_W-1:0] addr;
  logic [RAMS*WORD_W-1:0] rdata;
  logic                   scrub_corrected;
  logic                   scrub_uncorrectable;
  logic [      RAM_W-1:0] scrub_ram;
  logic [     ADDR_W-1:0] scrub_addr;
  logic                   writeback;

  assign addr = addr_i;

  amu_ecc_ram_sp #(
      .RAMS  (RAMS),
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .en_i                 (en_i),
      .we_i                 (we_i),
      .addr_i               (addr),
      .wdata_i              (wdata_i),
      .rdata_o              (rdata),
      .scrub_start_i        (scrub_start_i),
      .scrub_en_i           (scrub_en_i),
      .scrub_period_i       (scrub_period_i),
      .scrub_corrected_o    (scrub_corrected),
      .scrub_uncorrectable_o(scrub_uncorrectable),
      .scrub_ram_o          (scrub_ram),
      .scrub_addr_o         (scrub_addr),
      .writeback_o          (writeback)
  );

  // ENVIRONMENT
  // The core reset is low in the first cycle and free after it, and the users
  // are quiet while it is low.
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
    if (!rst_ni) assume (en_i == '0);
    for (int ram = 0; ram < RAMS; ram++) begin
      assume (32'(addr[ram*ADDR_W+:ADDR_W]) < DEPTH);
    end
  end

  // REFERENCE MEMORY
  // Codewords of the last user writes, encoded by the reference
  logic [RAMS*DEPTH*WORD_W-1:0] ref_code;
  logic [        RAMS*DEPTH-1:0] ref_valid = '0;
  logic [              RAMS-1:0] expect_valid = '0;
  logic [       RAMS*WORD_W-1:0] expect_code;
  logic [       RAMS*WORD_W-1:0] write_code;
  logic [            RAMS-1:0] read_seen = '0;
  logic [      RAMS*WORD_W-1:0] rdata_prev;
  logic [            RAMS-1:0] hold_due = '0;

  always_comb begin
    for (int ram = 0; ram < RAMS; ram++) begin
      write_code[ram*WORD_W+:WORD_W] = reference_encode(wdata_i[ram*DATA_W+:DATA_W]);
    end
  end

  always @(posedge clk_i) begin
    for (int ram = 0; ram < RAMS; ram++) begin
      if (rst_ni && en_i[ram] && we_i[ram]) begin
        ref_code[(ram*DEPTH+addr[ram*ADDR_W+:ADDR_W])*WORD_W+:WORD_W] <= write_code[ram*WORD_W+:WORD_W];
        ref_valid[ram*DEPTH+addr[ram*ADDR_W+:ADDR_W]] <= 1'b1;
      end
      expect_valid[ram] <= rst_ni && en_i[ram] && !we_i[ram]
          && ref_valid[ram*DEPTH+addr[ram*ADDR_W+:ADDR_W]];
      expect_code[ram*WORD_W+:WORD_W] <= ref_code[(ram*DEPTH+addr[ram*ADDR_W+:ADDR_W])*WORD_W+:WORD_W];
      if (!rst_ni) read_seen[ram] <= 1'b0;
      else if (en_i[ram] && !we_i[ram]) read_seen[ram] <= 1'b1;
      hold_due[ram] <= rst_ni && read_seen[ram] && !(en_i[ram] && !we_i[ram]);
    end
    rdata_prev <= rdata;
  end

  function automatic logic within_one_bit(logic [WORD_W-1:0] left, logic [WORD_W-1:0] right);
    logic [WORD_W-1:0] difference;
    difference = left ^ right;
    return (difference & (difference - 1'b1)) == '0;
  endfunction

  // PROPERTIES
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_check
    wire en_inner = u_dut.g_ram[ram].u_ram.en_i;
    wire we_inner = u_dut.g_ram[ram].u_ram.we_i;
    wire [ADDR_W-1:0] addr_inner = u_dut.g_ram[ram].u_ram.addr_i;
    wire [WORD_W-1:0] wdata_inner = u_dut.g_ram[ram].u_ram.wdata_i;

    always_comb begin
      if (DATA && rst_ni && expect_valid[ram]) begin
        p_read_last_write :
        assert (within_one_bit(rdata[ram*WORD_W+:WORD_W], expect_code[ram*WORD_W+:WORD_W]));
      end
      if (!DATA && rst_ni && hold_due[ram]) begin
        p_read_hold : assert (rdata[ram*WORD_W+:WORD_W] == rdata_prev[ram*WORD_W+:WORD_W]);
      end
      if (!DATA && rst_ni && en_i[ram]) begin
        p_scrub_free :
        assert (en_inner && we_inner == we_i[ram] && addr_inner == addr[ram*ADDR_W+:ADDR_W]
                && (!we_i[ram]
                    || wdata_inner == write_code[ram*WORD_W+:WORD_W]));
      end
    end
  end

endmodule
