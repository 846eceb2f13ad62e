// One cross-trigger port with its pads, in wire-OR or point-to-point signalling.
module amu_dbg_port (
    clk_i,
    rst_ni,
    p2p_i,
    stretch_i,
    mode_write_i,
    send_i,
    recv_o,
    xtrig_req_o,
    xtrig_ack_i,
    xtrig_req_i,
    xtrig_ack_o,
    busy_o,
    held_o,
    lost_o
);

  `include "amu_defs.vh"

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_PULSE = 3'd1;  // wire-OR request high
  localparam [STATE_W-1:0] ST_GAP = 3'd2;  // wire-OR request low after a pulse
  localparam [STATE_W-1:0] ST_REQUEST = 3'd3;  // point-to-point, waits for acknowledge high
  localparam [STATE_W-1:0] ST_RELEASE = 3'd4;  // point-to-point, waits for acknowledge low
  localparam [XTRIG_LOST_W-1:0] LOST_MAX = {XTRIG_LOST_W{1'b1}};

  input wire clk_i;
  input wire rst_ni;
  input wire p2p_i;
  input wire [XTRIG_STRETCH_W-1:0] stretch_i;
  input wire mode_write_i;  // the mode bit of this port changed
  input wire send_i;
  output reg recv_o;
  output reg xtrig_req_o;
  input wire xtrig_ack_i;
  input wire xtrig_req_i;
  output reg xtrig_ack_o;
  output wire busy_o;
  output reg held_o;
  output reg [XTRIG_LOST_W-1:0] lost_o;

  // PAD SYNCHRONIZERS
  // Request in leaves reset high, so a request already high when the core
  // leaves reset is never taken for a new trigger.
  wire ack_sync;
  wire req_sync;

  amu_sync #(
      .WIDTH      (1),
      .STAGES     (XTRIG_SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (xtrig_ack_i),
      .q_o   (ack_sync)
  );

  amu_sync #(
      .WIDTH      (1),
      .STAGES     (XTRIG_SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (xtrig_req_i),
      .q_o   (req_sync)
  );

  // SEND
  reg [STATE_W-1:0] state_q;
  reg [XTRIG_STRETCH_W-1:0] count_q;
  reg [STATE_W-1:0] state_next;

  wire count_done = count_q == {XTRIG_STRETCH_W{1'b0}};
  wire can_launch = p2p_i ? (((state_q == ST_IDLE) | (state_q == ST_RELEASE)) & ~ack_sync)
      : ((state_q == ST_IDLE) | ((state_q == ST_GAP) & count_done));
  wire launch = can_launch & (held_o | send_i);
  wire lost = send_i & held_o;

  always @(*) begin
    state_next = state_q;
    case (state_q)
      ST_IDLE: begin
        if (launch) begin
          state_next = p2p_i ? ST_REQUEST : ST_PULSE;
        end
      end
      ST_PULSE: begin
        if (count_done) begin
          state_next = ST_GAP;
        end
      end
      ST_GAP: begin
        if (count_done) begin
          state_next = launch ? ST_PULSE : ST_IDLE;
        end
      end
      ST_REQUEST: begin
        if (ack_sync) begin
          state_next = ST_RELEASE;
        end
      end
      ST_RELEASE: begin
        if (!ack_sync) begin
          state_next = launch ? ST_REQUEST : ST_IDLE;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      count_q     <= {XTRIG_STRETCH_W{1'b0}};
      held_o      <= 1'b0;
      xtrig_req_o <= 1'b0;
    end else if (mode_write_i) begin
      state_q     <= ST_IDLE;
      count_q     <= {XTRIG_STRETCH_W{1'b0}};
      held_o      <= 1'b0;
      xtrig_req_o <= 1'b0;
    end else begin
      state_q <= state_next;
      if (state_next != state_q || launch) begin
        count_q <= stretch_i;
      end else if (!count_done) begin
        count_q <= count_q - 1'b1;
      end
      held_o      <= ~launch & (held_o | send_i);
      xtrig_req_o <= (state_next == ST_PULSE) | (state_next == ST_REQUEST);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_o <= {XTRIG_LOST_W{1'b0}};
    end else if (lost && lost_o != LOST_MAX) begin
      lost_o <= lost_o + 1'b1;
    end
  end

  assign busy_o = (state_q != ST_IDLE) | (p2p_i & ack_sync);

  // RECEIVE
  // req_seen_q is the synchronized request of the previous cycle, forced
  // high by a mode write so that the request must be seen low again.
  reg req_seen_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seen_q  <= 1'b1;
      recv_o      <= 1'b0;
      xtrig_ack_o <= 1'b0;
    end else if (mode_write_i) begin
      req_seen_q  <= 1'b1;
      recv_o      <= 1'b0;
      xtrig_ack_o <= 1'b0;
    end else begin
      req_seen_q  <= req_sync;
      recv_o      <= req_sync & ~req_seen_q;
      xtrig_ack_o <= p2p_i & req_sync;
    end
  end

endmodule
