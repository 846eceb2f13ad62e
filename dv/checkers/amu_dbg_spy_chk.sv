// Assertions on one spy buffer of amu_dbg: freeze state, entry count and single-port RAM use
module amu_dbg_spy_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ram_write,
    input logic        ram_read,
    input logic [ 1:0] state_q,
    input logic [ 5:0] held_q,
    input logic [31:0] valid_q,
    input logic        open_i,
    input logic        close_i,
    input logic        rearm_i,
    input logic        record_o
);

  localparam logic [1:0] SPY_ARMED = 2'd0;
  localparam logic [1:0] SPY_FROZEN = 2'd2;
  localparam int ENTRIES = 32;

  logic in_reset;
  assign in_reset = !rst_ni;

  a_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(
      {ram_write, ram_read, state_q, held_q, valid_q, record_o}
  ))
  else $error("amu_dbg: spy control unknown");

  a_state_code :
  assert property (@(posedge clk_i) disable iff (in_reset) state_q != 2'd3)
  else $error("amu_dbg: spy state out of range");

  a_single_port :
  assert property (@(posedge clk_i) disable iff (in_reset) !(ram_write && ram_read))
  else $error("amu_dbg: spy RAM read and written in one cycle");

  a_frozen_no_write :
  assert property (@(posedge clk_i) disable iff (in_reset) state_q == SPY_FROZEN |-> !ram_write)
  else $error("amu_dbg: frozen spy written");

  a_read_frozen :
  assert property (@(posedge clk_i) disable iff (in_reset) ram_read |-> state_q == SPY_FROZEN)
  else $error("amu_dbg: spy RAM read while the spy is not frozen");

  a_held_count :
  assert property (@(posedge clk_i) disable iff (in_reset) int'(held_q) == $countones(valid_q))
  else $error("amu_dbg: entries held differs from the valid entries");

  a_held_range :
  assert property (@(posedge clk_i) disable iff (in_reset) held_q <= ENTRIES)
  else $error("amu_dbg: more entries held than the spy has");

  a_events_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) open_i |-> !record_o)
  else $error("amu_dbg: spy event opened while another was open");

  a_rearm :
  assert property (@(posedge clk_i) disable iff (in_reset) rearm_i |=> state_q == SPY_ARMED)
  else $error("amu_dbg: re-arm did not arm the spy");

  a_frozen_stays :
  assert property (@(posedge clk_i) disable iff (in_reset)
      state_q == SPY_FROZEN && !rearm_i |=> state_q == SPY_FROZEN)
  else $error("amu_dbg: frozen spy left the frozen state without a re-arm");

  a_close_after_open :
  assert property (@(posedge clk_i) disable iff (in_reset) close_i && record_o |-> !open_i)
  else $error("amu_dbg: spy event closed in the cycle it opened");

endmodule
