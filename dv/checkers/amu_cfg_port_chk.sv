// Assertions on the configuration-bus port of one unit

module amu_cfg_port_chk (
    clk_i,
    rst_ni,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    clear_done_o
);

  `include "amu_defs.vh"

  parameter string UNIT = "unit";

  input logic clk_i;
  input logic rst_ni;
  input logic cfgbus_valid_i;
  input logic cfgbus_ready_o;
  input logic cfgbus_write_i;
  input logic cfgbus_bank_i;  // tied low for a unit without banks
  input logic [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input logic cfgbus_rvalid_o;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  input logic clear_done_o;  // tied high for a unit without a bank clear

  logic in_reset;
  assign in_reset = !rst_ni;

  logic read_accept;
  assign read_accept = cfgbus_valid_i && cfgbus_ready_o && !cfgbus_write_i;

  // READ HISTORY
  logic [CFGBUS_RD_LAT-1:0] read_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hist_q <= '0;
    end else begin
      read_hist_q <= {read_hist_q[CFGBUS_RD_LAT-2:0], read_accept};
    end
  end

  // KNOWN VALUES
  logic handshake_known;
  logic request_known;
  logic rdata_known;
  assign handshake_known = !$isunknown({cfgbus_valid_i, cfgbus_ready_o, cfgbus_rvalid_o});
  assign request_known   = !$isunknown({cfgbus_write_i, cfgbus_bank_i, cfgbus_addr_i});
  assign rdata_known     = !$isunknown(cfgbus_rdata_o);

  a_cfgbus_handshake_known :
  assert property (@(posedge clk_i) disable iff (in_reset) handshake_known)
  else $error("%s: configuration bus handshake unknown", UNIT);

  a_cfgbus_request_known :
  assert property (@(posedge clk_i) disable iff (in_reset) cfgbus_valid_i |-> request_known)
  else $error("%s: configuration bus request fields unknown", UNIT);

  a_cfgbus_rdata_known :
  assert property (@(posedge clk_i) disable iff (in_reset) rdata_known)
  else $error("%s: configuration bus read data unknown", UNIT);

  // HANDSHAKE
  a_cfgbus_ready_after_clear :
  assert property (@(posedge clk_i) disable iff (in_reset) !clear_done_o |-> !cfgbus_ready_o)
  else $error("%s: configuration bus request taken before the bank clear ended", UNIT);

  // READ ANSWER
  a_cfgbus_read_latency :
  assert property (@(posedge clk_i) disable iff (in_reset)
      read_accept |-> ##CFGBUS_RD_LAT cfgbus_rvalid_o)
  else $error("%s: no read data %0d cycles after the read", UNIT, CFGBUS_RD_LAT);

  a_cfgbus_rvalid_needs_read :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o |-> read_hist_q[CFGBUS_RD_LAT-1])
  else $error("%s: read data without a read %0d cycles before", UNIT, CFGBUS_RD_LAT);

  a_cfgbus_rdata_idle_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !cfgbus_rvalid_o |-> cfgbus_rdata_o == '0)
  else $error("%s: read data not zero without rvalid", UNIT);

endmodule
