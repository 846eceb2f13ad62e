// Assertions on the cross-trigger matrix, interrupt and register port of amu_dbg
module amu_dbg_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cfgbus_valid_i,
    input logic        cfgbus_ready_o,
    input logic        cfgbus_write_i,
    input logic        cfgbus_rvalid_o,
    input logic [31:0] cfgbus_rdata_o,
    input logic [ 7:0] lane_in_i,
    input logic [ 7:0] lane_out_o,
    input logic [63:0] routes,
    input logic [ 1:0] irq_status_q,
    input logic [ 1:0] irq_enable_q,
    input logic        ecc_irq_i,
    input logic        irq_o
);

  localparam int LANES = 8;
  localparam int IRQ_LANE = 3;
  localparam int IRQ_BIT_LANE = 0;
  localparam int IRQ_BIT_ECC = 1;

  logic in_reset;
  assign in_reset = !rst_ni;

  a_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(
      {lane_out_o, irq_o, cfgbus_rvalid_o, cfgbus_ready_o}
  ))
  else $error("amu_dbg: matrix or register output unknown");

  a_quiet_in_reset :
  assert property (@(posedge clk_i) in_reset && $past(in_reset) |-> lane_out_o == '0 && !irq_o)
  else $error("amu_dbg: lane or interrupt raised in reset");

  // MATRIX
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_and_or :
    assert property (@(posedge clk_i) disable iff (in_reset) !$past(
        in_reset
    ) |-> lane_out_o[lane] == |($past(
        lane_in_i
    ) & $past(
        routes[lane*LANES+:LANES]
    )))
    else $error("amu_dbg: output lane %0d is not the AND-OR of the cycle before", lane);
  end

  a_lanes_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(lane_in_i))
  else $error("amu_dbg: input lane unknown");

  // INTERRUPT
  a_irq_set :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lane_out_o[IRQ_LANE] |=> irq_status_q[IRQ_BIT_LANE])
  else $error("amu_dbg: interrupt lane did not set IRQ_STATUS");

  a_irq_ecc_set :
  assert property (@(posedge clk_i) disable iff (in_reset) ecc_irq_i |=> irq_status_q[IRQ_BIT_ECC])
  else $error("amu_dbg: uncorrectable table read did not set IRQ_STATUS bit 1");

  a_irq_pin :
  assert property (@(posedge clk_i) disable iff (in_reset) !$past(
      in_reset
  ) |-> irq_o == $past(
      |(irq_status_q & irq_enable_q)
  ))
  else $error("amu_dbg: irq_o differs from the enabled status of the cycle before");

  // REGISTER PORT
  a_ready :
  assert property (@(posedge clk_i) disable iff (in_reset) cfgbus_ready_o)
  else $error("amu_dbg: register port not ready");

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_valid_i && !cfgbus_write_i |-> ##2 cfgbus_rvalid_o)
  else $error("amu_dbg: read data not two cycles after the read");

  a_read_cause :
  assert property (@(posedge clk_i) disable iff (in_reset) cfgbus_rvalid_o |-> $past(
      cfgbus_valid_i && !cfgbus_write_i, 2
  ))
  else $error("amu_dbg: read data without a read");

  a_rdata_idle :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !cfgbus_rvalid_o |-> cfgbus_rdata_o == '0)
  else $error("amu_dbg: read data not zero without rvalid");

endmodule
