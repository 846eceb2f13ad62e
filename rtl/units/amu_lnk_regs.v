// Link block registers on the configuration bus.
module amu_lnk_regs (
    clk_i,
    rst_ni,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    window_o,
    locked_i,
    masked_i,
    good_i,
    skew_i,
    last_masked_i,
    loaded_i,
    last_event_i,
    counters_i,
    snapshots_i
);

  `include "amu_defs.vh"

  localparam integer WINDOW_W = 7;
  localparam integer POS_W = $clog2(LNK_SKEW_MAX + 1);
  localparam integer GOOD_W = $clog2(LNK_RECOVER_FRAMES + 1);
  localparam integer COUNTER_W = 16;
  localparam integer COUNTERS = 3;
  localparam integer LINK_COUNTERS_W = COUNTERS * COUNTER_W;

  // Local word addresses, (host address - 0x400) / 4
  localparam [3:0] PAGE_PLAIN = 4'h0;
  localparam [3:0] PAGE_LIVE = 4'h1;  // host 0x800 + 16l
  localparam [3:0] PAGE_SNAP = 4'h2;  // host 0xC00 + 16l
  localparam [7:0] REG_WINDOW = 8'h00;
  localparam [7:0] REG_LOCKED_LO = 8'h01;
  localparam [7:0] REG_LOCKED_HI = 8'h02;
  localparam [7:0] REG_MASKED_LO = 8'h03;
  localparam [7:0] REG_MASKED_HI = 8'h04;
  localparam [7:0] REG_COUNT_STATUS = 8'h05;
  localparam [7:0] REG_LAST_EVENT = 8'h06;
  localparam [1:0] FIELD_STATUS = 2'd3;

  input wire clk_i;
  input wire rst_ni;
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  // Only WINDOW is writable, so the upper write data bits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfgbus_rvalid_o;
  output reg [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  output reg [WINDOW_W-1:0] window_o;
  input wire [NUM_LINKS-1:0] locked_i;
  input wire [NUM_LINKS-1:0] masked_i;
  input wire [NUM_LINKS*GOOD_W-1:0] good_i;
  input wire [NUM_LINKS*POS_W-1:0] skew_i;
  input wire [NUM_LINKS-1:0] last_masked_i;
  input wire loaded_i;
  input wire [EVT_NUM_W-1:0] last_event_i;
  input wire [NUM_LINKS*LINK_COUNTERS_W-1:0] counters_i;
  input wire [NUM_LINKS*LINK_COUNTERS_W-1:0] snapshots_i;

  assign cfgbus_ready_o = 1'b1;

  // WRITE
  wire write = cfgbus_valid_i & cfgbus_write_i;
  wire write_window = write & (cfgbus_addr_i == {{(CFGBUS_ADDR_W - 8) {1'b0}}, REG_WINDOW});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_o <= LNK_WINDOW_RESET[WINDOW_W-1:0];
    end else if (write_window) begin
      window_o <= cfgbus_wdata_i[WINDOW_W-1:0];
    end
  end

  // READ ADDRESS STAGE
  reg read_q;
  reg [CFGBUS_ADDR_W-1:0] read_addr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_addr_q <= {CFGBUS_ADDR_W{1'b0}};
    end else begin
      read_q <= cfgbus_valid_i & ~cfgbus_write_i;
      if (cfgbus_valid_i & ~cfgbus_write_i) begin
        read_addr_q <= cfgbus_addr_i;
      end
    end
  end

  // READ DATA STAGE
  // The link index has six bits, so every per-link vector is padded with
  // zeros to 64 links and no index can run past its end.
  localparam integer LINK_SLOTS = 64;
  localparam integer PAD_LINKS = LINK_SLOTS - NUM_LINKS;

  wire [LINK_SLOTS-1:0] locked_all = {{PAD_LINKS{1'b0}}, locked_i};
  wire [LINK_SLOTS-1:0] masked_all = {{PAD_LINKS{1'b0}}, masked_i};
  wire [LINK_SLOTS-1:0] last_masked_all = {{PAD_LINKS{1'b0}}, last_masked_i};
  wire [LINK_SLOTS*GOOD_W-1:0] good_all = {{(PAD_LINKS * GOOD_W) {1'b0}}, good_i};
  wire [LINK_SLOTS*POS_W-1:0] skew_all = {{(PAD_LINKS * POS_W) {1'b0}}, skew_i};
  wire [LINK_SLOTS*LINK_COUNTERS_W-1:0] counters_all = {
    {(PAD_LINKS * LINK_COUNTERS_W) {1'b0}}, counters_i
  };
  wire [LINK_SLOTS*LINK_COUNTERS_W-1:0] snapshots_all = {
    {(PAD_LINKS * LINK_COUNTERS_W) {1'b0}}, snapshots_i
  };

  wire [3:0] page = read_addr_q[CFGBUS_ADDR_W-1:8];
  wire [7:0] offset = read_addr_q[7:0];
  wire [5:0] link = offset[7:2];
  wire [1:0] field = offset[1:0];
  // Field 3 is LINK_STATUS, so the counter group is padded to four words
  wire [4*COUNTER_W-1:0] live_group = {
    {COUNTER_W{1'b0}}, counters_all[link*LINK_COUNTERS_W+:LINK_COUNTERS_W]
  };
  wire [4*COUNTER_W-1:0] snap_group = {
    {COUNTER_W{1'b0}}, snapshots_all[link*LINK_COUNTERS_W+:LINK_COUNTERS_W]
  };
  reg [CFGBUS_DATA_W-1:0] read_data;

  always @(*) begin
    read_data = {CFGBUS_DATA_W{1'b0}};
    case (page)
      PAGE_PLAIN: begin
        case (offset)
          REG_WINDOW: read_data[WINDOW_W-1:0] = window_o;
          REG_LOCKED_LO: read_data = locked_all[0+:CFGBUS_DATA_W];
          REG_LOCKED_HI: read_data = locked_all[CFGBUS_DATA_W+:CFGBUS_DATA_W];
          REG_MASKED_LO: read_data = last_masked_all[0+:CFGBUS_DATA_W];
          REG_MASKED_HI: read_data = last_masked_all[CFGBUS_DATA_W+:CFGBUS_DATA_W];
          REG_COUNT_STATUS: read_data[0] = loaded_i;
          REG_LAST_EVENT: read_data = last_event_i;
          default: read_data = {CFGBUS_DATA_W{1'b0}};
        endcase
      end
      PAGE_LIVE: begin
        if (field == FIELD_STATUS) begin
          read_data[0] = locked_all[link];
          read_data[1] = masked_all[link];
          read_data[2+:GOOD_W] = good_all[link*GOOD_W+:GOOD_W];
          read_data[8+:POS_W] = skew_all[link*POS_W+:POS_W];
        end else begin
          read_data[COUNTER_W-1:0] = live_group[field*COUNTER_W+:COUNTER_W];
        end
      end
      PAGE_SNAP: begin
        read_data[COUNTER_W-1:0] = snap_group[field*COUNTER_W+:COUNTER_W];
      end
      default: read_data = {CFGBUS_DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfgbus_rvalid_o <= 1'b0;
      cfgbus_rdata_o  <= {CFGBUS_DATA_W{1'b0}};
    end else begin
      cfgbus_rvalid_o <= read_q;
      cfgbus_rdata_o  <= read_q ? read_data : {CFGBUS_DATA_W{1'b0}};
    end
  end

endmodule
