// Assertions on the centre timing and window content of amu_lbf

module amu_lbf_chk (
    clk_i,
    rst_ni,
    row_valid_i,
    row_first_i,
    row_last_i,
    row_eta_i,
    row_bank_i,
    row_data_i,
    win_valid_o,
    win_first_o,
    win_last_o,
    win_eta_o,
    win_bank_o,
    win_full_o,
    win_outer_o
);

  `include "amu_defs.vh"

  localparam int IDLE_MIN = 14;  // idle cycles between events
  localparam int IDLE_W = $clog2(IDLE_MIN + 1);
  localparam int HISTORY = LBF_DLY + WIN_REACH;  // oldest row a window needs
  localparam int SIDE_W = ETA_W + 4;  // valid, first, last, eta, bank
  localparam int AGE_W = $clog2(HISTORY);

  input logic clk_i;
  input logic rst_ni;
  input logic row_valid_i;
  input logic row_first_i;
  input logic row_last_i;
  input logic [ETA_W-1:0] row_eta_i;
  input logic row_bank_i;
  input logic [ROW_CAL_W-1:0] row_data_i;
  input logic win_valid_o;
  input logic win_first_o;
  input logic win_last_o;
  input logic [ETA_W-1:0] win_eta_o;
  input logic win_bank_o;
  input logic [WIN_FULL_W-1:0] win_full_o;
  input logic [WIN_OUTER_W-1:0] win_outer_o;

  logic in_reset;
  assign in_reset = !rst_ni;

  // INPUT HISTORY
  // Entry d holds the input row of d+1 cycles ago, zero when none was
  // valid. Control history is reset, so no check looks back past reset.
  logic [ROW_CAL_W-1:0] hist_data_q[HISTORY];
  logic [ETA_W-1:0] hist_eta_q[HISTORY];
  logic [HISTORY-1:0] hist_valid_q;
  logic [SIDE_W-1:0] hist_side_q[LBF_DLY];
  logic [SIDE_W-1:0] in_side;
  logic [SIDE_W-1:0] out_side;
  logic [SIDE_W-1:0] delayed_side;
  logic [ETA_W-1:0] prev_eta_q;
  logic prev_bank_q;
  logic [IDLE_W-1:0] idle_q;

  assign in_side = {row_valid_i, row_first_i, row_last_i, row_eta_i, row_bank_i};
  assign out_side = {win_valid_o, win_first_o, win_last_o, win_eta_o, win_bank_o};
  assign delayed_side = hist_side_q[LBF_DLY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      for (int stage = 0; stage < LBF_DLY; stage++) begin
        hist_side_q[stage] <= '0;
      end
      idle_q <= IDLE_W'(IDLE_MIN);
    end else begin
      hist_valid_q   <= {hist_valid_q[HISTORY-2:0], row_valid_i};
      hist_side_q[0] <= in_side;
      for (int stage = 1; stage < LBF_DLY; stage++) begin
        hist_side_q[stage] <= hist_side_q[stage-1];
      end
      if (row_valid_i) begin
        idle_q <= '0;
      end else if (idle_q < IDLE_W'(IDLE_MIN)) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hist_data_q[0] <= row_valid_i ? row_data_i : '0;
    hist_eta_q[0]  <= row_eta_i;
    for (int age = 1; age < HISTORY; age++) begin
      hist_data_q[age] <= hist_data_q[age-1];
      hist_eta_q[age]  <= hist_eta_q[age-1];
    end
    prev_eta_q  <= row_eta_i;
    prev_bank_q <= row_bank_i;
  end

  // EXPECTED WINDOW
  // Row eta+k of centre eta arrived LBF_DLY-k cycles before the centre
  // leaves, and reads as zero outside the event.
  logic [WIN_FULL_ROWS-1:0] full_wrong;
  logic [WIN_OUTER_ROWS-1:0] outer_wrong;
  logic [WIN_FULL_ROWS-1:0] full_pad_nonzero;
  logic [WIN_OUTER_ROWS-1:0] outer_pad_nonzero;
  logic [2*WIN_REACH:0] tap_missing;  // row of the event absent from the history

  function automatic logic [ROW_ET_W-1:0] row_et(logic [ROW_CAL_W-1:0] row);
    logic [ROW_ET_W-1:0] et;
    for (int phi = 0; phi < NUM_PHI; phi++) begin
      et[phi*CAL_ET_W+:CAL_ET_W] = row[phi*CTW_W+CTW_ET_LSB+:CAL_ET_W];
    end
    return et;
  endfunction

  always_comb begin
    for (int k = -WIN_REACH; k <= WIN_REACH; k++) begin
      int eta;
      logic [AGE_W-1:0] age;
      logic in_event;
      logic [ROW_CAL_W-1:0] want;
      eta = int'(win_eta_o) + k;
      age = AGE_W'(LBF_DLY - k - 1);
      in_event = eta >= 0 && eta < NUM_ROWS;
      want = in_event ? hist_data_q[age] : '0;
      tap_missing[k+WIN_REACH] = in_event && !(hist_valid_q[age] && int'(hist_eta_q[age]) == eta);
      if (k >= -WIN_HALF && k <= WIN_HALF) begin
        full_wrong[k+WIN_HALF] = win_full_o[(k+WIN_HALF)*ROW_CAL_W+:ROW_CAL_W] != want;
        full_pad_nonzero[k+WIN_HALF] = !in_event
            && win_full_o[(k+WIN_HALF)*ROW_CAL_W+:ROW_CAL_W] != '0;
      end else begin
        int index;
        index = k < 0 ? k + WIN_REACH : k - WIN_HALF - 1 + WIN_OUTER_SIDE;
        outer_wrong[index] = win_outer_o[index*ROW_ET_W+:ROW_ET_W] != row_et(want);
        outer_pad_nonzero[index] = !in_event && win_outer_o[index*ROW_ET_W+:ROW_ET_W] != '0;
      end
    end
  end

  // UNKNOWN VALUES
  logic in_unknown;
  logic row_unknown;
  logic out_unknown;

  assign in_unknown  = $isunknown(row_valid_i);
  assign row_unknown = $isunknown({row_first_i, row_last_i, row_eta_i, row_bank_i, row_data_i});
  assign out_unknown = $isunknown({win_bank_o, win_full_o, win_outer_o});

  // COPIES FOR MESSAGES
  // Action blocks run after the clock edge, so they print these copies of
  // the values the failing check sampled.
  logic [ETA_W-1:0] seen_in_eta_q;
  logic [ETA_W-1:0] seen_out_eta_q;
  logic [2*WIN_REACH:0] seen_missing_q;
  logic [WIN_FULL_ROWS-1:0] seen_full_q;
  logic [WIN_OUTER_ROWS-1:0] seen_outer_q;

  always_ff @(posedge clk_i) begin
    seen_in_eta_q  <= row_eta_i;
    seen_out_eta_q <= win_eta_o;
    seen_missing_q <= tap_missing;
    seen_full_q    <= full_wrong | full_pad_nonzero;
    seen_outer_q   <= outer_wrong | outer_pad_nonzero;
  end

  // INPUT PROTOCOL
  a_in_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !in_unknown)
  else $error("amu_lbf: row_valid_i unknown");

  a_in_known_row :
  assert property (@(posedge clk_i) disable iff (in_reset) row_valid_i |-> !row_unknown)
  else $error("amu_lbf: unknown input row");

  a_in_first_eta :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i |-> row_first_i == (row_eta_i == '0)
      && row_last_i == (row_eta_i == ETA_W'(NUM_ROWS - 1)))
  else $error("amu_lbf: input first/last flags disagree with eta %0d", seen_in_eta_q);

  a_in_rows_unbroken :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i && !row_last_i |=> row_valid_i && row_eta_i == prev_eta_q + 1'b1
      && row_bank_i == prev_bank_q)
  else $error("amu_lbf: input event broken off before its last row");

  a_in_idle_gap :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i && row_first_i |-> idle_q == IDLE_W'(IDLE_MIN))
  else $error("amu_lbf: fewer than %0d idle cycles before an event", IDLE_MIN);

  // CENTRE TIMING
  a_out_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o == delayed_side[SIDE_W-1])
  else $error("amu_lbf: centre not exactly %0d cycles after its row", LBF_DLY);

  a_out_sideband :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o |-> out_side == delayed_side)
  else $error("amu_lbf: centre sideband changed on the way through");

  a_out_first_eta :
  assert property (@(posedge clk_i) disable iff (in_reset)
      win_valid_o |-> win_first_o == (win_eta_o == '0)
      && win_last_o == (win_eta_o == ETA_W'(NUM_ROWS - 1)))
  else $error("amu_lbf: output first/last flags disagree with eta %0d", seen_out_eta_q);

  a_out_known :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o |-> !out_unknown)
  else $error("amu_lbf: unknown window");

  // WINDOW CONTENT
  a_event_rows_present :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o |-> tap_missing == '0)
  else $error("amu_lbf: centre %0d lacks input rows %h", seen_out_eta_q, seen_missing_q);

  a_full_padding :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o |-> full_pad_nonzero == '0)
  else $error("amu_lbf: full rows %b of centre %0d are wrong", seen_full_q, seen_out_eta_q);

  a_outer_padding :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o |-> outer_pad_nonzero == '0)
  else $error("amu_lbf: outer rows %b of centre %0d are wrong", seen_outer_q, seen_out_eta_q);

  a_full_rows :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o |-> full_wrong == '0)
  else $error("amu_lbf: full rows %b of centre %0d are wrong", seen_full_q, seen_out_eta_q);

  a_outer_rows :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_o |-> outer_wrong == '0)
  else $error("amu_lbf: outer rows %b of centre %0d are wrong", seen_outer_q, seen_out_eta_q);

endmodule
