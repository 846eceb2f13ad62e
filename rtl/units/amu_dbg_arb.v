// Round-robin arbiter of the host port and the JTAG bridge in front of amu_cfg.
module amu_dbg_arb (
    clk_i,
    rst_ni,
    host_axil_awvalid_i,
    host_axil_awready_o,
    host_axil_awaddr_i,
    host_axil_awprot_i,
    host_axil_wvalid_i,
    host_axil_wready_o,
    host_axil_wdata_i,
    host_axil_wstrb_i,
    host_axil_bvalid_o,
    host_axil_bready_i,
    host_axil_bresp_o,
    host_axil_arvalid_i,
    host_axil_arready_o,
    host_axil_araddr_i,
    host_axil_arprot_i,
    host_axil_rvalid_o,
    host_axil_rready_i,
    host_axil_rdata_o,
    host_axil_rresp_o,
    dbg_axil_awvalid_i,
    dbg_axil_awready_o,
    dbg_axil_awaddr_i,
    dbg_axil_wvalid_i,
    dbg_axil_wready_o,
    dbg_axil_wdata_i,
    dbg_axil_wstrb_i,
    dbg_axil_bvalid_o,
    dbg_axil_bready_i,
    dbg_axil_bresp_o,
    dbg_axil_arvalid_i,
    dbg_axil_arready_o,
    dbg_axil_araddr_i,
    dbg_axil_rvalid_o,
    dbg_axil_rready_i,
    dbg_axil_rdata_o,
    dbg_axil_rresp_o,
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
    m_axil_rresp_i
);

  `include "amu_defs.vh"

  localparam integer STRB_W = DBG_DATA_W / 8;
  localparam integer PROT_W = 3;
  localparam HOST = 1'b0;
  localparam BRIDGE = 1'b1;

  input wire clk_i;
  input wire rst_ni;
  input wire host_axil_awvalid_i;
  output wire host_axil_awready_o;
  input wire [DBG_ADDR_W-1:0] host_axil_awaddr_i;
  input wire [PROT_W-1:0] host_axil_awprot_i;
  input wire host_axil_wvalid_i;
  output wire host_axil_wready_o;
  input wire [DBG_DATA_W-1:0] host_axil_wdata_i;
  input wire [STRB_W-1:0] host_axil_wstrb_i;
  output wire host_axil_bvalid_o;
  input wire host_axil_bready_i;
  output wire [1:0] host_axil_bresp_o;
  input wire host_axil_arvalid_i;
  output wire host_axil_arready_o;
  input wire [DBG_ADDR_W-1:0] host_axil_araddr_i;
  input wire [PROT_W-1:0] host_axil_arprot_i;
  output wire host_axil_rvalid_o;
  input wire host_axil_rready_i;
  output wire [DBG_DATA_W-1:0] host_axil_rdata_o;
  output wire [1:0] host_axil_rresp_o;
  input wire dbg_axil_awvalid_i;
  output wire dbg_axil_awready_o;
  input wire [DBG_ADDR_W-1:0] dbg_axil_awaddr_i;
  input wire dbg_axil_wvalid_i;
  output wire dbg_axil_wready_o;
  input wire [DBG_DATA_W-1:0] dbg_axil_wdata_i;
  input wire [STRB_W-1:0] dbg_axil_wstrb_i;
  output wire dbg_axil_bvalid_o;
  input wire dbg_axil_bready_i;
  output wire [1:0] dbg_axil_bresp_o;
  input wire dbg_axil_arvalid_i;
  output wire dbg_axil_arready_o;
  input wire [DBG_ADDR_W-1:0] dbg_axil_araddr_i;
  output wire dbg_axil_rvalid_o;
  input wire dbg_axil_rready_i;
  output wire [DBG_DATA_W-1:0] dbg_axil_rdata_o;
  output wire [1:0] dbg_axil_rresp_o;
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

  // WRITE CHANNEL
  // A master's AW or W is hidden from amu_cfg once taken, until the
  // response, so that a valid shown to amu_cfg always belongs to the
  // master that holds the offer and stays until it is taken.
  reg  wr_sel_q;
  reg  wr_turn_q;
  reg  aw_seen_q;
  reg  w_seen_q;

  wire sel_awvalid = wr_sel_q ? dbg_axil_awvalid_i : host_axil_awvalid_i;
  wire sel_wvalid = wr_sel_q ? dbg_axil_wvalid_i : host_axil_wvalid_i;
  wire awvalid = sel_awvalid & ~aw_seen_q;
  wire wvalid = sel_wvalid & ~w_seen_q;
  wire awready = m_axil_awready_i & ~aw_seen_q;
  wire wready = m_axil_wready_i & ~w_seen_q;
  wire aw_take = awvalid & awready;
  wire w_take = wvalid & wready;
  wire b_done = m_axil_bvalid_i & m_axil_bready_o;
  wire wr_held = aw_seen_q | w_seen_q;
  wire wr_free = ~awvalid & ~wvalid & (~wr_held | b_done);
  wire host_wr_req = host_axil_awvalid_i | host_axil_wvalid_i;
  wire dbg_wr_req = dbg_axil_awvalid_i | dbg_axil_wvalid_i;
  wire wr_turn = b_done ? ~wr_sel_q : wr_turn_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_sel_q  <= HOST;
      wr_turn_q <= HOST;
      aw_seen_q <= 1'b0;
      w_seen_q  <= 1'b0;
    end else begin
      if (b_done) begin
        aw_seen_q <= 1'b0;
        w_seen_q  <= 1'b0;
      end else begin
        aw_seen_q <= aw_seen_q | aw_take;
        w_seen_q  <= w_seen_q | w_take;
      end
      wr_turn_q <= wr_turn;
      if (wr_free) begin
        wr_sel_q <= dbg_wr_req & (~host_wr_req | (wr_turn == BRIDGE));
      end
    end
  end

  assign m_axil_awvalid_o    = awvalid;
  assign m_axil_awaddr_o     = wr_sel_q ? dbg_axil_awaddr_i : host_axil_awaddr_i;
  assign m_axil_awprot_o     = wr_sel_q ? {PROT_W{1'b0}} : host_axil_awprot_i;
  assign m_axil_wvalid_o     = wvalid;
  assign m_axil_wdata_o      = wr_sel_q ? dbg_axil_wdata_i : host_axil_wdata_i;
  assign m_axil_wstrb_o      = wr_sel_q ? dbg_axil_wstrb_i : host_axil_wstrb_i;
  assign m_axil_bready_o     = wr_sel_q ? dbg_axil_bready_i : host_axil_bready_i;

  assign host_axil_awready_o = awready & (wr_sel_q == HOST);
  assign host_axil_wready_o  = wready & (wr_sel_q == HOST);
  assign host_axil_bvalid_o  = m_axil_bvalid_i & (wr_sel_q == HOST);
  assign host_axil_bresp_o   = m_axil_bresp_i;
  assign dbg_axil_awready_o  = awready & (wr_sel_q == BRIDGE);
  assign dbg_axil_wready_o   = wready & (wr_sel_q == BRIDGE);
  assign dbg_axil_bvalid_o   = m_axil_bvalid_i & (wr_sel_q == BRIDGE);
  assign dbg_axil_bresp_o    = m_axil_bresp_i;

  // READ CHANNEL
  reg  rd_sel_q;
  reg  rd_turn_q;
  reg  ar_seen_q;

  wire sel_arvalid = rd_sel_q ? dbg_axil_arvalid_i : host_axil_arvalid_i;
  wire arvalid = sel_arvalid & ~ar_seen_q;
  wire arready = m_axil_arready_i & ~ar_seen_q;
  wire ar_take = arvalid & arready;
  wire r_done = m_axil_rvalid_i & m_axil_rready_o;
  wire rd_free = ~arvalid & (~ar_seen_q | r_done);
  wire rd_turn = r_done ? ~rd_sel_q : rd_turn_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q  <= HOST;
      rd_turn_q <= HOST;
      ar_seen_q <= 1'b0;
    end else begin
      if (r_done) begin
        ar_seen_q <= 1'b0;
      end else begin
        ar_seen_q <= ar_seen_q | ar_take;
      end
      rd_turn_q <= rd_turn;
      if (rd_free) begin
        rd_sel_q <= dbg_axil_arvalid_i & (~host_axil_arvalid_i | (rd_turn == BRIDGE));
      end
    end
  end

  assign m_axil_arvalid_o    = arvalid;
  assign m_axil_araddr_o     = rd_sel_q ? dbg_axil_araddr_i : host_axil_araddr_i;
  assign m_axil_arprot_o     = rd_sel_q ? {PROT_W{1'b0}} : host_axil_arprot_i;
  assign m_axil_rready_o     = rd_sel_q ? dbg_axil_rready_i : host_axil_rready_i;

  assign host_axil_arready_o = arready & (rd_sel_q == HOST);
  assign host_axil_rvalid_o  = m_axil_rvalid_i & (rd_sel_q == HOST);
  assign host_axil_rdata_o   = m_axil_rdata_i;
  assign host_axil_rresp_o   = m_axil_rresp_i;
  assign dbg_axil_arready_o  = arready & (rd_sel_q == BRIDGE);
  assign dbg_axil_rvalid_o   = m_axil_rvalid_i & (rd_sel_q == BRIDGE);
  assign dbg_axil_rdata_o    = m_axil_rdata_i;
  assign dbg_axil_rresp_o    = m_axil_rresp_i;

endmodule
