// Link input unit that deskews and checks the input links and sends the rows of each event.
module amu_lnk (
    clk_i,
    rst_ni,
    lnk_data_i,
    lnk_ctrl_i,
    tmg_phase_i,
    tmg_bcid_i,
    tmg_run_i,
    tmg_resync_i,
    cnt_snapshot_i,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    lnk_evt_valid_o,
    lnk_evt_num_o,
    lnk_evt_bcid_o,
    lnk_evt_masked_o,
    lnk_evt_predicted_o,
    lnk_evt_restart_o,
    lnk_row_valid_o,
    lnk_row_first_o,
    lnk_row_last_o,
    lnk_row_eta_o,
    lnk_row_data_o,
    lnk_raw_data_o,
    lnk_raw_ctrl_o,
    lnk_err_valid_o,
    lnk_err_links_o,
    lnk_err_cut_o
);

  `include "amu_defs.vh"

  localparam integer WINDOW_W = 7;
  localparam integer SLOT_ID_W = 2;
  localparam integer SLOT_IDS = 4;
  localparam integer POS_W = $clog2(LNK_SKEW_MAX + 1);
  localparam integer GOOD_W = $clog2(LNK_RECOVER_FRAMES + 1);
  localparam integer DESKEW_ADDR_W = $clog2(LNK_DESKEW_DEPTH);
  localparam integer COUNTER_W = 16;
  localparam integer LINK_COUNTERS_W = 3 * COUNTER_W;

  // SCHEDULE
  // T is the latest allowed start-of-frame arrival. Window position p is
  // counted at the input register, which holds the word of pin cycle
  // T - LNK_SKEW_MAX + p. The deskewed word i leaves the buffer in cycle
  // T + BUFFER_LAG + i, so each row leaves the output register LNK_DLY
  // cycles after its latest allowed arrival.
  localparam integer BUFFER_LAG = LNK_DLY - 1;
  localparam integer RAW_POS_W = POS_W + 1;
  localparam [RAW_POS_W-1:0] RAW_POS_IDLE = {RAW_POS_W{1'b1}};
  localparam integer RECORD_POS = LNK_SKEW_MAX - 1 + LNK_DLY - LNK_REC_LEAD + 2;
  localparam integer COUNT_STAGES = 3;  // two popcount stages, then the number decision
  localparam integer VOTE_POS = RECORD_POS - COUNT_STAGES;
  localparam integer RECORD_POS_PREV = RECORD_POS - 1;  // number decision of the vote
  localparam integer FRAME_START_POS = LNK_SKEW_MAX - 2 + BUFFER_LAG;
  localparam integer READ_BASE = LNK_SKEW_MAX + BUFFER_LAG - 2;
  localparam integer DESKEW_LAST_ENTRY = LNK_DESKEW_DEPTH - 1;
  localparam integer RD_BASE_START = (LNK_DESKEW_DEPTH - READ_BASE) % LNK_DESKEW_DEPTH;
  localparam [DESKEW_ADDR_W-1:0] DESKEW_LAST = DESKEW_LAST_ENTRY[DESKEW_ADDR_W-1:0];
  localparam [DESKEW_ADDR_W-1:0] RD_BASE_RESET = RD_BASE_START[DESKEW_ADDR_W-1:0];
  localparam integer TRAILER_WORD = NUM_ROWS + 2;
  localparam integer END_WORD = NUM_ROWS + 1 + LNK_ERR_LAG;
  localparam integer FRM_POS_W = $clog2(END_WORD + 2);
  localparam [FRM_POS_W-1:0] FRM_POS_IDLE = {FRM_POS_W{1'b1}};
  localparam [FRM_POS_W-1:0] ROW_WORD0 = 2;  // word of row 0
  localparam [FRM_POS_W-1:0] TRAILER_POS = TRAILER_WORD[FRM_POS_W-1:0];
  localparam integer CUT_WORD_LAST = NUM_ROWS - 2;  // seen for a marker in the last row's cycle
  localparam [FRM_POS_W-1:0] CUT_POS_LAST = CUT_WORD_LAST[FRM_POS_W-1:0];
  localparam integer CUT_LEAD = 4;  // marker seen to the first cut word leaving the buffer
  localparam [FRM_POS_W-1:0] END_POS = END_WORD[FRM_POS_W-1:0];
  localparam [RAW_POS_W-1:0] WIN_LAST_POS = LNK_SKEW_MAX[RAW_POS_W-1:0];
  localparam [WINDOW_W-1:0] WIN_SPAN = LNK_SKEW_MAX[WINDOW_W-1:0];
  localparam integer LAST_SLOT_START = ORBIT_CROSSINGS - SLOT_CROSSINGS;
  localparam [BCID_W-1:0] LAST_SLOT_BCID = LAST_SLOT_START[BCID_W-1:0];
  localparam integer PHASE_LAST_VALUE = SLOT_CYCLES - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_VALUE[PHASE_W-1:0];
  localparam integer EVT_SPACING = NUM_ROWS + 14;  // record to record, for 14 empty cycles
  localparam integer EVT_AGE_LAST = EVT_SPACING - 2;  // age seen at the frame start
  localparam integer EVT_AGE_W = $clog2(EVT_AGE_LAST + 1);
  localparam [EVT_AGE_W-1:0] EVT_AGE_MAX = EVT_AGE_LAST[EVT_AGE_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire [NUM_LINKS*LINK_W-1:0] lnk_data_i;
  input wire [NUM_LINKS-1:0] lnk_ctrl_i;
  input wire [PHASE_W-1:0] tmg_phase_i;
  input wire [BCID_W-1:0] tmg_bcid_i;
  input wire tmg_run_i;
  input wire tmg_resync_i;
  input wire cnt_snapshot_i;
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  output wire cfgbus_rvalid_o;
  output wire [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  output wire lnk_evt_valid_o;
  output wire [EVT_NUM_W-1:0] lnk_evt_num_o;
  output wire [BCID_W-1:0] lnk_evt_bcid_o;
  output wire [NUM_LINKS-1:0] lnk_evt_masked_o;
  output wire lnk_evt_predicted_o;
  output wire lnk_evt_restart_o;
  output reg lnk_row_valid_o;
  output reg lnk_row_first_o;
  output reg lnk_row_last_o;
  output reg [ETA_W-1:0] lnk_row_eta_o;
  output wire [ROW_RAW_W-1:0] lnk_row_data_o;
  output wire [ROW_RAW_W-1:0] lnk_raw_data_o;
  output wire [NUM_LINKS-1:0] lnk_raw_ctrl_o;
  output reg lnk_err_valid_o;
  output wire [NUM_LINKS-1:0] lnk_err_links_o;
  output reg lnk_err_cut_o;

  // WINDOW PHASE
  // The window opens LNK_SKEW_MAX cycles before the phase WINDOW and then
  // lies partly in the previous slot when WINDOW is below LNK_SKEW_MAX.
  wire [WINDOW_W-1:0] window;
  reg [PHASE_W-1:0] win_open_phase_q;
  reg win_in_slot_q;  // the whole window lies in the slot of its frame
  reg [RAW_POS_W-1:0] win_late_pos_q;  // position at a late opening

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_open_phase_q <= {PHASE_W{1'b0}};
      win_in_slot_q    <= 1'b1;
      win_late_pos_q   <= {RAW_POS_W{1'b0}};
    end else begin
      win_in_slot_q  <= window >= WIN_SPAN;
      win_late_pos_q <= WIN_LAST_POS - window[RAW_POS_W-1:0] - 1'b1;
      if (window >= WIN_SPAN) begin
        win_open_phase_q <= window - WIN_SPAN;
      end else begin
        win_open_phase_q <= window + SLOT_CYCLES[WINDOW_W-1:0] - WIN_SPAN;
      end
    end
  end

  // SLOT OF EACH WINDOW
  // Every window belongs to one slot, and a slot takes at most one window,
  // so a WINDOW write in mid-slot cannot open a second frame for the slot.
  // A window opens only after the record cycle of the window before it,
  // because both share one window position. After a WINDOW write that moves
  // the next window ahead of that cycle, its slot has no window.
  // The run state at each slot start is kept so that an event starts only
  // when run was high at the start of its own slot. A resync clears it for
  // every slot, because the tag cycle of a slot that began before the
  // resync may come after the marker that raises run again. A slot start in
  // the resync cycle still takes tmg_run_i, which amu_cfg drops in that cycle.
  // A marker that moves the phase starts its slot two IDs on and clears the
  // run state of the ID skipped, because a window opened on the old phase
  // may already hold that ID and must not start an event.
  // The IDs wrap every four slots, so a window is forgotten once its slot
  // has gone. Otherwise slots left without a window, by markers or a WINDOW
  // write, could bring the ID round to that of an old window.
  reg [RAW_POS_W-1:0] raw_pos_q;  // window position, from the sequencers below
  reg [SLOT_ID_W-1:0] slot_id_q;
  reg [SLOT_ID_W-1:0] win_slot_q;
  reg win_slot_valid_q;
  reg [SLOT_IDS-1:0] slot_run_q;
  reg [SLOT_IDS-1:0] slot_number_only_q;  // takes the vote and a number, starts no event
  reg [PHASE_W-1:0] phase_prev_q;
  reg ran_q;  // events have run since reset
  wire slot_start = tmg_phase_i == {PHASE_W{1'b0}};
  wire phase_jump = slot_start & (phase_prev_q != PHASE_LAST);
  wire [SLOT_ID_W-1:0] slot_id_skipped = slot_id_q + 1'b1;
  wire [SLOT_ID_W-1:0] slot_id_next = phase_jump ? slot_id_q + 2'd2 : slot_id_skipped;
  wire [SLOT_ID_W-1:0] slot_id_now = slot_start ? slot_id_next : slot_id_q;
  wire [SLOT_ID_W-1:0] win_target = win_in_slot_q ? slot_id_now : slot_id_now + 1'b1;
  wire win_phase_hit = tmg_phase_i == win_open_phase_q;
  wire win_record_due = (raw_pos_q <= RECORD_POS[RAW_POS_W-1:0]) & ~phase_jump;
  wire win_open_slot = win_phase_hit & ~(win_slot_valid_q & (win_target == win_slot_q))
      & ~win_record_due;

  // With WINDOW below LNK_SKEW_MAX the window of slot 0 would open before a
  // marker that moves the phase, so it opens late, at the marker, and takes
  // the words from the marker's own cycle on.
  wire win_late = phase_jump & ~win_in_slot_q;
  wire win_open_pin = win_open_slot | win_late;
  wire [RAW_POS_W-1:0] win_late_pos = win_late_pos_q;
  wire [SLOT_ID_W-1:0] win_open_target = win_late ? slot_id_now : win_target;

  // Slot 0 after a marker that moves the phase takes a number and starts no
  // event, so that the rows of an event cut by the marker keep their gap to
  // the next event. The first marker after the sweep is exempt.
  wire slot0_number_only = phase_jump & tmg_run_i & ran_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_id_q          <= {SLOT_ID_W{1'b0}};
      win_slot_q         <= {SLOT_ID_W{1'b0}};
      win_slot_valid_q   <= 1'b0;
      slot_run_q         <= {SLOT_IDS{1'b0}};
      slot_number_only_q <= {SLOT_IDS{1'b0}};
      phase_prev_q       <= PHASE_LAST;
      ran_q              <= 1'b0;
    end else begin
      slot_id_q    <= slot_id_now;
      phase_prev_q <= tmg_phase_i;
      if (tmg_run_i) begin
        ran_q <= 1'b1;
      end
      if (tmg_resync_i) begin
        slot_run_q <= {SLOT_IDS{1'b0}};
      end
      if (phase_jump) begin
        slot_run_q[slot_id_skipped] <= 1'b0;
      end
      if (slot_start) begin
        slot_run_q[slot_id_now]         <= tmg_run_i;
        slot_number_only_q[slot_id_now] <= slot0_number_only;
      end
      if (win_open_pin) begin
        win_slot_q       <= win_open_target;
        win_slot_valid_q <= 1'b1;
      end else if (slot_start & (win_slot_q != slot_id_now)) begin
        win_slot_valid_q <= 1'b0;
      end
    end
  end

  wire slot_run = slot_run_q[win_slot_q];
  wire slot_number_only = slot_number_only_q[win_slot_q];

  // EXPECTED CROSSING ID
  wire bcid_wraps = tmg_bcid_i >= LAST_SLOT_BCID;
  wire [BCID_W-1:0] next_bcid = bcid_wraps ? tmg_bcid_i + SLOT_CROSSINGS[BCID_W-1:0]
      - ORBIT_CROSSINGS[BCID_W-1:0] : tmg_bcid_i + SLOT_CROSSINGS[BCID_W-1:0];
  reg [BCID_W-1:0] exp_bcid_q;

  // A window opened in the previous slot takes the crossing ID again when
  // its slot starts, because a marker that keeps the phase still resets the
  // ID. The late window and this one scan with the new ID at once. Whether
  // the window opened early is kept from its opening, since WINDOW may have
  // been written since.
  reg win_early_q;
  wire win_rebase = slot_start & win_early_q & ~win_late & win_slot_valid_q
      & (win_slot_q == slot_id_now) & (raw_pos_q <= WIN_LAST_POS);
  wire exp_bcid_take = win_late | win_rebase;
  wire [BCID_W-1:0] exp_bcid_now = exp_bcid_take ? tmg_bcid_i : exp_bcid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_bcid_q <= {BCID_W{1'b0}};
    end else if (exp_bcid_take) begin
      exp_bcid_q <= tmg_bcid_i;
    end else if (win_open_pin) begin
      exp_bcid_q <= win_in_slot_q ? tmg_bcid_i : next_bcid;
    end
  end

  // EARLY PART OF THE WINDOW
  // A window opened in the previous slot is early until its slot starts.
  // The slot start settles its words, with ID 0 when a marker in phase reset
  // the crossing ID. A marker that moves the phase closes the window instead,
  // and a window whose first position is the slot start has no early part.
  // Until the first marker after the sweep the early words are only held,
  // because that marker may start the slot, and its window opens at the
  // marker. The slot start at that marker drops them.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_early_q <= 1'b0;
    end else if (win_open_pin) begin
      win_early_q <= ~win_late & ~win_in_slot_q;
    end else if (slot_start) begin
      win_early_q <= 1'b0;
    end
  end

  // SEQUENCERS
  // The frame strobes are decoded from the next frame position and
  // registered, because each one fans out to every link. The frame
  // position drives the checks and the rows of an event. After a cut the
  // rows and the error record of the cut event follow the tail position,
  // and the frame position is free for the next window.
  reg [FRM_POS_W-1:0] frm_pos_q;
  reg [FRM_POS_W-1:0] tail_pos_q;
  reg tail_live_q;  // the tail carries the rows of a started event
  reg tail_flag_q;  // and that event is flagged as cut
  reg [DESKEW_ADDR_W-1:0] wptr_q;
  reg [DESKEW_ADDR_W-1:0] rd_base_q;
  reg frm_word0_q;
  reg frm_crc_q;
  reg frm_row_q;
  reg frm_check_q;
  reg frm_trailer_q;
  reg frm_end_q;
  reg [FRM_POS_W-1:0] frm_pos_next;
  reg [CUT_LEAD-1:0] cut_pipe_q;
  reg cut_tail_q;  // the pending cut takes the tail
  reg cut_live_q;
  reg cut_flag_q;
  reg cut_record_q;  // the closing cut frame gives the error links
  reg win_framed_q;  // the open window started its frame
  reg evt_live_q;
  reg evt_resync_q;  // a resync came after the record, so the event is dropped

  // WINDOWS AT A MARKER THAT MOVES THE PHASE
  // A window whose record has not left yet is closed, and its frame is not
  // started or is stopped. A window finding the frame position still busy
  // with a started event that was not cut starts no frame and no event, and
  // closing it leaves that event's frame alone.
  wire win_kill = phase_jump & (raw_pos_q <= RECORD_POS[RAW_POS_W-1:0]);
  wire frame_kill = win_kill & win_framed_q;
  wire cut_handover = cut_pipe_q[CUT_LEAD-2];  // the cut event's checks end after this cycle
  wire cut_close = cut_pipe_q[CUT_LEAD-1];  // first cycle of the tail
  wire frame_busy = evt_live_q & (frm_pos_q < END_POS) & ~(|cut_pipe_q[CUT_LEAD-2:0]);
  wire frame_start = (raw_pos_q == FRAME_START_POS[RAW_POS_W-1:0]) & ~frame_busy & ~win_kill;

  // EVENT SPACING
  // Rows of two events need 14 empty cycles between them, so their records
  // must be EVT_SPACING cycles apart. Only a WINDOW write that moves a
  // window ahead brings them closer. Such a window takes its number only.
  reg [EVT_AGE_W-1:0] evt_age_q;  // cycles since the latest link record
  reg win_short_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_age_q   <= EVT_AGE_MAX;
      win_short_q <= 1'b0;
    end else begin
      if (lnk_evt_valid_o) begin
        evt_age_q <= {{(EVT_AGE_W - 1) {1'b0}}, 1'b1};
      end else if (evt_age_q != EVT_AGE_MAX) begin
        evt_age_q <= evt_age_q + 1'b1;
      end
      if (win_open_pin) begin
        win_short_q <= 1'b0;
      end else if (frame_start) begin
        win_short_q <= evt_age_q != EVT_AGE_MAX;
      end
    end
  end

  always @(*) begin
    if (frame_kill) begin
      frm_pos_next = FRM_POS_IDLE;
    end else if (frame_start) begin
      frm_pos_next = {FRM_POS_W{1'b0}};
    end else if (cut_handover || frm_pos_q == FRM_POS_IDLE) begin
      frm_pos_next = FRM_POS_IDLE;
    end else begin
      frm_pos_next = frm_pos_q + 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_pos_q     <= RAW_POS_IDLE;
      frm_pos_q     <= FRM_POS_IDLE;
      tail_pos_q    <= FRM_POS_IDLE;
      wptr_q        <= {DESKEW_ADDR_W{1'b0}};
      rd_base_q     <= RD_BASE_RESET;
      frm_word0_q   <= 1'b0;
      frm_crc_q     <= 1'b0;
      frm_row_q     <= 1'b0;
      frm_check_q   <= 1'b0;
      frm_trailer_q <= 1'b0;
      frm_end_q     <= 1'b0;
      win_framed_q  <= 1'b0;
    end else begin
      if (win_late) begin
        raw_pos_q <= win_late_pos + 1'b1;
      end else if (win_open_pin) begin
        raw_pos_q <= {RAW_POS_W{1'b0}};
      end else if (win_kill) begin
        raw_pos_q <= RAW_POS_IDLE;
      end else if (raw_pos_q != RAW_POS_IDLE) begin
        raw_pos_q <= raw_pos_q + 1'b1;
      end
      if (cut_handover & cut_tail_q) begin
        tail_pos_q <= frm_pos_q + 1'b1;
      end else if (tail_pos_q == END_POS) begin
        tail_pos_q <= FRM_POS_IDLE;
      end else if (tail_pos_q != FRM_POS_IDLE) begin
        tail_pos_q <= tail_pos_q + 1'b1;
      end
      if (win_open_pin) begin
        win_framed_q <= 1'b0;
      end else if (frame_start) begin
        win_framed_q <= 1'b1;
      end
      frm_pos_q     <= frm_pos_next;
      wptr_q        <= (wptr_q == DESKEW_LAST) ? {DESKEW_ADDR_W{1'b0}} : wptr_q + 1'b1;
      rd_base_q     <= (rd_base_q == DESKEW_LAST) ? {DESKEW_ADDR_W{1'b0}} : rd_base_q + 1'b1;
      frm_word0_q   <= frm_pos_next == {FRM_POS_W{1'b0}};
      frm_crc_q     <= frm_pos_next < TRAILER_POS;
      frm_row_q     <= (frm_pos_next >= ROW_WORD0) & (frm_pos_next < TRAILER_POS);
      frm_check_q   <= (frm_pos_next >= ROW_WORD0) & (frm_pos_next <= TRAILER_POS);
      frm_trailer_q <= frm_pos_next == TRAILER_POS;
      frm_end_q     <= frm_pos_next == END_POS;
    end
  end

  // At a late opening the input register holds the word of the position
  // before the one loaded into raw_pos_q.
  wire [RAW_POS_W-1:0] scan_pos = win_late ? win_late_pos : raw_pos_q;
  wire win_open = scan_pos <= WIN_LAST_POS;
  wire win_first = (raw_pos_q == {RAW_POS_W{1'b0}}) | win_late;
  wire win_early = win_early_q & win_open & ~slot_start;
  wire early_take = win_early_q & slot_start & ~phase_jump & ~win_first;
  wire win_restart = win_rebase & ran_q & (tmg_bcid_i != exp_bcid_q);
  wire early_hold = ~ran_q;
  wire early_drop = early_take & tmg_run_i & ~ran_q;
  wire vote_start = raw_pos_q == VOTE_POS[RAW_POS_W-1:0];
  wire record_cycle = raw_pos_q == RECORD_POS[RAW_POS_W-1:0];
  wire tail_row = (tail_pos_q >= ROW_WORD0) & (tail_pos_q < TRAILER_POS);
  wire tail_end = tail_live_q & (tail_pos_q == END_POS);
  wire frm_row_live = frm_row_q & evt_live_q;
  wire tail_row_live = tail_row & tail_live_q;
  wire row_live = frm_row_live | tail_row_live;

  // CUT
  // A frame whose record cycle is at or before the marker and whose trailer
  // is due after it is cut, whether or not it carries an event and also with
  // a resync in the marker's cycle. Words due after the marker leave the
  // buffer from CUT_LEAD cycles after the marker is seen, when the frame's
  // checks close and the tail takes over its rows. An event dropped by a
  // resync, earlier or with the marker, is cut without the flag.
  // A later marker leaves a cut in progress alone. While the tail carries
  // the rows of an earlier cut, a new cut closes only the checks of its own
  // frame and keeps the tail and the error links. That frame is slot 0 of
  // the earlier marker, which holds no event.
  wire cut_start = phase_jump & ~(|cut_pipe_q[CUT_LEAD-2:0]) & (frm_pos_q >= ROW_WORD0)
      & (frm_pos_q <= CUT_POS_LAST);
  wire tail_busy = tail_live_q & (tail_pos_q != FRM_POS_IDLE);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_pipe_q   <= {CUT_LEAD{1'b0}};
      cut_tail_q   <= 1'b0;
      cut_live_q   <= 1'b0;
      cut_flag_q   <= 1'b0;
      cut_record_q <= 1'b0;
      tail_live_q  <= 1'b0;
      tail_flag_q  <= 1'b0;
    end else begin
      cut_pipe_q   <= {cut_pipe_q[CUT_LEAD-2:0], cut_start};
      cut_record_q <= cut_handover & cut_tail_q;
      if (cut_start) begin
        cut_tail_q <= ~tail_busy;
        cut_live_q <= evt_live_q;
        cut_flag_q <= evt_live_q & ~evt_resync_q & ~tmg_resync_i;
      end
      if (cut_handover & cut_tail_q) begin
        tail_live_q <= cut_live_q;
        tail_flag_q <= cut_flag_q;
      end
    end
  end

  // EVENT STARTED
  // Rows and the error record follow only a link record that left, from a
  // window that started its frame.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_live_q   <= 1'b0;
      evt_resync_q <= 1'b0;
    end else if (record_cycle & win_framed_q) begin
      evt_live_q   <= lnk_evt_valid_o;
      evt_resync_q <= 1'b0;
    end else if (tmg_resync_i) begin
      evt_resync_q <= 1'b1;
    end
  end

  // LINKS
  wire [NUM_LINKS-1:0] voter;
  wire [NUM_LINKS*LINK_W-1:0] vote_word;
  wire [NUM_LINKS*LINK_W-1:0] word1;
  wire [NUM_LINKS-1:0] loss;
  wire [NUM_LINKS-1:0] link_locked;
  wire [NUM_LINKS-1:0] link_masked;
  wire [NUM_LINKS*GOOD_W-1:0] link_good;
  wire [NUM_LINKS*POS_W-1:0] link_skew;
  wire [NUM_LINKS-1:0] mismatch;
  wire [NUM_LINKS*LINK_COUNTERS_W-1:0] counters;
  wire [NUM_LINKS*LINK_COUNTERS_W-1:0] snapshots;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LINKS; lane = lane + 1) begin : g_link
      amu_lnk_rx u_rx (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .lnk_data_i    (lnk_data_i[lane*LINK_W+:LINK_W]),
          .lnk_ctrl_i    (lnk_ctrl_i[lane]),
          .win_open_i    (win_open),
          .win_first_i   (win_first),
          .win_pos_i     (scan_pos[POS_W-1:0]),
          .win_early_i   (win_early),
          .early_take_i  (early_take),
          .win_restart_i (win_restart),
          .early_hold_i  (early_hold),
          .early_drop_i  (early_drop),
          .exp_bcid_i    (exp_bcid_now),
          .wptr_i        (wptr_q),
          .rd_base_i     (rd_base_q),
          .frm_word0_i   (frm_word0_q),
          .frm_crc_i     (frm_crc_q),
          .frm_check_i   (frm_check_q),
          .frm_trailer_i (frm_trailer_q),
          .frm_end_i     (frm_end_q),
          .cut_close_i   (cut_close),
          .cut_record_i  (cut_record_q),
          .row_cut_i     (tail_row),
          .row_en_i      (row_live),
          .evt_emit_i    (lnk_evt_valid_o),
          .evt_live_i    (evt_live_q),
          .evt_masked_i  (lnk_evt_masked_o[lane]),
          .evt_mismatch_i(mismatch[lane]),
          .cnt_snapshot_i(cnt_snapshot_i),
          .voter_o       (voter[lane]),
          .vote_word_o   (vote_word[lane*LINK_W+:LINK_W]),
          .word1_o       (word1[lane*LINK_W+:LINK_W]),
          .loss_o        (loss[lane]),
          .locked_o      (link_locked[lane]),
          .masked_o      (link_masked[lane]),
          .good_o        (link_good[lane*GOOD_W+:GOOD_W]),
          .skew_o        (link_skew[lane*POS_W+:POS_W]),
          .row_word_o    (lnk_row_data_o[lane*LINK_W+:LINK_W]),
          .raw_word_o    (lnk_raw_data_o[lane*LINK_W+:LINK_W]),
          .raw_ctrl_o    (lnk_raw_ctrl_o[lane]),
          .err_o         (lnk_err_links_o[lane]),
          .counters_o    (counters[lane*LINK_COUNTERS_W+:LINK_COUNTERS_W]),
          .snapshots_o   (snapshots[lane*LINK_COUNTERS_W+:LINK_COUNTERS_W])
      );
    end
  endgenerate

  // RECORD STAGES OF THE OPEN WINDOW
  // The vote takes three cycles in u_count. A window that a newer one cuts
  // short, as after a marker that moves the phase, may still have its vote in
  // those stages while the newer window votes two cycles behind it, so only
  // the open window's own record positions let a record leave.
  wire record_stage = (raw_pos_q == RECORD_POS_PREV[RAW_POS_W-1:0]) | record_cycle;

  // EVENT COUNT AND LINK RECORD
  wire count_loaded;
  wire [EVT_NUM_W-1:0] last_event;
  wire [NUM_LINKS-1:0] last_masked;

  // A window takes a number while events run. It starts an event only when
  // its frame has started and keeps the spacing to the event before.
  wire record_run = tmg_run_i & slot_run & record_stage & ~win_kill;
  wire record_number_only = slot_number_only | ~win_framed_q | win_short_q;

  amu_lnk_count u_count (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vote_start_i   (vote_start),
      .voter_i        (voter),
      .vote_word_i    (vote_word),
      .word1_i        (word1),
      .loss_i         (loss),
      .masked_i       (link_masked),
      .exp_bcid_i     (exp_bcid_q),
      .tmg_run_i      (record_run),
      .tmg_resync_i   (tmg_resync_i),
      .number_only_i  (record_number_only),
      .evt_valid_o    (lnk_evt_valid_o),
      .evt_num_o      (lnk_evt_num_o),
      .evt_bcid_o     (lnk_evt_bcid_o),
      .evt_masked_o   (lnk_evt_masked_o),
      .evt_predicted_o(lnk_evt_predicted_o),
      .evt_restart_o  (lnk_evt_restart_o),
      .mismatch_o     (mismatch),
      .loaded_o       (count_loaded),
      .last_event_o   (last_event),
      .last_masked_o  (last_masked)
  );

  // ROW SIDEBAND AND ERROR RECORD
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lnk_row_valid_o <= 1'b0;
      lnk_row_first_o <= 1'b0;
      lnk_row_last_o  <= 1'b0;
      lnk_row_eta_o   <= {ETA_W{1'b0}};
      lnk_err_valid_o <= 1'b0;
      lnk_err_cut_o   <= 1'b0;
    end else begin
      lnk_row_valid_o <= row_live;
      lnk_row_first_o <= frm_row_q & evt_live_q & (frm_pos_q == ROW_WORD0);
      lnk_row_last_o  <= (frm_row_q & evt_live_q & (frm_pos_q == TRAILER_POS - 1'b1))
          | (tail_live_q & (tail_pos_q == TRAILER_POS - 1'b1));
      if (frm_row_live) begin
        lnk_row_eta_o <= (frm_pos_q == ROW_WORD0) ? {ETA_W{1'b0}} : lnk_row_eta_o + 1'b1;
      end else if (tail_row_live) begin
        lnk_row_eta_o <= lnk_row_eta_o + 1'b1;
      end else begin
        lnk_row_eta_o <= {ETA_W{1'b0}};
      end
      lnk_err_valid_o <= (frm_end_q & evt_live_q) | tail_end;
      lnk_err_cut_o   <= tail_end & tail_flag_q;
    end
  end

  // REGISTERS
  amu_lnk_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfgbus_valid_i (cfgbus_valid_i),
      .cfgbus_ready_o (cfgbus_ready_o),
      .cfgbus_write_i (cfgbus_write_i),
      .cfgbus_addr_i  (cfgbus_addr_i),
      .cfgbus_wdata_i (cfgbus_wdata_i),
      .cfgbus_rvalid_o(cfgbus_rvalid_o),
      .cfgbus_rdata_o (cfgbus_rdata_o),
      .window_o       (window),
      .locked_i       (link_locked),
      .masked_i       (link_masked),
      .good_i         (link_good),
      .skew_i         (link_skew),
      .last_masked_i  (last_masked),
      .loaded_i       (count_loaded),
      .last_event_i   (last_event),
      .counters_i     (counters),
      .snapshots_i    (snapshots)
  );

endmodule
