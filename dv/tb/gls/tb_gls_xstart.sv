`timescale 1ns / 1ps

module tb_gls_xstart;

  `include "amu_defs.vh"

  localparam integer AXIL_ADDR_W = 16;
  localparam integer AXIL_DATA_W = 32;
  localparam integer AXI_DATA_W = 64;
  localparam integer AXI_ID_W = 4;
  localparam [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam integer RESET_CYCLES = 8;
  localparam integer MIN_CHECKED = 600;
  localparam integer MIN_FRAMES = 4;
  localparam integer WATCHDOG_CYCLES = 20000;
  localparam integer MAX_PRINTED = 30;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic tck = 1'b0;
  logic tck_run = 1'b0;
  logic rst_n = 1'b1;
  logic trst_n = 1'b1;
  always #2 clk = ~clk;
  always #3.2 tck = tck_run ? ~tck : 1'b0;

  // INPUTS, ALL KNOWN FROM TIME 0
  logic tmg_bc = 1'b0;
  logic tmg_orbit = 1'b0;
  logic [NUM_LINKS*LINK_W-1:0] lnk_data = {NUM_LINKS{LNK_IDLE_WORD}};
  logic [NUM_LINKS-1:0] lnk_ctrl = '1;
  logic axil_arvalid = 1'b0;
  logic axil_rready = 1'b0;
  logic tms = 1'b1;
  logic tdi = 1'b1;

  // OUTPUTS
  wire [OFM_LINKS*OFM_W-1:0] ofm_data;
  wire [OFM_LINKS-1:0] ofm_valid;
  wire [OFM_LINKS-1:0] ofm_sof;
  wire axil_awready;
  wire axil_wready;
  wire axil_bvalid;
  wire [1:0] axil_bresp;
  wire axil_arready;
  wire axil_rvalid;
  wire [AXIL_DATA_W-1:0] axil_rdata;
  wire [1:0] axil_rresp;
  wire axi_awready;
  wire axi_wready;
  wire [AXI_ID_W-1:0] axi_bid;
  wire [1:0] axi_bresp;
  wire axi_bvalid;
  wire axi_arready;
  wire [AXI_ID_W-1:0] axi_rid;
  wire [AXI_DATA_W-1:0] axi_rdata;
  wire [1:0] axi_rresp;
  wire axi_rlast;
  wire axi_rvalid;
  wire tdo;
  wire tdo_oe;
  wire [XTRIG_PORTS-1:0] xtrig_req;
  wire [XTRIG_PORTS-1:0] xtrig_ack;
  wire irq;

  amu_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tmg_bc_i(tmg_bc),
      .tmg_orbit_i(tmg_orbit),
      .tmg_accept_i(1'b0),
      .tmg_resync_i(1'b0),
      .lnk_data_i(lnk_data),
      .lnk_ctrl_i(lnk_ctrl),
      .ofm_data_o(ofm_data),
      .ofm_valid_o(ofm_valid),
      .ofm_sof_o(ofm_sof),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i('0),
      .s_axil_awprot_i(3'b000),
      .s_axil_wvalid_i(1'b0),
      .s_axil_wready_o(axil_wready),
      .s_axil_wdata_i('0),
      .s_axil_wstrb_i('0),
      .s_axil_bvalid_o(axil_bvalid),
      .s_axil_bready_i(1'b0),
      .s_axil_bresp_o(axil_bresp),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i(REG_ID),
      .s_axil_arprot_i(3'b000),
      .s_axil_rvalid_o(axil_rvalid),
      .s_axil_rready_i(axil_rready),
      .s_axil_rdata_o(axil_rdata),
      .s_axil_rresp_o(axil_rresp),
      .s_axi_awid_i('0),
      .s_axi_awaddr_i('0),
      .s_axi_awlen_i('0),
      .s_axi_awsize_i(3'd3),
      .s_axi_awburst_i(2'b01),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(axi_awready),
      .s_axi_wdata_i('0),
      .s_axi_wstrb_i('0),
      .s_axi_wlast_i(1'b0),
      .s_axi_wvalid_i(1'b0),
      .s_axi_wready_o(axi_wready),
      .s_axi_bid_o(axi_bid),
      .s_axi_bresp_o(axi_bresp),
      .s_axi_bvalid_o(axi_bvalid),
      .s_axi_bready_i(1'b0),
      .s_axi_arid_i('0),
      .s_axi_araddr_i('0),
      .s_axi_arlen_i('0),
      .s_axi_arsize_i(3'd3),
      .s_axi_arburst_i(2'b01),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(axi_arready),
      .s_axi_rid_o(axi_rid),
      .s_axi_rdata_o(axi_rdata),
      .s_axi_rresp_o(axi_rresp),
      .s_axi_rlast_o(axi_rlast),
      .s_axi_rvalid_o(axi_rvalid),
      .s_axi_rready_i(1'b0),
      .jtag_tck_i(tck),
      .jtag_trst_ni(trst_n),
      .jtag_tms_i(tms),
      .jtag_tdi_i(tdi),
      .jtag_tdo_o(tdo),
      .jtag_tdo_oe_o(tdo_oe),
      .dbg_disable_i(1'b0),
      .xtrig_req_o(xtrig_req),
      .xtrig_ack_i('0),
      .xtrig_req_i('0),
      .xtrig_ack_o(xtrig_ack),
      .irq_o(irq)
  );

  // ERRORS
  int errors = 0;
  int printed = 0;
  longint cycle = 0;
  bit checking = 0;
  int checked = 0;
  int frames = 0;
  int tdo_enabled = 0;
  int data_unknown = 0;         // cycles with a data output bit unknown
  bit read_done = 0;

  function automatic void fail(string message);
    errors++;
    printed++;
    if (printed <= MAX_PRINTED) $display("ERROR: cycle %0d: %s", cycle, message);
    if (printed == MAX_PRINTED) $display("ERROR: further errors are counted only");
  endfunction

  function automatic void known(string name, logic [255:0] value, int width);
    for (int i = 0; i < width; i++)
      if ($isunknown(value[i])) begin
        fail($sformatf("%s bit %0d is %b", name, i, value[i]));
        return;
      end
  endfunction

  // Unknown bits of the control outputs
  function automatic int control_unknown();
    logic [63:0] control = {
      axil_awready,
      axil_wready,
      axil_bvalid,
      axil_bresp,
      axil_arready,
      axil_rvalid,
      axil_rresp,
      axi_awready,
      axi_wready,
      axi_bvalid,
      axi_bresp,
      axi_arready,
      axi_rvalid,
      axi_rresp,
      axi_rlast,
      ofm_valid,
      ofm_sof,
      xtrig_req,
      xtrig_ack,
      irq,
      tdo_oe
    };
    int count = 0;
    foreach (control[i]) if ($isunknown(control[i])) count++;
    return count;
  endfunction

  // PORT CHECK
  // Control outputs must be known in every cycle. A data output may be
  // unknown only while the valid or enable that qualifies it is low.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking) begin
      known("s_axil_awready_o", 256'(axil_awready), 1);
      known("s_axil_wready_o", 256'(axil_wready), 1);
      known("s_axil_bvalid_o", 256'(axil_bvalid), 1);
      known("s_axil_bresp_o", 256'(axil_bresp), 2);
      known("s_axil_arready_o", 256'(axil_arready), 1);
      known("s_axil_rvalid_o", 256'(axil_rvalid), 1);
      known("s_axil_rresp_o", 256'(axil_rresp), 2);
      known("s_axi_awready_o", 256'(axi_awready), 1);
      known("s_axi_wready_o", 256'(axi_wready), 1);
      known("s_axi_bvalid_o", 256'(axi_bvalid), 1);
      known("s_axi_bresp_o", 256'(axi_bresp), 2);
      known("s_axi_arready_o", 256'(axi_arready), 1);
      known("s_axi_rvalid_o", 256'(axi_rvalid), 1);
      known("s_axi_rresp_o", 256'(axi_rresp), 2);
      known("s_axi_rlast_o", 256'(axi_rlast), 1);
      known("ofm_valid_o", 256'(ofm_valid), OFM_LINKS);
      known("ofm_sof_o", 256'(ofm_sof), OFM_LINKS);
      known("xtrig_req_o", 256'(xtrig_req), XTRIG_PORTS);
      known("xtrig_ack_o", 256'(xtrig_ack), XTRIG_PORTS);
      known("irq_o", 256'(irq), 1);
      known("jtag_tdo_oe_o", 256'(tdo_oe), 1);

      for (int k = 0; k < OFM_LINKS; k++)
        if (ofm_valid[k] === 1'b1)
          known($sformatf("ofm_data_o link %0d", k), 256'(ofm_data[k*OFM_W+:OFM_W]), OFM_W);
      if ($isunknown({ofm_data, axil_rdata, axi_rdata, axi_rid, axi_bid, tdo})) data_unknown++;
      if (axil_rvalid === 1'b1) known("s_axil_rdata_o", 256'(axil_rdata), AXIL_DATA_W);
      if (axi_rvalid === 1'b1) begin
        known("s_axi_rdata_o", 256'(axi_rdata), AXI_DATA_W);
        known("s_axi_rid_o", 256'(axi_rid), AXI_ID_W);
      end
      if (axi_bvalid === 1'b1) known("s_axi_bid_o", 256'(axi_bid), AXI_ID_W);
      if (tdo_oe === 1'b1) begin
        known("jtag_tdo_o", 256'(tdo), 1);
        tdo_enabled++;
      end

      if (ofm_valid[0] === 1'b1 && ofm_sof[0] === 1'b1) frames++;
      checked++;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog, cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // TIMING INPUTS
  // Crossing strobes from the release on, and one orbit marker once the
  // host port is ready, which starts the events.
  bit host_ready = 0;
  bit orbit_sent = 0;
  int crossing_phase = 0;

  always @(posedge clk) begin
    if (checking) begin
      crossing_phase <= (crossing_phase + 1) % CYCLES_PER_CROSSING;
      tmg_bc <= (crossing_phase == CYCLES_PER_CROSSING - 1);
      tmg_orbit <= host_ready && !orbit_sent && (crossing_phase == CYCLES_PER_CROSSING - 1);
      if (host_ready && !orbit_sent && crossing_phase == CYCLES_PER_CROSSING - 1) orbit_sent <= 1;
    end
  end

  // TAP SEQUENCE
  // From Test-Logic-Reset through Shift-IR (all ones, BYPASS) and Shift-DR
  // to Run-Test/Idle, so that TDO is driven with its enable high. TMS and
  // TDI change on the falling edge of TCK.
  localparam string TMS_SEQUENCE = {
    "11111", "0", "11", "00", "0000", "1", "1", "1", "00", "00000000", "11", "0"
  };

  task automatic run_tap();
    tck_run = 1'b1;
    foreach (TMS_SEQUENCE[i]) begin
      @(negedge tck);
      tms <= (TMS_SEQUENCE[i] == "1");
    end
    repeat (8) @(negedge tck);
  endtask

  // HOST READ
  task automatic host_read();
    do @(posedge clk); while (axil_arready !== 1'b1);
    host_ready = 1;
    axil_arvalid <= 1'b1;
    @(posedge clk);
    axil_arvalid <= 1'b0;
    axil_rready <= 1'b1;
    while (axil_rvalid !== 1'b1) @(posedge clk);
    $display("ID reads 0x%08h, response %b", axil_rdata, axil_rresp);
    @(posedge clk);
    axil_rready <= 1'b0;
    read_done = 1;
  endtask

  // Every register and net starts unknown. Both resets fall before the
  // first clock edge, as in the other benches.
  initial begin
    int unknown_at_start;
    #0.5;
    unknown_at_start = control_unknown();
    $display("unknown before reset: %0d control output bits", unknown_at_start);
    #0.5;
    rst_n = 1'b0;
    trst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    trst_n <= 1'b1;
    @(negedge clk);
    checking = 1;
    $display("reset released, checking from cycle %0d", cycle);

    fork
      run_tap();
      host_read();
    join
    while (checked < MIN_CHECKED || frames < MIN_FRAMES) @(posedge clk);

    $display("cycles checked %0d, frames %0d, cycles with TDO enabled %0d", checked, frames,
             tdo_enabled);
    $display("cycles with a data output unknown while not qualified %0d", data_unknown);
    // A run that starts with every control output known did not start from X
    if (unknown_at_start == 0) fail("no control output unknown before the reset");
    if (tdo_enabled == 0) fail("TDO never enabled");
    if (!read_done) fail("host read not answered");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
