// Cover points of the table code, seen at the reports that amu_cfg takes from the units

module amu_cover_ecc (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] corrected_i,  // group g in bit g
    input logic [3:0] writeback_i,
    input logic [3:0] uncorrectable_i,
    input logic       ecc_irq_i
);

  // Version 5.052 of Verilator stops with an internal error on a covergroup
  // of a bound module unless the module imports std itself.
  import std::*;

  localparam int CORRECTED = 0;
  localparam int WRITEBACK = 4;
  localparam int UNCORRECTABLE = 8;
  localparam int IRQ = 12;

  covergroup cg_ecc with function sample (int point);
    report: coverpoint point {
      bins corrected_cal = {CORRECTED + 0};
      bins corrected_jcal = {CORRECTED + 1};
      bins corrected_eg_iso = {CORRECTED + 2};
      bins corrected_tau_iso = {CORRECTED + 3};
      bins writeback_cal = {WRITEBACK + 0};
      bins writeback_jcal = {WRITEBACK + 1};
      bins writeback_eg_iso = {WRITEBACK + 2};
      bins writeback_tau_iso = {WRITEBACK + 3};
      bins uncorrectable_cal = {UNCORRECTABLE + 0};
      bins uncorrectable_jcal = {UNCORRECTABLE + 1};
      bins uncorrectable_eg_iso = {UNCORRECTABLE + 2};
      bins uncorrectable_tau_iso = {UNCORRECTABLE + 3};
      bins irq = {IRQ};
    }
  endgroup

  cg_ecc ecc_cov = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int group = 0; group < 4; group++) begin
        if (corrected_i[group]) ecc_cov.sample(CORRECTED + group);
        if (writeback_i[group]) ecc_cov.sample(WRITEBACK + group);
        if (uncorrectable_i[group]) ecc_cov.sample(UNCORRECTABLE + group);
      end
      if (ecc_irq_i) ecc_cov.sample(IRQ);
    end
  end

endmodule
