// Binds the configuration-bus port checker to every unit on the bus

bind amu_lnk amu_cfg_port_chk #(
    .UNIT("amu_lnk")
) u_amu_cfg_port_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfgbus_valid_i (cfgbus_valid_i),
    .cfgbus_ready_o (cfgbus_ready_o),
    .cfgbus_write_i (cfgbus_write_i),
    .cfgbus_bank_i  (1'b0),
    .cfgbus_addr_i  (cfgbus_addr_i),
    .cfgbus_rvalid_o(cfgbus_rvalid_o),
    .cfgbus_rdata_o (cfgbus_rdata_o),
    .clear_done_o   (1'b1)
);

bind amu_cal amu_cfg_port_chk #(
    .UNIT("amu_cal")
) u_amu_cfg_port_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfgbus_valid_i (cfgbus_valid_i),
    .cfgbus_ready_o (cfgbus_ready_o),
    .cfgbus_write_i (cfgbus_write_i),
    .cfgbus_bank_i  (cfgbus_bank_i),
    .cfgbus_addr_i  (cfgbus_addr_i),
    .cfgbus_rvalid_o(cfgbus_rvalid_o),
    .cfgbus_rdata_o (cfgbus_rdata_o),
    .clear_done_o   (clear_done_o)
);

bind amu_pus amu_cfg_port_chk #(
    .UNIT("amu_pus")
) u_amu_cfg_port_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfgbus_valid_i (cfgbus_valid_i),
    .cfgbus_ready_o (cfgbus_ready_o),
    .cfgbus_write_i (cfgbus_write_i),
    .cfgbus_bank_i  (cfgbus_bank_i),
    .cfgbus_addr_i  (cfgbus_addr_i),
    .cfgbus_rvalid_o(cfgbus_rvalid_o),
    .cfgbus_rdata_o (cfgbus_rdata_o),
    .clear_done_o   (clear_done_o)
);

bind amu_eg amu_cfg_port_chk #(
    .UNIT("amu_eg")
) u_amu_cfg_port_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfgbus_valid_i (cfgbus_valid_i),
    .cfgbus_ready_o (cfgbus_ready_o),
    .cfgbus_write_i (cfgbus_write_i),
    .cfgbus_bank_i  (cfgbus_bank_i),
    .cfgbus_addr_i  (cfgbus_addr_i),
    .cfgbus_rvalid_o(cfgbus_rvalid_o),
    .cfgbus_rdata_o (cfgbus_rdata_o),
    .clear_done_o   (clear_done_o)
);

bind amu_dbg amu_cfg_port_chk #(
    .UNIT("amu_dbg")
) u_amu_cfg_port_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfgbus_valid_i (cfgbus_valid_i),
    .cfgbus_ready_o (cfgbus_ready_o),
    .cfgbus_write_i (cfgbus_write_i),
    .cfgbus_bank_i  (1'b0),
    .cfgbus_addr_i  (cfgbus_addr_i),
    .cfgbus_rvalid_o(cfgbus_rvalid_o),
    .cfgbus_rdata_o (cfgbus_rdata_o),
    .clear_done_o   (1'b1)
);

bind amu_tau amu_cfg_port_chk #(
    .UNIT("amu_tau")
) u_amu_cfg_port_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfgbus_valid_i (cfgbus_valid_i),
    .cfgbus_ready_o (cfgbus_ready_o),
    .cfgbus_write_i (cfgbus_write_i),
    .cfgbus_bank_i  (cfgbus_bank_i),
    .cfgbus_addr_i  (cfgbus_addr_i),
    .cfgbus_rvalid_o(cfgbus_rvalid_o),
    .cfgbus_rdata_o (cfgbus_rdata_o),
    .clear_done_o   (clear_done_o)
);
