// Debug access path: TAP, JTAG bridge, clock crossing and host port arbiter.
module amu_dbg_access (
    clk_i,
    rst_ni,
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
    m_axil_awvalid_o,
    m_axil_awready_i,
    m_axil_awaddr_o,
    m_axil_awprot_o,
    m_axil_wvalid_o,
    m_axil_wready_i,
    m_axil_wdata_o,
    m_axil_wstrb_o,
    m_axil_bvalid_i,
    m_axil_bready_o,
    m_axil_bresp_i,
    m_axil_arvalid_o,
    m_axil_arready_i,
    m_axil_araddr_o,
    m_axil_arprot_o,
    m_axil_rvalid_i,
    m_axil_rready_o,
    m_axil_rdata_i,
    m_axil_rresp_i,
    jtag_tck_i,
    jtag_trst_ni,
    jtag_tms_i,
    jtag_tdi_i,
    jtag_tdo_o,
    jtag_tdo_oe_o,
    dbg_disable_i
);

  `include "amu_defs.vh"

  localparam integer STRB_W = DBG_DATA_W / 8;
  localparam integer PROT_W = 3;

  input wire clk_i;
  input wire rst_ni;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [DBG_ADDR_W-1:0] s_axil_awaddr_i;
  input wire [PROT_W-1:0] s_axil_awprot_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  input wire [DBG_DATA_W-1:0] s_axil_wdata_i;
  input wire [STRB_W-1:0] s_axil_wstrb_i;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  output wire [1:0] s_axil_bresp_o;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  input wire [DBG_ADDR_W-1:0] s_axil_araddr_i;
  input wire [PROT_W-1:0] s_axil_arprot_i;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  output wire [DBG_DATA_W-1:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  output wire m_axil_awvalid_o;
  input wire m_axil_awready_i;
  output wire [DBG_ADDR_W-1:0] m_axil_awaddr_o;
  output wire [PROT_W-1:0] m_axil_awprot_o;
  output wire m_axil_wvalid_o;
  input wire m_axil_wready_i;
  output wire [DBG_DATA_W-1:0] m_axil_wdata_o;
  output wire [STRB_W-1:0] m_axil_wstrb_o;
  input wire m_axil_bvalid_i;
  output wire m_axil_bready_o;
  input wire [1:0] m_axil_bresp_i;
  output wire m_axil_arvalid_o;
  input wire m_axil_arready_i;
  output wire [DBG_ADDR_W-1:0] m_axil_araddr_o;
  output wire [PROT_W-1:0] m_axil_arprot_o;
  input wire m_axil_rvalid_i;
  output wire m_axil_rready_o;
  input wire [DBG_DATA_W-1:0] m_axil_rdata_i;
  input wire [1:0] m_axil_rresp_i;
  input wire jtag_tck_i;
  input wire jtag_trst_ni;
  input wire jtag_tms_i;
  input wire jtag_tdi_i;
  output wire jtag_tdo_o;
  output wire jtag_tdo_oe_o;
  input wire dbg_disable_i;

  // TCK DOMAIN
  wire tck_rst_n;
  wire capture_dr;
  wire shift_dr;
  wire update_dr;
  wire access_sel;
  wire status_sel;
  wire access_tdo;
  wire status_tdo;
  wire tck_disable;
  wire tck_core_up;
  wire tck_ack;
  wire tck_req;

  // HANDSHAKE PAYLOADS
  wire req_write;
  wire [DBG_ADDR_W-1:0] req_addr;
  wire [DBG_DATA_W-1:0] req_wdata;
  wire [DBG_STATUS_W-1:0] resp_code;
  wire [DBG_DATA_W-1:0] resp_data;

  // CORE DOMAIN
  wire core_req;
  wire core_tck_up;
  wire core_disable;
  wire core_ack;
  wire core_up;
  wire core_up_seen;
  wire dbg_axil_awvalid;
  wire dbg_axil_awready;
  wire [DBG_ADDR_W-1:0] dbg_axil_awaddr;
  wire dbg_axil_wvalid;
  wire dbg_axil_wready;
  wire [DBG_DATA_W-1:0] dbg_axil_wdata;
  wire [STRB_W-1:0] dbg_axil_wstrb;
  wire dbg_axil_bvalid;
  wire dbg_axil_bready;
  wire [1:0] dbg_axil_bresp;
  wire dbg_axil_arvalid;
  wire dbg_axil_arready;
  wire [DBG_ADDR_W-1:0] dbg_axil_araddr;
  wire dbg_axil_rvalid;
  wire dbg_axil_rready;
  wire [DBG_DATA_W-1:0] dbg_axil_rdata;
  wire [1:0] dbg_axil_rresp;

  amu_reset_sync u_tck_reset (
      .clk_i (jtag_tck_i),
      .rst_ni(jtag_trst_ni),
      .rst_no(tck_rst_n)
  );

  // TAP
  amu_dbg_tap u_tap (
      .tck_i       (jtag_tck_i),
      .trst_ni     (tck_rst_n),
      .tms_i       (jtag_tms_i),
      .tdi_i       (jtag_tdi_i),
      .tdo_o       (jtag_tdo_o),
      .tdo_oe_o    (jtag_tdo_oe_o),
      .capture_dr_o(capture_dr),
      .shift_dr_o  (shift_dr),
      .update_dr_o (update_dr),
      .access_sel_o(access_sel),
      .status_sel_o(status_sel),
      .access_tdo_i(access_tdo),
      .status_tdo_i(status_tdo)
  );

  // BRIDGE, TCK SIDE
  amu_dbg_bridge_tck u_bridge_tck (
      .tck_i       (jtag_tck_i),
      .trst_ni     (tck_rst_n),
      .tdi_i       (jtag_tdi_i),
      .capture_dr_i(capture_dr),
      .shift_dr_i  (shift_dr),
      .update_dr_i (update_dr),
      .access_sel_i(access_sel),
      .status_sel_i(status_sel),
      .access_tdo_o(access_tdo),
      .status_tdo_o(status_tdo),
      .disable_i   (tck_disable),
      .core_up_i   (tck_core_up),
      .ack_i       (tck_ack),
      .req_o       (tck_req),
      .req_write_o (req_write),
      .req_addr_o  (req_addr),
      .req_wdata_o (req_wdata),
      .resp_code_i (resp_code),
      .resp_data_i (resp_data)
  );

  // CLOCK CROSSING
  amu_dbg_cdc u_cdc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tck_i         (jtag_tck_i),
      .tck_rst_ni    (tck_rst_n),
      .dbg_disable_i (dbg_disable_i),
      .tck_req_i     (tck_req),
      .core_ack_i    (core_ack),
      .core_up_i     (core_up),
      .core_req_o    (core_req),
      .core_tck_up_o (core_tck_up),
      .core_disable_o(core_disable),
      .core_up_seen_o(core_up_seen),
      .tck_ack_o     (tck_ack),
      .tck_core_up_o (tck_core_up),
      .tck_disable_o (tck_disable)
  );

  // BRIDGE, CORE SIDE
  amu_dbg_bridge_core u_bridge_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (core_req),
      .tck_up_i        (core_tck_up),
      .up_seen_i       (core_up_seen),
      .disable_i       (core_disable),
      .req_write_i     (req_write),
      .req_addr_i      (req_addr),
      .req_wdata_i     (req_wdata),
      .ack_o           (core_ack),
      .up_o            (core_up),
      .resp_code_o     (resp_code),
      .resp_data_o     (resp_data),
      .m_axil_awvalid_o(dbg_axil_awvalid),
      .m_axil_awready_i(dbg_axil_awready),
      .m_axil_awaddr_o (dbg_axil_awaddr),
      .m_axil_wvalid_o (dbg_axil_wvalid),
      .m_axil_wready_i (dbg_axil_wready),
      .m_axil_wdata_o  (dbg_axil_wdata),
      .m_axil_wstrb_o  (dbg_axil_wstrb),
      .m_axil_bvalid_i (dbg_axil_bvalid),
      .m_axil_bready_o (dbg_axil_bready),
      .m_axil_bresp_i  (dbg_axil_bresp),
      .m_axil_arvalid_o(dbg_axil_arvalid),
      .m_axil_arready_i(dbg_axil_arready),
      .m_axil_araddr_o (dbg_axil_araddr),
      .m_axil_rvalid_i (dbg_axil_rvalid),
      .m_axil_rready_o (dbg_axil_rready),
      .m_axil_rdata_i  (dbg_axil_rdata),
      .m_axil_rresp_i  (dbg_axil_rresp)
  );

  // ARBITER
  amu_dbg_arb u_arb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .host_axil_awvalid_i(s_axil_awvalid_i),
      .host_axil_awready_o(s_axil_awready_o),
      .host_axil_awaddr_i (s_axil_awaddr_i),
      .host_axil_awprot_i (s_axil_awprot_i),
      .host_axil_wvalid_i (s_axil_wvalid_i),
      .host_axil_wready_o (s_axil_wready_o),
      .host_axil_wdata_i  (s_axil_wdata_i),
      .host_axil_wstrb_i  (s_axil_wstrb_i),
      .host_axil_bvalid_o (s_axil_bvalid_o),
      .host_axil_bready_i (s_axil_bready_i),
      .host_axil_bresp_o  (s_axil_bresp_o),
      .host_axil_arvalid_i(s_axil_arvalid_i),
      .host_axil_arready_o(s_axil_arready_o),
      .host_axil_araddr_i (s_axil_araddr_i),
      .host_axil_arprot_i (s_axil_arprot_i),
      .host_axil_rvalid_o (s_axil_rvalid_o),
      .host_axil_rready_i (s_axil_rready_i),
      .host_axil_rdata_o  (s_axil_rdata_o),
      .host_axil_rresp_o  (s_axil_rresp_o),
      .dbg_axil_awvalid_i (dbg_axil_awvalid),
      .dbg_axil_awready_o (dbg_axil_awready),
      .dbg_axil_awaddr_i  (dbg_axil_awaddr),
      .dbg_axil_wvalid_i  (dbg_axil_wvalid),
      .dbg_axil_wready_o  (dbg_axil_wready),
      .dbg_axil_wdata_i   (dbg_axil_wdata),
      .dbg_axil_wstrb_i   (dbg_axil_wstrb),
      .dbg_axil_bvalid_o  (dbg_axil_bvalid),
      .dbg_axil_bready_i  (dbg_axil_bready),
      .dbg_axil_bresp_o   (dbg_axil_bresp),
      .dbg_axil_arvalid_i (dbg_axil_arvalid),
      .dbg_axil_arready_o (dbg_axil_arready),
      .dbg_axil_araddr_i  (dbg_axil_araddr),
      .dbg_axil_rvalid_o  (dbg_axil_rvalid),
      .dbg_axil_rready_i  (dbg_axil_rready),
      .dbg_axil_rdata_o   (dbg_axil_rdata),
      .dbg_axil_rresp_o   (dbg_axil_rresp),
      .m_axil_awvalid_o   (m_axil_awvalid_o),
      .m_axil_awready_i   (m_axil_awready_i),
      .m_axil_awaddr_o    (m_axil_awaddr_o),
      .m_axil_awprot_o    (m_axil_awprot_o),
      .m_axil_wvalid_o    (m_axil_wvalid_o),
      .m_axil_wready_i    (m_axil_wready_i),
      .m_axil_wdata_o     (m_axil_wdata_o),
      .m_axil_wstrb_o     (m_axil_wstrb_o),
      .m_axil_bvalid_i    (m_axil_bvalid_i),
      .m_axil_bready_o    (m_axil_bready_o),
      .m_axil_bresp_i     (m_axil_bresp_i),
      .m_axil_arvalid_o   (m_axil_arvalid_o),
      .m_axil_arready_i   (m_axil_arready_i),
      .m_axil_araddr_o    (m_axil_araddr_o),
      .m_axil_arprot_o    (m_axil_arprot_o),
      .m_axil_rvalid_i    (m_axil_rvalid_i),
      .m_axil_rready_o    (m_axil_rready_o),
      .m_axil_rdata_i     (m_axil_rdata_i),
      .m_axil_rresp_i     (m_axil_rresp_i)
  );

endmodule
