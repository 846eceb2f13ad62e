// Formal harness of the host port arbiter between the host and the JTAG bridge

module amu_dbg_access_arb_formal #(
    parameter integer BOUNDED     = 0,  // masters and slave answer in time, grant bound checked
    parameter integer ANSWER_WAIT = 2,  // cycles a master or the slave may hold back
    parameter integer GRANT_WAIT  = 12  // cycles a shown request may wait for its handshake
) (
    input wire        clk_i,
    // host choices
    input wire        host_aw_new,
    input wire        host_w_new,
    input wire        host_ar_new,
    input wire        host_bready,
    input wire        host_rready,
    input wire [15:0] host_awaddr_new,
    input wire [ 2:0] host_awprot_new,
    input wire [31:0] host_wdata_new,
    input wire [ 3:0] host_wstrb_new,
    input wire [15:0] host_araddr_new,
    input wire [ 2:0] host_arprot_new,
    // bridge choices
    input wire        dbg_aw_new,
    input wire        dbg_w_new,
    input wire        dbg_ar_new,
    input wire        dbg_bready,
    input wire        dbg_rready,
    input wire [15:0] dbg_awaddr_new,
    input wire [31:0] dbg_wdata_new,
    input wire [ 3:0] dbg_wstrb_new,
    input wire [15:0] dbg_araddr_new,
    // slave choices
    input wire        slave_awready,
    input wire        slave_wready,
    input wire        slave_arready,
    input wire        slave_bvalid,
    input wire        slave_rvalid,
    input wire [ 1:0] slave_bresp,
    input wire [ 1:0] slave_rresp,
    input wire [31:0] slave_rdata
);

  localparam integer ADDR_W = 16;
  localparam integer DATA_W = 32;
  localparam integer STRB_W = 4;
  localparam integer PROT_W = 3;
  localparam integer COUNT_W = 5;
  localparam HOST = 1'b0;
  localparam BRIDGE = 1'b1;

  // RESET
  reg  started_q = 1'b0;
  wire rst_n = started_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // MASTERS
  // Each master holds a valid and its payload until the handshake, and
  // starts a new address or data beat only after the response to the
  // previous one. The bridge never has a read and a write open together.
  reg               host_awvalid_q;
  reg               host_wvalid_q;
  reg               host_arvalid_q;
  reg [ ADDR_W-1:0] host_awaddr_q;
  reg [ PROT_W-1:0] host_awprot_q;
  reg [ DATA_W-1:0] host_wdata_q;
  reg [ STRB_W-1:0] host_wstrb_q;
  reg [ ADDR_W-1:0] host_araddr_q;
  reg [ PROT_W-1:0] host_arprot_q;
  reg               host_aw_sent_q;  // AW taken, B not yet
  reg               host_w_sent_q;
  reg               host_ar_sent_q;

  reg               dbg_awvalid_q;
  reg               dbg_wvalid_q;
  reg               dbg_arvalid_q;
  reg [ ADDR_W-1:0] dbg_awaddr_q;
  reg [ DATA_W-1:0] dbg_wdata_q;
  reg [ STRB_W-1:0] dbg_wstrb_q;
  reg [ ADDR_W-1:0] dbg_araddr_q;
  reg               dbg_aw_sent_q;
  reg               dbg_w_sent_q;
  reg               dbg_ar_sent_q;

  // WAIT COUNTERS
  // Cycles that a response has waited for its ready, that the slave has
  // held back a ready or a response, and that a master has held back the
  // other half of its write.
  reg [COUNT_W-1:0] host_b_wait_q;
  reg [COUNT_W-1:0] host_r_wait_q;
  reg [COUNT_W-1:0] dbg_b_wait_q;
  reg [COUNT_W-1:0] dbg_r_wait_q;
  reg [COUNT_W-1:0] s_aw_wait_q;
  reg [COUNT_W-1:0] s_w_wait_q;
  reg [COUNT_W-1:0] s_ar_wait_q;
  reg [COUNT_W-1:0] s_b_wait_q;
  reg [COUNT_W-1:0] s_r_wait_q;
  reg [COUNT_W-1:0] host_half_wait_q;
  reg [COUNT_W-1:0] dbg_half_wait_q;
  reg [COUNT_W-1:0] host_aw_grant_q;  // cycles a master's valid has waited
  reg [COUNT_W-1:0] host_w_grant_q;
  reg [COUNT_W-1:0] host_ar_grant_q;
  reg [COUNT_W-1:0] dbg_aw_grant_q;
  reg [COUNT_W-1:0] dbg_w_grant_q;
  reg [COUNT_W-1:0] dbg_ar_grant_q;

  function automatic [COUNT_W-1:0] count_up;
    input [COUNT_W-1:0] count;
    input active;
    begin
      count_up = !active ? {COUNT_W{1'b0}} : count + (count != {COUNT_W{1'b1}});
    end
  endfunction

  wire              bounded = BOUNDED != 0;
  wire              host_bready_now = host_bready | (bounded && host_b_wait_q >= ANSWER_WAIT);
  wire              host_rready_now = host_rready | (bounded && host_r_wait_q >= ANSWER_WAIT);
  wire              dbg_bready_now = dbg_bready | (bounded && dbg_b_wait_q >= ANSWER_WAIT);
  wire              dbg_rready_now = dbg_rready | (bounded && dbg_r_wait_q >= ANSWER_WAIT);
  wire              slave_aw_now = slave_awready | (bounded && s_aw_wait_q >= ANSWER_WAIT);
  wire              slave_w_now = slave_wready | (bounded && s_w_wait_q >= ANSWER_WAIT);
  wire              slave_ar_now = slave_arready | (bounded && s_ar_wait_q >= ANSWER_WAIT);
  wire              slave_b_now = slave_bvalid | (bounded && s_b_wait_q >= ANSWER_WAIT);
  wire              slave_r_now = slave_rvalid | (bounded && s_r_wait_q >= ANSWER_WAIT);
  wire              host_half_now = bounded && host_half_wait_q >= ANSWER_WAIT;
  wire              dbg_half_now = bounded && dbg_half_wait_q >= ANSWER_WAIT;

  // DESIGN
  wire              host_awready;
  wire              host_wready;
  wire              host_bvalid;
  wire [       1:0] host_bresp;
  wire              host_arready;
  wire              host_rvalid;
  wire [DATA_W-1:0] host_rdata;
  wire [       1:0] host_rresp;
  wire              dbg_awready;
  wire              dbg_wready;
  wire              dbg_bvalid;
  wire [       1:0] dbg_bresp;
  wire              dbg_arready;
  wire              dbg_rvalid;
  wire [DATA_W-1:0] dbg_rdata;
  wire [       1:0] dbg_rresp;
  wire              m_awvalid;
  wire              m_awready;
  wire [ADDR_W-1:0] m_awaddr;
  wire [PROT_W-1:0] m_awprot;
  wire              m_wvalid;
  wire              m_wready;
  wire [DATA_W-1:0] m_wdata;
  wire [STRB_W-1:0] m_wstrb;
  wire              m_bvalid;
  wire              m_bready;
  wire              m_arvalid;
  wire              m_arready;
  wire [ADDR_W-1:0] m_araddr;
  wire [PROT_W-1:0] m_arprot;
  wire              m_rvalid;
  wire              m_rready;

  // slave state
  reg               s_aw_done_q;
  reg               s_w_done_q;
  reg               s_ar_done_q;
  reg               s_bvalid_q;
  reg               s_rvalid_q;
  reg  [       1:0] s_bresp_q;
  reg  [       1:0] s_rresp_q;
  reg  [DATA_W-1:0] s_rdata_q;

  amu_dbg_arb u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .host_axil_awvalid_i(host_awvalid_q),
      .host_axil_awready_o(host_awready),
      .host_axil_awaddr_i (host_awaddr_q),
      .host_axil_awprot_i (host_awprot_q),
      .host_axil_wvalid_i (host_wvalid_q),
      .host_axil_wready_o (host_wready),
      .host_axil_wdata_i  (host_wdata_q),
      .host_axil_wstrb_i  (host_wstrb_q),
      .host_axil_bvalid_o (host_bvalid),
      .host_axil_bready_i (host_bready_now),
      .host_axil_bresp_o  (host_bresp),
      .host_axil_arvalid_i(host_arvalid_q),
      .host_axil_arready_o(host_arready),
      .host_axil_araddr_i (host_araddr_q),
      .host_axil_arprot_i (host_arprot_q),
      .host_axil_rvalid_o (host_rvalid),
      .host_axil_rready_i (host_rready_now),
      .host_axil_rdata_o  (host_rdata),
      .host_axil_rresp_o  (host_rresp),
      .dbg_axil_awvalid_i (dbg_awvalid_q),
      .dbg_axil_awready_o (dbg_awready),
      .dbg_axil_awaddr_i  (dbg_awaddr_q),
      .dbg_axil_wvalid_i  (dbg_wvalid_q),
      .dbg_axil_wready_o  (dbg_wready),
      .dbg_axil_wdata_i   (dbg_wdata_q),
      .dbg_axil_wstrb_i   (dbg_wstrb_q),
      .dbg_axil_bvalid_o  (dbg_bvalid),
      .dbg_axil_bready_i  (dbg_bready_now),
      .dbg_axil_bresp_o   (dbg_bresp),
      .dbg_axil_arvalid_i (dbg_arvalid_q),
      .dbg_axil_arready_o (dbg_arready),
      .dbg_axil_araddr_i  (dbg_araddr_q),
      .dbg_axil_rvalid_o  (dbg_rvalid),
      .dbg_axil_rready_i  (dbg_rready_now),
      .dbg_axil_rdata_o   (dbg_rdata),
      .dbg_axil_rresp_o   (dbg_rresp),
      .m_axil_awvalid_o   (m_awvalid),
      .m_axil_awready_i   (m_awready),
      .m_axil_awaddr_o    (m_awaddr),
      .m_axil_awprot_o    (m_awprot),
      .m_axil_wvalid_o    (m_wvalid),
      .m_axil_wready_i    (m_wready),
      .m_axil_wdata_o     (m_wdata),
      .m_axil_wstrb_o     (m_wstrb),
      .m_axil_bvalid_i    (s_bvalid_q),
      .m_axil_bready_o    (m_bready),
      .m_axil_bresp_i     (s_bresp_q),
      .m_axil_arvalid_o   (m_arvalid),
      .m_axil_arready_i   (m_arready),
      .m_axil_araddr_o    (m_araddr),
      .m_axil_arprot_o    (m_arprot),
      .m_axil_rvalid_i    (s_rvalid_q),
      .m_axil_rready_o    (m_rready),
      .m_axil_rdata_i     (s_rdata_q),
      .m_axil_rresp_i     (s_rresp_q)
  );

  // HANDSHAKES
  wire host_aw_take = host_awvalid_q & host_awready;
  wire host_w_take = host_wvalid_q & host_wready;
  wire host_ar_take = host_arvalid_q & host_arready;
  wire host_b_take = host_bvalid & host_bready_now;
  wire host_r_take = host_rvalid & host_rready_now;
  wire dbg_aw_take = dbg_awvalid_q & dbg_awready;
  wire dbg_w_take = dbg_wvalid_q & dbg_wready;
  wire dbg_ar_take = dbg_arvalid_q & dbg_arready;
  wire dbg_b_take = dbg_bvalid & dbg_bready_now;
  wire dbg_r_take = dbg_rvalid & dbg_rready_now;
  wire m_aw_take = m_awvalid & m_awready;
  wire m_w_take = m_wvalid & m_wready;
  wire m_ar_take = m_arvalid & m_arready;
  wire m_b_take = s_bvalid_q & m_bready;
  wire m_r_take = s_rvalid_q & m_rready;

  // SLAVE
  // amu_cfg's port: one write and one read at a time, a response after the
  // address (and data) handshakes, valid and response held until taken.
  assign m_awready = slave_aw_now & ~s_aw_done_q & ~s_bvalid_q;
  assign m_wready  = slave_w_now & ~s_w_done_q & ~s_bvalid_q;
  assign m_arready = slave_ar_now & ~s_ar_done_q & ~s_rvalid_q;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      s_aw_done_q <= 1'b0;
      s_w_done_q  <= 1'b0;
      s_ar_done_q <= 1'b0;
      s_bvalid_q  <= 1'b0;
      s_rvalid_q  <= 1'b0;
    end else begin
      if (s_bvalid_q) begin
        if (m_bready) s_bvalid_q <= 1'b0;
      end else if (s_aw_done_q & s_w_done_q & slave_b_now) begin
        s_bvalid_q  <= 1'b1;
        s_aw_done_q <= 1'b0;
        s_w_done_q  <= 1'b0;
      end else begin
        s_aw_done_q <= s_aw_done_q | m_aw_take;
        s_w_done_q  <= s_w_done_q | m_w_take;
      end
      if (s_rvalid_q) begin
        if (m_rready) s_rvalid_q <= 1'b0;
      end else if (s_ar_done_q & slave_r_now) begin
        s_rvalid_q  <= 1'b1;
        s_ar_done_q <= 1'b0;
      end else begin
        s_ar_done_q <= s_ar_done_q | m_ar_take;
      end
    end
    if (!s_bvalid_q) s_bresp_q <= slave_bresp;
    if (!s_rvalid_q) begin
      s_rresp_q <= slave_rresp;
      s_rdata_q <= slave_rdata;
    end
  end

  wire dbg_write_open = dbg_awvalid_q | dbg_wvalid_q | dbg_aw_sent_q | dbg_w_sent_q;
  wire dbg_read_open = dbg_arvalid_q | dbg_ar_sent_q;

  // MASTER STATE
  always @(posedge clk_i) begin
    if (!rst_n) begin
      host_awvalid_q <= 1'b0;
      host_wvalid_q  <= 1'b0;
      host_arvalid_q <= 1'b0;
      host_aw_sent_q <= 1'b0;
      host_w_sent_q  <= 1'b0;
      host_ar_sent_q <= 1'b0;
      dbg_awvalid_q  <= 1'b0;
      dbg_wvalid_q   <= 1'b0;
      dbg_arvalid_q  <= 1'b0;
      dbg_aw_sent_q  <= 1'b0;
      dbg_w_sent_q   <= 1'b0;
      dbg_ar_sent_q  <= 1'b0;
    end else begin
      // host write
      if (host_b_take) begin
        host_aw_sent_q <= 1'b0;
        host_w_sent_q  <= 1'b0;
      end else begin
        host_aw_sent_q <= host_aw_sent_q | host_aw_take;
        host_w_sent_q  <= host_w_sent_q | host_w_take;
      end
      if (host_aw_take) begin
        host_awvalid_q <= 1'b0;
      end else if (!host_awvalid_q && !host_aw_sent_q && (host_aw_new || host_half_now)) begin
        host_awvalid_q <= 1'b1;
      end
      if (host_w_take) begin
        host_wvalid_q <= 1'b0;
      end else if (!host_wvalid_q && !host_w_sent_q && (host_w_new || host_half_now)) begin
        host_wvalid_q <= 1'b1;
      end
      // host read
      if (host_r_take) begin
        host_ar_sent_q <= 1'b0;
      end else begin
        host_ar_sent_q <= host_ar_sent_q | host_ar_take;
      end
      if (host_ar_take) begin
        host_arvalid_q <= 1'b0;
      end else if (!host_arvalid_q && !host_ar_sent_q && host_ar_new) begin
        host_arvalid_q <= 1'b1;
      end
      // bridge, one access at a time
      if (dbg_b_take) begin
        dbg_aw_sent_q <= 1'b0;
        dbg_w_sent_q  <= 1'b0;
      end else begin
        dbg_aw_sent_q <= dbg_aw_sent_q | dbg_aw_take;
        dbg_w_sent_q  <= dbg_w_sent_q | dbg_w_take;
      end
      if (dbg_r_take) begin
        dbg_ar_sent_q <= 1'b0;
      end else begin
        dbg_ar_sent_q <= dbg_ar_sent_q | dbg_ar_take;
      end
      if (dbg_aw_take) begin
        dbg_awvalid_q <= 1'b0;
      end else if (!dbg_awvalid_q && !dbg_aw_sent_q && !dbg_read_open
                   && (dbg_aw_new || dbg_half_now)) begin
        dbg_awvalid_q <= 1'b1;
      end
      if (dbg_w_take) begin
        dbg_wvalid_q <= 1'b0;
      end else if (!dbg_wvalid_q && !dbg_w_sent_q && !dbg_read_open
                   && (dbg_w_new || dbg_half_now)) begin
        dbg_wvalid_q <= 1'b1;
      end
      if (dbg_ar_take) begin
        dbg_arvalid_q <= 1'b0;
      end else if (!dbg_arvalid_q && !dbg_ar_sent_q && !dbg_write_open && !dbg_aw_new
                   && !dbg_w_new && dbg_ar_new) begin
        dbg_arvalid_q <= 1'b1;
      end
    end
    if (!host_awvalid_q) begin
      host_awaddr_q <= host_awaddr_new;
      host_awprot_q <= host_awprot_new;
    end
    if (!host_wvalid_q) begin
      host_wdata_q <= host_wdata_new;
      host_wstrb_q <= host_wstrb_new;
    end
    if (!host_arvalid_q) begin
      host_araddr_q <= host_araddr_new;
      host_arprot_q <= host_arprot_new;
    end
    if (!dbg_awvalid_q) dbg_awaddr_q <= dbg_awaddr_new;
    if (!dbg_wvalid_q) begin
      dbg_wdata_q <= dbg_wdata_new;
      dbg_wstrb_q <= dbg_wstrb_new;
    end
    if (!dbg_arvalid_q) dbg_araddr_q <= dbg_araddr_new;
  end

  always @(posedge clk_i) begin
    host_b_wait_q <= count_up(host_b_wait_q, rst_n & host_bvalid & ~host_bready_now);
    host_r_wait_q <= count_up(host_r_wait_q, rst_n & host_rvalid & ~host_rready_now);
    dbg_b_wait_q <= count_up(dbg_b_wait_q, rst_n & dbg_bvalid & ~dbg_bready_now);
    dbg_r_wait_q <= count_up(dbg_r_wait_q, rst_n & dbg_rvalid & ~dbg_rready_now);
    s_aw_wait_q <= count_up(s_aw_wait_q, rst_n & m_awvalid & ~m_awready);
    s_w_wait_q <= count_up(s_w_wait_q, rst_n & m_wvalid & ~m_wready);
    s_ar_wait_q <= count_up(s_ar_wait_q, rst_n & m_arvalid & ~m_arready);
    s_b_wait_q <= count_up(s_b_wait_q, rst_n & s_aw_done_q & s_w_done_q & ~s_bvalid_q);
    s_r_wait_q <= count_up(s_r_wait_q, rst_n & s_ar_done_q & ~s_rvalid_q);
    host_half_wait_q <= count_up(
        host_half_wait_q,
        rst_n & ((host_aw_sent_q | host_awvalid_q) ^ (host_w_sent_q | host_wvalid_q))
    );
    dbg_half_wait_q <= count_up(
        dbg_half_wait_q, rst_n & ((dbg_aw_sent_q | dbg_awvalid_q) ^ (dbg_w_sent_q | dbg_wvalid_q))
    );
    host_aw_grant_q <= count_up(host_aw_grant_q, rst_n & host_awvalid_q & ~host_awready);
    host_w_grant_q <= count_up(host_w_grant_q, rst_n & host_wvalid_q & ~host_wready);
    host_ar_grant_q <= count_up(host_ar_grant_q, rst_n & host_arvalid_q & ~host_arready);
    dbg_aw_grant_q <= count_up(dbg_aw_grant_q, rst_n & dbg_awvalid_q & ~dbg_awready);
    dbg_w_grant_q <= count_up(dbg_w_grant_q, rst_n & dbg_wvalid_q & ~dbg_wready);
    dbg_ar_grant_q <= count_up(dbg_ar_grant_q, rst_n & dbg_arvalid_q & ~dbg_arready);
  end

  // MODEL OF THE OFFER
  // The offer and the turn of each channel follow the Arbiter section of
  // interface.rst, from that channel's own signals only.
  reg  wr_offer_q;
  reg  wr_turn_q;
  reg  wr_owner_q;  // master of the write transaction in progress
  reg  wr_open_q;
  reg  rd_offer_q;
  reg  rd_turn_q;
  reg  rd_owner_q;
  reg  rd_open_q;

  wire wr_first = host_aw_take | host_w_take | dbg_aw_take | dbg_w_take;
  wire wr_master = dbg_aw_take | dbg_w_take;
  wire aw_hidden = host_aw_sent_q | dbg_aw_sent_q;
  wire w_hidden = host_w_sent_q | dbg_w_sent_q;
  wire ar_hidden = host_ar_sent_q | dbg_ar_sent_q;
  wire shown_aw = (wr_offer_q ? dbg_awvalid_q : host_awvalid_q) & ~aw_hidden;
  wire shown_w = (wr_offer_q ? dbg_wvalid_q : host_wvalid_q) & ~w_hidden;
  wire shown_ar = (rd_offer_q ? dbg_arvalid_q : host_arvalid_q) & ~ar_hidden;
  wire wr_shown = shown_aw | shown_w;
  wire wr_end = m_b_take;
  wire wr_turn_now = wr_end ? ~wr_owner_q : wr_turn_q;
  wire host_wr_request = host_awvalid_q | host_wvalid_q;
  wire dbg_wr_request = dbg_awvalid_q | dbg_wvalid_q;
  wire rd_end = m_r_take;
  wire rd_turn_now = rd_end ? ~rd_owner_q : rd_turn_q;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      wr_offer_q <= HOST;
      wr_turn_q  <= HOST;
      wr_open_q  <= 1'b0;
      rd_offer_q <= HOST;
      rd_turn_q  <= HOST;
      rd_open_q  <= 1'b0;
    end else begin
      wr_turn_q <= wr_turn_now;
      if (wr_end) begin
        wr_open_q <= 1'b0;
      end else if (wr_first && !wr_open_q) begin
        wr_open_q  <= 1'b1;
        wr_owner_q <= wr_master;
      end
      if (!wr_shown && (!wr_open_q || wr_end)) begin
        wr_offer_q <= dbg_wr_request && (!host_wr_request || wr_turn_now == BRIDGE);
      end
      rd_turn_q <= rd_turn_now;
      if (rd_end) begin
        rd_open_q <= 1'b0;
      end else if ((host_ar_take || dbg_ar_take) && !rd_open_q) begin
        rd_open_q  <= 1'b1;
        rd_owner_q <= dbg_ar_take;
      end
      if (!shown_ar && (!rd_open_q || rd_end)) begin
        rd_offer_q <= dbg_arvalid_q && (!host_arvalid_q || rd_turn_now == BRIDGE);
      end
    end
  end

  // PROPERTIES
  wire [ADDR_W-1:0] wr_addr = wr_offer_q ? dbg_awaddr_q : host_awaddr_q;
  wire [DATA_W-1:0] wr_data = wr_offer_q ? dbg_wdata_q : host_wdata_q;
  wire [STRB_W-1:0] wr_strb = wr_offer_q ? dbg_wstrb_q : host_wstrb_q;
  wire [PROT_W-1:0] wr_prot = wr_offer_q ? {PROT_W{1'b0}} : host_awprot_q;
  wire [ADDR_W-1:0] rd_addr = rd_offer_q ? dbg_araddr_q : host_araddr_q;
  wire [PROT_W-1:0] rd_prot = rd_offer_q ? {PROT_W{1'b0}} : host_arprot_q;

  always @* begin
    if (rst_n) begin
      // one handshake of amu_cfg's port per handshake of one master, same payload
      p_aw_passed :
      assert (m_aw_take == (host_aw_take || dbg_aw_take)
          && !(host_aw_take && dbg_aw_take) && (!m_awvalid || (m_awaddr == wr_addr
          && m_awprot == wr_prot)));
      p_w_passed :
      assert (m_w_take == (host_w_take || dbg_w_take)
          && !(host_w_take && dbg_w_take) && (!m_wvalid || (m_wdata == wr_data
          && m_wstrb == wr_strb)));
      p_ar_passed :
      assert (m_ar_take == (host_ar_take || dbg_ar_take)
          && !(host_ar_take && dbg_ar_take) && (!m_arvalid || (m_araddr == rd_addr
          && m_arprot == rd_prot)));
      // the channel stays with the master of its first handshake
      p_write_one_owner :
      assert (!wr_open_q
          || !(wr_owner_q ? host_aw_take || host_w_take : dbg_aw_take || dbg_w_take));
      p_read_one_owner : assert (!rd_open_q || !(rd_owner_q ? host_ar_take : dbg_ar_take));
      // exactly one response, to the master of the transaction
      p_b_to_owner :
      assert (host_bvalid == (s_bvalid_q && wr_open_q && wr_owner_q == HOST)
          && dbg_bvalid == (s_bvalid_q && wr_open_q && wr_owner_q == BRIDGE)
          && (!s_bvalid_q || wr_open_q) && host_bresp == s_bresp_q && dbg_bresp == s_bresp_q
          && (!s_bvalid_q || m_bready == (wr_owner_q ? dbg_bready_now : host_bready_now)));
      p_r_to_owner :
      assert (host_rvalid == (s_rvalid_q && rd_open_q && rd_owner_q == HOST)
          && dbg_rvalid == (s_rvalid_q && rd_open_q && rd_owner_q == BRIDGE)
          && (!s_rvalid_q || rd_open_q) && host_rdata == s_rdata_q && dbg_rdata == s_rdata_q
          && host_rresp == s_rresp_q && dbg_rresp == s_rresp_q
          && (!s_rvalid_q || m_rready == (rd_owner_q ? dbg_rready_now : host_rready_now)));
      p_b_once : assert (!host_b_take || (host_aw_sent_q && host_w_sent_q));
      p_b_once_bridge : assert (!dbg_b_take || (dbg_aw_sent_q && dbg_w_sent_q));
      p_r_once : assert (!host_r_take || host_ar_sent_q);
      p_r_once_bridge : assert (!dbg_r_take || dbg_ar_sent_q);
      // each channel is offered as the Arbiter section says, from its own signals
      p_write_offer :
      assert (m_awvalid == shown_aw && m_wvalid == shown_w
          && host_awready == (m_awready && wr_offer_q == HOST && !aw_hidden)
          && dbg_awready == (m_awready && wr_offer_q == BRIDGE && !aw_hidden)
          && host_wready == (m_wready && wr_offer_q == HOST && !w_hidden)
          && dbg_wready == (m_wready && wr_offer_q == BRIDGE && !w_hidden));
      p_read_offer :
      assert (m_arvalid == shown_ar
          && host_arready == (m_arready && rd_offer_q == HOST && !ar_hidden)
          && dbg_arready == (m_arready && rd_offer_q == BRIDGE && !ar_hidden));
      if (bounded) begin
        p_grant_bound :
        assert (host_aw_grant_q < GRANT_WAIT && host_w_grant_q < GRANT_WAIT
            && host_ar_grant_q < GRANT_WAIT && dbg_aw_grant_q < GRANT_WAIT
            && dbg_w_grant_q < GRANT_WAIT && dbg_ar_grant_q < GRANT_WAIT);
      end
      c_read_write_apart : cover (wr_open_q && rd_open_q && wr_owner_q != rd_owner_q);
      c_bridge_turn : cover (dbg_aw_take && host_awvalid_q);
      c_host_turn : cover (host_ar_take && dbg_arvalid_q);
    end
  end

  // INDUCTION INVARIANTS
  // These tie the model and the masters to the arbiter's registers so that
  // k-induction closes. They are proof aids, not rules.
  wire host_wr_sent = host_aw_sent_q | host_w_sent_q;
  wire dbg_wr_sent = dbg_aw_sent_q | dbg_w_sent_q;

  always @* begin
    if (rst_n) begin
      i_write_select : assert (u_dut.wr_sel_q == wr_offer_q && u_dut.wr_turn_q == wr_turn_q);
      i_read_select : assert (u_dut.rd_sel_q == rd_offer_q && u_dut.rd_turn_q == rd_turn_q);
      i_write_seen : assert (u_dut.aw_seen_q == aw_hidden && u_dut.w_seen_q == w_hidden);
      i_read_seen : assert (u_dut.ar_seen_q == ar_hidden);
      i_write_open :
      assert (wr_open_q == (host_wr_sent | dbg_wr_sent) && !(host_wr_sent
          && dbg_wr_sent) && (!wr_open_q || (wr_owner_q == dbg_wr_sent
          && wr_offer_q == wr_owner_q)));
      i_read_open :
      assert (rd_open_q == (host_ar_sent_q | dbg_ar_sent_q) && !(host_ar_sent_q
          && dbg_ar_sent_q) && (!rd_open_q || (rd_owner_q == dbg_ar_sent_q
          && rd_offer_q == rd_owner_q)));
      i_slave_write :
      assert (s_aw_done_q == (aw_hidden && !s_bvalid_q) && s_w_done_q == (w_hidden
          && !s_bvalid_q) && (!s_bvalid_q || (aw_hidden && w_hidden)));
      i_slave_read :
      assert (s_ar_done_q == (ar_hidden && !s_rvalid_q) && (!s_rvalid_q || ar_hidden));
      i_valid_not_sent :
      assert (!(host_awvalid_q && host_aw_sent_q)
          && !(host_wvalid_q && host_w_sent_q) && !(host_arvalid_q && host_ar_sent_q)
          && !(dbg_awvalid_q && dbg_aw_sent_q) && !(dbg_wvalid_q && dbg_w_sent_q)
          && !(dbg_arvalid_q && dbg_ar_sent_q));
      i_bridge_one : assert (!(dbg_write_open && dbg_read_open));
    end
  end

endmodule
