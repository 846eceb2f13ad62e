// Assertions on the TCK-core handshake, the bridge's AXI4-Lite master and the host port arbiter

module amu_dbg_access_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        tck_i,
    input logic        tck_rst_ni,
    // handshake, TCK side
    input logic        tck_req,
    input logic        tck_ack,
    input logic        tck_core_up,
    input logic        req_write,
    input logic [15:0] req_addr,
    input logic [31:0] req_wdata,
    // handshake, core side
    input logic        core_req,
    input logic        core_ack,
    input logic [ 1:0] resp_code,
    input logic [31:0] resp_data,
    // bridge master
    input logic        dbg_awvalid,
    input logic        dbg_awready,
    input logic [15:0] dbg_awaddr,
    input logic        dbg_wvalid,
    input logic        dbg_wready,
    input logic [31:0] dbg_wdata,
    input logic        dbg_bvalid,
    input logic        dbg_bready,
    input logic        dbg_arvalid,
    input logic        dbg_arready,
    input logic [15:0] dbg_araddr,
    input logic        dbg_rvalid,
    input logic        dbg_rready,
    // host port and amu_cfg's port
    input logic        s_axil_awvalid_i,
    input logic        s_axil_awready_o,
    input logic        s_axil_wvalid_i,
    input logic        s_axil_wready_o,
    input logic        s_axil_bvalid_o,
    input logic        s_axil_bready_i,
    input logic        s_axil_arvalid_i,
    input logic        s_axil_arready_o,
    input logic        s_axil_rvalid_o,
    input logic        s_axil_rready_i,
    input logic        m_axil_awready_i,
    input logic        m_axil_wready_i,
    input logic        m_axil_bvalid_i,
    input logic        m_axil_arready_i,
    input logic        m_axil_rvalid_i
);

  `include "amu_defs.vh"

  // HANDSHAKE, TCK SIDE
  a_req_after_ack_low :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni) $rose(tck_req) |-> !$past(tck_ack))
  else $error("amu_dbg_access: request raised while the answer was still high");

  a_req_payload_held :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
      tck_req |-> $stable({req_write, req_addr, req_wdata}))
  else $error("amu_dbg_access: request payload changed while the request was high");

  a_req_drop_cause :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
      $fell(tck_req) && $past(tck_rst_ni) |-> $past(tck_ack) || !$past(tck_core_up))
  else $error("amu_dbg_access: request lowered without an answer or a core reset");

  // HANDSHAKE, CORE SIDE
  a_ack_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_ack |-> $past(core_req))
  else $error("amu_dbg_access: answer high without a request");

  a_ack_drop_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(core_ack) |-> !$past(core_req))
  else $error("amu_dbg_access: answer lowered while the request was high");

  a_resp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_ack && $past(core_ack) |-> $stable({resp_code, resp_data}))
  else $error("amu_dbg_access: answer payload changed while the answer was high");

  a_resp_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_ack |-> resp_code != DBG_ST_BUSY)
  else $error("amu_dbg_access: answer with the BUSY code");

  // BRIDGE MASTER
  a_dbg_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_awvalid && !dbg_awready |=> dbg_awvalid && $stable(dbg_awaddr))
  else $error("amu_dbg_access: bridge dropped or changed AW before awready");

  a_dbg_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_wvalid && !dbg_wready |=> dbg_wvalid && $stable(dbg_wdata))
  else $error("amu_dbg_access: bridge dropped or changed W before wready");

  a_dbg_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_arvalid && !dbg_arready |=> dbg_arvalid && $stable(dbg_araddr))
  else $error("amu_dbg_access: bridge dropped or changed AR before arready");

  a_dbg_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((dbg_awvalid || dbg_wvalid) && dbg_arvalid))
  else $error("amu_dbg_access: bridge issued a read and a write together");

  // ARBITER BOOKKEEPING
  logic host_aw_take, host_w_take, host_ar_take;
  logic dbg_aw_take, dbg_w_take, dbg_ar_take;
  logic b_done, r_done;
  assign host_aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign host_w_take  = s_axil_wvalid_i && s_axil_wready_o;
  assign host_ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign dbg_aw_take  = dbg_awvalid && dbg_awready;
  assign dbg_w_take   = dbg_wvalid && dbg_wready;
  assign dbg_ar_take  = dbg_arvalid && dbg_arready;
  assign b_done       = (s_axil_bvalid_o && s_axil_bready_i) || (dbg_bvalid && dbg_bready);
  assign r_done       = (s_axil_rvalid_o && s_axil_rready_i) || (dbg_rvalid && dbg_rready);

  logic wr_open_q, wr_dbg_q, rd_open_q, rd_dbg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_open_q <= 1'b0;
      wr_dbg_q  <= 1'b0;
      rd_open_q <= 1'b0;
      rd_dbg_q  <= 1'b0;
    end else begin
      if (b_done) begin
        wr_open_q <= 1'b0;
      end else if (host_aw_take || host_w_take || dbg_aw_take || dbg_w_take) begin
        wr_open_q <= 1'b1;
        wr_dbg_q  <= dbg_aw_take || dbg_w_take;
      end
      if (r_done) begin
        rd_open_q <= 1'b0;
      end else if (host_ar_take || dbg_ar_take) begin
        rd_open_q <= 1'b1;
        rd_dbg_q  <= dbg_ar_take;
      end
    end
  end

  // ARBITER
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((host_aw_take || host_w_take) && (dbg_aw_take || dbg_w_take))
      && !(wr_open_q && (wr_dbg_q ? (host_aw_take || host_w_take) : (dbg_aw_take || dbg_w_take))))
  else $error("amu_dbg_access: write channel taken by both masters");

  a_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(host_ar_take && dbg_ar_take) && !(rd_open_q && (rd_dbg_q ? host_ar_take : dbg_ar_take)))
  else $error("amu_dbg_access: read channel taken by both masters");

  a_b_to_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axil_bvalid_i |-> wr_open_q && (wr_dbg_q ? dbg_bvalid && !s_axil_bvalid_o
      : s_axil_bvalid_o && !dbg_bvalid))
  else $error("amu_dbg_access: write response not routed to the master that issued the write");

  a_r_to_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axil_rvalid_i |-> rd_open_q && (rd_dbg_q ? dbg_rvalid && !s_axil_rvalid_o
      : s_axil_rvalid_o && !dbg_rvalid))
  else $error("amu_dbg_access: read response not routed to the master that issued the read");

  // With the bridge idle the host port sees amu_cfg's own readies and responses.
  a_host_write_transparent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$past(dbg_awvalid || dbg_wvalid) && !(wr_open_q && wr_dbg_q)
      |-> s_axil_awready_o == m_axil_awready_i && s_axil_wready_o == m_axil_wready_i
      && s_axil_bvalid_o == m_axil_bvalid_i)
  else $error("amu_dbg_access: host write channel delayed while the bridge was idle");

  a_host_read_transparent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$past(dbg_arvalid) && !(rd_open_q && rd_dbg_q)
      |-> s_axil_arready_o == m_axil_arready_i && s_axil_rvalid_o == m_axil_rvalid_i)
  else $error("amu_dbg_access: host read channel delayed while the bridge was idle");

endmodule
