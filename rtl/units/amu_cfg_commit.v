// Commit check, active-bank pointer, tag point and per-bank drain counts.
module amu_cfg_commit (
    clk_i,
    rst_ni,
    wr_decode_i,
    wr_data_i,
    commit_start_i,
    banked_pending_i,
    bank_crc_i,
    resync_i,
    lnk_evt_valid_i,
    lnk_evt_num_i,
    lnk_evt_bcid_i,
    lnk_evt_masked_i,
    lnk_evt_predicted_i,
    lnk_evt_restart_i,
    cfg_config_id_i,
    cfg_evt_valid_o,
    cfg_evt_num_o,
    cfg_evt_bcid_o,
    cfg_evt_masked_o,
    cfg_evt_predicted_o,
    cfg_evt_restart_o,
    cfg_evt_bank_o,
    cfg_evt_cfgid_o,
    ofm_retire_valid_i,
    ofm_retire_bank_i,
    chk_scalar_index_o,
    chk_scalar_data_i,
    chk_start_o,
    chk_valid_o,
    chk_unit_o,
    chk_bank_o,
    chk_addr_o,
    chk_load_i,
    chk_rvalid_i,
    chk_rerr_i,
    chk_rdata_i,
    active_bank_o,
    shadow_locked_o,
    commit_state_o,
    commit_outcome_o,
    commit_event_o,
    computed_crc_o,
    inflight_o,
    check_decide_o,
    check_complete_o,
    cfg_commit_pulse_o,
    inc_events_o,
    inc_commits_o,
    inc_refused_pending_o,
    inc_refused_busy_o,
    inc_refused_late_o,
    inc_refused_crc_o,
    inc_refused_uncorr_o
);

  `include "amu_defs.vh"

  localparam integer CRC_W = 32;
  localparam integer UNIT_W = CFGBUS_UNIT_W;
  localparam integer STATE_W = 2;
  localparam integer OUTCOME_W = 4;
  localparam integer INFLIGHT_W = 4;
  localparam integer PHASE_SEL_W = 3;
  localparam integer SCALAR_INDEX_W = 4;
  localparam integer ACT_LAG = 2;  // acceptance to commit_start_i
  localparam integer LEFT_W = $clog2(CFG_CHECK_CYCLES);
  localparam integer FOLD_W = $clog2(CFG_CRC_WORDS + 1);

  localparam [UNIT_W-1:0] UNIT_CAL = 3'd1;
  localparam [UNIT_W-1:0] UNIT_PUS = 3'd2;
  localparam [UNIT_W-1:0] UNIT_EG = 3'd3;
  localparam [UNIT_W-1:0] UNIT_TAU = 3'd5;

  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_CHECKING = 2'd1;
  localparam [STATE_W-1:0] ST_ARMED = 2'd2;

  localparam [OUTCOME_W-1:0] OUT_NONE = 4'd0;
  localparam [OUTCOME_W-1:0] OUT_CHECKING = 4'd1;
  localparam [OUTCOME_W-1:0] OUT_ARMED = 4'd2;
  localparam [OUTCOME_W-1:0] OUT_SWITCHED = 4'd3;
  localparam [OUTCOME_W-1:0] OUT_WRITE_PENDING = 4'd4;
  localparam [OUTCOME_W-1:0] OUT_BUSY = 4'd5;
  localparam [OUTCOME_W-1:0] OUT_TOO_LATE = 4'd6;
  localparam [OUTCOME_W-1:0] OUT_CRC_MISMATCH = 4'd7;
  localparam [OUTCOME_W-1:0] OUT_UNCORRECTABLE = 4'd8;

  localparam [PHASE_SEL_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_SEL_W-1:0] PH_SCALAR = 3'd1;
  localparam [PHASE_SEL_W-1:0] PH_CALSEG = 3'd2;
  localparam [PHASE_SEL_W-1:0] PH_MASK = 3'd3;
  localparam [PHASE_SEL_W-1:0] PH_JCAL = 3'd4;
  localparam [PHASE_SEL_W-1:0] PH_EG_ISO = 3'd5;
  localparam [PHASE_SEL_W-1:0] PH_TAU_ISO = 3'd6;

  // Last local word address of each part of the check, in CRC order
  localparam integer MASK_BASE = 'h200;
  localparam integer SCALAR_END = CFG_SCALAR_WORDS - 1;
  localparam integer CALSEG_END = NUM_ROWS * CAL_SEGMENTS - 1;
  localparam integer MASK_END = MASK_BASE + 4 * (NUM_ROWS - 1) + CAL_MASK_WORDS - 1;
  localparam integer MASK_WORD_END = CAL_MASK_WORDS - 1;
  localparam integer JCAL_END = NUM_ROWS * 2 * JCAL_SEGMENTS - 1;
  localparam integer EG_ISO_END = EG_ISO_WORDS - 1;
  localparam integer TAU_ISO_END = TAU_ISO_WORDS - 1;
  localparam integer LEFT_LOAD = CFG_CHECK_CYCLES - ACT_LAG - 1;
  localparam [CFGBUS_ADDR_W-1:0] SCALAR_LAST = SCALAR_END[CFGBUS_ADDR_W-1:0];
  localparam [CFGBUS_ADDR_W-1:0] CALSEG_LAST = CALSEG_END[CFGBUS_ADDR_W-1:0];
  localparam [CFGBUS_ADDR_W-1:0] MASK_FIRST = MASK_BASE[CFGBUS_ADDR_W-1:0];
  localparam [CFGBUS_ADDR_W-1:0] MASK_LAST = MASK_END[CFGBUS_ADDR_W-1:0];
  localparam [1:0] MASK_WORD_LAST = MASK_WORD_END[1:0];
  localparam [CFGBUS_ADDR_W-1:0] JCAL_LAST = JCAL_END[CFGBUS_ADDR_W-1:0];
  localparam [CFGBUS_ADDR_W-1:0] EG_ISO_LAST = EG_ISO_END[CFGBUS_ADDR_W-1:0];
  localparam [CFGBUS_ADDR_W-1:0] TAU_ISO_LAST = TAU_ISO_END[CFGBUS_ADDR_W-1:0];

  localparam [LEFT_W-1:0] LEFT_START = LEFT_LOAD[LEFT_W-1:0];
  localparam [FOLD_W-1:0] FOLD_ALL = CFG_CRC_WORDS[FOLD_W-1:0];
  localparam [CRC_W-1:0] CRC_SEED = 32'hFFFF_FFFF;

  input wire clk_i;
  input wire rst_ni;
  input wire wr_decode_i;
  input wire [EVT_NUM_W-1:0] wr_data_i;
  input wire commit_start_i;
  input wire banked_pending_i;
  input wire [CRC_W-1:0] bank_crc_i;
  input wire resync_i;
  input wire lnk_evt_valid_i;
  input wire [EVT_NUM_W-1:0] lnk_evt_num_i;
  input wire [BCID_W-1:0] lnk_evt_bcid_i;
  input wire [NUM_LINKS-1:0] lnk_evt_masked_i;
  input wire lnk_evt_predicted_i;
  input wire lnk_evt_restart_i;
  input wire [2*CFG_ID_W-1:0] cfg_config_id_i;
  output reg cfg_evt_valid_o;
  output reg [EVT_NUM_W-1:0] cfg_evt_num_o;
  output reg [BCID_W-1:0] cfg_evt_bcid_o;
  output reg [NUM_LINKS-1:0] cfg_evt_masked_o;
  output reg cfg_evt_predicted_o;
  output reg cfg_evt_restart_o;
  output reg cfg_evt_bank_o;
  output reg [CFG_ID_W-1:0] cfg_evt_cfgid_o;
  input wire ofm_retire_valid_i;
  input wire ofm_retire_bank_i;
  output wire [SCALAR_INDEX_W-1:0] chk_scalar_index_o;
  input wire [CFGBUS_DATA_W-1:0] chk_scalar_data_i;
  output wire chk_start_o;
  output wire chk_valid_o;
  output wire [UNIT_W-1:0] chk_unit_o;
  output wire chk_bank_o;
  output wire [CFGBUS_ADDR_W-1:0] chk_addr_o;
  input wire chk_load_i;
  input wire chk_rvalid_i;
  input wire chk_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] chk_rdata_i;
  output wire active_bank_o;
  output wire shadow_locked_o;
  output wire [STATE_W-1:0] commit_state_o;
  output wire [OUTCOME_W-1:0] commit_outcome_o;
  output wire [EVT_NUM_W-1:0] commit_event_o;
  output wire [CRC_W-1:0] computed_crc_o;
  output wire [2*INFLIGHT_W-1:0] inflight_o;
  output wire check_decide_o;
  output wire check_complete_o;
  output reg cfg_commit_pulse_o;
  output wire inc_events_o;
  output wire inc_commits_o;
  output wire inc_refused_pending_o;
  output wire inc_refused_busy_o;
  output wire inc_refused_late_o;
  output wire inc_refused_crc_o;
  output wire inc_refused_uncorr_o;

  reg [STATE_W-1:0] state_q;
  reg [OUTCOME_W-1:0] outcome_q;
  reg [EVT_NUM_W-1:0] commit_event_q;
  reg active_q;
  reg [INFLIGHT_W-1:0] inflight_q[0:1];
  reg [LEFT_W-1:0] check_left_q;
  reg late_q;
  reg [CRC_W-1:0] crc_q;
  reg [CRC_W-1:0] computed_crc_q;
  reg [FOLD_W-1:0] fold_count_q;

  wire checking = state_q == ST_CHECKING;
  wire armed = state_q == ST_ARMED;
  wire locked = (state_q != ST_IDLE) | (inflight_q[~active_q] != {INFLIGHT_W{1'b0}});

  // SERIAL COMPARES
  // While idle the event compare looks at the COMMIT data under decode, so
  // the tags in the two cycles before a check starts are already judged.
  reg tracker_valid_q;
  reg [EVT_NUM_W-1:0] tracker_q;  // most recent entered event
  wire [EVT_NUM_W-1:0] compare_event = (state_q == ST_IDLE) ? wr_data_i : commit_event_q;
  wire [EVT_NUM_W-1:0] event_ahead = lnk_evt_num_i - compare_event;
  wire [EVT_NUM_W-1:0] commit_behind = tracker_q - wr_data_i;
  wire entered = lnk_evt_valid_i & ~lnk_evt_predicted_i;
  wire hit = entered & ~event_ahead[EVT_NUM_W-1];
  wire flip = armed & hit;
  wire tag_bank = active_q ^ flip;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_valid_q <= 1'b0;
      tracker_q       <= {EVT_NUM_W{1'b0}};
    end else if (resync_i) begin
      tracker_valid_q <= 1'b0;
    end else if (entered) begin
      tracker_valid_q <= 1'b1;
      tracker_q       <= lnk_evt_num_i;
    end
  end

  // ACCEPTANCE SNAPSHOT
  // commit_start_i comes ACT_LAG cycles after acceptance, so every refusal
  // input is kept as it stood in the acceptance cycle.
  reg busy_prev_q;
  reg pending_prev_q;
  reg hit_prev_q;
  reg snap_busy_q;
  reg snap_pending_q;
  reg snap_late_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_prev_q    <= 1'b0;
      pending_prev_q <= 1'b0;
      hit_prev_q     <= 1'b0;
      snap_busy_q    <= 1'b0;
      snap_pending_q <= 1'b0;
      snap_late_q    <= 1'b0;
    end else begin
      busy_prev_q    <= locked;
      pending_prev_q <= banked_pending_i;
      hit_prev_q     <= hit;
      if (wr_decode_i) begin
        snap_busy_q    <= busy_prev_q;
        snap_pending_q <= pending_prev_q;
        snap_late_q    <= tracker_valid_q & ~commit_behind[EVT_NUM_W-1];
      end
    end
  end

  wire refuse_pending = commit_start_i & snap_pending_q;
  wire refuse_busy = commit_start_i & ~snap_pending_q & snap_busy_q;
  wire refuse_late = commit_start_i & ~snap_pending_q & ~snap_busy_q & snap_late_q;
  wire start_check = commit_start_i & ~snap_pending_q & ~snap_busy_q & ~snap_late_q;

  // CHECK READER
  reg [PHASE_SEL_W-1:0] phase_q;
  reg [CFGBUS_ADDR_W-1:0] word_addr_q;
  reg [1:0] mask_word_q;
  reg scalar_valid_q;
  reg [CFGBUS_DATA_W-1:0] scalar_data_q;

  wire decide = checking & (check_left_q == {LEFT_W{1'b0}});
  wire bus_phase = (phase_q == PH_CALSEG) | (phase_q == PH_MASK) | (phase_q == PH_JCAL)
      | (phase_q == PH_EG_ISO) | (phase_q == PH_TAU_ISO);
  reg [UNIT_W-1:0] phase_unit;

  always @(*) begin
    case (phase_q)
      PH_JCAL:    phase_unit = UNIT_PUS;
      PH_EG_ISO:  phase_unit = UNIT_EG;
      PH_TAU_ISO: phase_unit = UNIT_TAU;
      default:    phase_unit = UNIT_CAL;
    endcase
  end
  wire advance = (phase_q == PH_SCALAR) | (bus_phase & chk_load_i);

  assign chk_start_o        = start_check;
  assign chk_valid_o        = bus_phase;
  assign chk_unit_o         = phase_unit;
  assign chk_bank_o         = ~active_q;
  assign chk_addr_o         = word_addr_q;
  assign chk_scalar_index_o = word_addr_q[SCALAR_INDEX_W-1:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PH_IDLE;
      word_addr_q <= {CFGBUS_ADDR_W{1'b0}};
      mask_word_q <= 2'd0;
    end else if (start_check) begin
      phase_q     <= PH_SCALAR;
      word_addr_q <= {CFGBUS_ADDR_W{1'b0}};
    end else if (decide) begin
      phase_q <= PH_IDLE;
    end else if (advance) begin
      case (phase_q)
        PH_SCALAR: begin
          if (word_addr_q == SCALAR_LAST) begin
            phase_q     <= PH_CALSEG;
            word_addr_q <= {CFGBUS_ADDR_W{1'b0}};
          end else begin
            word_addr_q <= word_addr_q + 1'b1;
          end
        end
        PH_CALSEG: begin
          if (word_addr_q == CALSEG_LAST) begin
            phase_q     <= PH_MASK;
            word_addr_q <= MASK_FIRST;
            mask_word_q <= 2'd0;
          end else begin
            word_addr_q <= word_addr_q + 1'b1;
          end
        end
        PH_MASK: begin
          if (word_addr_q == MASK_LAST) begin
            phase_q     <= PH_JCAL;
            word_addr_q <= {CFGBUS_ADDR_W{1'b0}};
          end else if (mask_word_q == MASK_WORD_LAST) begin
            word_addr_q <= word_addr_q + {{(CFGBUS_ADDR_W - 2) {1'b0}}, 2'd2};
            mask_word_q <= 2'd0;
          end else begin
            word_addr_q <= word_addr_q + 1'b1;
            mask_word_q <= mask_word_q + 1'b1;
          end
        end
        PH_JCAL: begin
          if (word_addr_q == JCAL_LAST) begin
            phase_q     <= PH_EG_ISO;
            word_addr_q <= {CFGBUS_ADDR_W{1'b0}};
          end else begin
            word_addr_q <= word_addr_q + 1'b1;
          end
        end
        PH_EG_ISO: begin
          if (word_addr_q == EG_ISO_LAST) begin
            phase_q     <= PH_TAU_ISO;
            word_addr_q <= {CFGBUS_ADDR_W{1'b0}};
          end else begin
            word_addr_q <= word_addr_q + 1'b1;
          end
        end
        default: begin
          if (word_addr_q == TAU_ISO_LAST) begin
            phase_q <= PH_IDLE;
          end else begin
            word_addr_q <= word_addr_q + 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_valid_q <= 1'b0;
    end else begin
      scalar_valid_q <= (phase_q == PH_SCALAR) & ~decide;
    end
  end

  // A scalar word is zero in the cycles it is not folded, so the fold joins
  // the two sources with an OR and no late select.
  always @(posedge clk_i) begin
    scalar_data_q <= chk_scalar_data_i & {CRC_W{(phase_q == PH_SCALAR) & ~decide}};
  end

  // CRC FOLD
  // Scalar words come back one cycle after issue and bus words three, and
  // every scalar precedes every bus word, so the two never meet.
  wire             fold = scalar_valid_q | chk_rvalid_i;
  wire [CRC_W-1:0] fold_data = scalar_data_q | (chk_rdata_i & {CRC_W{chk_rvalid_i}});
  wire [CRC_W-1:0] crc_next;

  amu_crc32 #(
      .DATA_W(CFGBUS_DATA_W)
  ) u_crc (
      .crc_i (crc_q),
      .data_i(fold_data),
      .crc_o (crc_next)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q        <= CRC_SEED;
      fold_count_q <= {FOLD_W{1'b0}};
    end else if (start_check) begin
      crc_q        <= CRC_SEED;
      fold_count_q <= {FOLD_W{1'b0}};
    end else if (checking && fold) begin
      crc_q        <= crc_next;
      fold_count_q <= fold_count_q + 1'b1;
    end
  end

  // DECISION
  // A check that has not folded every word by its deadline is refused as a
  // mismatch, which only happens if a unit held ready low during the check.
  reg              uncorr_q;
  wire             complete = fold_count_q == FOLD_ALL;
  wire [CRC_W-1:0] final_crc = ~crc_q;
  wire             crc_bad = ~complete | (final_crc != bank_crc_i);
  wire             check_uncorr = uncorr_q | (chk_rvalid_i & chk_rerr_i);
  wire             check_late = ~resync_i & (late_q | hit);
  wire             decide_uncorr = decide & check_uncorr;
  wire             decide_crc = decide & ~check_uncorr & crc_bad;
  wire             decide_late = decide & ~check_uncorr & ~crc_bad & check_late;
  wire             decide_armed = decide & ~check_uncorr & ~crc_bad & ~check_late;

  // Uncorrectable word seen by the check
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_q <= 1'b0;
    end else if (start_check) begin
      uncorr_q <= 1'b0;
    end else if (checking && chk_rvalid_i && chk_rerr_i) begin
      uncorr_q <= 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_left_q <= {LEFT_W{1'b0}};
      late_q       <= 1'b0;
    end else begin
      if (start_check) begin
        check_left_q <= LEFT_START;
      end else if (checking && !decide) begin
        check_left_q <= check_left_q - 1'b1;
      end
      if (resync_i) begin
        late_q <= 1'b0;
      end else if (start_check) begin
        late_q <= hit_prev_q | hit;
      end else if (checking && hit) begin
        late_q <= 1'b1;
      end
    end
  end

  // COMMIT STATE AND OUTCOME
  // The running commit's decision or switch wins the outcome field over a
  // refusal of another COMMIT in the same cycle.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      outcome_q      <= OUT_NONE;
      commit_event_q <= {EVT_NUM_W{1'b0}};
      computed_crc_q <= {CRC_W{1'b0}};
      active_q       <= 1'b0;
    end else begin
      if (start_check) begin
        state_q        <= ST_CHECKING;
        outcome_q      <= OUT_CHECKING;
        commit_event_q <= wr_data_i;
      end else if (decide) begin
        state_q <= decide_armed ? ST_ARMED : ST_IDLE;
        if (decide_uncorr) begin
          outcome_q <= OUT_UNCORRECTABLE;
        end else if (decide_crc) begin
          outcome_q <= OUT_CRC_MISMATCH;
        end else if (decide_late) begin
          outcome_q <= OUT_TOO_LATE;
        end else begin
          outcome_q <= OUT_ARMED;
        end
        computed_crc_q <= final_crc;
      end else if (flip) begin
        state_q   <= ST_IDLE;
        outcome_q <= OUT_SWITCHED;
        active_q  <= ~active_q;
      end else if (refuse_pending) begin
        outcome_q <= OUT_WRITE_PENDING;
      end else if (refuse_busy) begin
        outcome_q <= OUT_BUSY;
      end else if (refuse_late) begin
        outcome_q <= OUT_TOO_LATE;
      end
    end
  end

  // TAG POINT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_evt_valid_o    <= 1'b0;
      cfg_commit_pulse_o <= 1'b0;
    end else begin
      cfg_evt_valid_o    <= lnk_evt_valid_i;
      cfg_commit_pulse_o <= flip;
    end
  end

  always @(posedge clk_i) begin
    if (lnk_evt_valid_i) begin
      cfg_evt_num_o       <= lnk_evt_num_i;
      cfg_evt_bcid_o      <= lnk_evt_bcid_i;
      cfg_evt_masked_o    <= lnk_evt_masked_i;
      cfg_evt_predicted_o <= lnk_evt_predicted_i;
      cfg_evt_restart_o   <= lnk_evt_restart_i;
      cfg_evt_bank_o      <= tag_bank;
      cfg_evt_cfgid_o     <= cfg_config_id_i[tag_bank*CFG_ID_W+:CFG_ID_W];
    end
  end

  // DRAIN COUNTS
  // The tag bank settles late, after the event number compare, so both
  // next counts are formed ahead of it and the tag only selects.
  genvar bank;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_drain
      localparam [0:0] BANK = bank;
      wire take = lnk_evt_valid_i && (tag_bank == BANK);
      wire retire = ofm_retire_valid_i && (ofm_retire_bank_i == BANK);
      wire [INFLIGHT_W-1:0] count_up = inflight_q[bank] + 1'b1;
      wire [INFLIGHT_W-1:0] count_down = inflight_q[bank] - 1'b1;
      wire [INFLIGHT_W-1:0] count_untagged = retire ? count_down : inflight_q[bank];
      wire [INFLIGHT_W-1:0] count_tagged = retire ? inflight_q[bank] : count_up;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inflight_q[bank] <= {INFLIGHT_W{1'b0}};
        end else begin
          inflight_q[bank] <= take ? count_tagged : count_untagged;
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign active_bank_o         = active_q;
  assign shadow_locked_o       = locked;
  assign commit_state_o        = state_q;
  assign commit_outcome_o      = outcome_q;
  assign commit_event_o        = commit_event_q;
  assign computed_crc_o        = computed_crc_q;
  assign inflight_o            = {inflight_q[1], inflight_q[0]};
  assign check_decide_o        = decide;
  assign check_complete_o      = complete;

  assign inc_events_o          = lnk_evt_valid_i;
  assign inc_commits_o         = flip;
  assign inc_refused_pending_o = refuse_pending;
  assign inc_refused_busy_o    = refuse_busy;
  assign inc_refused_late_o    = refuse_late | decide_late;
  assign inc_refused_crc_o     = decide_crc;
  assign inc_refused_uncorr_o  = decide_uncorr;

endmodule
