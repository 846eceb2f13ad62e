// Assertions on the pad handshakes of one cross-trigger port of amu_dbg
module amu_dbg_port_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       p2p_i,
    input logic [7:0] stretch_i,
    input logic       mode_write_i,
    input logic       send_i,
    input logic       recv_o,
    input logic       xtrig_req_o,
    input logic       xtrig_ack_o,
    input logic       ack_sync,
    input logic       req_sync,
    input logic       held_o,
    input logic [2:0] state_q
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_PULSE = 3'd1;
  localparam logic [2:0] ST_REQUEST = 3'd3;

  logic in_reset;
  assign in_reset = !rst_ni;

  // Cycles since the last mode write, so that a handshake cut by one is
  // not taken for a protocol fault.
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= !mode_write_i;
    end
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(
      {xtrig_req_o, xtrig_ack_o, recv_o, held_o, state_q}
  ))
  else $error("amu_dbg: trigger port output unknown");

  a_quiet_in_reset :
  assert property (@(posedge clk_i) in_reset && $past(
      in_reset
  ) |-> !xtrig_req_o && !xtrig_ack_o && !recv_o)
  else $error("amu_dbg: trigger pad raised in reset");

  a_mode_write_clears :
  assert property (@(posedge clk_i) disable iff (in_reset)
      mode_write_i |=> !xtrig_req_o && !xtrig_ack_o && !held_o && state_q == ST_IDLE)
  else $error("amu_dbg: a mode write left the port busy");

  // POINT-TO-POINT SEND
  // The outputs of a cycle follow the mode of the cycle before.
  logic p2p_before;

  always_ff @(posedge clk_i) begin
    p2p_before <= p2p_i;
  end

  a_p2p_raise :
  assert property (@(posedge clk_i) disable iff (in_reset) p2p_before && settled_q && $rose(
      xtrig_req_o
  ) |-> !$past(
      ack_sync
  ))
  else $error("amu_dbg: request raised while acknowledge in was high");

  a_p2p_hold :
  assert property (@(posedge clk_i) disable iff (in_reset) p2p_before && settled_q && $fell(
      xtrig_req_o
  ) |-> $past(
      ack_sync
  ))
  else $error("amu_dbg: request dropped before acknowledge in was seen");

  a_p2p_release :
  assert property (@(posedge clk_i) disable iff (in_reset)
      p2p_before && settled_q && xtrig_req_o && $past(
      xtrig_req_o
  ) |-> !$past(
      ack_sync
  ))
  else $error("amu_dbg: request still high after acknowledge in was seen");

  // POINT-TO-POINT RECEIVE
  a_p2p_ack_follows :
  assert property (@(posedge clk_i) disable iff (in_reset)
      p2p_before && settled_q |-> xtrig_ack_o == $past(
      req_sync
  ))
  else $error("amu_dbg: acknowledge out does not follow the synchronized request");

  // WIRE-OR
  a_wired_no_ack :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !p2p_before && settled_q |-> !xtrig_ack_o)
  else $error("amu_dbg: acknowledge out raised in wire-OR mode");

  a_req_state :
  assert property (@(posedge clk_i) disable iff (in_reset)
      xtrig_req_o == (state_q == ST_PULSE || state_q == ST_REQUEST))
  else $error("amu_dbg: request out differs from the send state");

  // Pulse and gap lengths, against the stretch that loaded each of them
  int unsigned run_q;  // cycles since the request last changed
  int unsigned pulse_q;
  int unsigned gap_q;
  logic gap_open_q;  // a wire-OR pulse has ended and its gap is running

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 0;
      pulse_q    <= 0;
      gap_q      <= 0;
      gap_open_q <= 1'b0;
    end else begin
      if ($rose(xtrig_req_o) || $fell(xtrig_req_o)) begin
        run_q <= 1;
      end else begin
        run_q <= run_q + 1;
      end
      if ($rose(xtrig_req_o)) begin
        pulse_q <= int'($past(stretch_i)) + 1;
      end
      if ($fell(xtrig_req_o)) begin
        gap_q <= int'($past(stretch_i)) + 1;
      end
      if (mode_write_i || p2p_i) begin
        gap_open_q <= 1'b0;
      end else if ($fell(xtrig_req_o)) begin
        gap_open_q <= 1'b1;
      end else if ($rose(xtrig_req_o)) begin
        gap_open_q <= 1'b0;
      end
    end
  end

  a_wired_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) !p2p_before && settled_q && $fell(
      xtrig_req_o
  ) |-> run_q == pulse_q)
  else $error("amu_dbg: wire-OR pulse not STRETCH + 1 cycles long");

  a_wired_gap :
  assert property (@(posedge clk_i) disable iff (in_reset) gap_open_q && $rose(
      xtrig_req_o
  ) |-> run_q >= gap_q)
  else $error("amu_dbg: wire-OR pulse after a gap shorter than STRETCH + 1 cycles");

  // RECEIVE
  a_recv_edge :
  assert property (@(posedge clk_i) disable iff (in_reset) recv_o |-> $past(
      req_sync
  ) && !$past(
      req_sync, 2
  ))
  else $error("amu_dbg: trigger received without a rising request");

  a_recv_single :
  assert property (@(posedge clk_i) disable iff (in_reset) recv_o |=> !recv_o)
  else $error("amu_dbg: received trigger longer than a cycle");

  // HELD TRIGGER
  a_held_sent :
  assert property (@(posedge clk_i) disable iff (in_reset)
      held_o && state_q == ST_IDLE && !ack_sync && !mode_write_i |=> !held_o)
  else $error("amu_dbg: a held trigger stayed held on a free port");

endmodule
