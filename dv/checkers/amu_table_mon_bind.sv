// Binds the table bus monitor to the units that hold banked tables

bind amu_cal amu_table_mon #(
    .UNIT(0)
) u_amu_table_mon (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfgbus_valid_i   (cfgbus_valid_i),
    .cfgbus_ready_o   (cfgbus_ready_o),
    .cfgbus_write_i   (cfgbus_write_i),
    .cfgbus_bank_i    (cfgbus_bank_i),
    .cfgbus_addr_i    (cfgbus_addr_i),
    .pipe_valid_i     (row_valid_i),
    .pipe_event_i     (evt_valid_i),
    .pipe_event_bank_i(evt_bank_i),
    .pipe_eta_i       (row_eta_i)
);

bind amu_pus amu_table_mon #(
    .UNIT(1)
) u_amu_table_mon (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfgbus_valid_i   (cfgbus_valid_i),
    .cfgbus_ready_o   (cfgbus_ready_o),
    .cfgbus_write_i   (cfgbus_write_i),
    .cfgbus_bank_i    (cfgbus_bank_i),
    .cfgbus_addr_i    (cfgbus_addr_i),
    .pipe_valid_i     (jet_row_valid_i),
    .pipe_event_i     (jet_row_valid_i),
    .pipe_event_bank_i(jet_row_bank_i),
    .pipe_eta_i       (jet_row_eta_i)
);

bind amu_eg amu_table_mon #(
    .UNIT(2)
) u_amu_table_mon (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfgbus_valid_i   (cfgbus_valid_i),
    .cfgbus_ready_o   (cfgbus_ready_o),
    .cfgbus_write_i   (cfgbus_write_i),
    .cfgbus_bank_i    (cfgbus_bank_i),
    .cfgbus_addr_i    (cfgbus_addr_i),
    .pipe_valid_i     (1'b0),
    .pipe_event_i     (1'b0),
    .pipe_event_bank_i(1'b0),
    .pipe_eta_i       ('0)
);

bind amu_tau amu_table_mon #(
    .UNIT(3)
) u_amu_table_mon (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfgbus_valid_i   (cfgbus_valid_i),
    .cfgbus_ready_o   (cfgbus_ready_o),
    .cfgbus_write_i   (cfgbus_write_i),
    .cfgbus_bank_i    (cfgbus_bank_i),
    .cfgbus_addr_i    (cfgbus_addr_i),
    .pipe_valid_i     (1'b0),
    .pipe_event_i     (1'b0),
    .pipe_event_bank_i(1'b0),
    .pipe_eta_i       ('0)
);
