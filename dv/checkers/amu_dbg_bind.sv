// Binds the amu_dbg checkers to the matrix, spy port, trigger ports and spies

bind amu_dbg_regs amu_dbg_chk u_amu_dbg_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfgbus_valid_i(cfgbus_valid_i),
    .cfgbus_ready_o(cfgbus_ready_o),
    .cfgbus_write_i(cfgbus_write_i),
    .cfgbus_rvalid_o(cfgbus_rvalid_o),
    .cfgbus_rdata_o(cfgbus_rdata_o),
    .lane_in_i(lane_in_i),
    .lane_out_o(lane_out_o),
    .routes({
      route_q[7], route_q[6], route_q[5], route_q[4], route_q[3], route_q[2], route_q[1], route_q[0]
    }),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .ecc_irq_i(ecc_irq_i),
    .irq_o(irq_o)
);

bind amu_dbg_axi amu_dbg_axi_chk #(
    .BEAT_W      (BEAT_W),
    .FRAME_ADDR_W(FRAME_ADDR_W)
) u_amu_dbg_axi_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axi_awid_i    (s_axi_awid_i),
    .s_axi_awlen_i   (s_axi_awlen_i),
    .s_axi_awvalid_i (s_axi_awvalid_i),
    .s_axi_awready_o (s_axi_awready_o),
    .s_axi_wvalid_i  (s_axi_wvalid_i),
    .s_axi_wready_o  (s_axi_wready_o),
    .s_axi_bid_o     (s_axi_bid_o),
    .s_axi_bresp_o   (s_axi_bresp_o),
    .s_axi_bvalid_o  (s_axi_bvalid_o),
    .s_axi_bready_i  (s_axi_bready_i),
    .s_axi_arid_i    (s_axi_arid_i),
    .s_axi_arlen_i   (s_axi_arlen_i),
    .s_axi_arvalid_i (s_axi_arvalid_i),
    .s_axi_arready_o (s_axi_arready_o),
    .s_axi_rid_o     (s_axi_rid_o),
    .s_axi_rdata_o   (s_axi_rdata_o),
    .s_axi_rresp_o   (s_axi_rresp_o),
    .s_axi_rlast_o   (s_axi_rlast_o),
    .s_axi_rvalid_o  (s_axi_rvalid_o),
    .s_axi_rready_i  (s_axi_rready_i),
    .outstanding_q   (outstanding_q),
    .fifo_count_q    (fifo_count_q),
    .s1_valid_q      (s1_valid_q),
    .s2_valid_q      (s2_valid_q),
    .s3_valid_q      (s3_valid_q),
    .s2_ok_q         (s2_ok_q),
    .s2_kind_q       (s2_kind_q),
    .s2_sel_q        (s2_sel_q),
    .input_row_read_o(input_row_read_o),
    .input_rec_read_o(input_rec_read_o),
    .frame_read_o    (frame_read_o),
    .issue_beat      (beat_q),
    .frame_addr_o    (frame_addr_o)
);

bind amu_dbg_port amu_dbg_port_chk u_amu_dbg_port_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .p2p_i       (p2p_i),
    .stretch_i   (stretch_i),
    .mode_write_i(mode_write_i),
    .send_i      (send_i),
    .recv_o      (recv_o),
    .xtrig_req_o (xtrig_req_o),
    .xtrig_ack_o (xtrig_ack_o),
    .ack_sync    (ack_sync),
    .req_sync    (req_sync),
    .held_o      (held_o),
    .state_q     (state_q)
);

bind amu_dbg_spy_in amu_dbg_spy_chk #(
    .ADDR_W(ROW_ADDR_W),
    .DATA_W(SPY_IN_W)
) u_amu_dbg_spy_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ram_write      (row_write),
    .ram_read       (row_read_i),
    .state_q        (status_o[1:0]),
    .held_q         (status_o[21:16]),
    .valid_q        (entry_valid_o),
    .open_i         (evt_valid_i),
    .open_num_i     (evt_num_i),
    .close_i        (err_valid_i),
    .rearm_i        (rearm_i),
    .record_o       (record),
    .open_record_i  (open_record),
    .closing_i      (closing),
    .readable_o     (readable_o),
    .stopped_entry_i(status_o[12:8]),
    .event_i        (event_o),
    .write_entry_i  (write_entry),
    .read_entry_i   (SPY_ENTRY_W'(row_addr_i / NUM_ROWS)),
    .rec_read_i     (rec_read_i),
    .rec_entry_i    (rec_entry_i),
    .read_addr_i    (row_addr_i),
    .stage_write_q  (stage_write_q),
    .stage_addr_q   (stage_addr_q),
    .stage_wdata_q  (stage_wdata_q),
    .stage_entry_i  (SPY_ENTRY_W'(stage_addr_q / NUM_ROWS)),
    .port_en_q      (port_en_q),
    .port_we_q      (port_we_q),
    .port_addr_q    (port_addr_q),
    .port_wdata_q   (port_wdata_q)
);

bind amu_dbg_spy_frame amu_dbg_spy_chk #(
    .ADDR_W(ADDR_W),
    .DATA_W(SPY_FRAME_W)
) u_amu_dbg_spy_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ram_write      (frame_write),
    .ram_read       (read_i),
    .state_q        (status_o[1:0]),
    .held_q         (status_o[21:16]),
    .valid_q        (entry_valid_o),
    .open_i         (ofm_sof_i),
    .open_num_i     (ofm_data_i[HDR0_EVT_LSB+:EVT_NUM_W]),
    .close_i        (frame_close),
    .rearm_i        (rearm_i),
    .record_o       (record),
    .open_record_i  (open_record),
    .closing_i      (u_ctl.closing_o),
    .readable_o     (readable_o),
    .stopped_entry_i(status_o[12:8]),
    .event_i        (event_o),
    .write_entry_i  (write_entry),
    .read_entry_i   (addr_i[ADDR_W-1:WORD_W]),
    .rec_read_i     (1'b0),
    .rec_entry_i    (5'd0),
    .read_addr_i    (addr_i),
    .stage_write_q  (stage_write_q),
    .stage_addr_q   (stage_addr_q),
    .stage_wdata_q  (stage_wdata_q),
    .stage_entry_i  (stage_addr_q[ADDR_W-1:WORD_W]),
    .port_en_q      (port_en_q),
    .port_we_q      (port_we_q),
    .port_addr_q    (port_addr_q),
    .port_wdata_q   (port_wdata_q)
);
