// Formal harness of amu_cfg_commit against a model of the commit rules

module amu_cfg_commit_formal #(
    parameter [31:0] NUMBER_BASE = 32'hFFFF_FFF0
) (
    input wire                   clk_i,
    // host side, one accepted write at a time
    input wire                   accept,
    input wire                   accept_commit,
    input wire [            4:0] accept_offset,  // write data above the number base
    input wire                   banked_pending,
    // link records
    input wire                   evt_valid,
    input wire [            3:0] evt_offset,  // event number above the number base
    input wire                   evt_predicted,
    input wire [           11:0] evt_bcid,
    input wire [           35:0] evt_masked,
    input wire                   evt_restart,
    input wire                   resync,
    input wire                   retire,
    input wire [           29:0] config_id,
    // commit check reader
    input wire [           31:0] scalar_data,
    input wire                   bus_load,
    input wire                   bus_rvalid,
    input wire                   bus_rerr,
    input wire [           31:0] bus_rdata,
    input wire [           31:0] bank_crc
);

  `include "amu_defs.vh"

  localparam integer HOLD_MAX = 4;  // tagged records queued at the framer
  localparam integer TIMER_W = $clog2(CFG_CHECK_CYCLES + 1);
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CHECKING = 2'd1;
  localparam [1:0] ST_ARMED = 2'd2;
  localparam [3:0] OUT_NONE = 4'd0;
  localparam [3:0] OUT_CHECKING = 4'd1;
  localparam [3:0] OUT_ARMED = 4'd2;
  localparam [3:0] OUT_SWITCHED = 4'd3;
  localparam [3:0] OUT_WRITE_PENDING = 4'd4;
  localparam [3:0] OUT_BUSY = 4'd5;
  localparam [3:0] OUT_TOO_LATE = 4'd6;
  localparam [3:0] OUT_CRC_MISMATCH = 4'd7;
  localparam [3:0] OUT_UNCORRECTABLE = 4'd8;

  // RESET
  reg  started_q = 1'b0;
  wire rst_n = started_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // NUMBER WINDOW
  // Event numbers and commit numbers lie in a window of 32 above a fixed
  // base, so serial order is plain order of the offsets. The default base
  // puts the window across the 2^32 wrap.
  wire [EVT_NUM_W-1:0] number_base = NUMBER_BASE;

  // HOST WRITE TIMING
  // Decode follows acceptance by one cycle and a commit starts one cycle
  // later. The next write can be accepted four cycles after the previous one.
  reg  [          2:0] accept_gap_q = 3'd4;
  reg                  decode_q = 1'b0;
  reg                  start_q = 1'b0;
  reg  [EVT_NUM_W-1:0] data_q = NUMBER_BASE;
  reg                  commit_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      accept_gap_q <= 3'd4;
      decode_q     <= 1'b0;
      start_q      <= 1'b0;
    end else begin
      accept_gap_q <= accept ? 3'd1 : (accept_gap_q == 3'd4 ? 3'd4 : accept_gap_q + 1'b1);
      decode_q     <= accept;
      start_q      <= decode_q & commit_q;
    end
    if (accept) begin
      data_q   <= number_base + accept_offset;
      commit_q <= accept_commit;
    end
  end

  // DESIGN
  wire                 tag_valid;
  wire [EVT_NUM_W-1:0] tag_num;
  wire                 tag_predicted;
  wire                 tag_bank;
  wire                 active_bank;
  wire                 shadow_locked;
  wire [          1:0] commit_state;
  wire [          3:0] commit_outcome;
  wire [EVT_NUM_W-1:0] commit_event;
  wire [          7:0] inflight;
  wire                 commit_pulse;
  wire                 retire_bank;

  amu_cfg_commit u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .wr_decode_i          (decode_q),
      .wr_data_i            (data_q),
      .commit_start_i       (start_q),
      .banked_pending_i     (banked_pending),
      .bank_crc_i           (bank_crc),
      .resync_i             (resync),
      .lnk_evt_valid_i      (evt_valid),
      .lnk_evt_num_i        (number_base + evt_offset),
      .lnk_evt_bcid_i       (evt_bcid),
      .lnk_evt_masked_i     (evt_masked),
      .lnk_evt_predicted_i  (evt_predicted),
      .lnk_evt_restart_i    (evt_restart),
      .cfg_config_id_i      (config_id),
      .cfg_evt_valid_o      (tag_valid),
      .cfg_evt_num_o        (tag_num),
      .cfg_evt_bcid_o       (),
      .cfg_evt_masked_o     (),
      .cfg_evt_predicted_o  (tag_predicted),
      .cfg_evt_restart_o    (),
      .cfg_evt_bank_o       (tag_bank),
      .cfg_evt_cfgid_o      (),
      .ofm_retire_valid_i   (retire),
      .ofm_retire_bank_i    (retire_bank),
      .chk_scalar_index_o   (),
      .chk_scalar_data_i    (scalar_data),
      .chk_start_o          (),
      .chk_valid_o          (),
      .chk_unit_o           (),
      .chk_bank_o           (),
      .chk_addr_o           (),
      .chk_load_i           (bus_load),
      .chk_rvalid_i         (bus_rvalid),
      .chk_rerr_i           (bus_rerr),
      .chk_rdata_i          (bus_rdata),
      .active_bank_o        (active_bank),
      .shadow_locked_o      (shadow_locked),
      .commit_state_o       (commit_state),
      .commit_outcome_o     (commit_outcome),
      .commit_event_o       (commit_event),
      .computed_crc_o       (),
      .inflight_o           (inflight),
      .check_decide_o       (),
      .check_complete_o     (),
      .cfg_commit_pulse_o   (commit_pulse),
      .inc_events_o         (),
      .inc_commits_o        (),
      .inc_refused_pending_o(),
      .inc_refused_busy_o   (),
      .inc_refused_late_o   (),
      .inc_refused_crc_o    (),
      .inc_refused_uncorr_o ()
  );

  // MODEL STATE
  reg [          1:0] state_q = ST_IDLE;
  reg [          3:0] outcome_q = OUT_NONE;
  reg                 uncorr_q = 1'b0;  // the running check read an uncorrectable word
  reg                 active_q = 1'b0;
  reg [          4:0] event_q = 5'd0;  // E of the running commit, as an offset
  reg [EVT_NUM_W-1:0] event_full_q = {EVT_NUM_W{1'b0}};
  reg [  TIMER_W-1:0] timer_q = {TIMER_W{1'b0}};  // cycles since acceptance
  reg                 recent_valid_q = 1'b0;  // an entered event since reset or resync
  reg [          3:0] recent_q = 4'd0;  // offset of the most recent one
  reg                 late_q = 1'b0;  // entered event of E or later since acceptance
  reg [          4:0] late_event_q = 5'd0;  // E of the accepted commit, as an offset
  reg [          2:0] count_q   [0:1];
  reg [HOLD_MAX-1:0] hold_bank_q;  // banks of queued events, oldest in bit 0
  reg [          2:0] hold_count_q = 3'd0;

  initial begin
    count_q[0] = 3'd0;
    count_q[1] = 3'd0;
  end

  // Acceptance snapshot, applied two cycles later
  reg       pend_q = 1'b0;
  reg [1:0] pend_code_q;  // 0 start, 1 write pending, 2 busy, 3 too late
  reg [4:0] pend_event_q;
  reg [EVT_NUM_W-1:0] pend_event_full_q;
  reg [1:0] pend_age_q;

  // TAG DECISION
  wire        entered = evt_valid & ~evt_predicted;
  wire        recent_valid_now = ~resync & (entered | recent_valid_q);
  wire [ 3:0] recent_now = entered ? evt_offset : recent_q;
  wire        reaches = {1'b0, evt_offset} >= event_q;
  wire        reaches_late = {1'b0, evt_offset} >= late_event_q;
  wire        flip = state_q == ST_ARMED && entered && reaches;
  wire        bank_now = active_q ^ flip;

  // Acceptance refusals from the cycle of acceptance. TOO_LATE looks at the
  // most recent entered event only, which can be lower than an older one.
  wire accept_busy = state_q != ST_IDLE || count_q[~active_q] != 3'd0;
  wire accept_late = recent_valid_now && {1'b0, recent_now} >= accept_offset;
  wire [1:0] accept_code = banked_pending ? 2'd1 : (accept_busy ? 2'd2 : (accept_late ? 2'd3 : 2'd0));

  // Check end
  wire decide = state_q == ST_CHECKING && timer_q == CFG_CHECK_CYCLES[TIMER_W-1:0];
  // The CRC verdict is read from the design, and the sby script cuts it
  // free, so every verdict is explored but the CRC value is not proved.
  wire crc_good = ~u_dut.crc_bad;
  wire decide_late = ~resync & (late_q | (entered & reaches_late));
  wire decide_uncorr = uncorr_q || (bus_rvalid && bus_rerr);
  wire decide_armed = !decide_uncorr && crc_good && !decide_late;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      outcome_q      <= OUT_NONE;
      active_q       <= 1'b0;
      recent_valid_q <= 1'b0;
      late_q         <= 1'b0;
      timer_q        <= {TIMER_W{1'b0}};
      pend_q         <= 1'b0;
      event_full_q   <= {EVT_NUM_W{1'b0}};
      uncorr_q       <= 1'b0;
    end else begin
      recent_valid_q <= recent_valid_now;
      recent_q       <= recent_now;
      active_q       <= bank_now;

      // Entered events that make a started check too late
      if (accept && accept_commit && accept_code == 2'd0) begin
        late_q       <= 1'b0;
        late_event_q <= accept_offset;
      end else if (resync) begin
        late_q <= 1'b0;
      end else if (entered && reaches_late) begin
        late_q <= 1'b1;
      end

      if (accept && accept_commit) begin
        pend_q            <= 1'b1;
        pend_code_q       <= accept_code;
        pend_event_q      <= accept_offset;
        pend_event_full_q <= number_base + accept_offset;
        pend_age_q        <= 2'd1;
      end else if (pend_q) begin
        pend_age_q <= pend_age_q + 1'b1;
        if (pend_age_q == 2'd2) pend_q <= 1'b0;
      end

      if (state_q == ST_CHECKING) timer_q <= timer_q + 1'b1;
      if (state_q == ST_CHECKING && bus_rvalid && bus_rerr) uncorr_q <= 1'b1;

      // A decision or switch of the running commit wins the outcome field
      if (pend_q && pend_age_q == 2'd2 && pend_code_q == 2'd0) begin
        state_q      <= ST_CHECKING;
        outcome_q    <= OUT_CHECKING;
        uncorr_q     <= 1'b0;
        event_q      <= pend_event_q;
        event_full_q <= pend_event_full_q;
        timer_q      <= 3;
      end else if (decide) begin
        state_q   <= decide_armed ? ST_ARMED : ST_IDLE;
        outcome_q <= decide_uncorr ? OUT_UNCORRECTABLE
            : (!crc_good ? OUT_CRC_MISMATCH : (decide_late ? OUT_TOO_LATE : OUT_ARMED));
      end else if (flip) begin
        state_q   <= ST_IDLE;
        outcome_q <= OUT_SWITCHED;
      end else if (pend_q && pend_age_q == 2'd2) begin
        outcome_q <= pend_code_q == 2'd1 ? OUT_WRITE_PENDING
            : (pend_code_q == 2'd2 ? OUT_BUSY : OUT_TOO_LATE);
      end
    end
  end

  // EVENTS IN FLIGHT
  wire retire_bank_model = hold_bank_q[0];
  assign retire_bank = retire_bank_model;
  integer bank;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      count_q[0]   <= 3'd0;
      count_q[1]   <= 3'd0;
      hold_count_q <= 3'd0;
    end else begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        count_q[bank] <= count_q[bank] + (evt_valid && bank_now == bank[0])
            - (retire && retire_bank_model == bank[0]);
      end
      hold_count_q <= hold_count_q + evt_valid - retire;
      if (retire) begin
        hold_bank_q <= hold_bank_q >> 1;
        if (evt_valid) hold_bank_q[hold_count_q-1] <= bank_now;
      end else if (evt_valid) begin
        hold_bank_q[hold_count_q] <= bank_now;
      end
    end
  end

  // ENVIRONMENT
  always @* begin
    if (!rst_n) assume (!accept && !evt_valid && !retire && !resync);
    if (accept) assume (accept_gap_q == 3'd4);
    if (resync) assume (!evt_valid);
    if (retire) assume (hold_count_q != 3'd0);
    if (evt_valid) assume (hold_count_q != HOLD_MAX || retire);
  end

  // RECORD SHADOW
  reg       tagged_q = 1'b0;
  reg       tagged_bank_q;
  reg       tagged_flip_q;
  reg       active_prev_q = 1'b0;
  reg       flip_allowed_q = 1'b0;  // armed, and an entered record reached E
  reg       late_decision_q = 1'b0;  // check ended with an entered record at E or later

  always @(posedge clk_i) begin
    tagged_q        <= rst_n & evt_valid;
    tagged_bank_q   <= bank_now;
    tagged_flip_q   <= flip;
    active_prev_q   <= active_bank;
    flip_allowed_q  <= state_q == ST_ARMED && evt_valid && !evt_predicted && reaches;
    late_decision_q <= rst_n && decide && decide_late;
  end

  // PROPERTIES
  always @* begin
    if (rst_n) begin
      p_record_valid : assert (tag_valid == tagged_q);
      if (tagged_q) p_record_bank : assert (tag_bank == tagged_bank_q);
      p_active_bank : assert (active_bank == active_q);
      p_commit_pulse : assert (commit_pulse == (tagged_q && tagged_flip_q));
      p_commit_state : assert (commit_state == state_q);
      p_commit_outcome : assert (commit_outcome == outcome_q);
      p_commit_event : assert (commit_event == event_full_q);
      p_inflight : assert (inflight == {1'b0, count_q[1], 1'b0, count_q[0]});
      p_shadow_lock : assert (shadow_locked == (state_q != ST_IDLE || count_q[~active_q] != 3'd0));
      if (started_q && active_bank != active_prev_q) p_flip_at_armed_tag : assert (flip_allowed_q);
      if (late_decision_q) p_tie_too_late : assert (commit_state != ST_ARMED
          && commit_outcome != OUT_ARMED && active_bank == active_prev_q);
      if (retire) p_no_underflow : assert (inflight[retire_bank*4+:4] != 4'd0);
    end
  end

  // INDUCTION INVARIANTS
  // These tie the model to the design's own registers so that k-induction
  // closes across the whole check. They are proof aids, not rules.
  wire [EVT_NUM_W-1:0] data_window = data_q - number_base;
  wire [EVT_NUM_W-1:0] left_expected = CFG_CHECK_CYCLES - timer_q;
  integer entry_index;
  reg [2:0] hold_ones;

  always @* begin
    hold_ones = 3'd0;
    for (entry_index = 0; entry_index < HOLD_MAX; entry_index = entry_index + 1) begin
      if (entry_index < hold_count_q) hold_ones = hold_ones + hold_bank_q[entry_index];
    end
    if (rst_n) begin
      i_data_window : assert (data_window < 32);
      i_event_full : assert (event_full_q == number_base + event_q || state_q == ST_IDLE);
      i_pend_event : assert (!pend_q || pend_event_full_q == number_base + pend_event_q);
      i_pend_age : assert (!pend_q || (pend_age_q == accept_gap_q && pend_age_q != 2'd0
          && pend_age_q != 2'd3));
      i_decode : assert (decode_q == (accept_gap_q == 3'd1));
      i_start : assert (!start_q || (pend_q && pend_age_q == 2'd2));
      i_hold_count : assert (hold_count_q == count_q[0] + count_q[1] && hold_count_q <= HOLD_MAX);
      i_hold_banks : assert (hold_ones == count_q[1]);
      i_timer : assert (state_q != ST_CHECKING || (timer_q >= 3 && timer_q <= CFG_CHECK_CYCLES));
      i_check_left : assert (state_q != ST_CHECKING
          || u_dut.check_left_q == left_expected[TIMER_W-1:0]);
      i_tracker_valid : assert (u_dut.tracker_valid_q == recent_valid_q);
      i_tracker : assert (!recent_valid_q || u_dut.tracker_q == number_base + recent_q);
      i_late_event : assert (state_q == ST_IDLE || late_event_q == event_q);
      i_late : assert (state_q != ST_CHECKING || timer_q < 3 || u_dut.late_q == late_q);
      i_uncorr : assert (state_q != ST_CHECKING || u_dut.uncorr_q == uncorr_q);
    end
  end

endmodule
