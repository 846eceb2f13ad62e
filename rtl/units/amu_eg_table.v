// Banked e/gamma isolation limits with their configuration bus port.
module amu_eg_table (
    clk_i,
    rst_ni,
    read_i,
    read_bank_i,
    read_bin_i,
    limits_o,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    clear_done_o
);

  `include "amu_defs.vh"

  localparam integer BIN_ADDR_W = $clog2(EG_ETA_BINS);
  localparam integer ET_BIN_W = $clog2(EG_ET_BINS);
  localparam integer ROW_W = EG_ET_BINS * EG_ISO_W;
  localparam integer ETA_SEL_W = CFGBUS_ADDR_W - ET_BIN_W;
  localparam [ETA_SEL_W-1:0] ETA_BIN_END = EG_ETA_BINS[ETA_SEL_W-1:0];
  localparam integer LAST_BIN_INT = EG_ETA_BINS - 1;
  localparam [BIN_ADDR_W-1:0] LAST_BIN = LAST_BIN_INT[BIN_ADDR_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire read_i;  // pipeline read of one eta bin
  input wire read_bank_i;
  input wire [BIN_ADDR_W-1:0] read_bin_i;
  output reg [ROW_W-1:0] limits_o;  // limit of ET bin k at [k*EG_ISO_W], two cycles after read_i
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire cfgbus_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  // Only the limit field is stored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfgbus_rvalid_o;
  output reg [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  output reg clear_done_o;

  reg clearing_q;
  reg [BIN_ADDR_W-1:0] clear_bin_q;

  // REQUEST DECODE
  // The pipeline read wins its bank, and the host waits for it.
  wire [ETA_SEL_W-1:0] req_eta_full = cfgbus_addr_i[CFGBUS_ADDR_W-1:ET_BIN_W];
  wire [BIN_ADDR_W-1:0] req_eta = req_eta_full[BIN_ADDR_W-1:0];
  wire [ET_BIN_W-1:0] req_et_bin = cfgbus_addr_i[ET_BIN_W-1:0];
  wire req_in_range = req_eta_full < ETA_BIN_END;
  wire pipe_conflict = read_i & (read_bank_i == cfgbus_bank_i);

  assign cfgbus_ready_o = ~clearing_q & ~pipe_conflict;

  wire accept = cfgbus_valid_i & cfgbus_ready_o;
  wire host_read = accept & ~cfgbus_write_i & req_in_range;
  wire host_write = accept & cfgbus_write_i & req_in_range;
  wire clear_write = clearing_q & ~read_i;

  // RAMS
  // Every ET bin has its own RAM, so a host write never needs the rest of
  // the row and the pipeline reads all sixteen at one address.
  wire [ROW_W-1:0] ram_rdata[0:1];

  genvar bank;
  genvar et_bin;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire pipe_read = read_i & (read_bank_i == bank);
      wire own_request = cfgbus_bank_i == bank;

      for (et_bin = 0; et_bin < EG_ET_BINS; et_bin = et_bin + 1) begin : g_et_bin
        localparam [ET_BIN_W-1:0] BIN_CODE = et_bin;
        wire own_bin = req_et_bin == BIN_CODE;
        wire host_bin = own_request & own_bin;
        reg ram_enable;
        reg ram_write;
        reg [BIN_ADDR_W-1:0] ram_addr;
        reg [EG_ISO_W-1:0] ram_wdata;

        always @* begin
          ram_enable = 1'b0;
          ram_write  = 1'b0;
          ram_addr   = req_eta;
          ram_wdata  = cfgbus_wdata_i[EG_ISO_W-1:0];
          if (pipe_read) begin
            ram_enable = 1'b1;
            ram_addr   = read_bin_i;
          end else if (clearing_q) begin
            ram_enable = clear_write;
            ram_write  = 1'b1;
            ram_addr   = clear_bin_q;
            ram_wdata  = {EG_ISO_W{1'b0}};
          end else begin
            ram_enable = (host_read | host_write) & host_bin;
            ram_write  = host_write;
          end
        end

        amu_ram_sp #(
            .DEPTH(EG_ETA_BINS),
            .WIDTH(EG_ISO_W)
        ) u_ram (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .en_i   (ram_enable),
            .we_i   (ram_write),
            .addr_i (ram_addr),
            .wdata_i(ram_wdata),
            .rdata_o(ram_rdata[bank][et_bin*EG_ISO_W+:EG_ISO_W])
        );
      end
    end
  endgenerate

  // CLEAR
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b1;
      clear_bin_q  <= {BIN_ADDR_W{1'b0}};
      clear_done_o <= 1'b0;
    end else if (clear_write) begin
      clear_bin_q <= clear_bin_q + 1'b1;
      if (clear_bin_q == LAST_BIN) begin
        clearing_q   <= 1'b0;
        clear_done_o <= 1'b1;
      end
    end
  end

  // HOST READ DATA
  reg read_pending_q;
  reg read_in_range_q;
  reg read_bank_sel_q;
  reg [ET_BIN_W-1:0] read_et_bin_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= accept & ~cfgbus_write_i;
    end
  end

  always @(posedge clk_i) begin
    if (accept) begin
      read_in_range_q <= req_in_range;
      read_bank_sel_q <= cfgbus_bank_i;
      read_et_bin_q   <= req_et_bin;
    end
  end

  wire [ROW_W-1:0] read_row = ram_rdata[read_bank_sel_q];
  wire [EG_ISO_W-1:0] read_limit = read_row[read_et_bin_q*EG_ISO_W+:EG_ISO_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfgbus_rvalid_o <= 1'b0;
      cfgbus_rdata_o  <= {CFGBUS_DATA_W{1'b0}};
    end else begin
      cfgbus_rvalid_o <= read_pending_q;
      cfgbus_rdata_o <= (read_pending_q & read_in_range_q) ?
          {{(CFGBUS_DATA_W - EG_ISO_W) {1'b0}}, read_limit} : {CFGBUS_DATA_W{1'b0}};
    end
  end

  // PIPELINE READ DATA
  reg pipe_read_q;
  reg pipe_bank_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_read_q <= 1'b0;
      pipe_bank_q <= 1'b0;
    end else begin
      pipe_read_q <= read_i;
      pipe_bank_q <= read_bank_i;
    end
  end

  always @(posedge clk_i) begin
    if (pipe_read_q) begin
      limits_o <= ram_rdata[pipe_bank_q];
    end
  end

endmodule
