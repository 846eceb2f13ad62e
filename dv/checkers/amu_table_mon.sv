// Counts the banked table writes a unit takes and the bus reads that wait on a pipeline read of the same ring word

module amu_table_mon (
    clk_i,
    rst_ni,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    pipe_valid_i,
    pipe_event_i,
    pipe_event_bank_i,
    pipe_eta_i
);

  `include "amu_defs.vh"

  import amu_dbg_tb_pkg::*;

  parameter int UNIT = 0;  // 0 amu_cal, 1 amu_pus, 2 amu_eg, 3 amu_tau

  input logic clk_i;
  input logic rst_ni;
  input logic cfgbus_valid_i;
  input logic cfgbus_ready_o;
  input logic cfgbus_write_i;
  input logic cfgbus_bank_i;
  input logic [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input logic pipe_valid_i;  // a row reads its ring word
  input logic pipe_event_i;  // bank of the rows that follow
  input logic pipe_event_bank_i;
  input logic [ETA_W-1:0] pipe_eta_i;

  logic pipe_bank = 1'b0;
  int ring;

  initial table_mon_bound = 1;

  always_comb begin
    if (UNIT == 1) ring = int'(cfgbus_addr_i) / (2 * JCAL_SEGMENTS);
    else if (cfgbus_addr_i >= 'h200) ring = (int'(cfgbus_addr_i) - 'h200) / 4;
    else ring = int'(cfgbus_addr_i) / CAL_SEGMENTS;
  end

  // several instances count into one variable, so this is no always_ff
  always @(posedge clk_i) begin
    if (pipe_event_i) pipe_bank <= pipe_event_bank_i;
    if (rst_ni && cfgbus_valid_i && cfgbus_ready_o && cfgbus_write_i) table_writes_taken++;
    if (rst_ni && UNIT < 2 && cfgbus_valid_i && !cfgbus_ready_o && !cfgbus_write_i &&
        pipe_valid_i && int'(pipe_eta_i) == ring &&
        cfgbus_bank_i == (pipe_event_i ? pipe_event_bank_i : pipe_bank))
      table_read_meets[UNIT]++;
  end

endmodule
