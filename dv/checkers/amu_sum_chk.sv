// Assertions on the row timing, vector schedule and sum words of amu_sum.
module amu_sum_chk #(
    parameter int CANDS = 18,
    parameter int CAND_BITS = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cal_row_valid_i,
    input logic cal_row_first_i,
    input logic cal_row_last_i,
    input logic [5:0] cal_row_eta_i,
    input logic pus_row_valid_i,
    input logic pus_row_first_i,
    input logic pus_row_last_i,
    input logic [5:0] pus_row_eta_i,
    input logic [CANDS*CAND_BITS-1:0] pus_row_cand_i,
    input logic met_valid,
    input logic mht_valid,
    input logic [36:0] met_x,
    input logic [36:0] met_y,
    input logic [36:0] mht_x,
    input logic [36:0] mht_y,
    input logic polar_valid,
    input logic polar_is_mht,
    input logic sum_valid_o,
    input logic [127:0] sum_words_o
);

  `include "amu_defs.vh"

  localparam int POLAR_DLY = SUM_VECTOR_STEPS + 1;  // vector in to magnitude and phase out
  localparam int TOWER_VEC_DLY = 16;  // last calibrated row to the missing-ET vector
  localparam int JET_VEC_DLY = 6;  // last jet row to the missing-HT vector
  localparam int MET_TO_SUM = SUM_JET_LAG + JET_VEC_DLY + 1 - TOWER_VEC_DLY;

  logic in_reset;
  assign in_reset = !rst_ni;

  // ROW TIMING
  // The jet row bank is the calibrated row's bank SUM_JET_LAG cycles earlier.
  a_jet_row_lag :
  assert property (@(posedge clk_i) disable iff (in_reset) pus_row_valid_i |-> $past(
      cal_row_valid_i, SUM_JET_LAG
  ) && pus_row_eta_i == $past(
      cal_row_eta_i, SUM_JET_LAG
  ) && pus_row_first_i == $past(
      cal_row_first_i, SUM_JET_LAG
  ) && pus_row_last_i == $past(
      cal_row_last_i, SUM_JET_LAG
  ))
  else $error("amu_sum: jet row not %0d cycles after its calibrated row", SUM_JET_LAG);

  // The column sums are read after the last row and must be free again
  // before the next event's first row.
  a_column_read_gap :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_i && cal_row_last_i |=> !cal_row_valid_i [* SUM_COL_STEPS])
  else $error("amu_sum: calibrated row during the column read");

  a_cal_rows_whole :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_i && !cal_row_last_i |=> cal_row_valid_i && !cal_row_first_i)
  else $error("amu_sum: calibrated rows of an event not on consecutive cycles");

  a_jet_rows_whole :
  assert property (@(posedge clk_i) disable iff (in_reset)
      pus_row_valid_i && !pus_row_last_i |=> pus_row_valid_i && !pus_row_first_i)
  else $error("amu_sum: jet rows of an event not on consecutive cycles");

  // The jet products read each slot's coefficients by the low two bits of
  // phi, so slot s must carry a column of 4s to 4s + 3.
  for (genvar slot = 0; slot < CANDS; slot++) begin : g_slot_phi
    a_jet_slot_columns :
    assert property (@(posedge clk_i) disable iff (in_reset)
        pus_row_valid_i && pus_row_cand_i[slot*CAND_BITS+CAND_ET_LSB+:CAND_ET_W] != '0
        |-> pus_row_cand_i[slot*CAND_BITS+CAND_PHI_LSB+2+:PHI_W-2] == slot)
    else $error("amu_sum: jet slot %0d carries a column outside its four", slot);
  end

  // VECTOR SCHEDULE
  a_one_vector :
  assert property (@(posedge clk_i) disable iff (in_reset) !(met_valid && mht_valid))
  else $error("amu_sum: both missing vectors in one cycle");

  // The two vectors are merged by an OR, so each is zero outside its cycle.
  a_met_idle_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !met_valid |-> met_x == '0 && met_y == '0)
  else $error("amu_sum: missing-ET vector not zero outside its cycle");

  a_mht_idle_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !mht_valid |-> mht_x == '0 && mht_y == '0)
  else $error("amu_sum: missing-HT vector not zero outside its cycle");

  a_polar_delay :
  assert property (@(posedge clk_i) disable iff (in_reset)
      met_valid || mht_valid |-> ##POLAR_DLY polar_valid
      && polar_is_mht == $past(
      mht_valid, POLAR_DLY
  ))
  else $error("amu_sum: magnitude and phase not %0d cycles after the vector", POLAR_DLY);

  a_polar_cause :
  assert property (@(posedge clk_i) disable iff (in_reset) polar_valid |-> $past(
      met_valid || mht_valid, POLAR_DLY
  ))
  else $error("amu_sum: magnitude and phase without a vector");

  a_sum_delay :
  assert property (@(posedge clk_i) disable iff (in_reset)
      pus_row_valid_i && pus_row_last_i |-> ##SUM_DLY sum_valid_o)
  else $error("amu_sum: sum words not %0d cycles after the last jet row", SUM_DLY);

  a_sum_cause :
  assert property (@(posedge clk_i) disable iff (in_reset) sum_valid_o |-> $past(
      pus_row_valid_i && pus_row_last_i, SUM_DLY
  ))
  else $error("amu_sum: sum words without a last jet row");

  a_met_first :
  assert property (@(posedge clk_i) disable iff (in_reset) sum_valid_o |-> $past(
      polar_valid && !polar_is_mht, MET_TO_SUM
  ))
  else $error("amu_sum: missing ET of the event not ready before missing HT");

  // SUM WORDS
  a_words_held :
  assert property (@(posedge clk_i) disable iff (in_reset) !sum_valid_o && !$past(
      in_reset
  ) |-> $stable(
      sum_words_o
  ))
  else $error("amu_sum: sum words changed between events");

  for (genvar w = 0; w < SUM_WORDS; w++) begin : g_word
    logic [31:0] word;
    assign word = sum_words_o[w*32+:32];

    a_spare_zero :
    assert property (@(posedge clk_i) disable iff (in_reset) word[31:SUM_OVF_BIT+1] == '0)
    else $error("amu_sum: spare bits of sum word %0d set", w);

    a_overflow_limited :
    assert property (@(posedge clk_i) disable iff (in_reset)
        word[SUM_OVF_BIT] |-> word[SUM_VAL_W-1:0] == SUM_VAL_MAX)
    else $error("amu_sum: sum word %0d overflows below 0xFFFF", w);

    if (w < 2) begin : g_scalar
      a_no_phase :
      assert property (@(posedge clk_i) disable iff (in_reset)
          word[SUM_PHASE_LSB+:SUM_PHASE_W] == '0)
      else $error("amu_sum: scalar sum word %0d has a phase", w);
    end else begin : g_vector
      a_phase_range :
      assert property (@(posedge clk_i) disable iff (in_reset)
          word[SUM_PHASE_LSB+:SUM_PHASE_W] < SUM_PHASE_BINS)
      else $error("amu_sum: phase bin of sum word %0d out of range", w);
    end

    c_overflow :
    cover property (@(posedge clk_i) disable iff (in_reset) sum_valid_o ##1 word[SUM_OVF_BIT]);
  end

endmodule
