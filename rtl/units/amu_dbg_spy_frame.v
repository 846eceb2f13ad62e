// Frame spy: output words of the last 32 sent frames.
module amu_dbg_spy_frame (
    clk_i,
    rst_ni,
    ofm_data_i,
    ofm_valid_i,
    ofm_sof_i,
    evt_valid_i,
    evt_num_i,
    freeze_i,
    freeze_lane_i,
    freeze_next_i,
    freeze_num_i,
    rearm_i,
    read_i,
    addr_i,
    rdata_o,
    readable_o,
    entry_valid_o,
    status_o,
    event_o
);

  `include "amu_defs.vh"

  localparam integer ADDR_W = $clog2(SPY_FRAME_DEPTH);
  localparam integer WORD_W = ADDR_W - SPY_ENTRY_W;
  localparam integer LAST_WORD = OFM_FRAME_WORDS - 1;
  localparam [WORD_W-1:0] WORD_LAST = LAST_WORD[WORD_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire [SPY_FRAME_W-1:0] ofm_data_i;
  input wire ofm_valid_i;
  input wire ofm_sof_i;
  input wire evt_valid_i;
  input wire [EVT_NUM_W-1:0] evt_num_i;
  input wire freeze_i;
  input wire freeze_lane_i;
  input wire freeze_next_i;
  input wire [EVT_NUM_W-1:0] freeze_num_i;
  input wire rearm_i;
  input wire read_i;  // a read decided now is made in the next cycle
  input wire [ADDR_W-1:0] addr_i;
  output wire [SPY_FRAME_W-1:0] rdata_o;
  output wire readable_o;
  output wire [SPY_ENTRIES-1:0] entry_valid_o;
  output wire [CFGBUS_DATA_W-1:0] status_o;
  output wire [EVT_NUM_W-1:0] event_o;

  // FRAME POSITION
  reg [WORD_W-1:0] word_q;
  wire [WORD_W-1:0] word = ofm_sof_i ? {WORD_W{1'b0}} : word_q;
  wire frame_close = ofm_valid_i & (word == WORD_LAST);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= {WORD_W{1'b0}};
    end else if (ofm_valid_i) begin
      word_q <= word + 1'b1;
    end
  end

  wire open_record;
  wire record;
  wire [SPY_ENTRY_W-1:0] write_entry;

  // The entry counts as written one cycle after its CRC word. The CRC word
  // reaches the RAM one cycle later still, before a read can follow.
  /* verilator lint_off PINCONNECTEMPTY */
  amu_dbg_spy_ctl u_ctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .open_i       (ofm_sof_i),
      .close_i      (frame_close),
      .open_num_i   (ofm_data_i[HDR0_EVT_LSB+:EVT_NUM_W]),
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
      .closing_o    (),
      .readable_o   (readable_o),
      .entry_valid_o(entry_valid_o),
      .status_o     (status_o),
      .event_o      (event_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITE STAGE
  // Frame words wait here one cycle before the port register, so that the
  // register at the macro data pins is fed from a register and not from the
  // input ports.
  wire frame_write = ofm_valid_i & (open_record | record);
  reg stage_write_q;
  reg [ADDR_W-1:0] stage_addr_q;
  reg [SPY_FRAME_W-1:0] stage_wdata_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= 1'b0;
      stage_addr_q  <= {ADDR_W{1'b0}};
    end else begin
      stage_write_q <= frame_write;
      if (frame_write) begin
        stage_addr_q <= {write_entry, word};
      end
    end
  end

  always @(posedge clk_i) begin
    stage_wdata_q <= ofm_data_i;
  end

  // FRAME RAM PORT
  // Registered for the fan-out to the macros. Writes are decided only while
  // the spy is not frozen and reads only while it is. A staged write meets a
  // read only when it was decided in the cycle the spy stopped, and such a
  // write belongs to an abandoned entry, so the read takes the port and the
  // write is dropped.
  reg port_en_q;
  reg port_we_q;
  reg [ADDR_W-1:0] port_addr_q;
  reg [SPY_FRAME_W-1:0] port_wdata_q;
  wire port_write = stage_write_q & ~read_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q   <= 1'b0;
      port_we_q   <= 1'b0;
      port_addr_q <= {ADDR_W{1'b0}};
    end else begin
      port_en_q <= port_write | read_i;
      port_we_q <= port_write;
      if (read_i) begin
        port_addr_q <= addr_i;
      end else if (port_write) begin
        port_addr_q <= stage_addr_q;
      end
    end
  end

  always @(posedge clk_i) begin
    port_wdata_q <= stage_wdata_q;
  end

  amu_ram_sp #(
      .DEPTH(SPY_FRAME_DEPTH),
      .WIDTH(SPY_FRAME_W)
  ) u_frames (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (port_en_q),
      .we_i   (port_we_q),
      .addr_i (port_addr_q),
      .wdata_i(port_wdata_q),
      .rdata_o(rdata_o)
  );

endmodule
