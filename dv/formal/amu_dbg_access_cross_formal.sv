// Formal harness of the JTAG bridge crossing between TCK and the core clock

module amu_dbg_access_cross_formal #(
    parameter integer RATIO = 2,  // core rising edges at least between two TCK rising edges
    parameter integer BOUNDED = 0,  // slave answers within SLAVE_WAIT core cycles
    // access rules, access payload, answer outcome, answer held, bounds, agreement after a reset
    parameter [5:0] CHECK = 6'b001111,
    parameter integer LATE_COVERS = 0,  // the covers that need more than one access
    parameter integer SLAVE_WAIT = 2,  // core cycles of an access before the slave must answer
    parameter integer ANSWER_EDGES = 12,  // TCK edges an access may stay busy
    parameter integer SETTLE_EDGES = 13,  // TCK edges after a take or a reset until both agree
    parameter integer AGREE_EDGES = 8,  // TCK edges after a reset, no take since, until both agree
    parameter integer DATA_FREE = 2,  // low address and data bits left free, the others zero
    parameter integer TWIN = 0  // a second core side, amu_dbg_bridge_core_twin, in lockstep
) (
    input wire        clk_i,
    input wire        tck_i,
    input wire        rst_ni,
    input wire        trst_ni,
    input wire        dbg_disable_i,
    // TAP choices
    input wire        tap_enter,
    input wire        tap_shift,
    input wire        tap_leave,
    input wire        tap_access,
    input wire        tap_status,
    input wire        tdi,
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

  `include "amu_defs.vh"

  localparam integer STRB_W = DBG_DATA_W / 8;
  localparam integer COUNT_W = 5;
  localparam [1:0] RESP_OKAY = 2'b00;

  // bridge states, as in the RTL
  localparam [1:0] TCK_IDLE = 2'd0;
  localparam [1:0] TCK_WAIT = 2'd1;
  localparam [1:0] TCK_REQUEST = 2'd2;
  localparam [1:0] CORE_START = 2'd0;
  localparam [1:0] CORE_IDLE = 2'd1;
  localparam [1:0] CORE_ISSUE = 2'd2;
  localparam [1:0] CORE_ANSWER = 2'd3;

  // abstract TAP states
  localparam [1:0] TAP_OTHER = 2'd0;
  localparam [1:0] TAP_CAPTURE = 2'd1;
  localparam [1:0] TAP_INSIDE = 2'd2;  // Shift-DR, Exit-DR or Pause-DR
  localparam [1:0] TAP_UPDATE = 2'd3;

  // TCK RESET
  wire tck_rst_n;

  amu_reset_sync u_tck_reset (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .rst_no(tck_rst_n)
  );

  // TAP
  // A DR pass runs Capture-DR, then Shift, Exit or Pause, then Update-DR
  // after an Exit state. The instruction changes only outside a DR pass and
  // is IDCODE after a TCK reset. The shift register's content is cut free
  // in the sby script, so every update carries a free operation and payload.
  reg [1:0] tap_q;
  reg       tap_shift_q;
  reg       access_sel_q;
  reg       status_sel_q;

  always @(posedge tck_i or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tap_q        <= TAP_OTHER;
      tap_shift_q  <= 1'b0;
      access_sel_q <= 1'b0;
      status_sel_q <= 1'b0;
    end else begin
      case (tap_q)
        TAP_OTHER: begin
          if (tap_enter) begin
            tap_q <= TAP_CAPTURE;
          end else begin
            access_sel_q <= tap_access;
            status_sel_q <= tap_status & ~tap_access;
          end
        end
        TAP_CAPTURE: begin
          tap_q       <= TAP_INSIDE;
          tap_shift_q <= tap_shift;
        end
        TAP_INSIDE: begin
          if (tap_leave & ~tap_shift_q) begin
            tap_q <= TAP_UPDATE;
          end else begin
            tap_shift_q <= tap_shift;
          end
        end
        default: begin
          tap_q <= TAP_OTHER;
        end
      endcase
    end
  end

  // DESIGN
  wire                    tck_disable;
  wire                    tck_core_up;
  wire                    tck_ack;
  wire                    tck_req;
  wire                    req_write;
  wire [  DBG_ADDR_W-1:0] req_addr;
  wire [  DBG_DATA_W-1:0] req_wdata;
  wire [DBG_STATUS_W-1:0] resp_code;
  wire [  DBG_DATA_W-1:0] resp_data;
  wire                    core_req;
  wire                    core_tck_up;
  wire                    core_disable;
  wire                    core_ack;
  wire                    core_up;
  wire                    core_up_seen;
  wire                    awvalid;
  wire                    awready;
  wire [  DBG_ADDR_W-1:0] awaddr;
  wire                    wvalid;
  wire                    wready;
  wire [  DBG_DATA_W-1:0] wdata;
  wire [      STRB_W-1:0] wstrb;
  wire                    bvalid;
  wire                    bready;
  wire                    arvalid;
  wire                    arready;
  wire [  DBG_ADDR_W-1:0] araddr;
  wire                    rvalid;
  wire                    rready;

  // slave state
  reg                     aw_done_q;
  reg                     w_done_q;
  reg                     ar_done_q;
  reg                     bvalid_q;
  reg                     rvalid_q;
  reg  [             1:0] bresp_q;
  reg  [             1:0] rresp_q;
  reg  [            31:0] rdata_q;
  reg  [     COUNT_W-1:0] slave_wait_q;  // core cycles of the open access

  amu_dbg_bridge_tck u_bridge_tck (
      .tck_i       (tck_i),
      .trst_ni     (tck_rst_n),
      .tdi_i       (tdi),
      .capture_dr_i(tap_q == TAP_CAPTURE),
      .shift_dr_i  ((tap_q == TAP_INSIDE) & tap_shift_q),
      .update_dr_i (tap_q == TAP_UPDATE),
      .access_sel_i(access_sel_q),
      .status_sel_i(status_sel_q),
      .access_tdo_o(),
      .status_tdo_o(),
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

  amu_dbg_cdc u_cdc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tck_i         (tck_i),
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
      .m_axil_awvalid_o(awvalid),
      .m_axil_awready_i(awready),
      .m_axil_awaddr_o (awaddr),
      .m_axil_wvalid_o (wvalid),
      .m_axil_wready_i (wready),
      .m_axil_wdata_o  (wdata),
      .m_axil_wstrb_o  (wstrb),
      .m_axil_bvalid_i (bvalid),
      .m_axil_bready_o (bready),
      .m_axil_bresp_i  (bresp_q),
      .m_axil_arvalid_o(arvalid),
      .m_axil_arready_i(arready),
      .m_axil_araddr_o (araddr),
      .m_axil_rvalid_i (rvalid),
      .m_axil_rready_o (rready),
      .m_axil_rdata_i  (rdata_q),
      .m_axil_rresp_i  (rresp_q)
  );

  wire [1:0] tck_state = u_bridge_tck.state_q;
  wire [1:0] tck_ack_chain = u_cdc.u_tck_ack_sync.chain_q;
  wire [1:0] tck_up_chain = u_cdc.u_tck_core_up_sync.chain_q;
  wire [1:0] core_req_chain = u_cdc.u_core_req_sync.chain_q;
  wire [1:0] core_tck_up_chain = u_cdc.u_core_tck_up_sync.chain_q;
  wire [1:0] core_seen_chain = u_cdc.u_core_up_seen_sync.chain_q;
  wire [1:0] core_state = u_bridge_core.state_q;
  wire       core_write = u_bridge_core.write_q;

  // SLAVE
  // One access per channel at a time, response after the address (and data)
  // handshakes, valid and response held until taken. The slave is reset
  // with the core.

  wire       slave_late = BOUNDED != 0 && slave_wait_q >= SLAVE_WAIT;
  wire       aw_free = (slave_awready | slave_late) & ~aw_done_q & ~bvalid_q;
  wire       w_free = (slave_wready | slave_late) & ~w_done_q & ~bvalid_q;
  wire       ar_free = (slave_arready | slave_late) & ~ar_done_q & ~rvalid_q;
  wire       aw_take = awvalid & aw_free;
  wire       w_take = wvalid & w_free;
  wire       ar_take = arvalid & ar_free;

  assign awready = aw_free;
  assign wready  = w_free;
  assign arready = ar_free;
  assign bvalid  = bvalid_q;
  assign rvalid  = rvalid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q    <= 1'b0;
      w_done_q     <= 1'b0;
      ar_done_q    <= 1'b0;
      bvalid_q     <= 1'b0;
      rvalid_q     <= 1'b0;
      slave_wait_q <= {COUNT_W{1'b0}};
    end else begin
      if (bvalid_q) begin
        if (bready) bvalid_q <= 1'b0;
      end else if ((aw_done_q | aw_take) & (w_done_q | w_take) & (slave_bvalid | slave_late)) begin
        bvalid_q  <= 1'b1;
        aw_done_q <= 1'b0;
        w_done_q  <= 1'b0;
      end else begin
        aw_done_q <= aw_done_q | aw_take;
        w_done_q  <= w_done_q | w_take;
      end
      if (rvalid_q) begin
        if (rready) rvalid_q <= 1'b0;
      end else if ((ar_done_q | ar_take) & (slave_rvalid | slave_late)) begin
        rvalid_q  <= 1'b1;
        ar_done_q <= 1'b0;
      end else begin
        ar_done_q <= ar_done_q | ar_take;
      end
      if (core_state == CORE_ISSUE) begin
        slave_wait_q <= slave_wait_q + (slave_wait_q < SLAVE_WAIT);
      end else begin
        slave_wait_q <= {COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk_i) begin
    if (!bvalid_q) bresp_q <= slave_bresp;
    if (!rvalid_q) begin
      rresp_q <= slave_rresp;
      rdata_q <= slave_rdata;
    end
  end

  // SAMPLES AT THE CLOCK EDGES
  // Each domain's own view of the other domain's payload, taken at its edges
  // as the design takes it, and the view one edge earlier.
  localparam integer REQ_W = 1 + DBG_ADDR_W + DBG_DATA_W;
  localparam integer RESP_W = DBG_STATUS_W + DBG_DATA_W;

  reg [ REQ_W-1:0] req_last_q;
  reg [ REQ_W-1:0] req_before_q;
  reg [RESP_W-1:0] resp_last_q;
  reg [RESP_W-1:0] resp_before_q;

  always @(posedge clk_i) begin
    req_last_q   <= {req_write, req_addr, req_wdata};
    req_before_q <= req_last_q;
  end

  always @(posedge tck_i) begin
    resp_last_q   <= {resp_code, resp_data};
    resp_before_q <= resp_last_q;
  end

  // TCK EDGES WHILE BUSY
  reg [COUNT_W-1:0] busy_edges_q;

  always @(posedge tck_i or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      busy_edges_q <= {COUNT_W{1'b0}};
    end else if (tck_state != TCK_IDLE) begin
      busy_edges_q <= busy_edges_q + (busy_edges_q <= ANSWER_EDGES);
    end else begin
      busy_edges_q <= {COUNT_W{1'b0}};
    end
  end

  // ANSWERS TAKEN SINCE THE TCK RESET
  reg [1:0] answers_q;

  always @(posedge tck_i or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      answers_q <= 2'd0;
    end else if (tck_state == TCK_REQUEST && tck_ack && answers_q != 2'd3) begin
      answers_q <= answers_q + 2'd1;
    end
  end

  // STEP HISTORY
  // Values of the previous step of the global clock, for edge detection.
  localparam integer HIST_W = 13;

  wire [HIST_W-1:0] hist_d;
  wire [HIST_W-1:0] hist_q;

  amu_dbg_access_step u_hist[HIST_W-1:0] (
      .d_i(hist_d),
      .q_o(hist_q)
  );

  wire       started_q = hist_q[0];
  wire       clk_prev = hist_q[1];
  wire       tck_prev = hist_q[2];
  wire       rst_prev = hist_q[3];
  wire       req_prev = hist_q[4];
  wire       ack_prev = hist_q[5];
  wire [1:0] tck_state_prev = hist_q[7:6];
  wire [1:0] core_state_prev = hist_q[9:8];
  wire       b_done_prev = hist_q[10];
  wire       r_done_prev = hist_q[11];
  wire       tck_rst_prev = hist_q[12];

  assign hist_d = {
    tck_rst_n,
    rvalid & rready,
    bvalid & bready,
    core_state,
    tck_state,
    tck_ack,
    tck_req,
    rst_ni,
    tck_i,
    clk_i,
    1'b1
  };

  // EVENTS OF THIS STEP
  wire clk_rise = started_q & clk_i & ~clk_prev;
  wire tck_rise = started_q & tck_i & ~tck_prev;
  wire raise = started_q & tck_req & ~req_prev;
  wire take = started_q & tck_state != TCK_IDLE & tck_state_prev == TCK_IDLE;
  wire issue = started_q & core_state == CORE_ISSUE & core_state_prev != CORE_ISSUE;
  wire complete = clk_rise & rst_ni & (b_done_prev | r_done_prev);
  wire answer = tck_rise & tck_rst_n & tck_state_prev == TCK_REQUEST & ack_prev;
  wire fail_end = tck_rise & tck_rst_n & tck_state_prev == TCK_REQUEST & ~ack_prev
      & tck_state == TCK_IDLE;

  // TCK SYNCHRONIZER INPUTS
  // A change with two core rising edges between it and a TCK edge is at
  // least one core period old at that edge, far outside a flop's sampling
  // window, so the first stage of a TCK synchronizer takes it as it is. The
  // synchronizer model alone would let a level that fell just after one TCK
  // edge be sampled high at the next.
  localparam integer AGE_N = 4;  // TCK reset, answer, core up, disable
  localparam integer AGE_W = 2;

  wire [      AGE_N-1:0] age_input = {
    trst_ni, u_cdc.u_tck_ack_sync.d_i, u_cdc.u_tck_core_up_sync.d_i, u_cdc.u_tck_disable_sync.d_i
  };
  wire [      AGE_N-1:0] age_resolved = {
    u_tck_reset.resolved,
    u_cdc.u_tck_ack_sync.resolved,
    u_cdc.u_tck_core_up_sync.resolved,
    u_cdc.u_tck_disable_sync.resolved
  };
  wire [      AGE_N-1:0] age_input_last;
  wire [AGE_N*AGE_W-1:0] age_q;
  reg  [AGE_N*AGE_W-1:0] age_d;

  amu_dbg_access_step u_age_input[AGE_N-1:0] (
      .d_i(age_input),
      .q_o(age_input_last)
  );

  amu_dbg_access_step u_age[AGE_N*AGE_W-1:0] (
      .d_i(age_d),
      .q_o(age_q)
  );

  integer age_index;

  always @* begin
    for (age_index = 0; age_index < AGE_N; age_index = age_index + 1) begin
      if (!started_q || age_input[age_index] != age_input_last[age_index]) begin
        age_d[age_index*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      end else if (clk_rise && age_q[age_index*AGE_W+:AGE_W] < 2) begin
        age_d[age_index*AGE_W+:AGE_W] = age_q[age_index*AGE_W+:AGE_W] + 1'b1;
      end else begin
        age_d[age_index*AGE_W+:AGE_W] = age_q[age_index*AGE_W+:AGE_W];
      end
    end
  end

  always @* begin
    for (age_index = 0; age_index < AGE_N; age_index = age_index + 1) begin
      if (age_d[age_index*AGE_W+:AGE_W] >= 2) begin
        assume (age_resolved[age_index] == age_input[age_index]);
      end
    end
  end

  // RECENT DISABLE
  // The core side's view of the disable pin may show a level from the step
  // before the last core edge ahead of a raise, because its synchronizer
  // can take three edges. A raise therefore counts the pin, or a core reset,
  // as met from that step on.
  wire disable_level = dbg_disable_i | ~rst_ni;
  wire disable_level_last;
  wire disable_recent_q;
  wire disable_recent_d = (clk_rise ? disable_level_last : disable_recent_q) | disable_level;

  amu_dbg_access_step u_disable_level (
      .d_i(disable_level),
      .q_o(disable_level_last)
  );

  amu_dbg_access_step u_disable_recent (
      .d_i(disable_recent_d),
      .q_o(disable_recent_q)
  );

  // MODEL
  // The epoch of a request runs from its raise to the next raise. Its
  // access is the one the core issues after the raise, and its answer
  // carries that access's response, or DISABLED when nothing was issued
  // while the disable pin was high. A core reset ends it FAILED on the TCK
  // side without an answer.
  localparam integer MODEL_W = 2 * COUNT_W + 10 + 2 + DBG_DATA_W + REQ_W;

  wire [MODEL_W-1:0] model_d;
  wire [MODEL_W-1:0] model_q;

  amu_dbg_access_step u_model[MODEL_W-1:0] (
      .d_i(model_d),
      .q_o(model_q)
  );

  wire [   COUNT_W-1:0] core_since_q;  // core edges since the last TCK edge, saturating
  wire [   COUNT_W-1:0] quiet_q;  // TCK edges since the last take or reset, saturating
  wire                  after_reset_q;  // no take since the last reset
  wire                  ep_valid_q;
  wire                  ep_issued_q;
  wire                  ep_done_q;
  wire                  ep_reset_q;  // core reset asserted since the raise
  wire                  ep_disable_q;
  wire                  ep_failed_q;  // ended FAILED on the TCK side without an answer
  wire                  ep_live_q;  // access issued and no core reset since
  wire                  acc_open_q;
  wire                  acc_mine_q;
  wire [           1:0] ep_code_q;
  wire [DBG_DATA_W-1:0] ep_data_q;
  wire                  ep_write_q;
  wire [DBG_ADDR_W-1:0] ep_addr_q;
  wire [DBG_DATA_W-1:0] ep_wdata_q;

  assign {core_since_q, quiet_q, after_reset_q, ep_valid_q, ep_issued_q, ep_done_q, ep_reset_q,
          ep_disable_q, ep_failed_q, ep_live_q, acc_open_q, acc_mine_q, ep_code_q, ep_data_q,
          ep_write_q, ep_addr_q, ep_wdata_q} = model_q;

  reg  [   COUNT_W-1:0] core_since_d;
  reg  [   COUNT_W-1:0] quiet_d;
  reg                   after_reset_d;
  reg                   ep_valid_d;
  reg                   ep_issued_d;
  reg                   ep_done_d;
  reg                   ep_reset_d;
  reg                   ep_disable_d;
  reg                   ep_failed_d;
  reg                   ep_live_d;
  reg                   acc_open_d;
  reg                   acc_mine_d;
  reg  [           1:0] ep_code_d;
  reg  [DBG_DATA_W-1:0] ep_data_d;
  reg                   ep_write_d;
  reg  [DBG_ADDR_W-1:0] ep_addr_d;
  reg  [DBG_DATA_W-1:0] ep_wdata_d;

  wire [           1:0] acc_resp = core_write ? bresp_q : rresp_q;

  always @* begin
    core_since_d = core_since_q;
    if (tck_rise) begin
      core_since_d = {COUNT_W{1'b0}};
    end else if (clk_rise && core_since_q < RATIO) begin
      core_since_d = core_since_q + 1'b1;
    end

    quiet_d = quiet_q;
    after_reset_d = after_reset_q;
    if (!rst_ni || !trst_ni || !tck_rst_n) begin
      after_reset_d = 1'b1;
    end else if (take) begin
      after_reset_d = 1'b0;
    end
    if (take || !rst_ni || !trst_ni || !tck_rst_n) begin
      quiet_d = {COUNT_W{1'b0}};
    end else if (tck_rise && quiet_q < SETTLE_EDGES) begin
      quiet_d = quiet_q + 1'b1;
    end

    ep_valid_d   = ep_valid_q | raise;
    ep_issued_d  = ep_issued_q;
    ep_done_d    = ep_done_q;
    ep_reset_d   = ep_reset_q | ~rst_ni;
    ep_disable_d = ep_disable_q | dbg_disable_i | ~rst_ni;
    ep_failed_d  = ep_failed_q | fail_end;
    ep_live_d    = ep_live_q;
    acc_open_d   = acc_open_q;
    acc_mine_d   = acc_mine_q;
    ep_code_d    = ep_code_q;
    ep_data_d    = ep_data_q;
    ep_write_d   = ep_write_q;
    ep_addr_d    = ep_addr_q;
    ep_wdata_d   = ep_wdata_q;

    if (raise) begin
      ep_issued_d  = 1'b0;
      ep_done_d    = 1'b0;
      ep_reset_d   = ~rst_ni;
      ep_disable_d = disable_recent_d;
      ep_failed_d  = 1'b0;
      ep_live_d    = 1'b0;
      acc_mine_d   = 1'b0;
      ep_write_d   = req_write;
      ep_addr_d    = req_addr;
      ep_wdata_d   = req_wdata;
    end

    if (!rst_ni) begin
      acc_open_d = 1'b0;
      ep_live_d  = 1'b0;
    end else if (issue) begin
      acc_open_d  = 1'b1;
      ep_live_d   = 1'b1;
      acc_mine_d  = 1'b1;
      ep_issued_d = 1'b1;
    end else if (complete) begin
      acc_open_d = 1'b0;
      if (acc_mine_q) begin
        ep_done_d = 1'b1;
        ep_code_d = acc_resp == RESP_OKAY ? DBG_ST_DONE : DBG_ST_FAILED;
        ep_data_d = !core_write && acc_resp == RESP_OKAY ? rdata_q : {DBG_DATA_W{1'b0}};
      end
    end
  end

  assign model_d = {
    core_since_d,
    quiet_d,
    after_reset_d,
    ep_valid_d,
    ep_issued_d,
    ep_done_d,
    ep_reset_d,
    ep_disable_d,
    ep_failed_d,
    ep_live_d,
    acc_open_d,
    acc_mine_d,
    ep_code_d,
    ep_data_d,
    ep_write_d,
    ep_addr_d,
    ep_wdata_d
  };

  // DATA
  // The crossing never looks at address or data bits, so a few free low
  // bits show a lost, repeated or mixed transfer as well as all of them.
  localparam integer ADDR_FIXED = DBG_ADDR_W - DATA_FREE;
  localparam integer DATA_FIXED = DBG_DATA_W - DATA_FREE;

  wire [DBG_ACCESS_W-1:0] shift_free = u_bridge_tck.access_shift_q;

  always @* begin
    assume (shift_free[DBG_ADDR_LSB+DATA_FREE+:ADDR_FIXED] == {ADDR_FIXED{1'b0}});
    assume (shift_free[DBG_DATA_LSB+DATA_FREE+:DATA_FIXED] == {DATA_FIXED{1'b0}});
    assume (slave_rdata[DBG_DATA_W-1:DATA_FREE] == {DATA_FIXED{1'b0}});
    if (!started_q) begin
      assume (req_addr[DBG_ADDR_W-1:DATA_FREE] == {ADDR_FIXED{1'b0}});
      assume (req_wdata[DBG_DATA_W-1:DATA_FREE] == {DATA_FIXED{1'b0}});
      assume (awaddr[DBG_ADDR_W-1:DATA_FREE] == {ADDR_FIXED{1'b0}});
      assume (wdata[DBG_DATA_W-1:DATA_FREE] == {DATA_FIXED{1'b0}});
      assume (resp_data[DBG_DATA_W-1:DATA_FREE] == {DATA_FIXED{1'b0}});
      assume (rdata_q[DBG_DATA_W-1:DATA_FREE] == {DATA_FIXED{1'b0}});
      assume (req_last_q == {REQ_W{1'b0}} && req_before_q == {REQ_W{1'b0}});
      assume (resp_last_q == {RESP_W{1'b0}} && resp_before_q == {RESP_W{1'b0}});
    end
  end

  // ENVIRONMENT
  // The core reset comes from a two-stage reset synchronizer on clk_i, so it
  // stays low over at least one core rising edge before the edge that
  // releases it.
  wire reset_edge_q;
  wire reset_edge_d = !rst_ni && (reset_edge_q || (clk_rise && !rst_prev));

  amu_dbg_access_step u_reset_edge (
      .d_i(reset_edge_d),
      .q_o(reset_edge_q)
  );

  always @* begin
    if (!started_q) begin
      assume (!clk_i && !tck_i && !rst_ni && !trst_ni);
    end
    // Coincident edges are covered by the two orders of distinct steps.
    assume (!(clk_rise && tck_rise));
    if (tck_rise) assume (core_since_q >= RATIO);
    if (started_q && rst_ni && !rst_prev) assume (clk_rise && reset_edge_q);
  end

  // SECOND CORE SIDE
  // A changed copy of the core side runs on the same inputs as the design's
  // own, and its outputs must never differ, so the change cannot be seen
  // anywhere in the crossing. Registers without a reset start equal.
  generate
    if (TWIN != 0) begin : g_twin
      wire                    copy_ack;
      wire                    copy_up;
      wire [DBG_STATUS_W-1:0] copy_resp_code;
      wire [  DBG_DATA_W-1:0] copy_resp_data;
      wire                    copy_awvalid;
      wire [  DBG_ADDR_W-1:0] copy_awaddr;
      wire                    copy_wvalid;
      wire [  DBG_DATA_W-1:0] copy_wdata;
      wire [      STRB_W-1:0] copy_wstrb;
      wire                    copy_bready;
      wire                    copy_arvalid;
      wire [  DBG_ADDR_W-1:0] copy_araddr;
      wire                    copy_rready;

      amu_dbg_bridge_core_twin u_core (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .req_i           (core_req),
          .tck_up_i        (core_tck_up),
          .up_seen_i       (core_up_seen),
          .disable_i       (core_disable),
          .req_write_i     (req_write),
          .req_addr_i      (req_addr),
          .req_wdata_i     (req_wdata),
          .ack_o           (copy_ack),
          .up_o            (copy_up),
          .resp_code_o     (copy_resp_code),
          .resp_data_o     (copy_resp_data),
          .m_axil_awvalid_o(copy_awvalid),
          .m_axil_awready_i(awready),
          .m_axil_awaddr_o (copy_awaddr),
          .m_axil_wvalid_o (copy_wvalid),
          .m_axil_wready_i (wready),
          .m_axil_wdata_o  (copy_wdata),
          .m_axil_wstrb_o  (copy_wstrb),
          .m_axil_bvalid_i (bvalid),
          .m_axil_bready_o (copy_bready),
          .m_axil_bresp_i  (bresp_q),
          .m_axil_arvalid_o(copy_arvalid),
          .m_axil_arready_i(arready),
          .m_axil_araddr_o (copy_araddr),
          .m_axil_rvalid_i (rvalid),
          .m_axil_rready_o (copy_rready),
          .m_axil_rdata_i  (rdata_q),
          .m_axil_rresp_i  (rresp_q)
      );

      always @* begin
        if (!started_q) begin
          assume (u_core.write_q == u_bridge_core.write_q && u_core.addr_q == u_bridge_core.addr_q);
          assume (u_core.wdata_q == u_bridge_core.wdata_q);
          assume (u_core.resp_code_q == u_bridge_core.resp_code_q);
          assume (u_core.resp_data_q == u_bridge_core.resp_data_q);
        end else begin
          p_twin_same : assert ({copy_ack, copy_up, copy_resp_code, copy_resp_data, copy_awvalid,
              copy_awaddr, copy_wvalid, copy_wdata, copy_wstrb, copy_bready, copy_arvalid,
              copy_araddr, copy_rready} == {core_ack, core_up, resp_code, resp_data, awvalid,
              awaddr, wvalid, wdata, wstrb, bready, arvalid, araddr, rready});
        end
      end
    end
  endgenerate

  // PROPERTIES
  wire [DBG_STATUS_W-1:0] status_now = u_bridge_tck.status_q;
  wire [DBG_DATA_W-1:0] data_now = u_bridge_tck.data_q;
  wire answer_done = ep_done_q && status_now == ep_code_q
      && (status_now != DBG_ST_DONE || data_now == ep_data_q);
  wire answer_disabled = !ep_issued_q && ep_disable_q && status_now == DBG_ST_DISABLED;
  // A sample that meets a change of one status bit takes the old or the new
  // value whole. Any other change in the last TCK period can tear.
  wire [DBG_STATUS_W-1:0] code_change = resp_last_q[RESP_W-1-:DBG_STATUS_W]
      ^ resp_before_q[RESP_W-1-:DBG_STATUS_W];
  wire answer_held = resp_last_q[DBG_DATA_W-1:0] == resp_before_q[DBG_DATA_W-1:0]
      && (code_change & (code_change - 1'b1)) == {DBG_STATUS_W{1'b0}};
  wire axi_payload = core_write ? awvalid && wvalid && !arvalid && awaddr == ep_addr_q
      && wdata == ep_wdata_q && wstrb == {STRB_W{1'b1}} : arvalid && !awvalid && !wvalid
      && araddr == ep_addr_q;
  wire quiet = tck_state == TCK_IDLE && !tck_req && tck_ack_chain == 2'b00 && tck_core_up
      && tck_up_chain == 2'b11 && core_state == CORE_IDLE && !core_ack && core_up
      && core_req_chain == 2'b00 && core_tck_up_chain == 2'b11 && core_seen_chain == 2'b11
      && !awvalid && !wvalid && !arvalid;

  always @* begin
    if (started_q) begin
      if (issue && CHECK[0]) begin
        p_access_after_request : assert (ep_valid_q);
        p_access_once : assert (!ep_issued_q && !acc_open_q);
        p_access_not_after_core_reset : assert (!ep_reset_q);
        p_request_held : assert (req_last_q == req_before_q);
        p_failed_not_issued : assert (!ep_failed_q);
      end
      if (fail_end && CHECK[0]) p_failed_issue_reset : assert (!ep_live_q);
      if (issue && CHECK[1]) p_access_payload : assert (core_write == ep_write_q && axi_payload);
      if (answer && CHECK[2]) p_answer_outcome : assert (answer_done || answer_disabled);
      if (answer && CHECK[3]) p_answer_held : assert (answer_held);
      if (LATE_COVERS == 0) begin
        c_answer_done : cover (answer && answer_done && ep_issued_q);
        c_failed_issued : cover (fail_end && ep_issued_q);
        c_answer_disabled : cover (answer && answer_disabled);
        c_failed_late_reset : cover (fail_end && ep_valid_q && !ep_reset_q);
      end else begin
        c_withdrawn : cover (complete && !acc_mine_q && ep_valid_q && u_bridge_core.withdrawn_q);
        c_second_request : cover (raise && answers_q == 2'd1);
        c_wait : cover (tck_state == TCK_WAIT && tck_rise && ep_issued_q);
      end
      if (CHECK[4]) begin
        p_answer_bound : assert (busy_edges_q <= ANSWER_EDGES);
        if (rst_ni && tck_rst_n && !take) p_settle_bound : assert (quiet_q < SETTLE_EDGES || quiet);
      end
      if (CHECK[5] && rst_ni && tck_rst_n && !take && after_reset_q) begin
        p_agree_after_reset : assert (quiet_q < AGREE_EDGES || quiet);
      end
    end
  end

endmodule
