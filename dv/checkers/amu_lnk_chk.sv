// Assertions on the records, rows, masks and register port of amu_lnk
module amu_lnk_chk (
    clk_i,
    rst_ni,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    lnk_evt_valid_o,
    lnk_evt_masked_o,
    lnk_row_valid_o,
    lnk_row_first_o,
    lnk_row_last_o,
    lnk_row_eta_o,
    lnk_row_data_o,
    lnk_err_valid_o,
    lnk_err_cut_o,
    link_masked_i,
    link_good_i,
    phase_jump_i,
    row_cut_i,
    early_take_i,
    win_restart_i,
    tmg_bcid_i,
    tmg_phase_i,
    tmg_resync_i,
    win_early_i,
    early_hold_i,
    early_drop_i,
    link_locked_i,
    deskew_wptr_i,
    deskew_rd_base_i,
    link_skew_i,
    frm_word0_i,
    frm_end_i
);

  `include "amu_defs.vh"

  localparam int GOOD_W = $clog2(LNK_RECOVER_FRAMES + 1);
  localparam int ROW_GAP = 14;  // empty cycles at least between the rows of two events
  localparam int POS_W = $clog2(LNK_SKEW_MAX + 1);
  localparam int DESKEW_ADDR_W = $clog2(LNK_DESKEW_DEPTH);

  input logic clk_i;
  input logic rst_ni;
  input logic cfgbus_valid_i;
  input logic cfgbus_ready_o;
  input logic cfgbus_write_i;
  input logic cfgbus_rvalid_o;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  input logic lnk_evt_valid_o;
  input logic [NUM_LINKS-1:0] lnk_evt_masked_o;
  input logic lnk_row_valid_o;
  input logic lnk_row_first_o;
  input logic lnk_row_last_o;
  input logic [ETA_W-1:0] lnk_row_eta_o;
  input logic [ROW_RAW_W-1:0] lnk_row_data_o;
  input logic lnk_err_valid_o;
  input logic lnk_err_cut_o;
  input logic [NUM_LINKS-1:0] link_masked_i;  // mask state that the next record will use
  input logic [NUM_LINKS*GOOD_W-1:0] link_good_i;  // good frames in a row
  input logic phase_jump_i;  // a marker moved the slot phase
  input logic row_cut_i;  // the row leaving the deskew buffer is cut
  input logic early_take_i;  // the slot start settles the words of its early window
  input logic win_restart_i;  // with the crossing ID a marker in phase gave
  input logic [BCID_W-1:0] tmg_bcid_i;
  input logic [PHASE_W-1:0] tmg_phase_i;
  input logic tmg_resync_i;
  input logic win_early_i;  // the input register holds an early word
  input logic early_hold_i;  // no marker since the sweep
  input logic early_drop_i;  // the slot start at that marker drops the early words
  input logic [NUM_LINKS-1:0] link_locked_i;
  input logic [DESKEW_ADDR_W-1:0] deskew_wptr_i;
  input logic [DESKEW_ADDR_W-1:0] deskew_rd_base_i;
  input logic [NUM_LINKS*POS_W-1:0] link_skew_i;  // LNK_SKEW_MAX less the lock position
  input logic frm_word0_i;  // word 0 of a frame leaves the deskew buffer
  input logic frm_end_i;  // the frame's outcome is taken

  logic in_reset;
  assign in_reset = !rst_ni;

  // EVENT MASK OF THE LATEST RECORD
  logic [NUM_LINKS-1:0] evt_mask_q;
  logic [ROW_RAW_W-1:0] mask_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_mask_q <= '1;
    end else if (lnk_evt_valid_o) begin
      evt_mask_q <= lnk_evt_masked_o;
    end
  end

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      mask_bits[link*LINK_W+:LINK_W] = {LINK_W{evt_mask_q[link]}};
    end
  end

  // KNOWN VALUES
  a_valids_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(
      {lnk_evt_valid_o, lnk_row_valid_o, lnk_err_valid_o, cfgbus_rvalid_o}
  ))
  else $error("amu_lnk: a valid is unknown");

  a_record_known :
  assert property (@(posedge clk_i) disable iff (in_reset) lnk_evt_valid_o |-> !$isunknown(
      lnk_evt_masked_o
  ))
  else $error("amu_lnk: record mask unknown");

  a_row_known :
  assert property (@(posedge clk_i) disable iff (in_reset) lnk_row_valid_o |-> !$isunknown(
      {lnk_row_first_o, lnk_row_last_o, lnk_row_eta_o, lnk_row_data_o}
  ))
  else $error("amu_lnk: unknown row");

  // RECORD BEFORE ROW 0
  a_record_leads_rows :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_evt_valid_o |-> ##LNK_REC_LEAD (lnk_row_valid_o && lnk_row_first_o))
  else $error("amu_lnk: no row 0 %0d cycles after the link record", LNK_REC_LEAD);

  a_row0_needs_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o && lnk_row_first_o |-> $past(
      lnk_evt_valid_o, LNK_REC_LEAD
  ))
  else $error("amu_lnk: row 0 without a link record %0d cycles before", LNK_REC_LEAD);

  // NO RECORD FOR A SLOT THAT BEGAN BY A RESYNC
  // A record leaves WINDOW + LNK_DLY cycles after its slot start, under the
  // WINDOW in force when its window opened, and a marker that moves the phase
  // before then stops it. Its slot is therefore the latest slot start no later
  // than LNK_DLY cycles before the record, whatever WINDOW writes came since.
  // Under a reserved WINDOW value the record follows the next slot start, so
  // the check can miss there but never fires on a legal record.
  logic slot_start;
  logic [LNK_DLY-1:0] start_history_q;
  logic [LNK_DLY-1:0] resync_history_q;
  logic resync_since_q;  // a resync since the record slot's start
  logic resync_since;

  assign slot_start = tmg_phase_i == '0;

  always_comb begin
    if (start_history_q[LNK_DLY-1]) begin
      resync_since = (|resync_history_q) || tmg_resync_i;
    end else begin
      resync_since = resync_since_q || tmg_resync_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_history_q  <= '0;
      resync_history_q <= '0;
      resync_since_q   <= 1'b0;
    end else begin
      start_history_q  <= {start_history_q[LNK_DLY-2:0], slot_start};
      resync_history_q <= {resync_history_q[LNK_DLY-2:0], tmg_resync_i};
      resync_since_q   <= resync_since;
    end
  end

  a_no_record_before_resync :
  assert property (@(posedge clk_i) disable iff (in_reset) lnk_evt_valid_o |-> !resync_since)
  else $error("amu_lnk: link record for a slot that began by a resync");

  // ROW SEQUENCE
  a_flags_need_valid :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !lnk_row_valid_o |-> !lnk_row_first_o && !lnk_row_last_o)
  else $error("amu_lnk: first or last without a row");

  a_first_is_row0 :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o |-> lnk_row_first_o == (lnk_row_eta_o == '0))
  else $error("amu_lnk: first flag and eta 0 disagree");

  a_last_is_final_row :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o |-> lnk_row_last_o == (lnk_row_eta_o == ETA_W'(NUM_ROWS - 1)))
  else $error("amu_lnk: last flag and eta %0d disagree", NUM_ROWS - 1);

  a_rows_consecutive :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o && !lnk_row_last_o |=>
      lnk_row_valid_o && !lnk_row_first_o && lnk_row_eta_o == $past(
      lnk_row_eta_o
  ) + 1'b1)
  else $error("amu_lnk: rows of an event not consecutive");

  a_row_follows_row :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o && !lnk_row_first_o |-> $past(
      lnk_row_valid_o && !lnk_row_last_o
  ))
  else $error("amu_lnk: row without the previous row of its event");

  // EVENT MASK
  a_mask_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o |-> lnk_evt_masked_o == evt_mask_q)
  else $error("amu_lnk: event mask changed during the event's rows");

  a_masked_towers_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o |-> (lnk_row_data_o & mask_bits) == '0)
  else $error("amu_lnk: a masked link has non-zero towers");

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    a_unmask_after_recovery :
    assert property (@(posedge clk_i) disable iff (in_reset) $fell(
        link_masked_i[link]
    ) |-> link_good_i[link*GOOD_W+:GOOD_W] == GOOD_W'(LNK_RECOVER_FRAMES))
    else $error("amu_lnk: link %0d unmasked before %0d good frames", link, LNK_RECOVER_FRAMES);

    a_record_holds_mask :
    assert property (@(posedge clk_i) disable iff (in_reset)
        lnk_evt_valid_o && !lnk_evt_masked_o[link] |-> !link_masked_i[link])
    else $error("amu_lnk: record unmasks link %0d while its mask is set", link);
  end

  // DESKEW BUFFER INSIDE ITS DEPTH
  // Every link writes and reads its buffer in every cycle. The read address
  // is formed again here from the read base and the lock position, which the
  // skew gives back exactly.
  a_deskew_write_inside :
  assert property (@(posedge clk_i) disable iff (in_reset) int'(deskew_wptr_i) < LNK_DESKEW_DEPTH)
  else $error("amu_lnk: deskew write address %0d of %0d", deskew_wptr_i, LNK_DESKEW_DEPTH);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_deskew
    logic [POS_W-1:0] lock_pos;
    int read_sum;
    int read_addr;

    assign lock_pos  = POS_W'(LNK_SKEW_MAX) - link_skew_i[link*POS_W+:POS_W];
    assign read_sum  = int'(deskew_rd_base_i) + int'(lock_pos);
    assign read_addr = read_sum >= LNK_DESKEW_DEPTH ? read_sum - LNK_DESKEW_DEPTH : read_sum;

    a_deskew_read_inside :
    assert property (@(posedge clk_i) disable iff (in_reset) read_addr < LNK_DESKEW_DEPTH)
    else $error("amu_lnk: link %0d reads deskew entry %0d of %0d", link, read_addr,
                LNK_DESKEW_DEPTH);
  end

  // ERROR RECORD
  a_error_after_last :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o && lnk_row_last_o |-> ##LNK_ERR_LAG lnk_err_valid_o)
  else $error("amu_lnk: no error record %0d cycles after the last row", LNK_ERR_LAG);

  a_error_needs_last :
  assert property (@(posedge clk_i) disable iff (in_reset) lnk_err_valid_o |-> $past(
      lnk_row_valid_o && lnk_row_last_o, LNK_ERR_LAG
  ))
  else $error("amu_lnk: error record without a last row %0d cycles before", LNK_ERR_LAG);

  // GAP BETWEEN EVENTS
  logic [ROW_GAP-1:0] row_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_history_q <= '0;
    end else begin
      row_history_q <= {row_history_q[ROW_GAP-2:0], lnk_row_valid_o};
    end
  end

  a_gap_before_first :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o && lnk_row_first_o |-> row_history_q == '0)
  else $error("amu_lnk: a row in the %0d cycles before row 0", ROW_GAP);

  // RECORD SPACING
  // The tag cycles of two events are NUM_ROWS + ROW_GAP cycles apart at
  // least, also when a resync dropped the first one.
  localparam int RECORD_GAP = NUM_ROWS + ROW_GAP;
  localparam int AGE_W = $clog2(RECORD_GAP + 1);

  logic [AGE_W-1:0] record_age_q;  // cycles since the latest link record, held at RECORD_GAP

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_age_q <= AGE_W'(RECORD_GAP);
    end else if (lnk_evt_valid_o) begin
      record_age_q <= AGE_W'(1);
    end else if (record_age_q != AGE_W'(RECORD_GAP)) begin
      record_age_q <= record_age_q + 1'b1;
    end
  end

  a_record_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_evt_valid_o |-> record_age_q == AGE_W'(RECORD_GAP))
  else $error("amu_lnk: link record %0d cycles after the one before", $sampled(record_age_q));

  // CUT BY A MARKER THAT MOVES THE PHASE
  // The event runs from its link record to its error record, and only a
  // marker seen in that span may cut it.
  logic evt_running_q;
  logic evt_moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_running_q <= 1'b0;
      evt_moved_q   <= 1'b0;
    end else if (lnk_evt_valid_o) begin
      evt_running_q <= 1'b1;
      evt_moved_q   <= 1'b0;
    end else begin
      if (lnk_err_valid_o) begin
        evt_running_q <= 1'b0;
      end
      if (phase_jump_i && evt_running_q) begin
        evt_moved_q <= 1'b1;
      end
    end
  end

  a_cut_needs_move :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_err_cut_o |-> lnk_err_valid_o && evt_moved_q)
  else $error("amu_lnk: cut flag on an event that no marker moved");

  a_cut_rows_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      lnk_row_valid_o && $past(row_cut_i) |-> lnk_row_data_o == '0)
  else $error("amu_lnk: a cut row has non-zero towers");

  a_no_record_at_move :
  assert property (@(posedge clk_i) disable iff (in_reset) phase_jump_i |-> !lnk_evt_valid_o)
  else $error("amu_lnk: link record in the cycle a marker moved the phase");

  c_cut :
  cover property (@(posedge clk_i) disable iff (in_reset) lnk_err_cut_o);

  // EARLY WINDOW AT A MARKER IN PHASE
  // The links take the early words of such a window with crossing ID 0.
  a_restart_id_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      early_take_i && win_restart_i |-> tmg_bcid_i == '0)
  else $error("amu_lnk: early words settled with crossing ID %0d", tmg_bcid_i);

  c_early_restart :
  cover property (@(posedge clk_i) disable iff (in_reset) early_take_i && win_restart_i);

  // EARLY WINDOW BEFORE THE FIRST MARKER
  // Its words lock and unlock no link before the slot starts.
  a_hold_keeps_lock :
  assert property (@(posedge clk_i) disable iff (in_reset)
      win_early_i && early_hold_i |=> $stable(link_locked_i))
  else $error("amu_lnk: a link locked or unlocked on an early word before the first marker");

  a_drop_not_restart :
  assert property (@(posedge clk_i) disable iff (in_reset)
      early_drop_i |-> early_take_i && !win_restart_i)
  else $error("amu_lnk: early words dropped and settled in one slot start");

  c_early_drop :
  cover property (@(posedge clk_i) disable iff (in_reset) early_drop_i);

  // EARLY WORDS SETTLED AT THE SLOT START
  // A marker that moves the phase before the slot start closes the window,
  // so no early word may unlock a link before then.
  a_early_keeps_lock :
  assert property (@(posedge clk_i) disable iff (in_reset)
      win_early_i |=> ($past(link_locked_i) & ~link_locked_i) == '0)
  else $error("amu_lnk: a link lost its lock on an early word before the slot start");

  // NO LOCK BEFORE THE SLOT START
  // A scanning link locks on an early word only at the slot start, so that a
  // marker which closes the window before it leaves the link unlocked.
  a_early_no_lock :
  assert property (@(posedge clk_i) disable iff (in_reset)
      win_early_i |=> (~$past(link_locked_i) & link_locked_i) == '0)
  else $error("amu_lnk: a link locked on an early word before the slot start");

  a_early_keeps_skew :
  assert property (@(posedge clk_i) disable iff (in_reset) win_early_i |=> $stable(link_skew_i))
  else $error("amu_lnk: a link position moved on an early word before the slot start");

  // NO GOOD FRAME ACROSS A LATER LOSS
  // A link whose lock fell after a frame's word 0 does not count that frame
  // as good, also when it has locked again by the frame end.
  logic [NUM_LINKS-1:0] locked_prev_q;
  logic [NUM_LINKS-1:0] fell_since_word0_q;
  logic [NUM_LINKS-1:0] lock_fell;

  assign lock_fell = locked_prev_q & ~link_locked_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_prev_q      <= '0;
      fell_since_word0_q <= '0;
    end else begin
      locked_prev_q <= link_locked_i;
      if (frm_word0_i) begin
        fell_since_word0_q <= lock_fell;
      end else begin
        fell_since_word0_q <= fell_since_word0_q | lock_fell;
      end
    end
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_recovery
    a_no_good_after_loss :
    assert property (@(posedge clk_i) disable iff (in_reset)
        frm_end_i && (fell_since_word0_q[link] || lock_fell[link]) |=>
        link_good_i[link*GOOD_W+:GOOD_W] <= $past(link_good_i[link*GOOD_W+:GOOD_W]))
    else $error("amu_lnk: link %0d counted a good frame across its alignment loss", link);
  end

  // CONFIGURATION BUS
  logic read_accepted;
  assign read_accepted = cfgbus_valid_i && cfgbus_ready_o && !cfgbus_write_i;

  a_ready_high :
  assert property (@(posedge clk_i) disable iff (in_reset) cfgbus_ready_o)
  else $error("amu_lnk: cfgbus_ready_o low");

  a_read_answered :
  assert property (@(posedge clk_i) disable iff (in_reset)
      read_accepted |-> ##CFGBUS_RD_LAT cfgbus_rvalid_o)
  else $error("amu_lnk: no read data %0d cycles after an accepted read", CFGBUS_RD_LAT);

  a_rvalid_needs_read :
  assert property (@(posedge clk_i) disable iff (in_reset) cfgbus_rvalid_o |-> $past(
      read_accepted, CFGBUS_RD_LAT
  ))
  else $error("amu_lnk: read data without a read %0d cycles before", CFGBUS_RD_LAT);

  a_rdata_idle_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !cfgbus_rvalid_o |-> cfgbus_rdata_o == '0)
  else $error("amu_lnk: read data not zero outside rvalid");

endmodule
