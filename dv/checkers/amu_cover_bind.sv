// Binds the cover points of the host port and of the table code to every amu_cfg instance

bind amu_cfg amu_cover_cfg u_amu_cover_cfg (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o)
);

bind amu_cfg amu_cover_ecc u_amu_cover_ecc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .corrected_i    ({tau_ecc_corrected_i, eg_ecc_corrected_i, pus_ecc_corrected_i, cal_ecc_corrected_i}),
    .writeback_i    ({tau_ecc_writeback_i, eg_ecc_writeback_i, pus_ecc_writeback_i, cal_ecc_writeback_i}),
    .uncorrectable_i({
      |tau_ecc_uncorr_count_i, |eg_ecc_uncorr_count_i, |pus_ecc_uncorr_count_i, |cal_ecc_uncorr_count_i
    }),
    .ecc_irq_i      (ecc_irq_o)
);
