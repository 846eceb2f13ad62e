// Input spy: deskewed rows and event records of the last 32 started events.
module amu_dbg_spy_in (
    clk_i,
    rst_ni,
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
    err_valid_i,
    err_links_i,
    err_cut_i,
    freeze_i,
    freeze_lane_i,
    freeze_next_i,
    freeze_num_i,
    rearm_i,
    row_read_i,
    row_addr_i,
    row_rdata_o,
    rec_read_i,
    rec_entry_i,
    rec_rdata_o,
    readable_o,
    entry_valid_o,
    status_o,
    event_o
);

  `include "amu_defs.vh"

  localparam integer ROW_ADDR_W = $clog2(SPY_IN_DEPTH);
  localparam integer LAST_BASE = SPY_IN_DEPTH - NUM_ROWS;
  localparam [ROW_ADDR_W-1:0] BASE_LAST = LAST_BASE[ROW_ADDR_W-1:0];
  localparam [ROW_ADDR_W-1:0] BASE_STEP = NUM_ROWS[ROW_ADDR_W-1:0];

  input wire clk_i;
  input wire rst_ni;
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
  input wire err_valid_i;
  input wire [NUM_LINKS-1:0] err_links_i;
  input wire err_cut_i;
  input wire freeze_i;
  input wire freeze_lane_i;
  input wire freeze_next_i;
  input wire [EVT_NUM_W-1:0] freeze_num_i;
  input wire rearm_i;
  input wire row_read_i;  // a read decided now is made in the next cycle
  input wire [ROW_ADDR_W-1:0] row_addr_i;
  output wire [SPY_IN_W-1:0] row_rdata_o;
  input wire rec_read_i;
  input wire [SPY_ENTRY_W-1:0] rec_entry_i;
  output wire [SPY_REC_W-1:0] rec_rdata_o;
  output wire readable_o;
  output wire [SPY_ENTRIES-1:0] entry_valid_o;
  output wire [CFGBUS_DATA_W-1:0] status_o;
  output wire [EVT_NUM_W-1:0] event_o;

  wire open_record;
  wire record;
  wire closing;
  wire [SPY_ENTRY_W-1:0] write_entry;

  amu_dbg_spy_ctl u_ctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .open_i       (evt_valid_i),
      .close_i      (err_valid_i),
      .open_num_i   (evt_num_i),
      .tag_valid_i  (evt_valid_i),
      .tag_num_i    (evt_num_i),
      .freeze_i     (freeze_i),
      .freeze_lane_i(freeze_lane_i),
      .freeze_next_i(freeze_next_i),
      .freeze_num_i (freeze_num_i),
      .rearm_i      (rearm_i),
      .open_record_o(open_record),
      .write_o      (record),
      .write_entry_o(write_entry),
      .closing_o    (closing),
      .readable_o   (readable_o),
      .entry_valid_o(entry_valid_o),
      .status_o     (status_o),
      .event_o      (event_o)
  );

  // ROW ADDRESS
  // Rows of an event are consecutive from row 0, so a counter from the
  // entry's base replaces the multiply by NUM_ROWS.
  reg [ROW_ADDR_W-1:0] next_base_q;
  reg [ROW_ADDR_W-1:0] row_addr_q;
  wire row_write = row_valid_i & record;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_base_q <= {ROW_ADDR_W{1'b0}};
      row_addr_q  <= {ROW_ADDR_W{1'b0}};
    end else begin
      if (open_record) begin
        row_addr_q  <= next_base_q;
        next_base_q <= (next_base_q == BASE_LAST) ? {ROW_ADDR_W{1'b0}} : next_base_q + BASE_STEP;
      end else if (row_write) begin
        row_addr_q <= row_addr_q + 1'b1;
      end
    end
  end

  // WRITE STAGE
  // Row writes wait here one cycle before the port register, so that the
  // register at the macro data pins is fed from a register and not from the
  // input ports.
  reg stage_write_q;
  reg [ROW_ADDR_W-1:0] stage_addr_q;
  reg [SPY_IN_W-1:0] stage_wdata_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= 1'b0;
      stage_addr_q  <= {ROW_ADDR_W{1'b0}};
    end else begin
      stage_write_q <= row_write;
      if (row_write) begin
        stage_addr_q <= row_addr_q;
      end
    end
  end

  always @(posedge clk_i) begin
    stage_wdata_q <= {raw_ctrl_i, raw_data_i};
  end

  // ROW RAM PORT
  // The port is registered, because its controls fan out to every macro of
  // the array. A write is decided only while the spy is not frozen and a read
  // only while it is. A staged write meets a read only when it was decided
  // in the cycle the spy stopped, and such a write belongs to an abandoned
  // entry, so the read takes the port and the write is dropped.
  reg port_en_q;
  reg port_we_q;
  reg [ROW_ADDR_W-1:0] port_addr_q;
  reg [SPY_IN_W-1:0] port_wdata_q;
  wire port_write = stage_write_q & ~row_read_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q   <= 1'b0;
      port_we_q   <= 1'b0;
      port_addr_q <= {ROW_ADDR_W{1'b0}};
    end else begin
      port_en_q <= port_write | row_read_i;
      port_we_q <= port_write;
      if (row_read_i) begin
        port_addr_q <= row_addr_i;
      end else if (port_write) begin
        port_addr_q <= stage_addr_q;
      end
    end
  end

  always @(posedge clk_i) begin
    port_wdata_q <= stage_wdata_q;
  end

  amu_ram_sp #(
      .DEPTH(SPY_IN_DEPTH),
      .WIDTH(SPY_IN_W)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (port_en_q),
      .we_i   (port_we_q),
      .addr_i (port_addr_q),
      .wdata_i(port_wdata_q),
      .rdata_o(row_rdata_o)
  );

  // EVENT RECORD
  reg [EVT_NUM_W-1:0] rec_num_q;
  reg [BCID_W-1:0] rec_bcid_q;
  reg [CFG_ID_W-1:0] rec_cfgid_q;
  reg rec_bank_q;
  reg rec_predicted_q;
  reg rec_restart_q;
  reg [NUM_LINKS-1:0] rec_masked_q;
  reg [NUM_LINKS-1:0] rec_errored_q;
  reg rec_cut_q;

  always @(posedge clk_i) begin
    if (open_record) begin
      rec_num_q       <= evt_num_i;
      rec_bcid_q      <= evt_bcid_i;
      rec_cfgid_q     <= evt_cfgid_i;
      rec_bank_q      <= evt_bank_i;
      rec_predicted_q <= evt_predicted_i;
      rec_restart_q   <= evt_restart_i;
      rec_masked_q    <= evt_masked_i;
    end
    if (err_valid_i) begin
      rec_errored_q <= err_links_i;
      rec_cut_q     <= err_cut_i;
    end
  end

  amu_ram_1r1w #(
      .DEPTH(SPY_ENTRIES),
      .WIDTH(SPY_REC_W)
  ) u_records (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(closing),
      .waddr_i(write_entry),
      .wdata_i({
        rec_cut_q,
        rec_errored_q,
        rec_masked_q,
        rec_restart_q,
        rec_predicted_q,
        rec_bank_q,
        rec_cfgid_q,
        rec_bcid_q,
        rec_num_q
      }),
      .re_i(rec_read_i),
      .raddr_i(rec_entry_i),
      .rdata_o(rec_rdata_o)
  );

endmodule
