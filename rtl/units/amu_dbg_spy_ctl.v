// Freeze state, entry ring and entry validity of one spy buffer.
module amu_dbg_spy_ctl (
    clk_i,
    rst_ni,
    open_i,
    close_i,
    open_num_i,
    freeze_lane_i,
    freeze_csr_i,
    rearm_i,
    open_record_o,
    record_o,
    write_entry_o,
    closing_o,
    readable_o,
    entry_valid_o,
    status_o,
    event_o
);

  `include "amu_defs.vh"

  localparam integer HELD_W = SPY_ENTRY_W + 1;
  localparam [HELD_W-1:0] HELD_ONE = 1;

  input wire clk_i;
  input wire rst_ni;
  input wire open_i;  // first cycle of an event
  input wire close_i;  // last cycle of an event
  input wire [EVT_NUM_W-1:0] open_num_i;
  input wire freeze_lane_i;
  input wire freeze_csr_i;
  input wire rearm_i;
  output wire open_record_o;  // the event opening now is recorded
  output reg record_o;  // an event is being recorded, from the cycle after its open
  output wire [SPY_ENTRY_W-1:0] write_entry_o;
  output reg closing_o;  // cycle after a recorded event closed
  output wire readable_o;
  output wire [SPY_ENTRIES-1:0] entry_valid_o;
  output wire [CFGBUS_DATA_W-1:0] status_o;
  output wire [EVT_NUM_W-1:0] event_o;

  reg [1:0] state_q;
  reg named_current_q;  // the named event has opened
  reg by_lane_q;
  reg window_q;  // a recorded event was open in the previous cycle
  reg [SPY_ENTRY_W-1:0] entry_q;
  reg [SPY_ENTRY_W-1:0] next_entry_q;
  reg [SPY_ENTRIES-1:0] valid_q;
  reg [HELD_W-1:0] held_q;
  reg [EVT_NUM_W-1:0] event_q;

  wire armed = state_q != SPY_FROZEN;
  wire open_record = open_i & armed;
  wire freeze = (freeze_lane_i | freeze_csr_i) & (state_q == SPY_ARMED) & ~rearm_i;
  wire replaces_valid = open_record & valid_q[next_entry_q];

  // RECORDING
  // A freeze request arrives one cycle after its lane input, so it is
  // judged against the window of the previous cycle.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_o  <= 1'b0;
      window_q  <= 1'b0;
      closing_o <= 1'b0;
    end else begin
      if (open_record) begin
        record_o <= 1'b1;
      end else if (close_i) begin
        record_o <= 1'b0;
      end
      window_q  <= open_record | record_o;
      closing_o <= close_i & record_o;
    end
  end

  // FREEZE STATE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SPY_ARMED;
      named_current_q <= 1'b0;
      by_lane_q       <= 1'b0;
    end else if (rearm_i) begin
      state_q         <= SPY_ARMED;
      named_current_q <= 1'b0;
    end else if (freeze) begin
      by_lane_q <= freeze_lane_i;
      if (window_q & closing_o) begin
        state_q <= SPY_FROZEN;
      end else begin
        state_q         <= SPY_FREEZING;
        named_current_q <= window_q | open_record;
      end
    end else if (state_q == SPY_FREEZING) begin
      if (named_current_q & closing_o) begin
        state_q <= SPY_FROZEN;
      end else if (open_record) begin
        named_current_q <= 1'b1;
      end
    end
  end

  // ENTRY RING
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q      <= {SPY_ENTRY_W{1'b0}};
      next_entry_q <= {SPY_ENTRY_W{1'b0}};
      valid_q      <= {SPY_ENTRIES{1'b0}};
      held_q       <= {HELD_W{1'b0}};
      event_q      <= {EVT_NUM_W{1'b0}};
    end else begin
      if (open_record) begin
        entry_q               <= next_entry_q;
        next_entry_q          <= next_entry_q + 1'b1;
        valid_q[next_entry_q] <= 1'b0;
        event_q               <= open_num_i;
      end
      if (closing_o) begin
        valid_q[entry_q] <= 1'b1;
      end
      if (closing_o & ~replaces_valid) begin
        held_q <= held_q + HELD_ONE;
      end else if (replaces_valid & ~closing_o) begin
        held_q <= held_q - HELD_ONE;
      end
    end
  end

  // OUTPUTS
  // A re-arm pulse lets the spy write from the next cycle, so a read decided
  // in the cycle of the pulse is refused.
  assign open_record_o = open_record;
  assign write_entry_o = open_record ? next_entry_q : entry_q;
  assign readable_o = (state_q == SPY_FROZEN) & ~rearm_i;
  assign entry_valid_o = valid_q;
  assign event_o = event_q;

  assign status_o[1:0] = state_q;
  assign status_o[SPY_STATUS_LANE_BIT] = by_lane_q;
  assign status_o[SPY_STATUS_ENTRY_LSB-1:SPY_STATUS_LANE_BIT+1] =
      {(SPY_STATUS_ENTRY_LSB - SPY_STATUS_LANE_BIT - 1) {1'b0}};
  assign status_o[SPY_STATUS_ENTRY_LSB+:SPY_ENTRY_W] = entry_q;
  assign status_o[SPY_STATUS_HELD_LSB-1:SPY_STATUS_ENTRY_LSB+SPY_ENTRY_W] =
      {(SPY_STATUS_HELD_LSB - SPY_STATUS_ENTRY_LSB - SPY_ENTRY_W) {1'b0}};
  assign status_o[SPY_STATUS_HELD_LSB+:HELD_W] = held_q;
  assign status_o[CFGBUS_DATA_W-1:SPY_STATUS_HELD_LSB+HELD_W] =
      {(CFGBUS_DATA_W - SPY_STATUS_HELD_LSB - HELD_W) {1'b0}};

endmodule
