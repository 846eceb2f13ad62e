// Binds the amu_lnk checker to every instance

bind amu_lnk amu_lnk_chk u_amu_lnk_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfgbus_valid_i  (cfgbus_valid_i),
    .cfgbus_ready_o  (cfgbus_ready_o),
    .cfgbus_write_i  (cfgbus_write_i),
    .cfgbus_rvalid_o (cfgbus_rvalid_o),
    .cfgbus_rdata_o  (cfgbus_rdata_o),
    .lnk_evt_valid_o (lnk_evt_valid_o),
    .lnk_evt_masked_o(lnk_evt_masked_o),
    .lnk_row_valid_o (lnk_row_valid_o),
    .lnk_row_first_o (lnk_row_first_o),
    .lnk_row_last_o  (lnk_row_last_o),
    .lnk_row_eta_o   (lnk_row_eta_o),
    .lnk_row_data_o  (lnk_row_data_o),
    .lnk_err_valid_o (lnk_err_valid_o),
    .lnk_err_cut_o   (lnk_err_cut_o),
    .link_masked_i   (link_masked),
    .link_good_i     (link_good),
    .phase_jump_i    (phase_jump),
    .row_cut_i       (tail_row),
    .deskew_wptr_i   (wptr_q),
    .deskew_rd_base_i(rd_base_q),
    .link_skew_i     (link_skew)
);
