// Assertions on the rows, bank RAMs, bus reads and tower results of amu_cal

module amu_cal_chk (
    clk_i,
    rst_ni,
    evt_valid_i,
    evt_bank_i,
    row_valid_i,
    row_first_i,
    row_last_i,
    row_eta_i,
    row_data_i,
    cal_row_valid_o,
    cal_row_first_o,
    cal_row_last_o,
    cal_row_eta_o,
    cal_row_bank_o,
    cal_row_data_o,
    cal_row_satany_o,
    clear_done_o,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    pipe_ram_en_i,
    bus_ram_en_i,
    cfgbus_rerr_o,
    ecc_evt_err_o,
    ring_uncorr_i,
    write_wipe_i,
    write_wipe_bank_i,
    write_wipe_ring_i,
    write_wipe_field_i
);

  `include "amu_defs.vh"

  localparam int BANKS = 2;
  localparam int SEG_W = CAL_OFS_LSB + CAL_OFS_W;
  localparam int MASK_BASE = 'h200;
  localparam int MASK_END = 'h300;
  localparam int RING_W = $clog2(NUM_ROWS);
  localparam int IDLE_MIN = 14;  // idle cycles between events
  localparam int IDLE_W = $clog2(IDLE_MIN + 1);
  localparam int CLEAR_LIMIT = 2 * NUM_ROWS + 8;  // cycles from reset to clear_done
  localparam int CLEAR_W = $clog2(CLEAR_LIMIT + 1);

  input logic clk_i;
  input logic rst_ni;
  input logic evt_valid_i;
  input logic evt_bank_i;
  input logic row_valid_i;
  input logic row_first_i;
  input logic row_last_i;
  input logic [ETA_W-1:0] row_eta_i;
  input logic [ROW_RAW_W-1:0] row_data_i;
  input logic cal_row_valid_o;
  input logic cal_row_first_o;
  input logic cal_row_last_o;
  input logic [ETA_W-1:0] cal_row_eta_o;
  input logic cal_row_bank_o;
  input logic [ROW_CAL_W-1:0] cal_row_data_o;
  input logic cal_row_satany_o;
  input logic clear_done_o;
  input logic cfgbus_valid_i;
  input logic cfgbus_ready_o;
  input logic cfgbus_write_i;
  input logic cfgbus_bank_i;
  input logic [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  input logic cfgbus_rvalid_o;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  input logic [BANKS-1:0] pipe_ram_en_i;  // RAM read for the pipeline
  input logic [BANKS-1:0] bus_ram_en_i;  // RAM access for the bus
  input logic cfgbus_rerr_o;
  input logic ecc_evt_err_o;
  input logic ring_uncorr_i;  // ring word of the row in the compare stage is uncorrectable
  input logic write_wipe_i;  // field write into an uncorrectable word, the rest becomes zero
  input logic write_wipe_bank_i;
  input logic [RING_W-1:0] write_wipe_ring_i;
  input logic [3:0] write_wipe_field_i;  // 0 to 7 segments, 8 to 10 mask words

  localparam int SIDE_W = ETA_W + 3;  // valid, first, last, eta

  logic in_reset;
  assign in_reset = !rst_ni;

  // BANK CONTENT MODEL
  // Both banks read as zero after reset, and an accepted write is visible
  // from the next cycle on.
  logic [SEG_W-1:0] seg_model[BANKS][NUM_ROWS][CAL_SEGMENTS];
  logic [NUM_PHI-1:0] mask_model[BANKS][NUM_ROWS];

  logic bus_accept;
  logic bus_is_seg;
  logic bus_is_mask;
  int bus_ring;
  int bus_index;
  logic bus_mapped;
  logic [CFGBUS_DATA_W-1:0] bus_expected;

  assign bus_accept = cfgbus_valid_i && cfgbus_ready_o;

  always_comb begin
    int address;
    address = int'(cfgbus_addr_i);
    bus_is_seg = address < MASK_BASE;
    bus_is_mask = address >= MASK_BASE && address < MASK_END;
    bus_ring = bus_is_seg ? address / CAL_SEGMENTS : (address - MASK_BASE) / 4;
    bus_index = bus_is_seg ? address % CAL_SEGMENTS : (address - MASK_BASE) % 4;
    bus_mapped = (bus_is_seg || (bus_is_mask && bus_index < CAL_MASK_WORDS)) && bus_ring < NUM_ROWS;
    bus_expected = '0;
    if (bus_mapped) begin
      if (bus_is_seg) begin
        bus_expected = CFGBUS_DATA_W'(seg_model[cfgbus_bank_i][bus_ring][bus_index]);
      end else begin
        bus_expected = CFGBUS_DATA_W'(mask_model[cfgbus_bank_i][bus_ring] >> (32 * bus_index));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int ring = 0; ring < NUM_ROWS; ring++) begin
          mask_model[bank][ring] <= '0;
          for (int seg = 0; seg < CAL_SEGMENTS; seg++) begin
            seg_model[bank][ring][seg] <= '0;
          end
        end
      end
    end else begin
      if (bus_accept && cfgbus_write_i && bus_mapped) begin
        if (bus_is_seg) begin
          seg_model[cfgbus_bank_i][bus_ring][bus_index] <= cfgbus_wdata_i[SEG_W-1:0];
        end else begin
          for (int bit_index = 0; bit_index < 32; bit_index++) begin
            if (32 * bus_index + bit_index < NUM_PHI) begin
              mask_model[cfgbus_bank_i][bus_ring][32*bus_index+bit_index] <=
                  cfgbus_wdata_i[bit_index];
            end
          end
        end
      end
      // The write that follows keeps only its own field
      if (write_wipe_i) begin
        for (int seg = 0; seg < CAL_SEGMENTS; seg++) begin
          if (seg != int'(write_wipe_field_i)) begin
            seg_model[write_wipe_bank_i][write_wipe_ring_i][seg] <= '0;
          end
        end
        for (int bit_index = 0; bit_index < NUM_PHI; bit_index++) begin
          if (CAL_SEGMENTS + bit_index / 32 != int'(write_wipe_field_i)) begin
            mask_model[write_wipe_bank_i][write_wipe_ring_i][bit_index] <= 1'b0;
          end
        end
      end
    end
  end

  // REFERENCE CALIBRATION
  function automatic logic [CTW_W-1:0] calibrate(logic [TWR_W-1:0] raw, logic bank,
                                                 logic [RING_W-1:0] ring, logic [PHI_W-1:0] phi);
    logic [TWR_ET_W-1:0] x;
    logic [CTW_W-1:0] ctw;
    int found;
    longint y;
    longint et_max;
    et_max = longint'(CAL_ET_MAX);
    x = raw[TWR_ET_LSB+:TWR_ET_W];
    ctw = '0;
    if (mask_model[bank][ring][phi]) begin
      return '0;
    end
    ctw[CTW_HAD_LSB+:TWR_HAD_W] = raw[TWR_HAD_LSB+:TWR_HAD_W];
    ctw[CTW_FG_BIT] = raw[TWR_FG_BIT];
    found = -1;
    for (int seg = 0; seg < CAL_SEGMENTS; seg++) begin
      if (x >= seg_model[bank][ring][seg][CAL_BP_LSB+:CAL_BP_W]) begin
        found = seg;
      end
    end
    if (x == TWR_ET_SAT) begin
      y = et_max;
    end else if (x == 0 || found < 0) begin
      y = 0;
    end else begin
      y = longint'(seg_model[bank][ring][found][CAL_OFS_LSB+:CAL_OFS_W]) * 256
          + longint'(seg_model[bank][ring][found][CAL_SLOPE_LSB+:CAL_SLOPE_W])
          * (longint'(x) - longint'(seg_model[bank][ring][found][CAL_BP_LSB+:CAL_BP_W]));
      if (y > et_max) begin
        y = et_max;
      end
    end
    ctw[CTW_ET_LSB+:CAL_ET_W] = CAL_ET_W'(y);
    ctw[CTW_SAT_BIT] = y == et_max;
    return ctw;
  endfunction

  // HISTORY
  // Control history is reset, so a check never looks back past reset.
  logic event_bank_q;
  logic [CAL_DLY-1:0] hist_bank_q;
  logic [SIDE_W-1:0] hist_side_q[CAL_DLY];
  logic [ROW_RAW_W-1:0] hist_data_q[CAL_DLY];
  logic [CFGBUS_DATA_W-1:0] hist_expected_q[CFGBUS_RD_LAT];
  logic prev_evt_valid_q;
  logic [ETA_W-1:0] prev_eta_q;
  logic prev_write_q;
  logic prev_write_bank_q;
  logic [IDLE_W-1:0] idle_q;
  logic [CLEAR_W-1:0] since_reset_q;
  logic [SIDE_W-1:0] in_side;
  logic [SIDE_W-1:0] out_side;
  logic [SIDE_W-1:0] delayed_side;

  assign in_side = {row_valid_i, row_first_i, row_last_i, row_eta_i};
  assign out_side = {cal_row_valid_o, cal_row_first_o, cal_row_last_o, cal_row_eta_o};
  assign delayed_side = hist_side_q[CAL_DLY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_bank_q <= 1'b0;
      hist_bank_q  <= '0;
      for (int stage = 0; stage < CAL_DLY; stage++) begin
        hist_side_q[stage] <= '0;
      end
      prev_evt_valid_q <= 1'b0;
      prev_write_q <= 1'b0;
      idle_q <= IDLE_W'(IDLE_MIN);
      since_reset_q <= '0;
    end else begin
      if (evt_valid_i) begin
        event_bank_q <= evt_bank_i;
      end
      hist_bank_q <= {hist_bank_q[CAL_DLY-2:0], event_bank_q};
      hist_side_q[0] <= in_side;
      for (int stage = 1; stage < CAL_DLY; stage++) begin
        hist_side_q[stage] <= hist_side_q[stage-1];
      end
      prev_evt_valid_q <= evt_valid_i;
      prev_write_q <= bus_accept && cfgbus_write_i;
      if (row_valid_i) begin
        idle_q <= '0;
      end else if (idle_q < IDLE_W'(IDLE_MIN)) begin
        idle_q <= idle_q + 1'b1;
      end
      if (since_reset_q < CLEAR_W'(CLEAR_LIMIT)) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hist_data_q[0] <= row_data_i;
    for (int stage = 1; stage < CAL_DLY; stage++) begin
      hist_data_q[stage] <= hist_data_q[stage-1];
    end
    hist_expected_q[0] <= bus_expected;
    for (int stage = 1; stage < CFGBUS_RD_LAT; stage++) begin
      hist_expected_q[stage] <= hist_expected_q[stage-1];
    end
    prev_eta_q <= row_eta_i;
    prev_write_bank_q <= cfgbus_bank_i;
  end

  // UNCORRECTABLE RINGS
  // The verdict is the unit's own decoder's. Such a ring reads with every
  // tower masked, and its event ends with the error flag on the last row.
  logic [CAL_DLY-2:0] dead_hist_q;
  logic out_dead;
  logic event_dead_q;
  logic event_dead;

  assign out_dead = dead_hist_q[CAL_DLY-2];
  assign event_dead = (event_dead_q && !cal_row_first_o) || out_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_hist_q  <= '0;
      event_dead_q <= 1'b0;
    end else begin
      dead_hist_q <= {dead_hist_q[CAL_DLY-3:0], ring_uncorr_i};
      if (cal_row_valid_o) begin
        event_dead_q <= event_dead;
      end
    end
  end

  // EXPECTED ROW
  logic [ROW_CAL_W-1:0] expected_row;
  logic [  NUM_PHI-1:0] masked_nonzero;
  logic [  NUM_PHI-1:0] out_sat;
  logic [  NUM_PHI-1:0] tower_wrong;

  always_comb begin
    logic [RING_W-1:0] ring;
    ring = int'(cal_row_eta_o) < NUM_ROWS ? RING_W'(cal_row_eta_o) : '0;
    for (int phi = 0; phi < NUM_PHI; phi++) begin
      expected_row[phi*CTW_W+:CTW_W] = out_dead ? '0 :
          calibrate(hist_data_q[CAL_DLY-1][phi*TWR_W+:TWR_W], cal_row_bank_o, ring, PHI_W'(phi));
      masked_nonzero[phi] = (mask_model[cal_row_bank_o][ring][phi] || out_dead)
          && cal_row_data_o[phi*CTW_W+:CTW_W] != '0;
      out_sat[phi] = cal_row_data_o[phi*CTW_W+CTW_SAT_BIT];
      tower_wrong[phi] = cal_row_data_o[phi*CTW_W+:CTW_W] != expected_row[phi*CTW_W+:CTW_W];
    end
  end

  // PIPELINE READ PER THE SCHEDULE
  logic spec_read;
  logic spec_bank;

  assign spec_read = evt_valid_i || (row_valid_i && !row_last_i);
  assign spec_bank = evt_valid_i ? evt_bank_i : event_bank_q;

  // UNKNOWN VALUES
  logic in_unknown;
  logic out_unknown;

  assign in_unknown  = $isunknown({evt_valid_i, row_valid_i, cfgbus_valid_i});
  assign out_unknown = $isunknown({cal_row_bank_o, cal_row_data_o, cal_row_satany_o});

  // COPIES FOR MESSAGES
  // Action blocks run after the clock edge, so they print these copies of
  // the values the failing check sampled.
  logic [ETA_W-1:0] seen_in_eta_q;
  logic [ETA_W-1:0] seen_out_eta_q;
  logic [NUM_PHI-1:0] seen_masked_q;
  logic [NUM_PHI-1:0] seen_wrong_q;
  logic [CFGBUS_DATA_W-1:0] seen_rdata_q;

  always_ff @(posedge clk_i) begin
    seen_in_eta_q  <= row_eta_i;
    seen_out_eta_q <= cal_row_eta_o;
    seen_masked_q  <= masked_nonzero;
    seen_wrong_q   <= tower_wrong;
    seen_rdata_q   <= cfgbus_rdata_o;
  end

  // INPUT PROTOCOL
  a_in_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !in_unknown)
  else $error("amu_cal: unknown valid input");

  a_in_first_eta :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i |-> row_first_i == (row_eta_i == '0)
      && row_last_i == (row_eta_i == ETA_W'(NUM_ROWS - 1)))
  else $error("amu_cal: input first/last flags disagree with eta %0d", seen_in_eta_q);

  a_in_rows_unbroken :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i && !row_last_i |=> row_valid_i && row_eta_i == prev_eta_q + 1'b1)
  else $error("amu_cal: input event broken off before its last row");

  a_in_idle_gap :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i && row_first_i |-> idle_q == IDLE_W'(IDLE_MIN))
  else $error("amu_cal: fewer than %0d idle cycles before an event", IDLE_MIN);

  a_in_record_before_row :
  assert property (@(posedge clk_i) disable iff (in_reset)
      row_valid_i && row_first_i |-> prev_evt_valid_q)
  else $error("amu_cal: row 0 without a tagged record in the cycle before");

  a_in_record_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) !(evt_valid_i && row_valid_i))
  else $error("amu_cal: tagged record during a row");

  a_in_after_clear :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !clear_done_o |-> !evt_valid_i && !row_valid_i)
  else $error("amu_cal: event before clear_done");

  // ROW TIMING
  a_out_valid :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_o == delayed_side[SIDE_W-1])
  else $error("amu_cal: row out not exactly %0d cycles after row in", CAL_DLY);

  a_out_sideband :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_o |-> out_side == delayed_side)
  else $error("amu_cal: row sideband changed on the way through");

  a_out_bank :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_o |-> cal_row_bank_o == hist_bank_q[CAL_DLY-1])
  else $error("amu_cal: row bank is not the bank of its tagged record");

  a_out_first_eta :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_o |-> cal_row_first_o == (cal_row_eta_o == '0)
      && cal_row_last_o == (cal_row_eta_o == ETA_W'(NUM_ROWS - 1)))
  else $error("amu_cal: output first/last flags disagree with eta %0d", seen_out_eta_q);

  a_out_known :
  assert property (@(posedge clk_i) disable iff (in_reset) cal_row_valid_o |-> !out_unknown)
  else $error("amu_cal: unknown output row");

  // TOWER RESULTS
  a_masked_zero :
  assert property (@(posedge clk_i) disable iff (in_reset) cal_row_valid_o |-> masked_nonzero == '0)
  else $error("amu_cal: masked towers %h not zero in ring %0d", seen_masked_q, seen_out_eta_q);

  a_towers :
  assert property (@(posedge clk_i) disable iff (in_reset) cal_row_valid_o |-> tower_wrong == '0)
  else $error("amu_cal: towers %h of ring %0d are wrong", seen_wrong_q, seen_out_eta_q);

  a_satany :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cal_row_valid_o |-> cal_row_satany_o == (|out_sat))
  else $error("amu_cal: satany is not the OR of the saturated bits");

  // BANK CLEAR
  a_clear_held :
  assert property (@(posedge clk_i) disable iff (in_reset) clear_done_o |=> clear_done_o)
  else $error("amu_cal: clear_done fell");

  a_clear_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
      since_reset_q == CLEAR_W'(CLEAR_LIMIT) |-> clear_done_o)
  else $error("amu_cal: no clear_done %0d cycles after reset", CLEAR_LIMIT);

  // CONFIGURATION BUS
  a_read_data :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o && !cfgbus_rerr_o |-> cfgbus_rdata_o == hist_expected_q[CFGBUS_RD_LAT-1])
  else $error("amu_cal: read data %h differs from the bank model", seen_rdata_q);

  a_ready_yields :
  assert property (@(posedge clk_i) disable iff (in_reset)
      bus_accept |-> !(spec_read && spec_bank == cfgbus_bank_i))
  else $error("amu_cal: bus request taken for the bank the pipeline reads");

  a_write_stored :
  assert property (@(posedge clk_i) disable iff (in_reset)
      prev_write_q |-> !(spec_read && spec_bank == prev_write_bank_q))
  else $error("amu_cal: pipeline reads the bank of a write before it is stored");

  a_ram_shared :
  assert property (@(posedge clk_i) disable iff (in_reset) (pipe_ram_en_i & bus_ram_en_i) == '0)
  else $error("amu_cal: pipeline and bus on one RAM in the same cycle");

  a_pipe_reads :
  assert property (@(posedge clk_i) disable iff (in_reset)
      pipe_ram_en_i == (spec_read ? (BANKS'(1) << spec_bank) : '0))
  else $error("amu_cal: pipeline RAM read off the schedule");

  // TABLE ERRORS
  a_rerr_with_rvalid :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rerr_o |-> cfgbus_rvalid_o && cfgbus_rdata_o == '0)
  else $error("amu_cal: read error without read data valid and zero data");

  a_evt_err :
  assert property (@(posedge clk_i) disable iff (in_reset)
      ecc_evt_err_o == (cal_row_valid_o && cal_row_last_o && event_dead))
  else $error("amu_cal: event table error flag wrong on ring %0d", seen_out_eta_q);

endmodule
