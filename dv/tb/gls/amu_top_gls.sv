module amu_top (
    clk_i,
    rst_ni,
    tmg_bc_i,
    tmg_orbit_i,
    tmg_accept_i,
    tmg_resync_i,
    lnk_data_i,
    lnk_ctrl_i,
    ofm_data_o,
    ofm_valid_o,
    ofm_sof_o,
    s_axil_awvalid_i,
    s_axil_awready_o,
    s_axil_awaddr_i,
    s_axil_awprot_i,
    s_axil_wvalid_i,
    s_axil_wready_o,
    s_axil_wdata_i,
    s_axil_wstrb_i,
    s_axil_bvalid_o,
    s_axil_bready_i,
    s_axil_bresp_o,
    s_axil_arvalid_i,
    s_axil_arready_o,
    s_axil_araddr_i,
    s_axil_arprot_i,
    s_axil_rvalid_o,
    s_axil_rready_i,
    s_axil_rdata_o,
    s_axil_rresp_o,
    jtag_tck_i,
    jtag_trst_ni,
    jtag_tms_i,
    jtag_tdi_i,
    jtag_tdo_o,
    jtag_tdo_oe_o,
    dbg_disable_i,
    s_axi_awid_i,
    s_axi_awaddr_i,
    s_axi_awlen_i,
    s_axi_awsize_i,
    s_axi_awburst_i,
    s_axi_awvalid_i,
    s_axi_awready_o,
    s_axi_wdata_i,
    s_axi_wstrb_i,
    s_axi_wlast_i,
    s_axi_wvalid_i,
    s_axi_wready_o,
    s_axi_bid_o,
    s_axi_bresp_o,
    s_axi_bvalid_o,
    s_axi_bready_i,
    s_axi_arid_i,
    s_axi_araddr_i,
    s_axi_arlen_i,
    s_axi_arsize_i,
    s_axi_arburst_i,
    s_axi_arvalid_i,
    s_axi_arready_o,
    s_axi_rid_o,
    s_axi_rdata_o,
    s_axi_rresp_o,
    s_axi_rlast_o,
    s_axi_rvalid_o,
    s_axi_rready_i,
    xtrig_req_o,
    xtrig_ack_i,
    xtrig_req_i,
    xtrig_ack_o,
    irq_o
);

  `include "amu_defs.vh"

  localparam integer AXIL_ADDR_W = 16;
  localparam integer AXIL_DATA_W = 32;
  localparam integer AXI_ADDR_W = 20;
  localparam integer AXI_DATA_W = 64;
  localparam integer AXI_ID_W = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire tmg_bc_i;
  input wire tmg_orbit_i;
  input wire tmg_accept_i;
  input wire tmg_resync_i;
  input wire [NUM_LINKS*LINK_W-1:0] lnk_data_i;
  input wire [NUM_LINKS-1:0] lnk_ctrl_i;
  output wire [OFM_LINKS*OFM_W-1:0] ofm_data_o;
  output wire [OFM_LINKS-1:0] ofm_valid_o;
  output wire [OFM_LINKS-1:0] ofm_sof_o;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr_i;
  input wire [2:0] s_axil_awprot_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata_i;
  input wire [AXIL_DATA_W/8-1:0] s_axil_wstrb_i;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  output wire [1:0] s_axil_bresp_o;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr_i;
  input wire [2:0] s_axil_arprot_i;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  input wire jtag_tck_i;
  input wire jtag_trst_ni;
  input wire jtag_tms_i;
  input wire jtag_tdi_i;
  output wire jtag_tdo_o;
  output wire jtag_tdo_oe_o;
  input wire dbg_disable_i;

  input wire [AXI_ID_W-1:0] s_axi_awid_i;
  input wire [AXI_ADDR_W-1:0] s_axi_awaddr_i;
  input wire [7:0] s_axi_awlen_i;
  input wire [2:0] s_axi_awsize_i;
  input wire [1:0] s_axi_awburst_i;
  input wire s_axi_awvalid_i;
  output wire s_axi_awready_o;
  input wire [AXI_DATA_W-1:0] s_axi_wdata_i;
  input wire [AXI_DATA_W/8-1:0] s_axi_wstrb_i;
  input wire s_axi_wlast_i;
  input wire s_axi_wvalid_i;
  output wire s_axi_wready_o;
  output wire [AXI_ID_W-1:0] s_axi_bid_o;
  output wire [1:0] s_axi_bresp_o;
  output wire s_axi_bvalid_o;
  input wire s_axi_bready_i;
  input wire [AXI_ID_W-1:0] s_axi_arid_i;
  input wire [AXI_ADDR_W-1:0] s_axi_araddr_i;
  input wire [7:0] s_axi_arlen_i;
  input wire [2:0] s_axi_arsize_i;
  input wire [1:0] s_axi_arburst_i;
  input wire s_axi_arvalid_i;
  output wire s_axi_arready_o;
  output wire [AXI_ID_W-1:0] s_axi_rid_o;
  output wire [AXI_DATA_W-1:0] s_axi_rdata_o;
  output wire [1:0] s_axi_rresp_o;
  output wire s_axi_rlast_o;
  output wire s_axi_rvalid_o;
  input wire s_axi_rready_i;
  output wire [XTRIG_PORTS-1:0] xtrig_req_o;
  input wire [XTRIG_PORTS-1:0] xtrig_ack_i;
  input wire [XTRIG_PORTS-1:0] xtrig_req_i;
  output wire [XTRIG_PORTS-1:0] xtrig_ack_o;
  output wire irq_o;

  // RTL NETS THAT THE BENCH NAMES
  // The netlist keeps no such net. Only jtag_answer_reset waits on it, and
  // that test is not run on the netlist, so the net is tied low.
  if (1) begin : u_dbg_access
    wire core_ack = 1'b0;
  end

  // NETLIST
  amu_top_gates u_gates (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tmg_bc_i(tmg_bc_i),
      .tmg_orbit_i(tmg_orbit_i),
      .tmg_accept_i(tmg_accept_i),
      .tmg_resync_i(tmg_resync_i),
      .lnk_data_i(lnk_data_i),
      .lnk_ctrl_i(lnk_ctrl_i),
      .ofm_data_o(ofm_data_o),
      .ofm_valid_o(ofm_valid_o),
      .ofm_sof_o(ofm_sof_o),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awprot_i(s_axil_awprot_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_wready_o(s_axil_wready_o),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arprot_i(s_axil_arprot_i),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .jtag_tck_i(jtag_tck_i),
      .jtag_trst_ni(jtag_trst_ni),
      .jtag_tms_i(jtag_tms_i),
      .jtag_tdi_i(jtag_tdi_i),
      .jtag_tdo_o(jtag_tdo_o),
      .jtag_tdo_oe_o(jtag_tdo_oe_o),
      .dbg_disable_i(dbg_disable_i),
      .s_axi_awid_i(s_axi_awid_i),
      .s_axi_awaddr_i(s_axi_awaddr_i),
      .s_axi_awlen_i(s_axi_awlen_i),
      .s_axi_awsize_i(s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_wdata_i(s_axi_wdata_i),
      .s_axi_wstrb_i(s_axi_wstrb_i),
      .s_axi_wlast_i(s_axi_wlast_i),
      .s_axi_wvalid_i(s_axi_wvalid_i),
      .s_axi_wready_o(s_axi_wready_o),
      .s_axi_bid_o(s_axi_bid_o),
      .s_axi_bresp_o(s_axi_bresp_o),
      .s_axi_bvalid_o(s_axi_bvalid_o),
      .s_axi_bready_i(s_axi_bready_i),
      .s_axi_arid_i(s_axi_arid_i),
      .s_axi_araddr_i(s_axi_araddr_i),
      .s_axi_arlen_i(s_axi_arlen_i),
      .s_axi_arsize_i(s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_rid_o(s_axi_rid_o),
      .s_axi_rdata_o(s_axi_rdata_o),
      .s_axi_rresp_o(s_axi_rresp_o),
      .s_axi_rlast_o(s_axi_rlast_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .xtrig_req_o(xtrig_req_o),
      .xtrig_ack_i(xtrig_ack_i),
      .xtrig_req_i(xtrig_req_i),
      .xtrig_ack_o(xtrig_ack_o),
      .irq_o(irq_o)
  );

endmodule
