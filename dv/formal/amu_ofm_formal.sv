// Formal harness of the amu_ofm record queue against a model of the frame rules

module amu_ofm_formal (
    input wire         clk_i,
    // tagged records
    input wire         evt_valid,
    input wire [ 31:0] evt_num,
    input wire [ 11:0] evt_bcid,
    input wire [ 35:0] evt_masked,
    input wire         evt_predicted,
    input wire         evt_restart,
    input wire         evt_bank,
    input wire [ 14:0] evt_cfgid,
    // error records and row saturation
    input wire         lnk_err_valid,
    input wire [ 35:0] lnk_err_links,
    input wire         cal_row_valid,
    input wire         cal_row_satany,
    // lists and sums, free in every cycle
    input wire         jet_list_valid,
    input wire [767:0] jet_list,
    input wire         eg_list_valid,
    input wire [767:0] eg_list,
    input wire         tau_list_valid,
    input wire [767:0] tau_list,
    input wire         lrj_list_valid,
    input wire [767:0] lrj_list,
    input wire         sum_valid,
    input wire [127:0] sum_words,
    input wire         resync
);

  `include "amu_defs.vh"

  localparam integer QUEUE_DEPTH = 4;  // tagged records queued at the framer
  localparam integer FRAME_WORDS = OFM_FRAME_WORDS;
  localparam integer LINE_LEN = OFM_FRAME_START;
  localparam integer GAP_W = $clog2(FRAME_WORDS + 1);
  localparam integer LEFT_W = $clog2(FRAME_WORDS);
  localparam integer COUNT_W = $clog2(LINE_LEN + 1);

  // RESET
  reg  started_q = 1'b0;
  wire rst_n = started_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // DESIGN
  wire [OFM_LINKS*OFM_W-1:0] ofm_data;
  wire [OFM_LINKS-1:0] ofm_valid;
  wire [OFM_LINKS-1:0] ofm_sof;
  wire retire_valid;
  wire retire_bank;
  wire retire_sent;

  amu_ofm u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .evt_valid_i       (evt_valid),
      .evt_num_i         (evt_num),
      .evt_bcid_i        (evt_bcid),
      .evt_masked_i      (evt_masked),
      .evt_predicted_i   (evt_predicted),
      .evt_restart_i     (evt_restart),
      .evt_bank_i        (evt_bank),
      .evt_cfgid_i       (evt_cfgid),
      .lnk_err_valid_i   (lnk_err_valid),
      .lnk_err_links_i   (lnk_err_links),
      .cal_row_valid_i   (cal_row_valid),
      .cal_row_satany_i  (cal_row_satany),
      .cal_ecc_evt_err_i (1'b0),
      .pus_ecc_evt_err_i (1'b0),
      .eg_ecc_evt_err_i  (1'b0),
      .tau_ecc_evt_err_i (1'b0),
      .jet_list_valid_i  (jet_list_valid),
      .jet_list_i        (jet_list[TOP_N*CAND_W-1:0]),
      .eg_list_valid_i   (eg_list_valid),
      .eg_list_i         (eg_list[TOP_N*CAND_W-1:0]),
      .tau_list_valid_i  (tau_list_valid),
      .tau_list_i        (tau_list[TOP_N*CAND_W-1:0]),
      .lrj_list_valid_i  (lrj_list_valid),
      .lrj_list_i        (lrj_list[TOP_N*CAND_W-1:0]),
      .sum_valid_i       (sum_valid),
      .sum_words_i       (sum_words),
      .tmg_resync_i      (resync),
      .ofm_data_o        (ofm_data),
      .ofm_valid_o       (ofm_valid),
      .ofm_sof_o         (ofm_sof),
      .ofm_retire_valid_o(retire_valid),
      .ofm_retire_bank_o (retire_bank),
      .ofm_retire_sent_o (retire_sent),
      .ofm_retire_sat_o  ()
  );

  // RECORD AGE LINE
  // Bit i is set when a record entered i + 1 cycles ago, so the last bit
  // marks the cycle in which that record's frame word 0 is due.
  reg [LINE_LEN-1:0] line_q = {LINE_LEN{1'b0}};
  wire due = line_q[LINE_LEN-1];

  always @(posedge clk_i) begin
    if (!rst_n) begin
      line_q <= {LINE_LEN{1'b0}};
    end else begin
      line_q <= {line_q[LINE_LEN-2:0], evt_valid};
    end
  end

  // RECORD QUEUE MODEL
  // Entries in record order, each with the number, the bank and whether a
  // resync dropped it before its frame began.
  reg [EVT_NUM_W-1:0] model_num_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] model_bank_q = {QUEUE_DEPTH{1'b0}};
  reg [QUEUE_DEPTH-1:0] model_dropped_q = {QUEUE_DEPTH{1'b0}};
  reg [1:0] model_head_q = 2'd0;
  reg [1:0] model_tail_q = 2'd0;
  reg [2:0] model_count_q = 3'd0;
  reg [COUNT_W-1:0] queued_q;  // records whose frame word 0 is not yet due

  wire [EVT_NUM_W-1:0] head_num = model_num_q[model_head_q];
  wire head_bank = model_bank_q[model_head_q];
  wire head_sent = !model_dropped_q[model_head_q];

  always @(posedge clk_i) begin
    if (!rst_n) begin
      model_head_q  <= 2'd0;
      model_tail_q  <= 2'd0;
      model_count_q <= 3'd0;
    end else begin
      if (resync) begin
        model_dropped_q <= {QUEUE_DEPTH{1'b1}};
      end
      if (evt_valid) begin
        model_num_q[model_tail_q] <= evt_num;
        model_bank_q[model_tail_q] <= evt_bank;
        model_dropped_q[model_tail_q] <= resync;
        model_tail_q <= model_tail_q + 1'b1;
      end
      if (due) begin
        model_head_q <= model_head_q + 1'b1;
      end
      model_count_q <= model_count_q + evt_valid - due;
    end
  end

  // Records that entered in the last LINE_LEN - 1 cycles, the ones the
  // design holds in its queue in this cycle.
  integer position;

  always @(*) begin
    queued_q = {COUNT_W{1'b0}};
    for (position = 0; position < LINE_LEN - 1; position = position + 1) begin
      queued_q = queued_q + line_q[position];
    end
  end

  // FRAME AND RETIRE MODEL
  reg [LEFT_W-1:0] words_left_q = {LEFT_W{1'b0}};  // words of the sent frame still to come
  reg [FRAME_WORDS-2:0] retire_line_q = {(FRAME_WORDS - 1) {1'b0}};
  reg [FRAME_WORDS-2:0] retire_sent_line_q = {(FRAME_WORDS - 1) {1'b0}};
  reg [FRAME_WORDS-2:0] retire_bank_line_q = {(FRAME_WORDS - 1) {1'b0}};
  wire expect_sof = due && head_sent;
  wire expect_valid = expect_sof || words_left_q != {LEFT_W{1'b0}};

  always @(posedge clk_i) begin
    if (!rst_n) begin
      words_left_q  <= {LEFT_W{1'b0}};
      retire_line_q <= {(FRAME_WORDS - 1) {1'b0}};
    end else begin
      if (expect_sof) begin
        words_left_q <= LEFT_W'(FRAME_WORDS - 1);
      end else if (words_left_q != {LEFT_W{1'b0}}) begin
        words_left_q <= words_left_q - 1'b1;
      end
      retire_line_q <= {retire_line_q[FRAME_WORDS-3:0], due};
    end
    retire_sent_line_q <= {retire_sent_line_q[FRAME_WORDS-3:0], head_sent};
    retire_bank_line_q <= {retire_bank_line_q[FRAME_WORDS-3:0], head_bank};
  end

  // INPUT RULES
  // Records come at least a frame apart, at most four are queued, and the
  // first comes after reset.
  reg [GAP_W-1:0] gap_q = GAP_W'(FRAME_WORDS);  // cycles since the last record, saturating

  always @(posedge clk_i) begin
    if (!rst_n) begin
      gap_q <= GAP_W'(FRAME_WORDS);
    end else if (evt_valid) begin
      gap_q <= GAP_W'(1);
    end else if (gap_q != GAP_W'(FRAME_WORDS)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always @(*) begin
    if (!rst_n) assume (!evt_valid);
    if (evt_valid) assume (gap_q == GAP_W'(FRAME_WORDS));
    if (evt_valid) assume (queued_q < QUEUE_DEPTH);
  end

  // PROPERTIES
  wire [OFM_LINKS-1:0] link_event_ok;
  wire [OFM_LINKS-1:0] link_bank_ok;

  genvar link;
  genvar entry;
  generate
    for (link = 0; link < OFM_LINKS; link = link + 1) begin : g_link
      assign link_event_ok[link] = ofm_data[link*OFM_W+HDR0_EVT_LSB+:EVT_NUM_W] == head_num;
      assign link_bank_ok[link]  = ofm_data[link*OFM_W+HDR0_BANK_BIT] == head_bank;
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      p_frame_start : assert (ofm_sof == {OFM_LINKS{expect_sof}});
      p_frame_valid : assert (ofm_valid == {OFM_LINKS{expect_valid}});
      if (!expect_valid) p_idle_zero : assert (ofm_data == {OFM_LINKS * OFM_W{1'b0}});
      if (expect_sof) p_frame_event : assert (&link_event_ok);
      if (expect_sof) p_frame_bank : assert (&link_bank_ok);
      p_retire : assert (retire_valid == retire_line_q[FRAME_WORDS-2]);
      if (retire_valid) begin
        p_retire_sent : assert (retire_sent == retire_sent_line_q[FRAME_WORDS-2]);
        p_retire_bank : assert (retire_bank == retire_bank_line_q[FRAME_WORDS-2]);
      end
      i_model_room : assert (model_count_q <= QUEUE_DEPTH);
    end
  end

  // INDUCTION AIDS
  // These tie the model to the design's registers. The design pops its queue
  // in the cycle before frame word 0 and the model in the cycle of word 0.
  reg [QUEUE_DEPTH-1:0] written_q = {QUEUE_DEPTH{1'b0}};  // model entry holds a record

  always @(posedge clk_i) begin
    if (rst_n && evt_valid) begin
      written_q[model_tail_q] <= 1'b1;
    end
  end

  wire [QUEUE_DEPTH-1:0] entry_num_ok;
  wire [FRAME_WORDS-1:0] word_line = {retire_line_q, due};
  wire [FRAME_WORDS-1:0] sent_line = {retire_sent_line_q, head_sent};
  wire [FRAME_WORDS-1:0] bank_line = {retire_bank_line_q, head_bank};
  wire [LINE_LEN+FRAME_WORDS-2:0] record_line = {retire_line_q, line_q};
  wire [LINE_LEN+FRAME_WORDS-2:0] crowded;  // another record less than a frame later
  wire [FRAME_WORDS-1:0] frame_fields_ok;
  reg [LEFT_W-1:0] left_expected;
  integer age;

  // Every queued entry of the model holds a record
  reg live_written;

  always @(*) begin
    live_written = 1'b1;
    for (age = 0; age < QUEUE_DEPTH; age = age + 1) begin
      if (age < model_count_q && !written_q[model_head_q+age[1:0]]) begin
        live_written = 1'b0;
      end
    end
  end

  // Cycles since the last record, saturating at a frame
  reg [GAP_W-1:0] gap_expected;

  always @(*) begin
    gap_expected = GAP_W'(FRAME_WORDS);
    for (age = FRAME_WORDS - 2; age >= 0; age = age - 1) begin
      if (line_q[age]) begin
        gap_expected = GAP_W'(age + 1);
      end
    end
  end

  // Words still to come of the frame whose word 0 was due age cycles ago
  always @(*) begin
    left_expected = {LEFT_W{1'b0}};
    for (age = 0; age < FRAME_WORDS - 1; age = age + 1) begin
      if (retire_line_q[age] && retire_sent_line_q[age]) begin
        left_expected = LEFT_W'(FRAME_WORDS - 1 - age);
      end
    end
  end

  generate
    for (entry = 0; entry < LINE_LEN + FRAME_WORDS - 1; entry = entry + 1) begin : g_spacing
      if (entry + 1 < LINE_LEN + FRAME_WORDS - 1) begin : g_later
        localparam integer LAST = (entry + FRAME_WORDS - 1 < LINE_LEN + FRAME_WORDS - 2)
            ? entry + FRAME_WORDS - 1 : LINE_LEN + FRAME_WORDS - 2;
        assign crowded[entry] = record_line[entry] && |record_line[LAST:entry+1];
      end else begin : g_last
        assign crowded[entry] = 1'b0;
      end
    end
    for (entry = 0; entry < FRAME_WORDS; entry = entry + 1) begin : g_frame
      assign frame_fields_ok[entry] = !u_dut.frame_word_q[entry]
          || (u_dut.frame_sent_q == sent_line[entry] && u_dut.frame_bank_q == bank_line[entry]);
    end
  endgenerate

  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      assign entry_num_ok[entry] = !written_q[entry]
          || model_num_q[entry] == u_dut.queue_num_q[entry];
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      i_start_line : assert (u_dut.start_pipe_q == line_q[LINE_LEN-2:0]);
      i_queue_count : assert (u_dut.queue_count_q == queued_q);
      i_queue_tail : assert (u_dut.queue_tail_q == model_tail_q);
      i_queue_head : assert (u_dut.queue_head_q == model_head_q + due);
      i_model_count : assert (model_count_q == queued_q + due);
      i_queue_bank : assert (u_dut.queue_bank_q == model_bank_q);
      i_queue_dropped : assert (u_dut.queue_dropped_q == model_dropped_q);
      i_queue_num : assert (&entry_num_ok);
      i_frame_words : assert (u_dut.frame_word_q == word_line);
      i_frame_fields : assert (&frame_fields_ok);
      i_words_left : assert (words_left_q == left_expected);
      i_spacing : assert (crowded == {(LINE_LEN + FRAME_WORDS - 1) {1'b0}});
      i_queued : assert (queued_q <= QUEUE_DEPTH);
      i_gap : assert (gap_q == gap_expected);
      i_live_written : assert (live_written);
      i_model_pointers : assert (model_tail_q == model_head_q + model_count_q[1:0]);
    end
  end

  // COVER
  always @(*) begin
    if (rst_n) begin
      c_resync_in_frame : cover (resync && words_left_q != {LEFT_W{1'b0}});
      c_resync_on_due : cover (resync && due && head_sent);
      c_queue_full : cover (queued_q == QUEUE_DEPTH);
      c_record_on_due : cover (evt_valid && due);
    end
  end

endmodule
