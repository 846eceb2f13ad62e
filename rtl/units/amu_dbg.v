// Cross-trigger matrix, trigger ports, interrupt, spy buffers and the AXI4 spy port.
module amu_dbg (
    clk_i,
    rst_ni,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    evt_valid_i,
    evt_num_i,
    evt_bcid_i,
    evt_masked_i,
    evt_predicted_i,
    evt_restart_i,
    evt_bank_i,
    evt_cfgid_i,
    row_valid_i,
    raw_data_i,
    raw_ctrl_i,
    lnk_err_valid_i,
    lnk_err_links_i,
    lnk_err_cut_i,
    commit_pulse_i,
    retire_valid_i,
    retire_sent_i,
    retire_sat_i,
    tmg_accept_i,
    ecc_irq_i,
    ofm_data_i,
    ofm_valid_i,
    ofm_sof_i,
    cnt_snapshot_o,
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

  localparam integer AXI_ID_W = 4;
  localparam integer AXI_DATA_W = 64;
  localparam integer ROW_ADDR_W = $clog2(SPY_IN_DEPTH);
  localparam integer FRAME_ADDR_W = $clog2(SPY_FRAME_DEPTH);

  input wire clk_i;
  input wire rst_ni;
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  output wire cfgbus_rvalid_o;
  output wire [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  input wire evt_valid_i;
  input wire [EVT_NUM_W-1:0] evt_num_i;
  input wire [BCID_W-1:0] evt_bcid_i;
  input wire [NUM_LINKS-1:0] evt_masked_i;
  input wire evt_predicted_i;
  input wire evt_restart_i;
  input wire evt_bank_i;
  input wire [CFG_ID_W-1:0] evt_cfgid_i;
  input wire row_valid_i;
  input wire [ROW_RAW_W-1:0] raw_data_i;
  input wire [NUM_LINKS-1:0] raw_ctrl_i;
  input wire lnk_err_valid_i;
  input wire [NUM_LINKS-1:0] lnk_err_links_i;
  input wire lnk_err_cut_i;
  input wire commit_pulse_i;
  input wire retire_valid_i;
  input wire retire_sent_i;
  input wire retire_sat_i;
  input wire tmg_accept_i;
  input wire ecc_irq_i;
  input wire [SPY_FRAME_W-1:0] ofm_data_i;
  input wire ofm_valid_i;
  input wire ofm_sof_i;
  output wire cnt_snapshot_o;
  input wire [AXI_ID_W-1:0] s_axi_awid_i;
  // Writes are refused whole, and the beat size and burst type are not
  // used, so these inputs are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SPY_ADDR_W-1:0] s_axi_awaddr_i;
  input wire [7:0] s_axi_awlen_i;
  input wire [2:0] s_axi_awsize_i;
  input wire [1:0] s_axi_awburst_i;
  input wire s_axi_awvalid_i;
  output wire s_axi_awready_o;
  input wire [AXI_DATA_W-1:0] s_axi_wdata_i;
  input wire [AXI_DATA_W/8-1:0] s_axi_wstrb_i;
  input wire s_axi_wlast_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_wvalid_i;
  output wire s_axi_wready_o;
  output wire [AXI_ID_W-1:0] s_axi_bid_o;
  output wire [1:0] s_axi_bresp_o;
  output wire s_axi_bvalid_o;
  input wire s_axi_bready_i;
  input wire [AXI_ID_W-1:0] s_axi_arid_i;
  input wire [SPY_ADDR_W-1:0] s_axi_araddr_i;
  input wire [7:0] s_axi_arlen_i;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axi_arsize_i;
  input wire [1:0] s_axi_arburst_i;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // LANES
  wire [XTRIG_LANES-1:0] lane_in;
  wire [XTRIG_LANES-1:0] lane_out;
  wire [XTRIG_PORTS-1:0] port_recv;

  assign lane_in[XTRIG_IN_LINK_ERROR] = lnk_err_valid_i & (|lnk_err_links_i);
  assign lane_in[XTRIG_IN_COMMIT] = commit_pulse_i;
  assign lane_in[XTRIG_IN_SATURATION] = retire_valid_i & retire_sent_i & retire_sat_i;
  assign lane_in[XTRIG_IN_ACCEPT] = tmg_accept_i;
  assign lane_in[XTRIG_PORT_LANE0+:XTRIG_PORTS] = port_recv;
  assign cnt_snapshot_o = lane_out[XTRIG_OUT_SNAPSHOT];

  // REGISTERS, MATRIX AND INTERRUPT
  wire [XTRIG_PORTS-1:0] p2p;
  wire [XTRIG_STRETCH_W-1:0] stretch;
  wire [XTRIG_PORTS-1:0] mode_write;
  wire freeze_input;
  wire freeze_input_lane;
  wire freeze_input_next;
  wire [EVT_NUM_W-1:0] freeze_input_num;
  wire freeze_frame;
  wire freeze_frame_lane;
  wire freeze_frame_next;
  wire [EVT_NUM_W-1:0] freeze_frame_num;
  wire rearm_input;
  wire rearm_frame;
  wire [XTRIG_PORTS-1:0] port_busy;
  wire [XTRIG_PORTS-1:0] port_held;
  wire [XTRIG_PORTS*XTRIG_LOST_W-1:0] port_lost;
  wire [CFGBUS_DATA_W-1:0] input_status;
  wire [EVT_NUM_W-1:0] input_event;
  wire [CFGBUS_DATA_W-1:0] frame_status;
  wire [EVT_NUM_W-1:0] frame_event;

  amu_dbg_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfgbus_valid_i     (cfgbus_valid_i),
      .cfgbus_ready_o     (cfgbus_ready_o),
      .cfgbus_write_i     (cfgbus_write_i),
      .cfgbus_addr_i      (cfgbus_addr_i),
      .cfgbus_wdata_i     (cfgbus_wdata_i),
      .cfgbus_rvalid_o    (cfgbus_rvalid_o),
      .cfgbus_rdata_o     (cfgbus_rdata_o),
      .lane_in_i          (lane_in),
      .lane_out_o         (lane_out),
      .evt_valid_i        (evt_valid_i),
      .evt_num_i          (evt_num_i),
      .err_valid_i        (lnk_err_valid_i),
      .frame_sof_i        (ofm_sof_i),
      .frame_num_i        (ofm_data_i[HDR0_EVT_LSB+:EVT_NUM_W]),
      .ecc_irq_i          (ecc_irq_i),
      .irq_o              (irq_o),
      .p2p_o              (p2p),
      .stretch_o          (stretch),
      .mode_write_o       (mode_write),
      .freeze_input_o     (freeze_input),
      .freeze_input_lane_o(freeze_input_lane),
      .freeze_input_next_o(freeze_input_next),
      .freeze_input_num_o (freeze_input_num),
      .freeze_frame_o     (freeze_frame),
      .freeze_frame_lane_o(freeze_frame_lane),
      .freeze_frame_next_o(freeze_frame_next),
      .freeze_frame_num_o (freeze_frame_num),
      .rearm_input_o      (rearm_input),
      .rearm_frame_o      (rearm_frame),
      .port_busy_i        (port_busy),
      .port_held_i        (port_held),
      .port_ack_i         (xtrig_ack_o),
      .port_lost_i        (port_lost),
      .input_status_i     (input_status),
      .input_event_i      (input_event),
      .frame_status_i     (frame_status),
      .frame_event_i      (frame_event)
  );

  // TRIGGER PORTS
  genvar port;
  generate
    for (port = 0; port < XTRIG_PORTS; port = port + 1) begin : g_port
      amu_dbg_port u_port (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .p2p_i       (p2p[port]),
          .stretch_i   (stretch),
          .mode_write_i(mode_write[port]),
          .send_i      (lane_out[XTRIG_PORT_LANE0+port]),
          .recv_o      (port_recv[port]),
          .xtrig_req_o (xtrig_req_o[port]),
          .xtrig_ack_i (xtrig_ack_i[port]),
          .xtrig_req_i (xtrig_req_i[port]),
          .xtrig_ack_o (xtrig_ack_o[port]),
          .busy_o      (port_busy[port]),
          .held_o      (port_held[port]),
          .lost_o      (port_lost[port*XTRIG_LOST_W+:XTRIG_LOST_W])
      );
    end
  endgenerate

  // INPUT SPY
  wire input_readable;
  wire [SPY_ENTRIES-1:0] input_valid;
  wire input_row_read;
  wire [ROW_ADDR_W-1:0] input_row_addr;
  wire [SPY_IN_W-1:0] input_row_rdata;
  wire input_rec_read;
  wire [SPY_ENTRY_W-1:0] input_rec_entry;
  wire [SPY_REC_W-1:0] input_rec_rdata;

  amu_dbg_spy_in u_spy_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .evt_valid_i    (evt_valid_i),
      .evt_num_i      (evt_num_i),
      .evt_bcid_i     (evt_bcid_i),
      .evt_masked_i   (evt_masked_i),
      .evt_predicted_i(evt_predicted_i),
      .evt_restart_i  (evt_restart_i),
      .evt_bank_i     (evt_bank_i),
      .evt_cfgid_i    (evt_cfgid_i),
      .row_valid_i    (row_valid_i),
      .raw_data_i     (raw_data_i),
      .raw_ctrl_i     (raw_ctrl_i),
      .err_valid_i    (lnk_err_valid_i),
      .err_links_i    (lnk_err_links_i),
      .err_cut_i      (lnk_err_cut_i),
      .freeze_i       (freeze_input),
      .freeze_lane_i  (freeze_input_lane),
      .freeze_next_i  (freeze_input_next),
      .freeze_num_i   (freeze_input_num),
      .rearm_i        (rearm_input),
      .row_read_i     (input_row_read),
      .row_addr_i     (input_row_addr),
      .row_rdata_o    (input_row_rdata),
      .rec_read_i     (input_rec_read),
      .rec_entry_i    (input_rec_entry),
      .rec_rdata_o    (input_rec_rdata),
      .readable_o     (input_readable),
      .entry_valid_o  (input_valid),
      .status_o       (input_status),
      .event_o        (input_event)
  );

  // FRAME SPY
  wire frame_readable;
  wire [SPY_ENTRIES-1:0] frame_valid;
  wire frame_read;
  wire [FRAME_ADDR_W-1:0] frame_addr;
  wire [SPY_FRAME_W-1:0] frame_rdata;

  amu_dbg_spy_frame u_spy_frame (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ofm_data_i   (ofm_data_i),
      .ofm_valid_i  (ofm_valid_i),
      .ofm_sof_i    (ofm_sof_i),
      .evt_valid_i  (evt_valid_i),
      .evt_num_i    (evt_num_i),
      .freeze_i     (freeze_frame),
      .freeze_lane_i(freeze_frame_lane),
      .freeze_next_i(freeze_frame_next),
      .freeze_num_i (freeze_frame_num),
      .rearm_i      (rearm_frame),
      .read_i       (frame_read),
      .addr_i       (frame_addr),
      .rdata_o      (frame_rdata),
      .readable_o   (frame_readable),
      .entry_valid_o(frame_valid),
      .status_o     (frame_status),
      .event_o      (frame_event)
  );

  // SPY PORT
  amu_dbg_axi u_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axi_awid_i     (s_axi_awid_i),
      .s_axi_awlen_i    (s_axi_awlen_i),
      .s_axi_awvalid_i  (s_axi_awvalid_i),
      .s_axi_awready_o  (s_axi_awready_o),
      .s_axi_wvalid_i   (s_axi_wvalid_i),
      .s_axi_wready_o   (s_axi_wready_o),
      .s_axi_bid_o      (s_axi_bid_o),
      .s_axi_bresp_o    (s_axi_bresp_o),
      .s_axi_bvalid_o   (s_axi_bvalid_o),
      .s_axi_bready_i   (s_axi_bready_i),
      .s_axi_arid_i     (s_axi_arid_i),
      .s_axi_araddr_i   (s_axi_araddr_i),
      .s_axi_arlen_i    (s_axi_arlen_i),
      .s_axi_arvalid_i  (s_axi_arvalid_i),
      .s_axi_arready_o  (s_axi_arready_o),
      .s_axi_rid_o      (s_axi_rid_o),
      .s_axi_rdata_o    (s_axi_rdata_o),
      .s_axi_rresp_o    (s_axi_rresp_o),
      .s_axi_rlast_o    (s_axi_rlast_o),
      .s_axi_rvalid_o   (s_axi_rvalid_o),
      .s_axi_rready_i   (s_axi_rready_i),
      .input_readable_i (input_readable),
      .input_valid_i    (input_valid),
      .input_row_read_o (input_row_read),
      .input_row_addr_o (input_row_addr),
      .input_row_rdata_i(input_row_rdata),
      .input_rec_read_o (input_rec_read),
      .input_rec_entry_o(input_rec_entry),
      .input_rec_rdata_i(input_rec_rdata),
      .frame_readable_i (frame_readable),
      .frame_valid_i    (frame_valid),
      .frame_read_o     (frame_read),
      .frame_addr_o     (frame_addr),
      .frame_rdata_i    (frame_rdata)
  );

endmodule
