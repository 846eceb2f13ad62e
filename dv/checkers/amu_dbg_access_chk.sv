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
    input logic        core_issue_state,
    input logic        core_up,
    input logic        core_up_seen,
    // bridge master
    input logic        dbg_awvalid,
    input logic        dbg_awready,
    input logic [15:0] dbg_awaddr,
    input logic        dbg_wvalid,
    input logic        dbg_wready,
    input logic [31:0] dbg_wdata,
    input logic        dbg_bvalid,
    input logic        dbg_bready,
    input logic [ 1:0] dbg_bresp,
    input logic        dbg_arvalid,
    input logic        dbg_arready,
    input logic [15:0] dbg_araddr,
    input logic        dbg_rvalid,
    input logic        dbg_rready,
    input logic [31:0] dbg_rdata,
    input logic [ 1:0] dbg_rresp,
    input logic [ 3:0] dbg_wstrb,
    // host port and amu_cfg's port
    input logic        s_axil_awvalid_i,
    input logic        s_axil_awready_o,
    input logic [15:0] s_axil_awaddr_i,
    input logic [ 2:0] s_axil_awprot_i,
    input logic        s_axil_wvalid_i,
    input logic        s_axil_wready_o,
    input logic [31:0] s_axil_wdata_i,
    input logic [ 3:0] s_axil_wstrb_i,
    input logic        s_axil_bvalid_o,
    input logic        s_axil_bready_i,
    input logic        s_axil_arvalid_i,
    input logic        s_axil_arready_o,
    input logic [15:0] s_axil_araddr_i,
    input logic [ 2:0] s_axil_arprot_i,
    input logic        s_axil_rvalid_o,
    input logic        s_axil_rready_i,
    input logic        m_axil_awvalid_o,
    input logic        m_axil_awready_i,
    input logic [15:0] m_axil_awaddr_o,
    input logic [ 2:0] m_axil_awprot_o,
    input logic        m_axil_wvalid_o,
    input logic        m_axil_wready_i,
    input logic [31:0] m_axil_wdata_o,
    input logic [ 3:0] m_axil_wstrb_o,
    input logic        m_axil_bvalid_i,
    input logic        m_axil_bready_o,
    input logic        m_axil_arvalid_o,
    input logic        m_axil_arready_i,
    input logic [15:0] m_axil_araddr_o,
    input logic [ 2:0] m_axil_arprot_o,
    input logic        m_axil_rvalid_i,
    input logic        m_axil_rready_o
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
  p_write_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((host_aw_take || host_w_take) && (dbg_aw_take || dbg_w_take))
      && !(wr_open_q && (wr_dbg_q ? (host_aw_take || host_w_take) : (dbg_aw_take || dbg_w_take))))
  else $error("amu_dbg_access: write channel taken by both masters");

  p_read_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(host_ar_take && dbg_ar_take) && !(rd_open_q && (rd_dbg_q ? host_ar_take : dbg_ar_take)))
  else $error("amu_dbg_access: read channel taken by both masters");

  p_b_to_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axil_bvalid_i |-> wr_open_q && (wr_dbg_q ? dbg_bvalid && !s_axil_bvalid_o
      : s_axil_bvalid_o && !dbg_bvalid))
  else $error("amu_dbg_access: write response not routed to the master that issued the write");

  p_r_to_owner :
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

  // CROSSING RULES OF THE FORMAL HARNESS
  // Epochs count the raised requests. The core side's accesses, resets and
  // answers are stamped with the epoch they belong to.
  localparam integer ANSWER_EDGES = 11;
  localparam integer SETTLE_EDGES = 14;
  localparam integer AGREE_EDGES = 9;
  localparam integer START_CYCLES = 4;

  int unsigned        raises = 0;
  int unsigned        core_resets = 0;
  int unsigned        raise_resets = 0;  // core resets counted at the latest raise
  bit                 raise_in_start = 1'b0;  // the latest raise met the core side's start phase
  int unsigned        core_up_cycles;
  int unsigned        issued_epoch;  // epoch of the latest access, 0 for none
  int unsigned        issued_resets;  // core resets counted at the latest access
  int unsigned        failed_epoch = 0;  // latest epoch ended FAILED without an answer
  int unsigned        done_epoch;  // epoch of the latest completed access
  bit          [ 1:0] done_code;
  bit          [31:0] done_data;
  logic               issue_valid_q;

  always @(negedge rst_ni) core_resets <= core_resets + 1;

  always @(posedge tck_req) begin
    raises         <= raises + 1;
    raise_resets   <= core_resets;
    raise_in_start <= !rst_ni || core_up_cycles < START_CYCLES;
  end

  logic issue, complete;
  assign issue = (dbg_awvalid || dbg_arvalid) && !issue_valid_q;
  assign complete = (dbg_bvalid && dbg_bready) || (dbg_rvalid && dbg_rready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_up_cycles <= 0;
      issue_valid_q  <= 1'b0;
    end else begin
      if (core_up_cycles < START_CYCLES) core_up_cycles <= core_up_cycles + 1;
      issue_valid_q <= dbg_awvalid || dbg_arvalid;
    end
  end

  // An answer given before a core reset may still be taken after it.
  always_ff @(posedge clk_i) begin
    if (rst_ni && issue) begin
      issued_epoch  <= raises;
      issued_resets <= core_resets;
    end
    if (rst_ni && complete) begin
      done_epoch <= issued_epoch;
      done_code  <= (dbg_bvalid ? dbg_bresp : dbg_rresp) == 2'b00 ? DBG_ST_DONE : DBG_ST_FAILED;
      done_data  <= dbg_rvalid && dbg_rresp == 2'b00 ? dbg_rdata : 32'h0;
    end
  end

  p_access_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> raises != 0)
  else $error("amu_dbg_access: bridge access issued with no request raised");

  p_access_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> raises != issued_epoch)
  else $error("amu_dbg_access: second bridge access for one request");

  p_access_not_after_core_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> raise_resets == core_resets)
  else $error("amu_dbg_access: bridge access issued for a request raised before a core reset");

  p_access_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> (req_write ? dbg_awvalid && dbg_wvalid && dbg_awaddr == req_addr
      && dbg_wdata == req_wdata && dbg_wstrb == 4'hF : dbg_arvalid && dbg_araddr == req_addr))
  else $error("amu_dbg_access: bridge access does not carry the raised request");

  p_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> $past({req_write, req_addr, req_wdata})
      == $past({req_write, req_addr, req_wdata}, 2))
  else $error("amu_dbg_access: request payload changed in the core cycle before it was taken");

  // The TCK side ends a request FAILED at an edge at which it sees the
  // request high, the answer low and the core in reset.
  logic fail_end;
  assign fail_end = tck_req && !tck_ack && !tck_core_up;

  always @(posedge tck_i) begin
    if (tck_rst_ni && fail_end) failed_epoch <= raises;
  end

  p_failed_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> failed_epoch != raises)
  else $error("amu_dbg_access: bridge access issued for a request already ended FAILED");

  p_failed_issue_reset :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
      fail_end |-> !(issued_epoch == raises && issued_resets == core_resets))
  else $error("amu_dbg_access: request ended FAILED after an access issued and not reset");

  // An answer is taken at the TCK edge at which the request is high and the
  // answer is seen high.
  logic answer_matches;
  assign answer_matches = (done_epoch == raises && resp_code == done_code
      && (done_code != DBG_ST_DONE || resp_data == done_data))
      || (resp_code == DBG_ST_FAILED && (raise_resets != core_resets || raise_in_start))
      || (resp_code == DBG_ST_DISABLED && issued_epoch != raises);

  p_answer_outcome :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni) tck_req && tck_ack |-> answer_matches)
  else $error("amu_dbg_access: answer taken is not the outcome of the raised request");

  // A change of one status bit is taken whole, either way. Any other change
  // in the TCK period before the take can tear.
  p_answer_held :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
      tck_req && tck_ack |-> resp_data == $past(resp_data)
      && $countones(resp_code ^ $past(resp_code)) <= 1)
  else $error("amu_dbg_access: answer payload changed in the TCK period before it was taken");

  // Bounds of the crossing's own share. TCK edges at which the core side
  // has its AXI4-Lite access open are not counted, because the slave's time
  // is not bounded here. A core reset since the last TCK edge restarts the
  // counts at this edge, so it excuses the edge.
  int unsigned busy_edges;
  int unsigned quiet_edges;
  int unsigned resets_seen;
  logic quiet;
  assign quiet = !tck_req && !tck_ack && !core_req && !core_ack && tck_core_up && !core_issue_state
      && core_up && core_up_seen;

  always_ff @(posedge tck_i or negedge tck_rst_ni) begin
    if (!tck_rst_ni) begin
      busy_edges  <= 0;
      quiet_edges <= 0;
      resets_seen <= core_resets;
    end else begin
      resets_seen <= core_resets;
      if (!tck_req) busy_edges <= 0;
      else if (!core_issue_state) busy_edges <= busy_edges + 1;
      if (tck_req || !rst_ni || resets_seen != core_resets) quiet_edges <= 0;
      else if (!core_issue_state && quiet_edges < SETTLE_EDGES) quiet_edges <= quiet_edges + 1;
    end
  end

  p_answer_bound :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni) busy_edges <= ANSWER_EDGES)
  else $error("amu_dbg_access: bridge request open for more TCK edges than the crossing needs");

  p_settle_bound :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
      quiet_edges >= SETTLE_EDGES && !tck_req && resets_seen == core_resets |-> quiet)
  else $error("amu_dbg_access: handshake not back to rest after a request or a reset");

  // Agreement after a reset of either side, as long as no request has been
  // raised since
  int unsigned agree_edges;
  bit          after_reset;
  logic        req_seen;

  always_ff @(posedge tck_i or negedge tck_rst_ni) begin
    if (!tck_rst_ni) begin
      agree_edges <= 0;
      after_reset <= 1'b1;
      req_seen    <= 1'b0;
    end else if (!rst_ni || resets_seen != core_resets) begin
      agree_edges <= 0;
      after_reset <= 1'b1;
      req_seen    <= tck_req;
    end else begin
      req_seen <= tck_req;
      if (tck_req && !req_seen) after_reset <= 1'b0;
      if (!core_issue_state && agree_edges < AGREE_EDGES) agree_edges <= agree_edges + 1;
    end
  end

  p_agree_after_reset :
  assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
      after_reset && agree_edges >= AGREE_EDGES && !tck_req && resets_seen == core_resets |-> quiet)
  else $error("amu_dbg_access: both sides not at rest after a reset with no request since");

  // ARBITER RULES OF THE FORMAL HARNESS
  logic m_aw_take, m_w_take, m_ar_take;
  assign m_aw_take = m_axil_awvalid_o && m_axil_awready_i;
  assign m_w_take  = m_axil_wvalid_o && m_axil_wready_i;
  assign m_ar_take = m_axil_arvalid_o && m_axil_arready_i;

  p_aw_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_aw_take == (host_aw_take || dbg_aw_take) && !(host_aw_take && dbg_aw_take)
      && (!host_aw_take || (m_axil_awaddr_o == s_axil_awaddr_i
      && m_axil_awprot_o == s_axil_awprot_i))
      && (!dbg_aw_take || (m_axil_awaddr_o == dbg_awaddr && m_axil_awprot_o == 3'd0)))
  else $error("amu_dbg_access: AW at amu_cfg does not match exactly one master's AW");

  p_w_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_w_take == (host_w_take || dbg_w_take) && !(host_w_take && dbg_w_take)
      && (!host_w_take || (m_axil_wdata_o == s_axil_wdata_i && m_axil_wstrb_o == s_axil_wstrb_i))
      && (!dbg_w_take || (m_axil_wdata_o == dbg_wdata && m_axil_wstrb_o == dbg_wstrb)))
  else $error("amu_dbg_access: W at amu_cfg does not match exactly one master's W");

  p_ar_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_ar_take == (host_ar_take || dbg_ar_take) && !(host_ar_take && dbg_ar_take)
      && (!host_ar_take || (m_axil_araddr_o == s_axil_araddr_i
      && m_axil_arprot_o == s_axil_arprot_i))
      && (!dbg_ar_take || (m_axil_araddr_o == dbg_araddr && m_axil_arprot_o == 3'd0)))
  else $error("amu_dbg_access: AR at amu_cfg does not match exactly one master's AR");

  p_b_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_done |-> wr_open_q)
  else $error("amu_dbg_access: write response without a write in progress");

  p_r_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_done |-> rd_open_q)
  else $error("amu_dbg_access: read response without a read in progress");

  // Halves of each master taken and not yet answered
  logic host_b_take, host_r_take, dbg_b_take, dbg_r_take;
  logic host_aw_sent_q, host_w_sent_q, host_ar_sent_q;
  logic dbg_aw_sent_q, dbg_w_sent_q, dbg_ar_sent_q;
  assign host_b_take = s_axil_bvalid_o && s_axil_bready_i;
  assign host_r_take = s_axil_rvalid_o && s_axil_rready_i;
  assign dbg_b_take  = dbg_bvalid && dbg_bready;
  assign dbg_r_take  = dbg_rvalid && dbg_rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_aw_sent_q <= 1'b0;
      host_w_sent_q  <= 1'b0;
      host_ar_sent_q <= 1'b0;
      dbg_aw_sent_q  <= 1'b0;
      dbg_w_sent_q   <= 1'b0;
      dbg_ar_sent_q  <= 1'b0;
    end else begin
      host_aw_sent_q <= (host_aw_sent_q && !host_b_take) || host_aw_take;
      host_w_sent_q  <= (host_w_sent_q && !host_b_take) || host_w_take;
      host_ar_sent_q <= (host_ar_sent_q && !host_r_take) || host_ar_take;
      dbg_aw_sent_q  <= (dbg_aw_sent_q && !dbg_b_take) || dbg_aw_take;
      dbg_w_sent_q   <= (dbg_w_sent_q && !dbg_b_take) || dbg_w_take;
      dbg_ar_sent_q  <= (dbg_ar_sent_q && !dbg_r_take) || dbg_ar_take;
    end
  end

  p_b_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_b_take |-> host_aw_sent_q && host_w_sent_q)
  else $error("amu_dbg_access: host took a write response for no write it had issued");

  p_r_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_r_take |-> host_ar_sent_q)
  else $error("amu_dbg_access: host took a read response for no read it had issued");

  p_b_once_bridge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_b_take |-> dbg_aw_sent_q && dbg_w_sent_q)
  else $error("amu_dbg_access: bridge took a write response for no write it had issued");

  p_r_once_bridge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_r_take |-> dbg_ar_sent_q)
  else $error("amu_dbg_access: bridge took a read response for no read it had issued");

  // The offer: one master at a time, through amu_cfg's ready, and a valid
  // shown to amu_cfg stays with its payload until it is taken.
  p_write_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s_axil_awready_o && dbg_awready) && !(s_axil_wready_o && dbg_wready)
      && (!(s_axil_awready_o || dbg_awready) || m_axil_awready_i)
      && (!(s_axil_wready_o || dbg_wready) || m_axil_wready_i))
  else $error("amu_dbg_access: write channel offered against the arbiter rules");

  p_write_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axil_awvalid_o && !m_axil_awready_i |=> m_axil_awvalid_o && $stable(m_axil_awaddr_o))
  else $error("amu_dbg_access: AW valid at amu_cfg withdrawn or changed before it was taken");

  p_write_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axil_wvalid_o && !m_axil_wready_i |=> m_axil_wvalid_o && $stable(m_axil_wdata_o))
  else $error("amu_dbg_access: W valid at amu_cfg withdrawn or changed before it was taken");

  p_read_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s_axil_arready_o && dbg_arready)
      && (!(s_axil_arready_o || dbg_arready) || m_axil_arready_i))
  else $error("amu_dbg_access: read channel offered against the arbiter rules");

  p_read_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axil_arvalid_o && !m_axil_arready_i |=> m_axil_arvalid_o && $stable(m_axil_araddr_o))
  else $error("amu_dbg_access: read valid at amu_cfg withdrawn or changed before it was taken");

  // A waiting request lets at most one transaction of the other master
  // complete on its channel. The cycle bound of the proof needs a slave that
  // answers in time, which amu_cfg does not promise.
  int unsigned host_wr_passed, dbg_wr_passed, host_rd_passed, dbg_rd_passed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_wr_passed <= 0;
      dbg_wr_passed  <= 0;
      host_rd_passed <= 0;
      dbg_rd_passed  <= 0;
    end else begin
      if (!(s_axil_awvalid_i || s_axil_wvalid_i) || host_aw_take || host_w_take)
        host_wr_passed <= 0;
      else if (dbg_bvalid && dbg_bready) host_wr_passed <= host_wr_passed + 1;
      if (!(dbg_awvalid || dbg_wvalid) || dbg_aw_take || dbg_w_take) dbg_wr_passed <= 0;
      else if (s_axil_bvalid_o && s_axil_bready_i) dbg_wr_passed <= dbg_wr_passed + 1;
      if (!s_axil_arvalid_i || host_ar_take) host_rd_passed <= 0;
      else if (dbg_rvalid && dbg_rready) host_rd_passed <= host_rd_passed + 1;
      if (!dbg_arvalid || dbg_ar_take) dbg_rd_passed <= 0;
      else if (s_axil_rvalid_o && s_axil_rready_i) dbg_rd_passed <= dbg_rd_passed + 1;
    end
  end

  p_grant_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_wr_passed <= 1 && dbg_wr_passed <= 1 && host_rd_passed <= 1 && dbg_rd_passed <= 1)
  else $error("amu_dbg_access: a waiting request saw two transactions of the other master");

endmodule
