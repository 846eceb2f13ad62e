// Debug block registers, cross-trigger matrix and interrupt.
module amu_dbg_regs (
    clk_i,
    rst_ni,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    lane_in_i,
    lane_out_o,
    evt_valid_i,
    evt_num_i,
    err_valid_i,
    frame_sof_i,
    frame_num_i,
    ecc_irq_i,
    irq_o,
    p2p_o,
    stretch_o,
    mode_write_o,
    freeze_input_o,
    freeze_input_lane_o,
    freeze_input_next_o,
    freeze_input_num_o,
    freeze_frame_o,
    freeze_frame_lane_o,
    freeze_frame_next_o,
    freeze_frame_num_o,
    rearm_input_o,
    rearm_frame_o,
    port_busy_i,
    port_held_i,
    port_ack_i,
    port_lost_i,
    input_status_i,
    input_event_i,
    frame_status_i,
    frame_event_i
);

  `include "amu_defs.vh"

  localparam integer WORD_W = 8;
  localparam integer ROUTE_LAST = DBG_ROUTE0 + XTRIG_LANES - 1;
  localparam [WORD_W-1:0] WORD_ROUTE_LAST = ROUTE_LAST[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_MODE = DBG_MODE[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_STRETCH = DBG_STRETCH[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_IRQ_STATUS = DBG_IRQ_STATUS[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_IRQ_ENABLE = DBG_IRQ_ENABLE[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_SPY_CTRL = DBG_SPY_CTRL[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_XTRIG_STATUS = DBG_XTRIG_STATUS[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_ISPY_STATUS = DBG_ISPY_STATUS[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_ISPY_EVENT = DBG_ISPY_EVENT[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_FSPY_STATUS = DBG_FSPY_STATUS[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_FSPY_EVENT = DBG_FSPY_EVENT[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_LOST_FIRST = DBG_LOST0[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_LOST_LAST = DBG_LAST[WORD_W-1:0];
  localparam integer IRQ_W = 2;
  localparam integer IRQ_LANE = 0;  // output lane 3
  localparam integer IRQ_ECC = 1;  // uncorrectable table read
  localparam [XTRIG_STRETCH_W-1:0] STRETCH_RESET = XTRIG_STRETCH_RESET[XTRIG_STRETCH_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  // The block spans 22 words, so the upper address bits are decoded by amu_cfg.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfgbus_rvalid_o;
  output reg [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  input wire [XTRIG_LANES-1:0] lane_in_i;
  output reg [XTRIG_LANES-1:0] lane_out_o;
  input wire evt_valid_i;
  input wire [EVT_NUM_W-1:0] evt_num_i;
  input wire err_valid_i;
  input wire frame_sof_i;
  input wire [EVT_NUM_W-1:0] frame_num_i;
  input wire ecc_irq_i;
  output reg irq_o;
  output reg [XTRIG_PORTS-1:0] p2p_o;
  output reg [XTRIG_STRETCH_W-1:0] stretch_o;
  output reg [XTRIG_PORTS-1:0] mode_write_o;
  output wire freeze_input_o;
  output wire freeze_input_lane_o;
  output wire freeze_input_next_o;
  output wire [EVT_NUM_W-1:0] freeze_input_num_o;
  output wire freeze_frame_o;
  output wire freeze_frame_lane_o;
  output wire freeze_frame_next_o;
  output wire [EVT_NUM_W-1:0] freeze_frame_num_o;
  output reg rearm_input_o;
  output reg rearm_frame_o;
  input wire [XTRIG_PORTS-1:0] port_busy_i;
  input wire [XTRIG_PORTS-1:0] port_held_i;
  input wire [XTRIG_PORTS-1:0] port_ack_i;
  input wire [XTRIG_PORTS*XTRIG_LOST_W-1:0] port_lost_i;
  input wire [CFGBUS_DATA_W-1:0] input_status_i;
  input wire [EVT_NUM_W-1:0] input_event_i;
  input wire [CFGBUS_DATA_W-1:0] frame_status_i;
  input wire [EVT_NUM_W-1:0] frame_event_i;

  // WRITES
  // Every request is taken at once.
  wire [WORD_W-1:0] word = cfgbus_addr_i[WORD_W-1:0];
  wire write = cfgbus_valid_i & cfgbus_write_i;
  wire [XTRIG_PORTS-1:0] new_mode = cfgbus_wdata_i[XTRIG_PORTS-1:0];
  wire ctrl_write = write & (word == WORD_SPY_CTRL);

  assign cfgbus_ready_o = 1'b1;

  reg [XTRIG_LANES-1:0] route_q[0:XTRIG_LANES-1];
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  integer lane;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (lane = 0; lane < XTRIG_LANES; lane = lane + 1) begin
        route_q[lane] <= {XTRIG_LANES{1'b0}};
      end
      p2p_o        <= {XTRIG_PORTS{1'b0}};
      stretch_o    <= STRETCH_RESET;
      irq_enable_q <= {IRQ_W{1'b0}};
      mode_write_o <= {XTRIG_PORTS{1'b0}};
    end else begin
      if (write & (word <= WORD_ROUTE_LAST)) begin
        route_q[word[2:0]] <= cfgbus_wdata_i[XTRIG_LANES-1:0];
      end
      if (write & (word == WORD_MODE)) begin
        p2p_o <= new_mode;
      end
      if (write & (word == WORD_STRETCH)) begin
        stretch_o <= cfgbus_wdata_i[XTRIG_STRETCH_W-1:0];
      end
      if (write & (word == WORD_IRQ_ENABLE)) begin
        irq_enable_q <= cfgbus_wdata_i[IRQ_W-1:0];
      end
      mode_write_o <= (write & (word == WORD_MODE)) ? (new_mode ^ p2p_o) : {XTRIG_PORTS{1'b0}};
    end
  end

  // SPY CONTROL PULSES
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rearm_input_o <= 1'b0;
      rearm_frame_o <= 1'b0;
    end else begin
      rearm_input_o <= ctrl_write & cfgbus_wdata_i[SPY_CTRL_REARM_INPUT];
      rearm_frame_o <= ctrl_write & cfgbus_wdata_i[SPY_CTRL_REARM_FRAME];
    end
  end

  // NAMED EVENT
  // A link error names the event of its error record, a commit the switching
  // event and a saturation the event of the frame. Any other trigger names
  // the event between its tagged record and its error record, or else the
  // next event to be tagged.
  reg in_event_q;
  reg [EVT_NUM_W-1:0] event_num_q;
  reg [EVT_NUM_W-1:0] frame_num_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_event_q  <= 1'b0;
      event_num_q <= {EVT_NUM_W{1'b0}};
      frame_num_q <= {EVT_NUM_W{1'b0}};
    end else begin
      if (evt_valid_i) begin
        in_event_q  <= 1'b1;
        event_num_q <= evt_num_i;
      end else if (err_valid_i) begin
        in_event_q <= 1'b0;
      end
      if (frame_sof_i) begin
        frame_num_q <= frame_num_i;
      end
    end
  end

  wire event_open = evt_valid_i | in_event_q;
  wire [EVT_NUM_W-1:0] open_num = evt_valid_i ? evt_num_i : event_num_q;

  wire [1:0] lane_freeze_next;
  reg [1:0] freeze_q;
  reg [1:0] freeze_lane_q;
  reg [1:0] freeze_next_q;
  reg [2*EVT_NUM_W-1:0] freeze_num_q;
  reg [EVT_NUM_W-1:0] lane_num[0:1];
  reg [1:0] lane_next;
  integer spy;

  // The choice between a lane and SPY_CTRL is made before the register, so
  // that the spies compare numbers straight from flops.
  always @(*) begin
    for (spy = 0; spy < 2; spy = spy + 1) begin
      lane_next[spy] = 1'b0;
      if (lane_in_i[XTRIG_IN_LINK_ERROR] & route_q[spy][XTRIG_IN_LINK_ERROR]) begin
        lane_num[spy] = event_num_q;
      end else if (lane_in_i[XTRIG_IN_COMMIT] & route_q[spy][XTRIG_IN_COMMIT]) begin
        lane_num[spy] = evt_num_i;
      end else if (lane_in_i[XTRIG_IN_SATURATION] & route_q[spy][XTRIG_IN_SATURATION]) begin
        lane_num[spy] = frame_num_q;
      end else begin
        lane_num[spy]  = open_num;
        lane_next[spy] = ~event_open;
      end
    end
  end

  assign lane_freeze_next = {
    |(lane_in_i & route_q[XTRIG_OUT_FREEZE_FRAME]), |(lane_in_i & route_q[XTRIG_OUT_FREEZE_INPUT])
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q      <= 2'b00;
      freeze_lane_q <= 2'b00;
      freeze_next_q <= 2'b00;
      freeze_num_q  <= {(2 * EVT_NUM_W) {1'b0}};
    end else begin
      freeze_q <= lane_freeze_next | {ctrl_write & cfgbus_wdata_i[SPY_CTRL_FREEZE_FRAME],
                                      ctrl_write & cfgbus_wdata_i[SPY_CTRL_FREEZE_INPUT]};
      freeze_lane_q <= lane_freeze_next;
      for (spy = 0; spy < 2; spy = spy + 1) begin
        if (lane_freeze_next[spy]) begin
          freeze_next_q[spy] <= lane_next[spy];
          freeze_num_q[spy*EVT_NUM_W+:EVT_NUM_W] <= lane_num[spy];
        end else begin
          freeze_next_q[spy] <= ~event_open;
          freeze_num_q[spy*EVT_NUM_W+:EVT_NUM_W] <= open_num;
        end
      end
    end
  end

  // A lane and a SPY_CTRL freeze in one cycle name the lane's event.
  assign freeze_input_o = freeze_q[0];
  assign freeze_input_lane_o = freeze_lane_q[0];
  assign freeze_input_next_o = freeze_next_q[0];
  assign freeze_input_num_o = freeze_num_q[0+:EVT_NUM_W];
  assign freeze_frame_o = freeze_q[1];
  assign freeze_frame_lane_o = freeze_lane_q[1];
  assign freeze_frame_next_o = freeze_next_q[1];
  assign freeze_frame_num_o = freeze_num_q[EVT_NUM_W+:EVT_NUM_W];

  // MATRIX
  integer out_lane;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_out_o <= {XTRIG_LANES{1'b0}};
    end else begin
      for (out_lane = 0; out_lane < XTRIG_LANES; out_lane = out_lane + 1) begin
        lane_out_o[out_lane] <= |(lane_in_i & route_q[out_lane]);
      end
    end
  end

  // INTERRUPT
  // A set and a clear in the same cycle leave the bit set.
  wire [IRQ_W-1:0] irq_clear = cfgbus_wdata_i[IRQ_W-1:0]
      & {IRQ_W{write & (word == WORD_IRQ_STATUS)}};
  wire [IRQ_W-1:0] irq_set;

  assign irq_set[IRQ_LANE] = lane_out_o[XTRIG_OUT_IRQ];
  assign irq_set[IRQ_ECC]  = ecc_irq_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_o        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_o        <= |(irq_status_q & irq_enable_q);
    end
  end

  // READS
  // Read data leave CFGBUS_RD_LAT cycles after the request, from a word
  // chosen in the first cycle.
  reg read_q;
  reg [WORD_W-1:0] read_word_q;
  reg [CFGBUS_DATA_W-1:0] read_data;
  wire [1:0] lost_port = read_word_q[1:0] - WORD_LOST_FIRST[1:0];

  always @(*) begin
    read_data = {CFGBUS_DATA_W{1'b0}};
    if (read_word_q <= WORD_ROUTE_LAST) begin
      read_data[XTRIG_LANES-1:0] = route_q[read_word_q[2:0]];
    end else if (read_word_q >= WORD_LOST_FIRST && read_word_q <= WORD_LOST_LAST) begin
      read_data[XTRIG_LOST_W-1:0] = port_lost_i[lost_port*XTRIG_LOST_W+:XTRIG_LOST_W];
    end else begin
      case (read_word_q)
        WORD_MODE: read_data[XTRIG_PORTS-1:0] = p2p_o;
        WORD_STRETCH: read_data[XTRIG_STRETCH_W-1:0] = stretch_o;
        WORD_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q;
        WORD_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
        WORD_XTRIG_STATUS: read_data[3*XTRIG_PORTS-1:0] = {port_ack_i, port_held_i, port_busy_i};
        WORD_ISPY_STATUS: read_data = input_status_i;
        WORD_ISPY_EVENT: read_data = input_event_i;
        WORD_FSPY_STATUS: read_data = frame_status_i;
        WORD_FSPY_EVENT: read_data = frame_event_i;
        default: read_data = {CFGBUS_DATA_W{1'b0}};
      endcase
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q          <= 1'b0;
      read_word_q     <= {WORD_W{1'b0}};
      cfgbus_rvalid_o <= 1'b0;
      cfgbus_rdata_o  <= {CFGBUS_DATA_W{1'b0}};
    end else begin
      read_q          <= cfgbus_valid_i & ~cfgbus_write_i;
      read_word_q     <= word;
      cfgbus_rvalid_o <= read_q;
      cfgbus_rdata_o  <= read_q ? read_data : {CFGBUS_DATA_W{1'b0}};
    end
  end

endmodule
