// Assertions on the rows, window, steps and candidates of amu_lrj

module amu_lrj_chk (
    clk_i,
    rst_ni,
    cal_row_valid_i,
    cal_row_first_i,
    cal_row_last_i,
    cal_row_eta_i,
    cal_row_bank_i,
    tmg_resync_i,
    cfg_lrj_thr_i,
    lrj_row_valid_o,
    lrj_row_first_o,
    lrj_row_last_o,
    lrj_row_eta_o,
    lrj_row_cand_o,
    row_taken,
    row_first,
    flush_q,
    side_q,
    window,
    window_sat,
    seed,
    found2_q
);

  `include "amu_defs.vh"

  localparam int COLS = LRJ_BLOCK_COLS;
  localparam int SIDE_W = ETA_W + 4;  // valid, first, last, eta, bank
  localparam int STEP_STAGES = LRJ_STEP_DLY - 1;
  localparam int FLUSH_ROWS = LRJ_REACH;  // zero block rows after the last
  localparam int ROW_W = COLS * LRJ_BLOCK_W;
  localparam int ETA_FIRST = LRJ_BLOCK / 2;
  localparam int ETA_LAST = LRJ_BLOCK * (LRJ_BLOCK_ROWS - 1) + LRJ_BLOCK / 2;
  localparam logic [CAND_ET_W-1:0] ET_FULL = '1;

  input logic clk_i;
  input logic rst_ni;
  input logic cal_row_valid_i;
  input logic cal_row_first_i;
  input logic cal_row_last_i;
  input logic [ETA_W-1:0] cal_row_eta_i;
  input logic cal_row_bank_i;
  input logic tmg_resync_i;
  input logic [2*LRJ_THR_W-1:0] cfg_lrj_thr_i;
  input logic lrj_row_valid_o;
  input logic lrj_row_first_o;
  input logic lrj_row_last_o;
  input logic [ETA_W-1:0] lrj_row_eta_o;
  input logic [LRJ_SLOTS*CAND_W-1:0] lrj_row_cand_o;
  // internal
  input logic row_taken;
  input logic row_first;
  input logic [1:0] flush_q;
  input logic [STEP_STAGES*SIDE_W-1:0] side_q;
  input logic [LRJ_WIN_ROWS*ROW_W-1:0] window;  // row k at k*ROW_W, block row r + 2 - k
  input logic [LRJ_WIN_ROWS*COLS-1:0] window_sat;
  input logic [COLS-1:0] seed;
  input logic [LRJ_SLOTS-1:0] found2_q;

  logic in_reset;
  assign in_reset = !rst_ni;

  // EVENT TRACKING
  // The checker follows the input events on its own: an event opens at its
  // first row and a resync drops it.
  logic event_open_q;
  logic event_bank_q;
  logic last_taken;

  assign last_taken = cal_row_valid_i && cal_row_last_i && !tmg_resync_i
      && (event_open_q || cal_row_first_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_open_q <= 1'b0;
      event_bank_q <= 1'b0;
    end else begin
      if (tmg_resync_i || last_taken) begin
        event_open_q <= 1'b0;
      end else if (cal_row_valid_i && cal_row_first_i) begin
        event_open_q <= 1'b1;
      end
      if (cal_row_valid_i && cal_row_first_i) begin
        event_bank_q <= cal_row_bank_i;
      end
    end
  end

  // OUTPUT ROW ORDER
  // Rows of an event leave with eta 1, 4, 7 and so on, LRJ_BLOCK_ROWS of
  // them. A resync ends the event after the row of its own cycle.
  logic out_open_q;
  logic [ETA_W-1:0] out_eta_q;
  int out_rows_q;
  logic out_bad_order;
  logic out_bad_count;

  assign out_bad_order = lrj_row_valid_o && (lrj_row_first_o ?
      int'(lrj_row_eta_o) != ETA_FIRST :
      !out_open_q || int'(lrj_row_eta_o) != int'(out_eta_q) + LRJ_BLOCK);
  assign out_bad_count = lrj_row_valid_o && lrj_row_last_o
      && (lrj_row_first_o ? 1 : out_rows_q + 1) != LRJ_BLOCK_ROWS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
      out_eta_q  <= '0;
      out_rows_q <= 0;
    end else begin
      if (lrj_row_valid_o) begin
        out_eta_q  <= lrj_row_eta_o;
        out_rows_q <= lrj_row_first_o ? 1 : out_rows_q + 1;
      end
      if (tmg_resync_i || (lrj_row_valid_o && lrj_row_last_o)) begin
        out_open_q <= 1'b0;
      end else if (lrj_row_valid_o && lrj_row_first_o) begin
        out_open_q <= 1'b1;
      end
    end
  end

  // CANDIDATE FIELDS
  logic [LRJ_SLOTS-1:0] filled;
  logic [LRJ_SLOTS-1:0] bad_shape;  // zero ET, bits 31 or 30, eta, or phi outside the triple
  logic [LRJ_SLOTS-1:0] flag_mismatch;  // saturated flag differs from ET == 0xFFFF
  logic [LRJ_SLOTS-1:0] below_thr;  // ET under the bank's LRJ_THR
  logic [LRJ_THR_W-1:0] jet_thr_q;  // as the last stage read it

  always_ff @(posedge clk_i) begin
    jet_thr_q <= cfg_lrj_thr_i[event_bank_q*LRJ_THR_W+:LRJ_THR_W];
  end

  always_comb begin
    for (int slot = 0; slot < LRJ_SLOTS; slot++) begin
      logic [CAND_W-1:0] cand;
      logic [CAND_ET_W-1:0] et;
      int phi;
      int block_col;
      cand = lrj_row_cand_o[slot*CAND_W+:CAND_W];
      et = cand[CAND_ET_LSB+:CAND_ET_W];
      phi = int'(cand[CAND_PHI_LSB+:PHI_W]);
      block_col = phi / LRJ_BLOCK;
      filled[slot] = cand != '0;
      bad_shape[slot] = filled[slot] && (et == '0 || cand[CAND_W-1] != 1'b0
          || cand[CAND_ISO_BIT] != 1'b0 || cand[CAND_ETA_LSB+:ETA_W] != lrj_row_eta_o
          || phi % LRJ_BLOCK != LRJ_BLOCK / 2 || block_col / 3 != slot || block_col >= COLS);
      flag_mismatch[slot] = filled[slot] && (cand[CAND_SAT_BIT] != (et == ET_FULL));
      below_thr[slot] = filled[slot] && et < jet_thr_q;
    end
  end

  // STEP WINDOW AND SEEDS
  logic step1_valid;
  logic step1_first;
  logic step1_last;
  logic step2_valid;
  logic [LRJ_SLOTS-1:0] crowded_triple;  // more than one seed before compaction
  logic [COLS-1:0] close_seeds;  // another seed within two block columns

  assign step1_valid = side_q[SIDE_W-1];
  assign step1_first = side_q[SIDE_W-2];
  assign step1_last  = side_q[SIDE_W-3];
  assign step2_valid = side_q[2*SIDE_W-1];

  always_comb begin
    for (int slot = 0; slot < LRJ_SLOTS; slot++) begin
      int count;
      count = 0;
      for (int member = 0; member < 3; member++) begin
        if (3 * slot + member < COLS) begin
          count += int'(seed[3*slot+member]);
        end
      end
      crowded_triple[slot] = count > 1;
    end
    for (int col = 0; col < COLS; col++) begin
      close_seeds[col] = 1'b0;
      for (int near = 1; near <= LRJ_REACH; near++) begin
        if (near < COLS) begin
          close_seeds[col] |= seed[col] && seed[(col+near)%COLS];
        end
      end
    end
  end

  // INPUT ROWS
  logic in_known;
  logic [ETA_W-1:0] eta_next_q;  // eta of the row after this one

  assign in_known = !$isunknown({cal_row_valid_i, tmg_resync_i});

  always_ff @(posedge clk_i) begin
    eta_next_q <= cal_row_eta_i + 1'b1;
  end

  a_in_known :
  assert property (@(posedge clk_i) disable iff (in_reset) in_known)
  else $error("amu_lrj: cal_row_valid_i or tmg_resync_i unknown");

  a_in_rows_whole :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_i && !cal_row_last_i |=> cal_row_valid_i && !cal_row_first_i
      && cal_row_eta_i == eta_next_q)
  else $error("amu_lrj: calibrated rows of an event not on consecutive cycles in eta order");

  a_in_first_eta :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_i && cal_row_first_i |-> cal_row_eta_i == '0)
  else $error("amu_lrj: first row with eta %0d", cal_row_eta_i);

  a_in_last_eta :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_i && cal_row_last_i |-> int'(cal_row_eta_i) == NUM_ROWS - 1)
  else $error("amu_lrj: last row with eta %0d", cal_row_eta_i);

  // The zero block rows close in the two cycles after the last row, when
  // no row may arrive.
  a_in_gap :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_i && cal_row_last_i |=> !cal_row_valid_i [* FLUSH_ROWS])
  else $error("amu_lrj: row within %0d cycles of an event's last row", FLUSH_ROWS);

  // OUTPUT ROWS
  a_row_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(lrj_row_valid_o))
  else $error("amu_lrj: lrj_row_valid_o unknown");

  logic side_known;
  assign side_known = !$isunknown({lrj_row_first_o, lrj_row_last_o, lrj_row_eta_o});

  a_row_side_known :
  assert property (@(posedge clk_i) disable iff (in_reset) lrj_row_valid_o |-> side_known)
  else $error("amu_lrj: unknown sideband in a row");

  a_row_side_qualified :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lrj_row_first_o || lrj_row_last_o |-> lrj_row_valid_o)
  else $error("amu_lrj: first or last without valid");

  a_row_order :
  assert property (@(posedge clk_i) disable iff (in_reset) !out_bad_order)
  else $error("amu_lrj: row eta %0d out of order", lrj_row_eta_o);

  a_row_last_eta :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lrj_row_valid_o && lrj_row_last_o |-> int'(lrj_row_eta_o) == ETA_LAST)
  else $error("amu_lrj: last row with eta %0d", lrj_row_eta_o);

  a_row_count :
  assert property (@(posedge clk_i) disable iff (in_reset) !out_bad_count)
  else $error("amu_lrj: event of %0d rows, not %0d", out_rows_q + 1, LRJ_BLOCK_ROWS);

  // Inside an event the next row follows within three cycles unless a resync
  // clears the unit first. A single valid also bounds the rows to one a cycle
  // and three in three cycles. The resync is named in the property rather
  // than in disable iff, which samples it too late for a pulse of one cycle.
  a_row_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lrj_row_valid_o && !lrj_row_last_o && !tmg_resync_i
      |-> ##[1:LRJ_BLOCK] (lrj_row_valid_o || tmg_resync_i))
  else $error("amu_lrj: no row within %0d cycles of a row that was not the last", LRJ_BLOCK);

  a_resync_silence :
  assert property (@(posedge clk_i) disable iff (in_reset)
      tmg_resync_i |=> !lrj_row_valid_o [* LRJ_DLY])
  else $error("amu_lrj: row after a resync");

  // FLUSH
  a_flush_last :
  assert property (@(posedge clk_i) disable iff (in_reset)
      last_taken ##1 !tmg_resync_i [* LRJ_DLY - 1] |=> lrj_row_valid_o && lrj_row_last_o)
  else $error("amu_lrj: no last row %0d cycles after the event's last row", LRJ_DLY);

  a_last_cause :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lrj_row_valid_o && lrj_row_last_o |-> $past(
      last_taken, LRJ_DLY
  ))
  else $error("amu_lrj: last row without an event's last row %0d cycles before", LRJ_DLY);

  // STAGES
  a_flush_no_row :
  assert property (@(posedge clk_i) disable iff (in_reset) flush_q != '0 |-> !row_taken)
  else $error("amu_lrj: row taken while zero block rows close");

  a_flush_count :
  assert property (@(posedge clk_i) disable iff (in_reset) int'(flush_q) <= FLUSH_ROWS)
  else $error("amu_lrj: flush count %0d", flush_q);

  a_window_cleared :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_first |=> window[LRJ_WIN_ROWS*ROW_W-1:ROW_W] == '0
      && window_sat[LRJ_WIN_ROWS*COLS-1:COLS] == '0)
  else $error("amu_lrj: window rows behind the first block row not cleared");

  a_first_step_window :
  assert property (@(posedge clk_i) disable iff (in_reset)
      step1_valid && step1_first |-> window[(LRJ_REACH+1)*ROW_W+:LRJ_REACH*ROW_W] == '0
      && window_sat[(LRJ_REACH+1)*COLS+:LRJ_REACH*COLS] == '0)
  else $error("amu_lrj: block rows below centre 0 not zero");

  a_last_step_window :
  assert property (@(posedge clk_i) disable iff (in_reset)
      step1_valid && step1_last |-> window[0+:LRJ_REACH*ROW_W] == '0
      && window_sat[0+:LRJ_REACH*COLS] == '0)
  else $error("amu_lrj: block rows above the last centre not zero");

  logic [SIDE_W-1:0] step1_side_q;

  always_ff @(posedge clk_i) begin
    step1_side_q <= side_q[0+:SIDE_W];
  end

  a_step_advance :
  assert property (@(posedge clk_i) disable iff (in_reset)
      step1_valid && !tmg_resync_i |=> side_q[SIDE_W+:SIDE_W] == step1_side_q)
  else $error("amu_lrj: step left stage 1 without reaching stage 2");

  a_seed_known :
  assert property (@(posedge clk_i) disable iff (in_reset) step2_valid |-> !$isunknown(seed))
  else $error("amu_lrj: unknown seed in a step");

  a_seed_triple :
  assert property (@(posedge clk_i) disable iff (in_reset) step2_valid |-> crowded_triple == '0)
  else $error("amu_lrj: more than one seed in a block-column triple (triples %b)", crowded_triple);

  a_seed_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset) step2_valid |-> close_seeds == '0)
  else $error("amu_lrj: two seeds within %0d block columns (columns %b)", LRJ_REACH, close_seeds);

  logic [LRJ_SLOTS-1:0] found_q;  // slots with a seed one cycle before the output

  always_ff @(posedge clk_i) begin
    found_q <= found2_q;
  end

  a_slot_found :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lrj_row_valid_o |-> (filled & ~found_q) == '0)
  else $error("amu_lrj: candidate without a seed in its triple (slots %b)", filled);

  // CANDIDATES
  logic cand_known;
  assign cand_known = !$isunknown(lrj_row_cand_o);

  a_row_cand_known :
  assert property (@(posedge clk_i) disable iff (in_reset) lrj_row_valid_o |-> cand_known)
  else $error("amu_lrj: unknown candidate in a row");

  a_idle_cand_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !lrj_row_valid_o && cand_known |-> lrj_row_cand_o == '0)
  else $error("amu_lrj: candidate outside a row");

  a_cand_shape :
  assert property (@(posedge clk_i) disable iff (in_reset) lrj_row_valid_o |-> bad_shape == '0)
  else $error("amu_lrj: candidate fields malformed (slots %b)", bad_shape);

  a_cand_flag :
  assert property (@(posedge clk_i) disable iff (in_reset) lrj_row_valid_o |-> flag_mismatch == '0)
  else $error("amu_lrj: saturated flag disagrees with ET (slots %b)", flag_mismatch);

  // ET rounds S up from S / 256, and 0xFFFF passes every threshold.
  a_cand_thr :
  assert property (@(posedge clk_i) disable iff (in_reset) lrj_row_valid_o |-> below_thr == '0)
  else $error("amu_lrj: candidate under LRJ_THR of its bank (slots %b)", below_thr);

endmodule
