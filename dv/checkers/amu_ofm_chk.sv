// Assertions on the output framer's frame shape, timing and record queue.
module amu_ofm_chk (
    clk_i,
    rst_ni,
    evt_valid_i,
    jet_list_valid_i,
    jet_list_i,
    eg_list_valid_i,
    eg_list_i,
    tau_list_valid_i,
    tau_list_i,
    lrj_list_valid_i,
    lrj_list_i,
    sum_valid_i,
    sum_words_i,
    tmg_resync_i,
    evt_bank_i,
    evt_num_i,
    cal_ecc_evt_err_i,
    pus_ecc_evt_err_i,
    eg_ecc_evt_err_i,
    tau_ecc_evt_err_i,
    ofm_data_o,
    ofm_valid_o,
    ofm_sof_o,
    ofm_retire_valid_o,
    ofm_retire_bank_o,
    ofm_retire_sent_o,
    queue_count_q
);

  `include "amu_defs.vh"

  input logic clk_i;
  input logic rst_ni;
  input logic evt_valid_i;
  input logic jet_list_valid_i;
  input logic [TOP_N*CAND_W-1:0] jet_list_i;
  input logic eg_list_valid_i;
  input logic [TOP_N*CAND_W-1:0] eg_list_i;
  input logic tau_list_valid_i;
  input logic [TOP_N*CAND_W-1:0] tau_list_i;
  input logic lrj_list_valid_i;
  input logic [TOP_N*CAND_W-1:0] lrj_list_i;
  input logic sum_valid_i;
  input logic [OFM_SUM_SLOTS*CAND_W-1:0] sum_words_i;
  input logic tmg_resync_i;
  input logic evt_bank_i;
  input logic [EVT_NUM_W-1:0] evt_num_i;
  input logic cal_ecc_evt_err_i;
  input logic pus_ecc_evt_err_i;
  input logic eg_ecc_evt_err_i;
  input logic tau_ecc_evt_err_i;
  input logic [OFM_LINKS*OFM_W-1:0] ofm_data_o;
  input logic [OFM_LINKS-1:0] ofm_valid_o;
  input logic [OFM_LINKS-1:0] ofm_sof_o;
  input logic ofm_retire_valid_o;
  input logic ofm_retire_bank_o;
  input logic ofm_retire_sent_o;
  input logic [2:0] queue_count_q;

  localparam int QUEUE_DEPTH = 4;
  localparam int EG_LEAD = JET_DLY + PUS_DLY - EG_DLY;  // e/γ list ahead of the jet list
  localparam int TAU_LEAD = JET_DLY + PUS_DLY - TAU_PORT_DLY - TAU_DLY;
  localparam int LRJ_LEAD = LBF_DLY + JET_DLY + PUS_DLY - LRJ_DLY;

  logic in_reset;
  assign in_reset = !rst_ni;

  // FRAME SHAPE
  a_links_together :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_valid_o == {4{ofm_valid_o[0]}} && ofm_sof_o == {4{ofm_sof_o[0]}})
  else $error("amu_ofm: output links out of step");

  a_sof_starts_frame :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> ofm_valid_o[0] && !$past(ofm_valid_o[0]))
  else $error("amu_ofm: start of frame inside a frame");

  a_frame_length :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> ofm_valid_o[0] [* OFM_FRAME_WORDS] ##1 !ofm_valid_o[0])
  else $error("amu_ofm: frame not %0d words long", OFM_FRAME_WORDS);

  a_idle_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !ofm_valid_o[0] |-> ofm_data_o == '0 && ofm_sof_o == '0)
  else $error("amu_ofm: data outside a frame");

  // TIMING
  a_frame_after_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> $past(evt_valid_i, OFM_FRAME_START))
  else $error("amu_ofm: frame not %0d cycles after its record", OFM_FRAME_START);

  // The frame waits OFM_SUM_WAIT cycles (at least one) for the sum words,
  // so the list strobe comes that much before payload word 0.
  a_list_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |=> $past(jet_list_valid_i, OFM_SUM_WAIT))
  else $error("amu_ofm: jet list not %0d cycles before payload word 0", OFM_SUM_WAIT);

  a_eg_list_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |=> $past(eg_list_valid_i, OFM_SUM_WAIT + EG_LEAD))
  else $error("amu_ofm: e/γ list not %0d cycles before the jet list", EG_LEAD);

  a_tau_list_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |=> $past(tau_list_valid_i, OFM_SUM_WAIT + TAU_LEAD))
  else $error("amu_ofm: τ list not %0d cycles before the jet list", TAU_LEAD);

  a_lrj_list_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |=> $past(lrj_list_valid_i, OFM_SUM_WAIT + LRJ_LEAD))
  else $error("amu_ofm: large-radius list not %0d cycles before the jet list", LRJ_LEAD);

  // The sums are loaded in the cycle the last payload word is formed
  a_sums_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_sof_o[0] |-> ##OFM_PAYLOAD_WORDS sum_valid_i)
  else $error("amu_ofm: sum words not loaded when the last payload word is formed");

  a_retire_with_crc :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_o && ofm_retire_sent_o |-> ofm_valid_o[0]
      && $past(ofm_sof_o[0], OFM_FRAME_WORDS - 1))
  else $error("amu_ofm: retire of a sent frame away from its CRC word");

  a_retire_after_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_o |-> $past(evt_valid_i, OFM_FRAME_START + OFM_FRAME_WORDS - 1))
  else $error("amu_ofm: retire not at the frame's end");

  // RECORD QUEUE
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (in_reset)
      evt_valid_i |-> queue_count_q < QUEUE_DEPTH)
  else $error("amu_ofm: record queue overflow");

  // QUEUE MODEL
  // Frame word 0 of a record is due OFM_FRAME_START cycles after it. A resync
  // drops every queued record whose word 0 is not yet on the links, and the
  // record of the resync cycle itself.
  localparam int FRAME_WORDS = OFM_FRAME_WORDS;

  logic [OFM_FRAME_START-1:0] age_line_q;
  logic due;
  logic [EVT_NUM_W-1:0] model_num_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] model_bank_q;
  logic [QUEUE_DEPTH-1:0] model_dropped_q;
  logic [1:0] model_head_q;
  logic [1:0] model_tail_q;
  logic head_sent;
  logic head_bank;
  logic [EVT_NUM_W-1:0] head_num;
  int words_left_q;
  logic expect_sof;
  logic expect_valid;
  logic [FRAME_WORDS-2:0] retire_line_q;
  logic [FRAME_WORDS-2:0] retire_sent_line_q;
  logic [FRAME_WORDS-2:0] retire_bank_line_q;

  assign due = age_line_q[OFM_FRAME_START-1];
  assign head_num = model_num_q[model_head_q];
  assign head_bank = model_bank_q[model_head_q];
  assign head_sent = !model_dropped_q[model_head_q];
  assign expect_sof = due && head_sent;
  assign expect_valid = expect_sof || words_left_q != 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_line_q <= '0;
      model_head_q <= '0;
      model_tail_q <= '0;
      model_dropped_q <= '0;
      model_bank_q <= '0;
      words_left_q <= 0;
      retire_line_q <= '0;
      retire_sent_line_q <= '0;
      retire_bank_line_q <= '0;
    end else begin
      age_line_q <= {age_line_q[OFM_FRAME_START-2:0], evt_valid_i};
      if (tmg_resync_i) begin
        model_dropped_q <= '1;
      end
      if (evt_valid_i) begin
        model_bank_q[model_tail_q] <= evt_bank_i;
        model_dropped_q[model_tail_q] <= tmg_resync_i;
        model_tail_q <= model_tail_q + 1'b1;
      end
      if (due) begin
        model_head_q <= model_head_q + 1'b1;
      end
      if (expect_sof) begin
        words_left_q <= FRAME_WORDS - 1;
      end else if (words_left_q != 0) begin
        words_left_q <= words_left_q - 1;
      end
      retire_line_q <= {retire_line_q[FRAME_WORDS-3:0], due};
      retire_sent_line_q <= {retire_sent_line_q[FRAME_WORDS-3:0], head_sent};
      retire_bank_line_q <= {retire_bank_line_q[FRAME_WORDS-3:0], head_bank};
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_valid_i) begin
      model_num_q[model_tail_q] <= evt_num_i;
    end
  end

  logic [OFM_LINKS-1:0] link_event_ok;
  logic [OFM_LINKS-1:0] link_bank_ok;

  always_comb begin
    for (int link = 0; link < OFM_LINKS; link++) begin
      link_event_ok[link] = ofm_data_o[link*OFM_W+HDR0_EVT_LSB+:EVT_NUM_W] == head_num;
      link_bank_ok[link]  = ofm_data_o[link*OFM_W+HDR0_BANK_BIT] == head_bank;
    end
  end

  // Copies for the messages, which run after the clock edge
  logic [EVT_NUM_W-1:0] seen_head_num_q;

  always_ff @(posedge clk_i) begin
    seen_head_num_q <= head_num;
  end

  // QUEUE ORDER AND RESYNC DROPS
  a_frame_start :
  assert property (@(posedge clk_i) disable iff (in_reset) ofm_sof_o == {OFM_LINKS{expect_sof}})
  else $error("amu_ofm: start of frame differs from the record queue");

  a_frame_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) ofm_valid_o == {OFM_LINKS{expect_valid}})
  else $error("amu_ofm: frame words differ from the record queue");

  a_frame_event :
  assert property (@(posedge clk_i) disable iff (in_reset) expect_sof |-> &link_event_ok)
  else $error("amu_ofm: frame of event %h out of record order", seen_head_num_q);

  a_frame_bank :
  assert property (@(posedge clk_i) disable iff (in_reset) expect_sof |-> &link_bank_ok)
  else $error("amu_ofm: frame bank differs from its record");

  a_retire :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_o == retire_line_q[FRAME_WORDS-2])
  else $error("amu_ofm: retire not once per record at its CRC word");

  a_retire_sent :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_o |-> ofm_retire_sent_o == retire_sent_line_q[FRAME_WORDS-2])
  else $error("amu_ofm: retire sent flag differs from the resync drops");

  a_retire_bank :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ofm_retire_valid_o |-> ofm_retire_bank_o == retire_bank_line_q[FRAME_WORDS-2])
  else $error("amu_ofm: retire bank differs from its record");

  // PAYLOAD SLOTS
  // Each list and the sums as last given to the framer, in the slot order of
  // the frame: jets, e/γ, τ, large-radius jets, the four sums, then zero. Payload word p of
  // link k holds slots 8p + 2k and 8p + 2k + 1.
  logic [CAND_W-1:0] jet_seen_q[TOP_N];
  logic [CAND_W-1:0] eg_seen_q[TOP_N];
  logic [CAND_W-1:0] tau_seen_q[TOP_N];
  logic [CAND_W-1:0] lrj_seen_q[TOP_N];
  logic [CAND_W-1:0] sum_seen_q[OFM_SUM_SLOTS];
  logic [CAND_W-1:0] slot_expect[OFM_SLOTS];
  logic [OFM_LINKS*OFM_W-1:0] payload_expect[OFM_PAYLOAD_WORDS];

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < TOP_N; entry++) begin
      if (jet_list_valid_i) jet_seen_q[entry] <= jet_list_i[entry*CAND_W+:CAND_W];
      if (eg_list_valid_i) eg_seen_q[entry] <= eg_list_i[entry*CAND_W+:CAND_W];
      if (tau_list_valid_i) tau_seen_q[entry] <= tau_list_i[entry*CAND_W+:CAND_W];
      if (lrj_list_valid_i) lrj_seen_q[entry] <= lrj_list_i[entry*CAND_W+:CAND_W];
    end
    for (int entry = 0; entry < OFM_SUM_SLOTS; entry++) begin
      if (sum_valid_i) sum_seen_q[entry] <= sum_words_i[entry*CAND_W+:CAND_W];
    end
  end

  always_comb begin
    for (int slot = 0; slot < OFM_SLOTS; slot++) begin
      if (slot < TOP_N) slot_expect[slot] = jet_seen_q[slot];
      else if (slot < 2 * TOP_N) slot_expect[slot] = eg_seen_q[slot-TOP_N];
      else if (slot < 3 * TOP_N) slot_expect[slot] = tau_seen_q[slot-2*TOP_N];
      else if (slot < 4 * TOP_N) slot_expect[slot] = lrj_seen_q[slot-3*TOP_N];
      else if (slot < 4 * TOP_N + OFM_SUM_SLOTS) slot_expect[slot] = sum_seen_q[slot-4*TOP_N];
      else slot_expect[slot] = '0;
    end
    for (int word = 0; word < OFM_PAYLOAD_WORDS; word++) begin
      for (int link = 0; link < OFM_LINKS; link++) begin
        payload_expect[word][link*OFM_W+:OFM_W] = {
          slot_expect[8*word+2*link+1], slot_expect[8*word+2*link]
        };
      end
    end
  end

  for (genvar word = 0; word < OFM_PAYLOAD_WORDS; word++) begin : g_payload
    a_payload_word :
    assert property (@(posedge clk_i) disable iff (in_reset)
        $past(ofm_sof_o[0], OFM_HDR_WORDS + word) && ofm_valid_o[0]
        |-> ofm_data_o == payload_expect[word])
    else $error("amu_ofm: payload word %0d differs from the lists and sums given", word);
  end

  // TABLE ERROR FLAG
  // Each unit flags an event in the cycle of its last row of that event,
  // which lies at a fixed distance from the tagged record by the schedule.
  // Every distance must end before header word 1 is formed, one cycle
  // before it leaves, or the flag would reach a later frame.
  localparam int CAL_ERR_LAG = 1 + (NUM_ROWS - 1) + CAL_DLY;
  localparam int EG_ERR_LAG = 1 + (NUM_ROWS - 1) + CAL_DLY + LBF_DLY + EG_DLY;
  localparam int TAU_ERR_LAG = 1 + (NUM_ROWS - 1) + CAL_DLY + LBF_DLY + TAU_PORT_DLY + TAU_DLY;
  localparam int PUS_ERR_LAG = 1 + (NUM_ROWS - 1) + CAL_DLY + LBF_DLY + JET_DLY + PUS_DLY;
  localparam int HDR1_OUT_LAG = OFM_FRAME_START + 1;  // header word 1 on the links

  initial begin
    if (CAL_ERR_LAG >= HDR1_OUT_LAG - 1 || EG_ERR_LAG >= HDR1_OUT_LAG - 1
        || TAU_ERR_LAG >= HDR1_OUT_LAG - 1 || PUS_ERR_LAG >= HDR1_OUT_LAG - 1)
      $error("amu_ofm: a table error flag comes after header word 1 of its event is formed");
  end

  a_cal_err_event :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_ecc_evt_err_i |-> $past(evt_valid_i, CAL_ERR_LAG))
  else $error("amu_ofm: amu_cal table error flag not %0d cycles after a record", CAL_ERR_LAG);

  a_eg_err_event :
  assert property (@(posedge clk_i) disable iff (in_reset)
      eg_ecc_evt_err_i |-> $past(evt_valid_i, EG_ERR_LAG))
  else $error("amu_ofm: amu_eg table error flag not %0d cycles after a record", EG_ERR_LAG);

  a_tau_err_event :
  assert property (@(posedge clk_i) disable iff (in_reset)
      tau_ecc_evt_err_i |-> $past(evt_valid_i, TAU_ERR_LAG))
  else $error("amu_ofm: amu_tau table error flag not %0d cycles after a record", TAU_ERR_LAG);

  a_pus_err_event :
  assert property (@(posedge clk_i) disable iff (in_reset)
      pus_ecc_evt_err_i |-> $past(evt_valid_i, PUS_ERR_LAG))
  else $error("amu_ofm: amu_pus table error flag not %0d cycles after a record", PUS_ERR_LAG);

  for (genvar link = 0; link < OFM_LINKS; link++) begin : g_cfgerr
    a_cfgerr_bit :
    assert property (@(posedge clk_i) disable iff (in_reset)
        $past(ofm_sof_o[0]) && ofm_valid_o[0]
        |-> ofm_data_o[link*OFM_W+HDR1_CFGERR_BIT] == ($past(cal_ecc_evt_err_i, HDR1_OUT_LAG - CAL_ERR_LAG)
        || $past(eg_ecc_evt_err_i, HDR1_OUT_LAG - EG_ERR_LAG)
        || $past(tau_ecc_evt_err_i, HDR1_OUT_LAG - TAU_ERR_LAG)
        || $past(pus_ecc_evt_err_i, HDR1_OUT_LAG - PUS_ERR_LAG)))
    else $error("amu_ofm: header word 1 bit %0d of link %0d differs from the table error flags of its event",
                HDR1_CFGERR_BIT, link);
  end

  c_cfgerr_frame :
  cover property (@(posedge clk_i) disable iff (in_reset)
      $past(ofm_sof_o[0]) && ofm_valid_o[0] && ofm_data_o[HDR1_CFGERR_BIT]);

  c_resync_in_frame :
  cover property (@(posedge clk_i) disable iff (in_reset) tmg_resync_i && ofm_valid_o[0]);

endmodule
