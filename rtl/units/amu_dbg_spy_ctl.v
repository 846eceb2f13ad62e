// Freeze state, entry ring and entry validity of one spy buffer.
module amu_dbg_spy_ctl (
    clk_i,
    rst_ni,
    open_i,
    close_i,
    open_num_i,
    tag_valid_i,
    tag_num_i,
    freeze_i,
    freeze_lane_i,
    freeze_next_i,
    freeze_num_i,
    rearm_i,
    open_record_o,
    write_o,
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
  input wire open_i;  // first cycle of an event of this spy
  input wire close_i;  // last cycle of an event of this spy
  input wire [EVT_NUM_W-1:0] open_num_i;
  input wire tag_valid_i;  // tagged record, which gives "the next event" its number
  input wire [EVT_NUM_W-1:0] tag_num_i;
  input wire freeze_i;
  input wire freeze_lane_i;
  input wire freeze_next_i;  // the request names the next tagged event
  input wire [EVT_NUM_W-1:0] freeze_num_i;
  input wire rearm_i;
  output wire open_record_o;  // the event opening now is recorded
  output wire write_o;  // the event open since an earlier cycle is still recorded
  output wire [SPY_ENTRY_W-1:0] write_entry_o;
  output reg closing_o;  // cycle after a recorded event closed, its entry turns valid
  output wire readable_o;
  output wire [SPY_ENTRIES-1:0] entry_valid_o;
  output wire [CFGBUS_DATA_W-1:0] status_o;
  output wire [EVT_NUM_W-1:0] event_o;

  // Serial order of event numbers: a is at or after b, the sign of a - b.
  // The borrow into bit 31 comes from byte compares joined in two levels,
  // because a subtract chain misses the clock on the freeze decision.
  function automatic at_or_after;
    input [EVT_NUM_W-1:0] a;
    input [EVT_NUM_W-1:0] b;
    reg [3:0] below;
    reg [3:1] equal;
    reg borrow;
    begin
      below[0] = a[7:0] < b[7:0];
      below[1] = a[15:8] < b[15:8];
      below[2] = a[23:16] < b[23:16];
      below[3] = a[30:24] < b[30:24];
      equal[1] = a[15:8] == b[15:8];
      equal[2] = a[23:16] == b[23:16];
      equal[3] = a[30:24] == b[30:24];
      borrow = below[3] | (equal[3] & below[2]) | (equal[3] & equal[2] & below[1])
          | (equal[3] & equal[2] & equal[1] & below[0]);
      at_or_after = ~(a[EVT_NUM_W-1] ^ b[EVT_NUM_W-1] ^ borrow);
    end
  endfunction

  reg [1:0] state_q;
  reg by_lane_q;
  reg record_q;  // the current event is being recorded
  reg complete_q;  // the current event closed and is written
  reg seen_q;  // an event has been recorded since reset
  reg [SPY_ENTRY_W-1:0] entry_q;
  reg [EVT_NUM_W-1:0] num_q;
  reg prev_valid_q;  // the event before the current one is complete
  reg [SPY_ENTRY_W-1:0] prev_entry_q;  // latest complete event before the current one
  reg [EVT_NUM_W-1:0] prev_num_q;
  reg [SPY_ENTRY_W-1:0] next_entry_q;
  reg [SPY_ENTRIES-1:0] valid_q;
  reg [HELD_W-1:0] held_q;
  reg have_target_q;
  reg target_open_q;  // the target has opened and is the current event
  reg [EVT_NUM_W-1:0] target_q;
  reg [SPY_ENTRY_W-1:0] shown_entry_q;
  reg [EVT_NUM_W-1:0] shown_num_q;

  wire frozen = state_q == SPY_FROZEN;
  wire open_allowed = open_i & ~frozen;
  wire request = freeze_i & (state_q == SPY_ARMED) & ~rearm_i;

  // REQUEST DECISION
  // A numbered request finds its event open, already closed (the current or
  // the previous event), or still to come. Anything older stops the spy on
  // the latest complete event.
  wire current_done = complete_q | closing_o;
  wire named_open = record_q & (num_q == freeze_num_i);
  wire named_current = current_done & (num_q == freeze_num_i);
  wire named_previous = prev_valid_q & (prev_num_q == freeze_num_i);
  wire named_later = ~seen_q | ~at_or_after(num_q, freeze_num_i);
  wire named_opening = named_later & open_allowed & at_or_after(open_num_i, freeze_num_i);
  wire next_opening = tag_valid_i & open_allowed & at_or_after(open_num_i, tag_num_i);

  // TARGET TRACKING
  wire resolve = (state_q == SPY_FREEZING) & ~have_target_q & tag_valid_i;
  wire [EVT_NUM_W-1:0] target = resolve ? tag_num_i : target_q;
  wire target_opens = (state_q == SPY_FREEZING) & (have_target_q | resolve) & ~target_open_q
      & open_allowed & at_or_after(
      open_num_i, target
  );

  reg freeze_now;
  reg freeze_previous;

  always @(*) begin
    freeze_now      = 1'b0;
    freeze_previous = 1'b0;
    if (request & ~freeze_next_i & ~named_open
        & (named_current | named_previous | ~named_later)) begin
      freeze_now      = 1'b1;
      freeze_previous = ~named_current & (named_previous | ~current_done);
    end else if ((state_q == SPY_FREEZING) & target_open_q & closing_o) begin
      freeze_now = 1'b1;
    end
  end

  // An event opening in the cycle the spy stops is abandoned like one that
  // is open, so that the write path does not wait for the decision.
  wire open_record = open_allowed;
  wire replaces_valid = open_record & valid_q[next_entry_q];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SPY_ARMED;
      by_lane_q     <= 1'b0;
      have_target_q <= 1'b0;
      target_open_q <= 1'b0;
      target_q      <= {EVT_NUM_W{1'b0}};
    end else if (rearm_i) begin
      state_q       <= SPY_ARMED;
      have_target_q <= 1'b0;
      target_open_q <= 1'b0;
    end else if (freeze_now) begin
      state_q <= SPY_FROZEN;
      if (request) begin
        by_lane_q <= freeze_lane_i;
      end
    end else if (request) begin
      state_q   <= SPY_FREEZING;
      by_lane_q <= freeze_lane_i;
      if (freeze_next_i) begin
        have_target_q <= tag_valid_i;
        target_q      <= tag_num_i;
        target_open_q <= next_opening;
      end else begin
        have_target_q <= 1'b1;
        target_q      <= freeze_num_i;
        target_open_q <= named_open | named_opening;
      end
    end else if (state_q == SPY_FREEZING) begin
      if (resolve) begin
        have_target_q <= 1'b1;
        target_q      <= tag_num_i;
      end
      if (target_opens) begin
        target_open_q <= 1'b1;
      end
    end
  end

  // RECORDING
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q   <= 1'b0;
      complete_q <= 1'b0;
      closing_o  <= 1'b0;
    end else begin
      if (open_record) begin
        record_q <= 1'b1;
      end else if (close_i | frozen) begin
        record_q <= 1'b0;
      end
      if (open_record) begin
        complete_q <= 1'b0;
      end else if (closing_o) begin
        complete_q <= 1'b1;
      end
      // An event that closes in the cycle the spy stops is abandoned like an
      // open one, because its entry would turn valid once the spy is frozen.
      closing_o <= close_i & record_q & ~frozen & ~(freeze_now & ~rearm_i);
    end
  end

  // ENTRY RING
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q        <= 1'b0;
      entry_q       <= {SPY_ENTRY_W{1'b0}};
      num_q         <= {EVT_NUM_W{1'b0}};
      prev_valid_q  <= 1'b0;
      prev_entry_q  <= {SPY_ENTRY_W{1'b0}};
      prev_num_q    <= {EVT_NUM_W{1'b0}};
      next_entry_q  <= {SPY_ENTRY_W{1'b0}};
      valid_q       <= {SPY_ENTRIES{1'b0}};
      held_q        <= {HELD_W{1'b0}};
      shown_entry_q <= {SPY_ENTRY_W{1'b0}};
      shown_num_q   <= {EVT_NUM_W{1'b0}};
    end else begin
      if (freeze_now) begin
        shown_entry_q <= freeze_previous ? prev_entry_q : entry_q;
        shown_num_q   <= freeze_previous ? prev_num_q : num_q;
      end else if (open_record) begin
        shown_entry_q <= next_entry_q;
        shown_num_q   <= open_num_i;
      end
      if (open_record) begin
        seen_q                <= 1'b1;
        entry_q               <= next_entry_q;
        num_q                 <= open_num_i;
        prev_valid_q          <= current_done;
        next_entry_q          <= next_entry_q + 1'b1;
        valid_q[next_entry_q] <= 1'b0;
      end
      // An abandoned event is passed over, so that a request naming an
      // older event still stops on an entry that holds one.
      if (open_record & current_done) begin
        prev_entry_q <= entry_q;
        prev_num_q   <= num_q;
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
  assign write_o = record_q & ~frozen;
  assign write_entry_o = open_record ? next_entry_q : entry_q;
  assign readable_o = frozen & ~rearm_i;
  assign entry_valid_o = valid_q;
  assign event_o = shown_num_q;

  assign status_o[1:0] = state_q;
  assign status_o[SPY_STATUS_LANE_BIT] = by_lane_q;
  assign status_o[SPY_STATUS_ENTRY_LSB-1:SPY_STATUS_LANE_BIT+1] =
      {(SPY_STATUS_ENTRY_LSB - SPY_STATUS_LANE_BIT - 1) {1'b0}};
  assign status_o[SPY_STATUS_ENTRY_LSB+:SPY_ENTRY_W] = shown_entry_q;
  assign status_o[SPY_STATUS_HELD_LSB-1:SPY_STATUS_ENTRY_LSB+SPY_ENTRY_W] =
      {(SPY_STATUS_HELD_LSB - SPY_STATUS_ENTRY_LSB - SPY_ENTRY_W) {1'b0}};
  assign status_o[SPY_STATUS_HELD_LSB+:HELD_W] = held_q;
  assign status_o[CFGBUS_DATA_W-1:SPY_STATUS_HELD_LSB+HELD_W] =
      {(CFGBUS_DATA_W - SPY_STATUS_HELD_LSB - HELD_W) {1'b0}};

endmodule
