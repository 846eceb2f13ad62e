// One input link with its deskew buffer, lock state, frame checks and counters.
module amu_lnk_rx (
    clk_i,
    rst_ni,
    lnk_data_i,
    lnk_ctrl_i,
    win_open_i,
    win_first_i,
    win_pos_i,
    win_early_i,
    early_take_i,
    win_restart_i,
    early_hold_i,
    early_drop_i,
    exp_bcid_i,
    wptr_i,
    rd_base_i,
    frm_word0_i,
    frm_crc_i,
    frm_check_i,
    frm_trailer_i,
    frm_end_i,
    cut_close_i,
    cut_record_i,
    row_cut_i,
    row_en_i,
    evt_emit_i,
    evt_live_i,
    evt_masked_i,
    evt_mismatch_i,
    cnt_snapshot_i,
    voter_o,
    vote_word_o,
    word1_o,
    loss_o,
    locked_o,
    masked_o,
    good_o,
    skew_o,
    row_word_o,
    raw_word_o,
    raw_ctrl_o,
    err_o,
    counters_o,
    snapshots_o
);

  `include "amu_defs.vh"

  localparam integer DESKEW_ADDR_W = $clog2(LNK_DESKEW_DEPTH);
  localparam integer WORD_W = LINK_W + 1;  // data and control flag
  localparam integer POS_W = $clog2(LNK_SKEW_MAX + 1);
  localparam integer GOOD_W = $clog2(LNK_RECOVER_FRAMES + 1);
  localparam integer COUNTER_W = 16;
  localparam integer COUNTERS = 3;
  localparam integer SOF_ZERO_W = LNK_SOF_CODE_LSB - BCID_W;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [COUNTER_W-1:0] COUNTER_MAX = {COUNTER_W{1'b1}};

  // Lock states
  localparam [1:0] LOCK_UNLOCKED = 2'd0;
  localparam [1:0] LOCK_LOCKED = 2'd1;
  localparam [1:0] LOCK_LOST = 2'd2;  // alignment lost, waits for the next window

  input wire clk_i;
  input wire rst_ni;
  input wire [LINK_W-1:0] lnk_data_i;
  input wire lnk_ctrl_i;
  input wire win_open_i;  // input register holds a word of the arrival window
  input wire win_first_i;  // first cycle of the window
  input wire [POS_W-1:0] win_pos_i;
  input wire win_early_i;  // the window's slot has not started yet
  input wire early_take_i;  // the slot starts and settles the early words
  input wire win_restart_i;  // with crossing ID 0 from a marker in phase
  input wire early_hold_i;  // no marker since the sweep, early words change no state
  input wire early_drop_i;  // the slot starts at that marker and drops them
  input wire [BCID_W-1:0] exp_bcid_i;
  input wire [DESKEW_ADDR_W-1:0] wptr_i;
  input wire [DESKEW_ADDR_W-1:0] rd_base_i;
  input wire frm_word0_i;  // deskewed word 0 leaves the buffer
  input wire frm_crc_i;  // words 0 to NUM_ROWS + 1
  input wire frm_check_i;  // rows and trailer
  input wire frm_trailer_i;
  input wire frm_end_i;
  input wire cut_close_i;  // the frame's checks end at a marker that moved the phase
  input wire cut_record_i;  // and its errors go to the error record
  input wire row_cut_i;  // row due after such a marker
  input wire row_en_i;
  input wire evt_emit_i;
  input wire evt_live_i;
  input wire evt_masked_i;
  input wire evt_mismatch_i;
  input wire cnt_snapshot_i;
  output wire voter_o;
  output wire [LINK_W-1:0] vote_word_o;
  output wire [LINK_W-1:0] word1_o;
  output wire loss_o;
  output wire locked_o;
  output wire masked_o;
  output wire [GOOD_W-1:0] good_o;
  output wire [POS_W-1:0] skew_o;
  output reg [LINK_W-1:0] row_word_o;
  output reg [LINK_W-1:0] raw_word_o;  // deskewed row word before masking
  output reg raw_ctrl_o;
  output reg err_o;
  output wire [COUNTERS*COUNTER_W-1:0] counters_o;
  output wire [COUNTERS*COUNTER_W-1:0] snapshots_o;

  // INPUT REGISTER
  reg [LINK_W-1:0] in_data_q;
  reg in_ctrl_q;

  always @(posedge clk_i) begin
    in_data_q <= lnk_data_i;
    in_ctrl_q <= lnk_ctrl_i;
  end

  // START OF FRAME
  wire sof_code_ok = in_data_q[LNK_SOF_CODE_LSB+:8] == LNK_SOF_CODE;
  wire sof_zero_ok = in_data_q[BCID_W+:SOF_ZERO_W] == {SOF_ZERO_W{1'b0}};
  wire sof_bcid_ok = in_data_q[BCID_W-1:0] == exp_bcid_i;
  wire sof_frame = in_ctrl_q & sof_code_ok & sof_zero_ok;
  wire sof_word = sof_frame & sof_bcid_ok;

  reg [1:0] lock_state_q;
  reg [POS_W-1:0] lock_pos_q;  // window position of the start of frame

  wire rescan = (lock_state_q == LOCK_LOST) & win_first_i;  // may lock again from this window
  wire scan = win_open_i & ((lock_state_q == LOCK_UNLOCKED) | rescan);
  wire at_lock_pos = win_open_i & (lock_state_q == LOCK_LOCKED) & (win_pos_i == lock_pos_q);

  // EARLY WORDS
  // Before its slot starts, a window cannot tell whether a marker in phase
  // will give the slot crossing ID 0, or whether a marker that moves the
  // phase will close it. Its words therefore change no lock state, position
  // or loss until the slot start, which keeps the outcome of the ID it
  // brings. A window closed by such a marker drops them.
  // A locked link whose word fits either ID is held as a voter until then,
  // and it loses alignment on an early word only at the slot start.
  // A scanning link keeps aside the earliest word with the expected ID,
  // whose word 1 goes straight to word1_q, and the earliest with ID 0, with
  // its own word 1. The slot start locks it on the one its ID selects, or
  // else on the word of the slot start itself.
  // Before the first marker after the sweep the ID 0 place keeps the word
  // with the expected ID instead. The start of a slot at that marker drops
  // the early words, because its window opens at the marker.
  wire aside_bcid_ok = early_hold_i ? sof_bcid_ok : (in_data_q[BCID_W-1:0] == {BCID_W{1'b0}});
  wire sof_restart = win_early_i & sof_frame & aside_bcid_ok;
  reg scan_window_q;  // the link scans in this window
  reg restart_hit_q;
  reg [POS_W-1:0] restart_pos_q;
  reg restart_seen_q;  // its word 1 is in the input register
  reg [LINK_W-1:0] restart_word1_q;
  reg expect_hit_q;
  reg [POS_W-1:0] expect_pos_q;
  reg early_checked_q;  // the lock position lay in the early part
  reg early_ok_q;
  reg early_restart_ok_q;

  wire scan_window = win_first_i ? (lock_state_q != LOCK_LOCKED) : scan_window_q;
  wire restart_catch = scan_window & sof_restart & ~(restart_hit_q & ~win_first_i);
  wire expect_catch = scan_window & win_early_i & ~early_hold_i & sof_word
      & ~(expect_hit_q & ~win_first_i);
  wire early_check = at_lock_pos & win_early_i;
  wire early_kept = win_restart_i ? early_restart_ok_q : early_ok_q;
  wire early_loss = early_take_i & ~early_drop_i & early_checked_q & ~early_kept;

  // Slot start of a scanning link
  wire scan_take = early_take_i & scan_window_q;
  wire take_aside = win_restart_i | early_hold_i;  // take the ID 0 place
  wire restart_hit = restart_hit_q & ~early_drop_i;
  wire held_hit = take_aside ? restart_hit : expect_hit_q;
  wire [POS_W-1:0] held_pos = take_aside ? restart_pos_q : expect_pos_q;
  wire take_now = ~held_hit & win_open_i & sof_word;
  wire take_lock = held_hit | take_now;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_window_q      <= 1'b0;
      restart_hit_q      <= 1'b0;
      restart_pos_q      <= {POS_W{1'b0}};
      restart_seen_q     <= 1'b0;
      expect_hit_q       <= 1'b0;
      expect_pos_q       <= {POS_W{1'b0}};
      early_checked_q    <= 1'b0;
      early_ok_q         <= 1'b0;
      early_restart_ok_q <= 1'b0;
    end else begin
      restart_seen_q <= restart_catch;
      if (win_first_i) begin
        scan_window_q <= scan_window;
      end
      if (restart_catch) begin
        restart_hit_q <= 1'b1;
        restart_pos_q <= win_pos_i;
      end else if (win_first_i) begin
        restart_hit_q <= 1'b0;
      end
      if (expect_catch) begin
        expect_hit_q <= 1'b1;
        expect_pos_q <= win_pos_i;
      end else if (win_first_i) begin
        expect_hit_q <= 1'b0;
      end
      if (early_check) begin
        early_checked_q    <= 1'b1;
        early_ok_q         <= sof_word;
        early_restart_ok_q <= sof_restart;
      end else if (win_first_i) begin
        early_checked_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (restart_seen_q) begin
      restart_word1_q <= in_data_q;
    end
  end

  wire acquire = scan & sof_word & ~win_early_i;
  wire sof_good = acquire | (at_lock_pos & (sof_word | sof_restart));
  wire align_loss = (at_lock_pos & ~win_early_i & ~sof_word) | early_loss;

  // LOCK STATE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_state_q <= LOCK_UNLOCKED;
      lock_pos_q   <= LNK_SKEW_MAX[POS_W-1:0];
    end else if (scan_take) begin
      lock_state_q <= take_lock ? LOCK_LOCKED : LOCK_UNLOCKED;
      if (held_hit) begin
        lock_pos_q <= held_pos;
      end else if (take_now) begin
        lock_pos_q <= win_pos_i;
      end
    end else begin
      case (lock_state_q)
        LOCK_UNLOCKED: begin
          if (acquire) begin
            lock_state_q <= LOCK_LOCKED;
          end
        end
        LOCK_LOCKED: begin
          if (align_loss) begin
            lock_state_q <= LOCK_LOST;
          end
        end
        LOCK_LOST: begin
          if (acquire) begin
            lock_state_q <= LOCK_LOCKED;
          end else if (win_first_i) begin
            lock_state_q <= LOCK_UNLOCKED;
          end
        end
        default: begin
          lock_state_q <= LOCK_UNLOCKED;
        end
      endcase
      if (acquire) begin
        lock_pos_q <= win_pos_i;
      end
    end
  end

  // HEADER FLAGS
  // Both flags describe the frame of the current window and hold until the
  // next window opens.
  reg voter_q;
  reg loss_q;
  reg sof_seen_q;  // word 1 is in the input register

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voter_q    <= 1'b0;
      loss_q     <= 1'b0;
      sof_seen_q <= 1'b0;
    end else begin
      sof_seen_q <= scan_take ? take_now : (sof_good | expect_catch);
      if (win_first_i) begin
        voter_q <= sof_good;
        loss_q  <= align_loss;
      end else if (scan_take) begin
        voter_q <= take_lock;
      end else if (early_drop_i) begin
        voter_q <= sof_good;
        loss_q  <= align_loss;
      end else if (early_loss) begin
        voter_q <= 1'b0;
        loss_q  <= 1'b1;
      end else begin
        voter_q <= voter_q | sof_good;
        loss_q  <= loss_q | align_loss;
      end
    end
  end

  // EVENT NUMBER WORD
  // The vote starts in the cycle after a zero-skew link's word 1 reaches the
  // input register, so it reads that word before it is captured.
  // An early word with the expected ID brings its word 1 here before the
  // slot start decides on it. No one reads word1_q from the vote of the
  // previous window to the slot start, and a word 1 that is not taken
  // belongs to no voter.
  reg [LINK_W-1:0] word1_q;

  always @(posedge clk_i) begin
    if (scan_take & take_aside & restart_hit) begin
      word1_q <= restart_seen_q ? in_data_q : restart_word1_q;
    end else if (sof_seen_q) begin
      word1_q <= in_data_q;
    end
  end

  assign voter_o = voter_q;
  assign vote_word_o = sof_seen_q ? in_data_q : word1_q;
  assign word1_o = word1_q;
  assign loss_o = loss_q;

  // DESKEW BUFFER
  // The pointers wrap at LNK_DESKEW_DEPTH, which need not be a power of two.
  localparam [DESKEW_ADDR_W:0] DESKEW_SPAN = LNK_DESKEW_DEPTH[DESKEW_ADDR_W:0];

  wire [DESKEW_ADDR_W:0] read_sum = {1'b0, rd_base_i}
      + {{(DESKEW_ADDR_W + 1 - POS_W) {1'b0}}, lock_pos_q};
  // The top bit is zero after the wrap.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESKEW_ADDR_W:0] read_wrapped = (read_sum >= DESKEW_SPAN) ? read_sum - DESKEW_SPAN : read_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DESKEW_ADDR_W-1:0] read_addr = read_wrapped[DESKEW_ADDR_W-1:0];
  wire [WORD_W-1:0] frame_word;
  wire [LINK_W-1:0] frame_data = frame_word[LINK_W-1:0];
  wire frame_ctrl = frame_word[LINK_W];

  amu_ram_1r1w #(
      .DEPTH(LNK_DESKEW_DEPTH),
      .WIDTH(WORD_W)
  ) u_deskew (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .waddr_i(wptr_i),
      .wdata_i({in_ctrl_q, in_data_q}),
      .re_i   (1'b1),
      .raddr_i(read_addr),
      .rdata_o(frame_word)
  );

  // ROW WORD
  // Masked links, cut rows and words with the control flag set read as zero
  // towers.
  always @(posedge clk_i) begin
    row_word_o <= (row_en_i & ~evt_masked_i & ~frame_ctrl & ~row_cut_i) ? frame_data
        : {LINK_W{1'b0}};
    raw_word_o <= row_en_i ? frame_data : {LINK_W{1'b0}};
    raw_ctrl_o <= row_en_i & frame_ctrl;
  end

  // FRAME CHECKS
  reg [31:0] crc_q;
  wire [31:0] crc_next;
  wire [31:0] crc_of_data;
  wire [31:0] crc_of_state;
  wire [31:0] crc_of_init;
  reg frm_tracked_q;
  reg frm_loss_q;
  reg frm_lost_later_q;  // a later window lost alignment since word 0
  reg ctrl_err_q;
  reg crc_err_q;

  // The CRC step is linear in the state and the data, so the two parts are
  // formed apart and the start of frame picks the state part last. This keeps
  // the word-0 strobe, which fans out to every link, off the XOR trees.
  amu_crc32 #(
      .DATA_W(LINK_W)
  ) u_crc_data (
      .crc_i (32'h0000_0000),
      .data_i(frame_data),
      .crc_o (crc_of_data)
  );

  amu_crc32 #(
      .DATA_W(LINK_W)
  ) u_crc_state (
      .crc_i (crc_q),
      .data_i({LINK_W{1'b0}}),
      .crc_o (crc_of_state)
  );

  amu_crc32 #(
      .DATA_W(LINK_W)
  ) u_crc_init (
      .crc_i (CRC_INIT),
      .data_i({LINK_W{1'b0}}),
      .crc_o (crc_of_init)
  );

  assign crc_next = crc_of_data ^ (frm_word0_i ? crc_of_init : crc_of_state);

  always @(posedge clk_i) begin
    if (frm_crc_i) begin
      crc_q <= crc_next;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frm_tracked_q    <= 1'b0;
      frm_loss_q       <= 1'b0;
      frm_lost_later_q <= 1'b0;
      ctrl_err_q       <= 1'b0;
      crc_err_q        <= 1'b0;
    end else if (frm_word0_i) begin
      frm_tracked_q    <= voter_q;
      frm_loss_q       <= loss_q;
      frm_lost_later_q <= align_loss;
      ctrl_err_q       <= 1'b0;
      crc_err_q        <= 1'b0;
    end else begin
      if (align_loss) begin
        frm_lost_later_q <= 1'b1;
      end
      if (frm_check_i & frame_ctrl) begin
        ctrl_err_q <= 1'b1;
      end
      // A trailer with the control flag set is a missing word, not a CRC error
      if (frm_trailer_i) begin
        crc_err_q <= ~frame_ctrl & (frame_data != ~crc_q);
      end
    end
  end

  // FRAME OUTCOME
  // A number mismatch counts only for an event that was started. A cut
  // frame closes early with the errors found before the cut, its trailer is
  // never checked, and it is not good.
  wire mismatch = evt_live_i & evt_mismatch_i;
  wire frame_broken = frm_tracked_q & (ctrl_err_q | crc_err_q);
  wire frame_good = frm_tracked_q & ~frame_broken & ~mismatch;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= 1'b0;
    end else if (frm_end_i | cut_record_i) begin
      err_o <= frm_loss_q | mismatch | frame_broken;
    end
  end

  // MASK AND RECOVERY
  // An alignment loss of the next window can come before this frame ends in
  // the small build, so it takes priority. The frame then never counts as
  // good, also when the link has locked again by its end.
  reg masked_q;
  reg [GOOD_W-1:0] good_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masked_q <= 1'b1;
      good_q   <= {GOOD_W{1'b0}};
    end else if (align_loss) begin
      masked_q <= 1'b1;
      good_q   <= {GOOD_W{1'b0}};
    end else if (cut_close_i & frm_tracked_q) begin
      good_q <= {GOOD_W{1'b0}};
      if (frame_broken) begin
        masked_q <= 1'b1;
      end
    end else if (frm_end_i & frm_tracked_q) begin
      if (frame_good & ~frm_lost_later_q) begin
        if (good_q != LNK_RECOVER_FRAMES[GOOD_W-1:0]) begin
          good_q <= good_q + 1'b1;
        end
        if (good_q == LNK_RECOVER_FRAMES[GOOD_W-1:0] - 1'b1) begin
          masked_q <= 1'b0;
        end
      end else if (~frame_good) begin
        good_q <= {GOOD_W{1'b0}};
        if (frame_broken) begin
          masked_q <= 1'b1;
        end
      end
    end
  end

  assign locked_o = lock_state_q == LOCK_LOCKED;
  assign masked_o = masked_q;
  assign good_o   = good_q;
  assign skew_o   = LNK_SKEW_MAX[POS_W-1:0] - lock_pos_q;

  // COUNTERS
  // Order: CRC errors, alignment losses with number mismatches, masked events
  wire [COUNTERS-1:0] count_hit;
  reg [COUNTERS*COUNTER_W-1:0] counters_q;
  reg [COUNTERS*COUNTER_W-1:0] snapshots_q;
  integer counter;

  // The loss count runs one cycle behind, because a loss settled at the slot
  // start comes late from the phase decode and the counter's increment does
  // not fit behind it in the same cycle.
  reg loss_hit_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_hit_q <= 1'b0;
    end else begin
      loss_hit_q <= align_loss | (evt_emit_i & evt_mismatch_i);
    end
  end

  assign count_hit[0] = frm_end_i & frm_tracked_q & crc_err_q;
  assign count_hit[1] = loss_hit_q;
  assign count_hit[2] = evt_emit_i & evt_masked_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q  <= {(COUNTERS * COUNTER_W) {1'b0}};
      snapshots_q <= {(COUNTERS * COUNTER_W) {1'b0}};
    end else begin
      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        if (count_hit[counter] & (counters_q[counter*COUNTER_W+:COUNTER_W] != COUNTER_MAX)) begin
          counters_q[counter*COUNTER_W+:COUNTER_W] <=
              counters_q[counter*COUNTER_W+:COUNTER_W] + 1'b1;
        end
      end
      if (cnt_snapshot_i) begin
        snapshots_q <= counters_q;
      end
    end
  end

  assign counters_o  = counters_q;
  assign snapshots_o = snapshots_q;

endmodule
