// Output framer: four 64-bit links, one frame per event at a fixed offset.
module amu_ofm (
    clk_i,
    rst_ni,
    evt_valid_i,
    evt_num_i,
    evt_bcid_i,
    evt_masked_i,
    evt_predicted_i,
    evt_restart_i,
    evt_bank_i,
    evt_cfgid_i,
    lnk_err_valid_i,
    lnk_err_links_i,
    lnk_err_cut_i,
    cal_row_valid_i,
    cal_row_satany_i,
    cal_ecc_evt_err_i,
    pus_ecc_evt_err_i,
    eg_ecc_evt_err_i,
    tau_ecc_evt_err_i,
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
    ofm_data_o,
    ofm_valid_o,
    ofm_sof_o,
    ofm_retire_valid_o,
    ofm_retire_bank_o,
    ofm_retire_sent_o,
    ofm_retire_sat_o,
    ofm_retire_cut_o
);

  `include "amu_defs.vh"

  localparam integer START_DELAY = OFM_FRAME_START - 1;  // record to the cycle before word 0
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer LIST_W = TOP_N * CAND_W;
  localparam integer SUMS_W = OFM_SUM_SLOTS * CAND_W;
  localparam integer PAYLOAD_W = OFM_SLOTS * CAND_W;
  localparam integer JET_LSB = OFM_JET_SLOT0 * CAND_W;
  localparam integer EG_LSB = OFM_EG_SLOT0 * CAND_W;
  localparam integer TAU_LSB = OFM_TAU_SLOT0 * CAND_W;
  localparam integer LRJ_LSB = OFM_LRJ_SLOT0 * CAND_W;
  localparam integer SUM_LSB = OFM_SUM_SLOT0 * CAND_W;
  localparam integer SPARE_LSB = SUM_LSB + SUMS_W;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Cycles from the tagged record to each unit's table error flag (its last
  // row of the event) and to the cycle that forms header word 1
  localparam integer CAL_ERR_LAG = NUM_ROWS + CAL_DLY;
  localparam integer EG_ERR_LAG = NUM_ROWS + CAL_DLY + LBF_DLY + EG_DLY;
  localparam integer TAU_ERR_LAG = NUM_ROWS + CAL_DLY + LBF_DLY + TAU_PORT_DLY + TAU_DLY;
  localparam integer PUS_ERR_LAG = NUM_ROWS + CAL_DLY + SUM_JET_LAG;
  localparam integer HDR1_LAG = OFM_FRAME_START;
  localparam integer ERR_LINE = HDR1_LAG - CAL_ERR_LAG;
  localparam integer CAL_ERR_STAGE = 0;
  localparam integer EG_ERR_STAGE = EG_ERR_LAG - CAL_ERR_LAG;
  localparam integer TAU_ERR_STAGE = TAU_ERR_LAG - CAL_ERR_LAG;
  localparam integer PUS_ERR_STAGE = PUS_ERR_LAG - CAL_ERR_LAG;

  input wire clk_i;
  input wire rst_ni;
  input wire evt_valid_i;
  input wire [EVT_NUM_W-1:0] evt_num_i;
  input wire [BCID_W-1:0] evt_bcid_i;
  input wire [NUM_LINKS-1:0] evt_masked_i;
  input wire evt_predicted_i;
  input wire evt_restart_i;
  input wire evt_bank_i;
  input wire [CFG_ID_W-1:0] evt_cfgid_i;
  input wire lnk_err_valid_i;
  input wire [NUM_LINKS-1:0] lnk_err_links_i;
  input wire lnk_err_cut_i;
  input wire cal_row_valid_i;
  input wire cal_row_satany_i;
  input wire cal_ecc_evt_err_i;
  input wire pus_ecc_evt_err_i;
  input wire eg_ecc_evt_err_i;
  input wire tau_ecc_evt_err_i;
  // The list and sum strobes are checked by the bound checker only, because
  // their data holds until the next event.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire jet_list_valid_i;
  input wire [LIST_W-1:0] jet_list_i;
  input wire eg_list_valid_i;
  input wire [LIST_W-1:0] eg_list_i;
  input wire tau_list_valid_i;
  input wire [LIST_W-1:0] tau_list_i;
  input wire lrj_list_valid_i;
  input wire [LIST_W-1:0] lrj_list_i;
  input wire sum_valid_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SUMS_W-1:0] sum_words_i;
  input wire tmg_resync_i;
  output wire [OFM_LINKS*OFM_W-1:0] ofm_data_o;
  output wire [OFM_LINKS-1:0] ofm_valid_o;
  output wire [OFM_LINKS-1:0] ofm_sof_o;
  output reg ofm_retire_valid_o;
  output reg ofm_retire_bank_o;
  output reg ofm_retire_sent_o;
  output reg ofm_retire_sat_o;
  output reg ofm_retire_cut_o;

  // RECORD QUEUE
  reg [EVT_NUM_W-1:0] queue_num_q[0:QUEUE_DEPTH-1];
  reg [BCID_W-1:0] queue_bcid_q[0:QUEUE_DEPTH-1];
  reg [NUM_LINKS-1:0] queue_masked_q[0:QUEUE_DEPTH-1];
  reg [NUM_LINKS-1:0] queue_errored_q[0:QUEUE_DEPTH-1];
  reg [CFG_ID_W-1:0] queue_cfgid_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_predicted_q;
  reg [QUEUE_DEPTH-1:0] queue_restart_q;
  reg [QUEUE_DEPTH-1:0] queue_bank_q;
  reg [QUEUE_DEPTH-1:0] queue_sat_q;  // tower saturation
  reg [QUEUE_DEPTH-1:0] queue_cut_q;
  reg [QUEUE_DEPTH-1:0] queue_dropped_q;
  reg [QUEUE_PTR_W-1:0] queue_head_q;
  reg [QUEUE_PTR_W-1:0] queue_tail_q;
  reg [QUEUE_PTR_W:0] queue_count_q;
  wire [QUEUE_PTR_W-1:0] queue_newest;

  // FRAME SEQUENCER
  reg [START_DELAY-1:0] start_pipe_q;
  reg frame_sent_q;
  reg frame_bank_q;
  reg frame_sat_q;
  reg frame_cut_q;
  reg [OFM_FRAME_WORDS-1:0] frame_word_q;  // one-hot, word index on the links
  reg [NUM_LINKS-1:0] frame_masked_q;
  reg [NUM_LINKS-1:0] frame_errored_q;
  wire frame_pop;
  wire pop_dropped;

  // OUTPUT WORDS
  reg [OFM_LINKS*OFM_W-1:0] out_data_q;
  reg out_valid_q;
  reg out_sof_q;
  reg [OFM_LINKS*32-1:0] crc_acc_q;
  wire [OFM_LINKS*32-1:0] crc_now;
  wire [PAYLOAD_W-1:0] payload_slots;
  wire [OFM_W-1:0] header0_word;
  wire sum_overflow;
  wire crc_sat;
  reg [OFM_LINKS*OFM_W-1:0] next_word;
  integer link;
  integer word;

  assign queue_newest = queue_tail_q - 1'b1;
  assign frame_pop = start_pipe_q[START_DELAY-1];
  assign pop_dropped = queue_dropped_q[queue_head_q] | tmg_resync_i;

  // START DELAY LINE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= {START_DELAY{1'b0}};
    end else begin
      start_pipe_q <= {start_pipe_q[START_DELAY-2:0], evt_valid_i};
    end
  end

  // QUEUE POINTERS AND FLAGS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q <= {QUEUE_PTR_W{1'b0}};
      queue_tail_q <= {QUEUE_PTR_W{1'b0}};
      queue_count_q <= {(QUEUE_PTR_W + 1) {1'b0}};
      queue_dropped_q <= {QUEUE_DEPTH{1'b0}};
      queue_sat_q <= {QUEUE_DEPTH{1'b0}};
      queue_cut_q <= {QUEUE_DEPTH{1'b0}};
      queue_predicted_q <= {QUEUE_DEPTH{1'b0}};
      queue_restart_q <= {QUEUE_DEPTH{1'b0}};
      queue_bank_q <= {QUEUE_DEPTH{1'b0}};
    end else begin
      if (tmg_resync_i) begin
        queue_dropped_q <= {QUEUE_DEPTH{1'b1}};
      end

      if (cal_row_valid_i && cal_row_satany_i && queue_count_q != 0) begin
        queue_sat_q[queue_newest] <= 1'b1;
      end

      if (lnk_err_valid_i && lnk_err_cut_i && queue_count_q != 0) begin
        queue_cut_q[queue_newest] <= 1'b1;
      end

      if (evt_valid_i) begin
        queue_tail_q <= queue_tail_q + 1'b1;
        queue_dropped_q[queue_tail_q] <= tmg_resync_i;
        queue_sat_q[queue_tail_q] <= 1'b0;
        queue_cut_q[queue_tail_q] <= 1'b0;
        queue_predicted_q[queue_tail_q] <= evt_predicted_i;
        queue_restart_q[queue_tail_q] <= evt_restart_i;
        queue_bank_q[queue_tail_q] <= evt_bank_i;
      end

      if (frame_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end

      case ({
        evt_valid_i, frame_pop
      })
        2'b10:   queue_count_q <= queue_count_q + 1'b1;
        2'b01:   queue_count_q <= queue_count_q - 1'b1;
        default: queue_count_q <= queue_count_q;
      endcase
    end
  end

  // QUEUE PAYLOAD FIELDS
  always @(posedge clk_i) begin
    if (evt_valid_i) begin
      queue_num_q[queue_tail_q] <= evt_num_i;
      queue_bcid_q[queue_tail_q] <= evt_bcid_i;
      queue_masked_q[queue_tail_q] <= evt_masked_i;
      queue_errored_q[queue_tail_q] <= {NUM_LINKS{1'b0}};
      queue_cfgid_q[queue_tail_q] <= evt_cfgid_i;
    end else if (lnk_err_valid_i && queue_count_q != 0) begin
      queue_errored_q[queue_newest] <= lnk_err_links_i;
    end
  end

  // TABLE ERROR LINE
  // Each unit flags an event at its own fixed distance from the tagged
  // record. Every flag joins one shift line at the stage of its distance,
  // so the line's end lines up with header word 1 of the same event.
  reg     [ERR_LINE-1:0] err_line_q;
  reg     [ERR_LINE-1:0] err_arrive;
  wire                   cfgerr = err_line_q[ERR_LINE-1];
  integer                stage;

  always @(*) begin
    for (stage = 0; stage < ERR_LINE; stage = stage + 1) begin
      err_arrive[stage] = ((stage == CAL_ERR_STAGE) & cal_ecc_evt_err_i)
          | ((stage == EG_ERR_STAGE) & eg_ecc_evt_err_i)
          | ((stage == TAU_ERR_STAGE) & tau_ecc_evt_err_i)
          | ((stage == PUS_ERR_STAGE) & pus_ecc_evt_err_i);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_line_q <= {ERR_LINE{1'b0}};
    end else begin
      err_line_q <= {err_line_q[ERR_LINE-2:0], 1'b0} | err_arrive;
    end
  end

  // HEADER AND PAYLOAD
  genvar sum_word;
  wire [OFM_SUM_SLOTS-1:0] sum_word_overflow;

  generate
    for (sum_word = 0; sum_word < OFM_SUM_SLOTS; sum_word = sum_word + 1) begin : g_sum_overflow
      assign sum_word_overflow[sum_word] = sum_words_i[sum_word*CAND_W+SUM_OVF_BIT];
    end
  endgenerate

  // The sums are loaded by the time the CRC word is formed
  assign sum_overflow = |sum_word_overflow;
  assign crc_sat = frame_sat_q | sum_overflow;

  assign header0_word = {
    queue_restart_q[queue_head_q],
    |queue_errored_q[queue_head_q],
    queue_sat_q[queue_head_q],
    queue_predicted_q[queue_head_q],
    queue_bank_q[queue_head_q],
    queue_cfgid_q[queue_head_q],
    queue_bcid_q[queue_head_q],
    queue_num_q[queue_head_q]
  };

  assign payload_slots[JET_LSB+:LIST_W] = jet_list_i;
  assign payload_slots[EG_LSB+:LIST_W] = eg_list_i;
  assign payload_slots[TAU_LSB+:LIST_W] = tau_list_i;
  assign payload_slots[LRJ_LSB+:LIST_W] = lrj_list_i;
  assign payload_slots[SUM_LSB+:SUMS_W] = sum_words_i;

  generate
    if (PAYLOAD_W > SPARE_LSB) begin : g_spare_slots
      assign payload_slots[PAYLOAD_W-1:SPARE_LSB] = {(PAYLOAD_W - SPARE_LSB) {1'b0}};
    end
  endgenerate

  // Word w is formed while word w-1 is on the links. Payload word p of link
  // k carries slots 8p+2k and 8p+2k+1.
  always @(*) begin
    next_word = {OFM_LINKS * OFM_W{1'b0}};
    for (link = 0; link < OFM_LINKS; link = link + 1) begin
      if (frame_pop) begin
        next_word[link*OFM_W+:OFM_W] = header0_word;
      end
      if (frame_word_q[0]) begin
        next_word[link*OFM_W+:OFM_W] = {OFM_W{1'b0}};
        next_word[link*OFM_W+HDR1_MASKED_LSB+:NUM_LINKS] = frame_masked_q;
        next_word[link*OFM_W+HDR1_ERRORED_LSB+:LINKS_PER_OFM] =
            frame_errored_q[link*LINKS_PER_OFM+:LINKS_PER_OFM];
        next_word[link*OFM_W+HDR1_CUT_BIT] = frame_cut_q;
        next_word[link*OFM_W+HDR1_CFGERR_BIT] = cfgerr;
      end
      for (word = 0; word < OFM_PAYLOAD_WORDS; word = word + 1) begin
        if (frame_word_q[1+word]) begin
          next_word[link*OFM_W+:OFM_W] = payload_slots[(word*OFM_LINKS+link)*OFM_W+:OFM_W];
        end
      end
      if (frame_word_q[OFM_FRAME_WORDS-2]) begin
        next_word[link*OFM_W+:OFM_W] = {
          {(OFM_W - CRCW_SAT_BIT - 1) {1'b0}}, crc_sat, ~crc_now[link*32+:32]
        };
      end
    end
  end

  // LINK CRC
  // The accumulator is loaded with the initial value when the frame starts,
  // so no select lies between it and the CRC tree.
  genvar crc_link;
  generate
    for (crc_link = 0; crc_link < OFM_LINKS; crc_link = crc_link + 1) begin : g_crc
      amu_crc32 #(
          .DATA_W(OFM_W)
      ) u_crc (
          .crc_i (crc_acc_q[crc_link*32+:32]),
          .data_i(out_data_q[crc_link*OFM_W+:OFM_W]),
          .crc_o (crc_now[crc_link*32+:32])
      );
    end
  endgenerate

  always @(posedge clk_i) begin
    crc_acc_q <= frame_pop ? {OFM_LINKS{CRC_INIT}} : crc_now;
  end

  // SEQUENCE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_word_q <= {OFM_FRAME_WORDS{1'b0}};
      frame_sent_q <= 1'b0;
      frame_bank_q <= 1'b0;
      frame_sat_q <= 1'b0;
      frame_cut_q <= 1'b0;
      ofm_retire_valid_o <= 1'b0;
      ofm_retire_bank_o <= 1'b0;
      ofm_retire_sent_o <= 1'b0;
      ofm_retire_sat_o <= 1'b0;
      ofm_retire_cut_o <= 1'b0;
    end else begin
      ofm_retire_valid_o <= frame_word_q[OFM_FRAME_WORDS-2];
      ofm_retire_bank_o <= frame_bank_q;
      ofm_retire_sent_o <= frame_sent_q;
      ofm_retire_sat_o <= crc_sat;
      ofm_retire_cut_o <= frame_cut_q;

      frame_word_q <= {frame_word_q[OFM_FRAME_WORDS-2:0], frame_pop};
      if (frame_pop) begin
        frame_sent_q <= !pop_dropped;
        frame_bank_q <= queue_bank_q[queue_head_q];
        frame_sat_q  <= queue_sat_q[queue_head_q];
        frame_cut_q  <= queue_cut_q[queue_head_q];
      end
    end
  end

  always @(posedge clk_i) begin
    if (frame_pop) begin
      frame_masked_q  <= queue_masked_q[queue_head_q];
      frame_errored_q <= queue_errored_q[queue_head_q];
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q  <= {OFM_LINKS * OFM_W{1'b0}};
      out_valid_q <= 1'b0;
      out_sof_q   <= 1'b0;
    end else begin
      out_sof_q <= frame_pop && !pop_dropped;
      if (frame_pop) begin
        out_valid_q <= !pop_dropped;
      end else if (frame_word_q[OFM_FRAME_WORDS-1]) begin
        out_valid_q <= 1'b0;
      end
      out_data_q <= next_word;
    end
  end

  assign ofm_data_o  = (out_valid_q ? out_data_q : {OFM_LINKS * OFM_W{1'b0}});
  assign ofm_valid_o = {OFM_LINKS{out_valid_q}};
  assign ofm_sof_o   = {OFM_LINKS{out_sof_q}};

endmodule
