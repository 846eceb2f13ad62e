`timescale 1ns / 1ps

module tb_lnk;

  import amu_dpi_pkg::*;

  `include "amu_defs.vh"

  import "DPI-C" function int unsigned lnk_tb_offset(input string name);
  import "DPI-C" function int unsigned lnk_tb_link_offset(
    input int snapshot,
    input int link,
    input int field
  );
  import "DPI-C" function int unsigned lnk_tb_status(
    input int unsigned locked,
    input int unsigned masked,
    input int unsigned good,
    input int unsigned skew
  );

  localparam int FRAME_WORDS = NUM_ROWS + 3;
  localparam int RING = 1024;
  localparam int RING_CLEAR_LAG = 300;
  localparam int COUNTER_MAX = 'hFFFF;
  localparam int MAX_ERRORS = 20;
  localparam bit [32:0] IDLE = {1'b1, LNK_IDLE_WORD};
  localparam int LINK_BLOCK = 'h400;
  localparam int HISTORY = 64;  // slots of remembered windows

  // fault kinds
  localparam int F_CRC = 1;
  localparam int F_DROP = 2;  // arg: first word replaced by idle
  localparam int F_NO_SOF = 3;
  localparam int F_BCID = 4;  // arg: crossing ID xor
  localparam int F_NUMBER = 5;  // arg: event number xor
  localparam int F_SILENT = 6;
  localparam int F_EARLY = 7;  // arg: frame sent this many cycles early

  typedef struct {
    longint slot;
    int link;
    int kind;
    int arg;
  } fault_t;

  typedef struct {
    bit locked;
    int skew;
    bit masked;
    int good;
    int crc_errors;
    int align_losses;
    int masked_events;
    int snap[3];
  } link_t;

  typedef struct {
    bit [31:0] num;
    bit [BCID_W-1:0] bcid;
    bit [NUM_LINKS-1:0] masked;
    bit predicted;
    bit restart;
    longint slot;
  } record_t;

  typedef struct {
    bit first;
    bit last;
    int eta;
    bit [ROW_RAW_W-1:0] data;
    longint slot;
  } row_t;

  typedef struct {
    bit write;
    int unsigned address;  // unit word address
    bit [31:0] wdata;
  } bus_op_t;

  typedef struct {
    int unsigned address;
    bit [31:0] value;
    bit [31:0] care;
  } read_exp_t;

  typedef struct {
    longint at;
    bit [31:0] num;
    bit [BCID_W-1:0] bcid;
    bit [NUM_LINKS-1:0] masked;
    bit predicted;
    bit restart;
  } port_record_t;

  typedef struct {
    longint at;  // cycle the read was taken
    int unsigned address;
    bit [31:0] value;
  } read_seen_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.25 clk = ~clk;
  // the reset falls before the first clock edge, so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  // DUT PORTS
  logic [NUM_LINKS*LINK_W-1:0] lnk_data = '0;
  logic [NUM_LINKS-1:0] lnk_ctrl = '1;
  logic [PHASE_W-1:0] tmg_phase = '0;
  logic [BCID_W-1:0] tmg_bcid = '0;
  logic tmg_run = 1'b0;
  logic tmg_resync = 1'b0;
  logic cnt_snapshot = 1'b0;
  logic bus_valid = 1'b0;
  logic bus_write = 1'b0;
  logic [CFGBUS_ADDR_W-1:0] bus_addr = '0;
  logic [CFGBUS_DATA_W-1:0] bus_wdata = '0;
  wire bus_ready;
  wire bus_rvalid;
  wire [CFGBUS_DATA_W-1:0] bus_rdata;
  wire evt_valid;
  wire [EVT_NUM_W-1:0] evt_num;
  wire [BCID_W-1:0] evt_bcid;
  wire [NUM_LINKS-1:0] evt_masked;
  wire evt_predicted;
  wire evt_restart;
  wire row_valid;
  wire row_first;
  wire row_last;
  wire [ETA_W-1:0] row_eta;
  wire [ROW_RAW_W-1:0] row_data;
  wire err_valid;
  wire [NUM_LINKS-1:0] err_links;
  wire err_cut;

  amu_lnk u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lnk_data_i         (lnk_data),
      .lnk_ctrl_i         (lnk_ctrl),
      .tmg_phase_i        (tmg_phase),
      .tmg_bcid_i         (tmg_bcid),
      .tmg_run_i          (tmg_run),
      .tmg_resync_i       (tmg_resync),
      .cnt_snapshot_i     (cnt_snapshot),
      .cfgbus_valid_i     (bus_valid),
      .cfgbus_ready_o     (bus_ready),
      .cfgbus_write_i     (bus_write),
      .cfgbus_addr_i      (bus_addr),
      .cfgbus_wdata_i     (bus_wdata),
      .cfgbus_rvalid_o    (bus_rvalid),
      .cfgbus_rdata_o     (bus_rdata),
      .lnk_evt_valid_o    (evt_valid),
      .lnk_evt_num_o      (evt_num),
      .lnk_evt_bcid_o     (evt_bcid),
      .lnk_evt_masked_o   (evt_masked),
      .lnk_evt_predicted_o(evt_predicted),
      .lnk_evt_restart_o  (evt_restart),
      .lnk_row_valid_o    (row_valid),
      .lnk_row_first_o    (row_first),
      .lnk_row_last_o     (row_last),
      .lnk_row_eta_o      (row_eta),
      .lnk_row_data_o     (row_data),
      .lnk_err_valid_o    (err_valid),
      .lnk_err_links_o    (err_links),
      .lnk_err_cut_o      (err_cut)
  );

  // BENCH STATE
  string test_name;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;  // cycle whose inputs are on the pins
  longint watchdog = 400000;

  // stimulus controls, changed by the test between clock edges
  int skew[NUM_LINKS];
  bit link_on[NUM_LINKS];
  longint traffic_from = 1 << 30;  // first slot with frames
  longint traffic_to = 1 << 30;  // first slot without frames
  int gen_window = LNK_WINDOW_RESET;  // window the senders aim at
  fault_t faults[$];
  longint num_slot0 = 0;  // senders number slot num_slot0 as num_base
  bit [31:0] num_base = 0;
  longint run_from_slot = -1;  // raise tmg_run at this slot start
  bit resync_request = 1'b0;
  bit snapshot_request = 1'b0;
  longint phase_base = 0;  // cycle of slot 0 on the current phase
  longint orbit_marks[$];  // slots that begin at an orbit marker, in order

  // Tests that move the phase turn the reference off and check their own
  // links (hand_links) by hand, because the reference has no cut or slot 0.
  bit hand_checked = 1'b0;
  bit [NUM_LINKS-1:0] hand_links = '0;
  read_seen_t reads_seen[$];

  // link words by cycle
  bit [32:0] ring[NUM_LINKS][RING];

  // REFERENCE STATE
  link_t lk[NUM_LINKS];
  bit count_loaded;
  bit [31:0] count;
  bit [31:0] predicted_next;
  bit restart_pending;
  bit previous_differ;
  bit [31:0] previous_vote;
  bit [31:0] last_event;
  bit [NUM_LINKS-1:0] last_mask;
  int window_reg;
  int slot_window[HISTORY];
  longint slot_opened[HISTORY];  // slot whose window has opened, by history entry
  bit slot_refused[HISTORY];  // its opening came by the tag cycle of the window before
  longint window_tag;  // tag cycle of the latest window opened
  longint event_tag;  // tag cycle of the latest started event
  longint run_since = -1;
  bit ran;  // run has been high since reset
  longint first_run_slot;  // slot of the first marker after the sweep
  longint next_slot = 0;
  longint quiet_lo = 0;
  longint quiet_hi = 0;
  int events_started = 0;

  record_t rec_exp[longint];
  row_t row_exp[longint];
  bit [NUM_LINKS-1:0] err_exp[longint];
  record_t rec_seen[longint];  // by slot, for the tests' own checks
  port_record_t port_records[$];  // every link record at the ports
  longint port_first_rows[$];  // cycle of every row 0 at the ports

  bus_op_t bus_now[$];  // issued at once
  int unsigned bus_quiet[$];  // reads issued in quiet windows
  read_exp_t read_pending[$];

  // SLOT ARITHMETIC
  function automatic longint slot_start(longint slot);
    return phase_base + slot * SLOT_CYCLES;
  endfunction

  function automatic bit [BCID_W-1:0] slot_bcid(longint slot);
    longint since = slot;
    foreach (orbit_marks[index]) if (orbit_marks[index] <= slot) since = slot - orbit_marks[index];
    return BCID_W'((since * SLOT_CROSSINGS) % ORBIT_CROSSINGS);
  endfunction

  function automatic int window_of(longint slot);
    return slot_window[int'(slot % HISTORY)];
  endfunction

  function automatic longint record_cycle(longint slot);
    return slot_start(slot) + window_of(slot) + LNK_DLY;
  endfunction

  function automatic bit [32:0] word_at(int link, longint at);
    return ring[link][int'(at % RING)];
  endfunction

  function automatic bit is_sof(bit [32:0] word, bit [BCID_W-1:0] bcid);
    return word[32] && word[31:24] == LNK_SOF_CODE && word[23:12] == '0 && word[11:0] == bcid;
  endfunction

  function automatic int saturate(int value);
    return value >= COUNTER_MAX ? COUNTER_MAX : value + 1;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("cycle %0d: %s", cycle, text);
  endfunction

  // FRAME GENERATION
  function automatic bit [31:0] sender_number(longint slot);
    return num_base + 32'(slot - num_slot0);
  endfunction

  function automatic void make_frame(longint slot, int link);
    bit [32:0] words[FRAME_WORDS];
    bit [31:0] crc = 0;
    longint first = slot_start(slot) + gen_window - skew[link];
    int drop_from = FRAME_WORDS;
    bit silent = 1'b0;

    words[0] = {1'b1, LNK_SOF_CODE, 12'd0, slot_bcid(slot)};
    words[1] = {1'b0, sender_number(slot)};
    for (int eta = 0; eta < NUM_ROWS; eta++) words[2+eta] = {1'b0, $urandom()};
    foreach (faults[index]) begin
      if (faults[index].slot != slot || faults[index].link != link) continue;
      case (faults[index].kind)
        F_BCID: words[0][11:0] ^= 12'(faults[index].arg);
        F_NUMBER: words[1][31:0] ^= 32'(faults[index].arg);
        F_EARLY: first -= faults[index].arg;
        default: ;
      endcase
    end
    for (int index = 0; index < FRAME_WORDS - 1; index++) begin
      crc = amu_dpi_crc32_word(crc, 64'(words[index][31:0]), 4);
    end
    words[FRAME_WORDS-1] = {1'b0, crc};
    foreach (faults[index]) begin
      if (faults[index].slot != slot || faults[index].link != link) continue;
      case (faults[index].kind)
        F_CRC: words[FRAME_WORDS-1][0] ^= 1'b1;
        F_DROP: drop_from = faults[index].arg;
        F_NO_SOF: words[0] = IDLE;
        F_SILENT: silent = 1'b1;
        default: ;
      endcase
    end
    if (silent) return;
    for (int index = 0; index < FRAME_WORDS; index++) begin
      ring[link][int'((first + index) % RING)] = index >= drop_from ? IDLE : words[index];
    end
  endfunction

  // REFERENCE
  function automatic void reference_reset();
    foreach (lk[link]) begin
      lk[link] = '{default: 0};
      lk[link].masked = 1'b1;
    end
    count_loaded = 1'b0;
    count = 0;
    predicted_next = 0;
    restart_pending = 1'b1;
    previous_differ = 1'b0;
    previous_vote = 0;
    last_event = 0;
    last_mask = '1;
    window_reg = LNK_WINDOW_RESET;
    window_tag = -(longint'(1) << 40);
    event_tag = -(longint'(1) << 40);
    ran = 1'b0;
    first_run_slot = -1;
    rec_exp.delete();
    row_exp.delete();
    err_exp.delete();
  endfunction

  // One slot of every link, decided at its record cycle from the whole frame.
  // A numbered slot uses up a number, and only a started one sends its event.
  // Without framed only the start-of-frame words are checked.
  function automatic void reference_slot(longint slot, bit started, bit numbered, bit framed);
    int window = window_of(slot);
    longint latest = slot_start(slot) + window;
    bit [BCID_W-1:0] bcid = slot_bcid(slot);
    bit checked[NUM_LINKS];
    longint position[NUM_LINKS];
    bit [NUM_LINKS-1:0] mask;
    bit [NUM_LINKS-1:0] errored = '0;
    int voters = 0;
    int ones[32];
    bit [31:0] vote = 0;
    bit [31:0] number;
    bit predicted = 1'b0;
    record_t record;
    longint row0 = latest + 2 + LNK_DLY;
    longint open_at = latest - LNK_SKEW_MAX;

    foreach (ones[bit_index]) ones[bit_index] = 0;

    // The run rises in the cycle after its marker, and the window of the
    // slot at the first marker after the sweep opens at the marker.
    if (slot == first_run_slot && open_at < slot_start(slot) - 1) open_at = slot_start(slot) - 1;

    // HEADER
    for (int link = 0; link < NUM_LINKS; link++) begin
      checked[link] = 1'b0;
      if (lk[link].locked) begin
        position[link] = latest - lk[link].skew;
        if (position[link] < open_at) begin
          // not checked in this slot, state kept
        end else if (is_sof(word_at(link, position[link]), bcid)) begin
          checked[link] = 1'b1;
        end else begin
          errored[link] = 1'b1;
          lk[link].locked = 1'b0;
          lk[link].masked = 1'b1;
          lk[link].good = 0;
          lk[link].align_losses = saturate(lk[link].align_losses);
        end
      end else begin
        for (longint at = open_at; at <= latest; at++) begin
          if (is_sof(word_at(link, at), bcid)) begin
            checked[link] = 1'b1;
            position[link] = at;
            lk[link].locked = 1'b1;
            lk[link].skew = int'(latest - at);
            break;
          end
        end
      end
      if (checked[link]) begin
        bit [31:0] word1 = word_at(link, position[link] + 1);
        voters++;
        for (int bit_index = 0; bit_index < 32; bit_index++) ones[bit_index] += word1[bit_index];
      end
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) vote[bit_index] = 2 * ones[bit_index] > voters;

    // Word 1 of a frame that is not taken in full casts no vote.
    if (!framed) voters = 0;

    // EVENT NUMBER
    number = 0;
    if (numbered) begin
      if (!count_loaded) begin
        if (voters > 0) begin
          count_loaded = 1'b1;
          number = vote;
          previous_differ = 1'b0;
        end else begin
          number = predicted_next;
          predicted_next++;
          predicted = 1'b1;
        end
      end else if (voters > 0 && vote != count + 1) begin
        if (previous_differ && vote == previous_vote + 1) begin
          number = vote;
          previous_differ = 1'b0;
        end else begin
          number = count + 1;
          previous_differ = 1'b1;
          previous_vote = vote;
        end
      end else begin
        number = count + 1;
        previous_differ = 1'b0;
      end
      if (!predicted) count = number;
    end

    // MASK AT THE HEADER
    for (int link = 0; link < NUM_LINKS; link++) begin
      mask[link] = lk[link].masked;
      if (checked[link] && count_loaded && started
          && word_at(link, position[link] + 1) != {1'b0, number}) begin
        mask[link] = 1'b1;
        errored[link] = 1'b1;
        lk[link].align_losses = saturate(lk[link].align_losses);
        checked[link] = 1'b0;  // not a good frame, still locked
        lk[link].good = 0;
      end
    end

    // ROWS
    for (int eta = 0; eta < NUM_ROWS; eta++) begin
      row_t row;
      row.first = eta == 0;
      row.last = eta == NUM_ROWS - 1;
      row.eta = eta;
      row.slot = slot;
      row.data = '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        bit [32:0] word = word_at(link, latest - lk[link].skew + 2 + eta);
        if (!mask[link] && lk[link].locked && !word[32]) row.data[link*LINK_W+:LINK_W] = word[31:0];
      end
      if (started) row_exp[row0+eta] = row;
    end

    // TRAILER AND RECOVERY
    for (int link = 0; link < NUM_LINKS; link++) begin
      bit missing = 1'b0;
      bit crc_bad = 1'b0;
      bit [31:0] crc = 0;
      bit [32:0] trailer;
      if (!checked[link] || !framed) continue;
      for (int index = 2; index < FRAME_WORDS; index++) begin
        missing |= word_at(link, position[link] + index)[32];
      end
      for (int index = 0; index < FRAME_WORDS - 1; index++) begin
        crc = amu_dpi_crc32_word(crc, 64'(word_at(link, position[link] + index)), 4);
      end
      trailer = word_at(link, position[link] + FRAME_WORDS - 1);
      crc_bad = !missing && trailer[31:0] != crc;
      if (crc_bad) lk[link].crc_errors = saturate(lk[link].crc_errors);
      if (missing || crc_bad) begin
        errored[link] = 1'b1;
        lk[link].masked = 1'b1;
        lk[link].good = 0;
      end else begin
        if (lk[link].good < LNK_RECOVER_FRAMES) lk[link].good++;
        if (lk[link].good == LNK_RECOVER_FRAMES) lk[link].masked = 1'b0;
      end
    end

    quiet_lo = row0 + NUM_ROWS + LNK_ERR_LAG;
    if (!started) return;

    // RECORD AND ERROR RECORD
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (mask[link]) lk[link].masked_events = saturate(lk[link].masked_events);
    end
    record.num = number;
    record.bcid = bcid;
    record.masked = mask;
    record.predicted = predicted;
    record.restart = restart_pending;
    record.slot = slot;
    restart_pending = 1'b0;
    last_event = number;
    last_mask = mask;
    events_started++;
    rec_exp[row0-LNK_REC_LEAD] = record;
    rec_seen[slot] = record;
    err_exp[row0+NUM_ROWS-1+LNK_ERR_LAG] = errored;
  endfunction

  // Register value expected now, unit word address
  function automatic void expected_register(int unsigned address, output bit [31:0] value,
                                            output bit [31:0] care);
    int unsigned host = address * 4 + LINK_BLOCK;
    value = 0;
    care  = '1;
    if (host == lnk_tb_offset("LNK_WINDOW")) value = window_reg;
    else if (host == lnk_tb_offset("LNK_LOCKED_LO") || host == lnk_tb_offset("LNK_LOCKED_HI")) begin
      bit [63:0] locked = 0;
      foreach (lk[link]) locked[link] = lk[link].locked;
      value = host == lnk_tb_offset("LNK_LOCKED_LO") ? locked[31:0] : locked[63:32];
    end else if (host == lnk_tb_offset("LNK_MASKED_LO")) value = last_mask[31:0];
    else if (host == lnk_tb_offset("LNK_MASKED_HI")) value = 32'(last_mask[NUM_LINKS-1:32]);
    else if (host == lnk_tb_offset("LNK_COUNT_STATUS")) value = count_loaded;
    else if (host == lnk_tb_offset("LNK_LAST_EVENT")) value = last_event;
    else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        for (int field = 0; field < 4; field++) begin
          if (host == lnk_tb_link_offset(0, link, field)) begin
            case (field)
              0: value = lk[link].crc_errors;
              1: value = lk[link].align_losses;
              2: value = lk[link].masked_events;
              default: begin
                value = lnk_tb_status(lk[link].locked, lk[link].masked, lk[link].good, lk[link].skew);
                if (!lk[link].locked) care[12:8] = '0;  // skew of an unlocked link is free
              end
            endcase
            return;
          end
          if (field < 3 && host == lnk_tb_link_offset(1, link, field)) begin
            value = lk[link].snap[field];
            return;
          end
        end
      end
      fail($sformatf("bench asked for unknown register 0x%0h", host));
    end
  endfunction

  function automatic int unsigned unit_address(int unsigned host);
    return (host - LINK_BLOCK) >> 2;
  endfunction

  // Quiet window end: the next latest allowed arrival, or earlier where a
  // link of the next slot changes state at its own arrival (a lock, or a
  // header fault of a locked link)
  function automatic longint quiet_end(longint slot);
    longint latest = slot_start(slot) + window_reg;
    longint limit = latest;
    bit [BCID_W-1:0] bcid = slot_bcid(slot);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (lk[link].locked) begin
        longint at = latest - lk[link].skew;
        bit [32:0] word1 = word_at(link, at + 1);
        if (!is_sof(word_at(link, at), bcid) || (count_loaded && word1[31:0] != count + 1)) begin
          if (at < limit) limit = at;
        end
        continue;
      end
      for (longint at = latest - LNK_SKEW_MAX; at < limit; at++) begin
        if (word_at(link, at)[32] && word_at(link, at)[31:24] == LNK_SOF_CODE) begin
          limit = at;
          break;
        end
      end
    end
    return limit;
  endfunction

  // LINK RECORDS AND ROW 0 AT THE PORTS
  always @(posedge clk) begin
    if (rst_n && evt_valid === 1'b1)
      port_records.push_back('{cycle, evt_num, evt_bcid, evt_masked, evt_predicted, evt_restart});
    if (rst_n && row_valid === 1'b1 && row_first === 1'b1) port_first_rows.push_back(cycle);
  end

  // CYCLE LOOP
  bit [31:0] read_value;
  bit [31:0] read_care;
  bit rows_failing = 1'b0;

  always @(posedge clk) begin
    automatic longint now = cycle;
    automatic bit row_presence_bad = 1'b0;

    // OUTPUTS OF THE CYCLE THAT ENDS
    if (rst_n) begin
      while (!hand_checked && next_slot >= 0) begin
        automatic int entry = int'(next_slot % HISTORY);
        automatic bit opened = slot_opened[entry] == next_slot;
        automatic bit running;
        automatic bit started;
        automatic longint since;

        // slot without a window
        if (opened ? slot_refused[entry] : now >= slot_start(next_slot) + SLOT_CYCLES - LNK_SKEW_MAX) begin
          if ($test$plusargs("verbose")) $display("cycle %0d: slot %0d has no window", now, next_slot);
          next_slot++;
          continue;
        end
        if (!opened || record_cycle(next_slot) > now) break;

        running = tmg_run && run_since >= 0 && run_since <= slot_start(next_slot)
            && record_cycle(next_slot) == now;
        since = now - event_tag;
        started = running && since >= NUM_ROWS + 14;
        reference_slot(next_slot, started, running, since >= NUM_ROWS + 4);
        if (started) event_tag = now;
        if ($test$plusargs("verbose"))
          $display("cycle %0d: slot %0d running %0d started %0d quiet %0d..%0d", now, next_slot,
                   running, started, quiet_lo, quiet_end(next_slot + 1));
        quiet_hi = quiet_end(next_slot + 1);
        next_slot++;
      end
      if ($test$plusargs("verbose") && evt_valid === 1'b1)
        $display("cycle %0d: record num %0d bcid %0d mask %h", now, evt_num, evt_bcid, evt_masked);
      if ($test$plusargs("verbose") && row_valid === 1'b1 && (row_first || row_last))
        $display("cycle %0d: row %0d", now, row_eta);
      if (hand_checked) begin
        if (err_valid === 1'b1) begin
          checks++;
          if ((err_links & hand_links) !== '0)
            fail($sformatf("error record %h errors a hand-checked link (%h)", err_links, hand_links));
        end
      end else begin
        // link record
        if (rec_exp.exists(now)) begin
          automatic record_t want = rec_exp[now];
          checks++;
          if (!evt_valid) fail($sformatf("no link record for slot %0d", want.slot));
          else if (evt_num !== want.num || evt_bcid !== want.bcid || evt_masked !== want.masked
                   || evt_predicted !== want.predicted || evt_restart !== want.restart)
            fail($sformatf(
                 "record of slot %0d: seen num %0d bcid %0d mask %h pred %0d restart %0d, expected num %0d bcid %0d mask %h pred %0d restart %0d",
                 want.slot, evt_num, evt_bcid, evt_masked, evt_predicted, evt_restart, want.num,
                 want.bcid, want.masked, want.predicted, want.restart));
          rec_exp.delete(now);
        end else if (evt_valid === 1'b1) begin
          fail($sformatf("unexpected link record num %0d bcid %0d", evt_num, evt_bcid));
        end
        // rows, a run of missing or unexpected rows reported at its first
        if (row_exp.exists(now)) begin
          automatic row_t want = row_exp[now];
          checks++;
          if (row_valid !== 1'b1) begin
            if (!rows_failing) fail($sformatf("slot %0d: rows missing from row %0d", want.slot, want.eta));
            row_presence_bad = 1'b1;
          end else if (row_first !== want.first || row_last !== want.last || row_eta !== want.eta)
            fail($sformatf("slot %0d: row %0d sideband first %b last %b eta %0d", want.slot,
                           want.eta, row_first, row_last, row_eta));
          else if (row_data !== want.data) begin
            for (int link = 0; link < NUM_LINKS; link++) begin
              if (row_data[link*LINK_W+:LINK_W] !== want.data[link*LINK_W+:LINK_W]) begin
                fail($sformatf("slot %0d row %0d link %0d: seen %h expected %h", want.slot,
                               want.eta, link, row_data[link*LINK_W+:LINK_W],
                               want.data[link*LINK_W+:LINK_W]));
                break;
              end
            end
          end
          row_exp.delete(now);
        end else if (row_valid === 1'b1) begin
          if (!rows_failing) fail($sformatf("unexpected rows from eta %0d", row_eta));
          row_presence_bad = 1'b1;
        end
        rows_failing = row_presence_bad;
        // error record
        if (err_exp.exists(now)) begin
          checks++;
          if (err_valid !== 1'b1) fail("error record missing");
          else if (err_links !== err_exp[now])
            fail($sformatf("error record: seen %h expected %h", err_links, err_exp[now]));
          // the tests under the reference never move the phase, so no event is cut
          else if (err_cut !== 1'b0) fail("error record with the cut flag");
          err_exp.delete(now);
        end else if (err_valid === 1'b1) begin
          fail($sformatf("unexpected error record %h", err_links));
        end
      end

      // register reads
      if (bus_rvalid === 1'b1) begin
        if (read_pending.size() == 0) fail("read data without a read");
        else begin
          automatic read_exp_t want = read_pending.pop_front();
          checks++;
          if (hand_checked) reads_seen.push_back('{now - CFGBUS_RD_LAT, want.address, bus_rdata});
          if ((bus_rdata & want.care) !== (want.value & want.care))
            fail($sformatf("register 0x%0h: seen %h expected %h (care %h)",
                           want.address * 4 + LINK_BLOCK, bus_rdata, want.value, want.care));
        end
      end
    end

    // INPUTS OF THE NEXT CYCLE
    cycle <= now + 1;
    begin
      automatic longint next = now + 1;
      automatic int phase = int'((next - phase_base) % SLOT_CYCLES);
      automatic longint slot = (next - phase_base) / SLOT_CYCLES;
      automatic bit [NUM_LINKS*LINK_W-1:0] data;
      automatic bit [NUM_LINKS-1:0] ctrl;

      // WINDOW OF EACH SLOT
      // A slot keeps the WINDOW in force when its window opens, which under a
      // WINDOW below LNK_SKEW_MAX is in the slot before it. An opening at or
      // before the tag cycle of the window before it is refused, and a slot
      // that has not opened by phase SLOT_CYCLES - LNK_SKEW_MAX has no window.
      if (phase == (window_reg + SLOT_CYCLES - LNK_SKEW_MAX) % SLOT_CYCLES) begin
        automatic longint target = window_reg < LNK_SKEW_MAX ? slot + 1 : slot;
        automatic int entry = int'(target % HISTORY);
        if (slot_opened[entry] != target) begin
          slot_window[entry] = window_reg;
          slot_opened[entry] = target;
          slot_refused[entry] = next <= window_tag;
          if (!slot_refused[entry]) window_tag = slot_start(target) + window_reg + LNK_DLY;
        end
      end

      if (phase == 0) begin
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (link_on[link] && slot + 1 >= traffic_from && slot + 1 < traffic_to) begin
            make_frame(slot + 1, link);
          end
        end
        if (slot == run_from_slot) begin
          tmg_run <= 1'b1;
          run_since = next;
          if (!ran) first_run_slot = slot;
          ran = 1'b1;
        end
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        automatic bit [32:0] word = word_at(link, next);
        data[link*LINK_W+:LINK_W] = word[31:0];
        ctrl[link] = word[32];
        ring[link][int'((next + RING - RING_CLEAR_LAG) % RING)] = IDLE;
      end
      lnk_data  <= data;
      lnk_ctrl  <= ctrl;
      tmg_phase <= PHASE_W'(phase);
      tmg_bcid  <= slot_bcid(slot);

      tmg_resync <= 1'b0;
      if (resync_request) begin
        resync_request = 1'b0;
        tmg_resync <= 1'b1;
        tmg_run <= 1'b0;
        run_since = -1;
        count_loaded = 1'b0;
        predicted_next = 0;
        restart_pending = 1'b1;
        previous_differ = 1'b0;
      end

      cnt_snapshot <= 1'b0;
      if (snapshot_request && rst_n && next >= quiet_lo && next < quiet_hi) begin
        snapshot_request = 1'b0;
        cnt_snapshot <= 1'b1;
        if ($test$plusargs("verbose")) $display("snapshot in cycle %0d", next);
        foreach (lk[link]) begin
          lk[link].snap[0] = lk[link].crc_errors;
          lk[link].snap[1] = lk[link].align_losses;
          lk[link].snap[2] = lk[link].masked_events;
        end
      end

      bus_valid <= 1'b0;
      bus_write <= 1'b0;
      if (rst_n && bus_now.size() > 0) begin
        automatic bus_op_t op = bus_now.pop_front();
        bus_valid <= 1'b1;
        bus_write <= op.write;
        bus_addr  <= CFGBUS_ADDR_W'(op.address);
        bus_wdata <= op.wdata;
        if (op.write) begin
          if (op.address == unit_address(lnk_tb_offset("LNK_WINDOW"))) window_reg = op.wdata[6:0];
        end else begin
          if (hand_checked) {read_value, read_care} = '0;
          else expected_register(op.address, read_value, read_care);
          read_pending.push_back('{op.address, read_value, read_care});
        end
      end else if (rst_n && bus_quiet.size() > 0 && next >= quiet_lo && next + 2 < quiet_hi) begin
        automatic int unsigned address = bus_quiet.pop_front();
        bus_valid <= 1'b1;
        bus_addr  <= CFGBUS_ADDR_W'(address);
        expected_register(address, read_value, read_care);
        read_pending.push_back('{address, read_value, read_care});
      end

      if (next > watchdog) begin
        $error("cycle watchdog expired at %0d", next);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // TEST HELPERS
  task automatic wait_cycle(longint at);
    while (cycle < at) @(negedge clk);
  endtask

  task automatic wait_slot(longint slot);
    wait_cycle(slot_start(slot));
  endtask

  task automatic add_fault(longint slot, int link, int kind, int arg = 0);
    if ($test$plusargs("verbose"))
      $display("fault slot %0d (S %0d) link %0d kind %0d arg %0d", slot, slot_start(slot), link, kind, arg);
    faults.push_back('{slot, link, kind, arg});
  endtask

  // Reads every register of the block in quiet windows and waits for them
  task automatic check_registers(bit links = 1'b1);
    string names[7] = '{
        "LNK_WINDOW",
        "LNK_LOCKED_LO",
        "LNK_LOCKED_HI",
        "LNK_MASKED_LO",
        "LNK_MASKED_HI",
        "LNK_COUNT_STATUS",
        "LNK_LAST_EVENT"
    };
    snapshot_request = 1'b1;
    foreach (names[index]) bus_quiet.push_back(unit_address(lnk_tb_offset(names[index])));
    while (snapshot_request) @(negedge clk);
    if (links) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        for (int field = 0; field < 4; field++) begin
          bus_quiet.push_back(unit_address(lnk_tb_link_offset(0, link, field)));
        end
        for (int field = 0; field < 3; field++) begin
          bus_quiet.push_back(unit_address(lnk_tb_link_offset(1, link, field)));
        end
      end
    end
    while (bus_quiet.size() > 0 || read_pending.size() > 0) @(negedge clk);
  endtask

  task automatic bus_write_now(int unsigned host, bit [31:0] value);
    bus_now.push_back('{1'b1, unit_address(host), value});
  endtask

  task automatic bus_read_now(int unsigned host);
    bus_now.push_back('{1'b0, unit_address(host), 32'd0});
  endtask

  // hand-derived record facts, a check on the reference as much as the DUT
  task automatic expect_record(longint slot, bit [31:0] num, int link, bit masked);
    checks++;
    if (!rec_seen.exists(slot)) fail($sformatf("slot %0d was not started", slot));
    else if (rec_seen[slot].num != num || rec_seen[slot].masked[link] != masked)
      fail($sformatf("hand check slot %0d: reference num %0d mask[%0d] %0d, hand num %0d mask %0d",
                     slot, rec_seen[slot].num, link, rec_seen[slot].masked[link], num, masked));
  endtask

  task automatic start_traffic(longint slot);
    traffic_from = slot;
    num_slot0 = slot;
    run_from_slot = slot;
  endtask

  task automatic random_skews();
    foreach (skew[link]) skew[link] = $urandom_range(LNK_SKEW_MAX, 0);
    skew[$urandom_range(NUM_LINKS - 1, 0)] = 0;
    skew[$urandom_range(NUM_LINKS - 1, 0)] = LNK_SKEW_MAX;
  endtask

  task automatic random_faults(longint first, longint last, int per_mille);
    for (longint slot = first; slot < last; slot++) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if ($urandom_range(999, 0) < per_mille) begin
          int kind = $urandom_range(F_SILENT, F_CRC);
          int arg = 0;
          case (kind)
            F_DROP: arg = $urandom_range(FRAME_WORDS - 1, 2);
            F_BCID: arg = 1 << $urandom_range(BCID_W - 1, 0);
            F_NUMBER: arg = 1 << $urandom_range(31, 0);
            default: ;
          endcase
          add_fault(slot, link, kind, arg);
        end
      end
    end
  endtask

  // Stops events with a resync in cycle resync_at, writes WINDOW two cycles
  // later and restarts events at slot with a marker in phase. The write must
  // come before the window of slot opens, so that no window moves under it.
  task automatic restart_under(int window, longint resync_at, longint slot);
    if (resync_at + 2 >= slot_start(slot) + window - LNK_SKEW_MAX)
      fail($sformatf("WINDOW %0d written in cycle %0d, after the window of slot %0d opened", window,
                     resync_at + 2, slot));
    wait_cycle(resync_at - 1);
    resync_request = 1'b1;
    wait_cycle(resync_at + 1);
    bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
    gen_window = window;
    while (orbit_marks.size() > 1) void'(orbit_marks.pop_front());
    orbit_marks.push_back(slot);
    run_from_slot = slot;
  endtask

  // WINDOW write on the pins in cycle at, which must be taken there
  task automatic window_write_at(longint at, int window);
    wait_cycle(at - 1);
    bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
    wait_cycle(at);
    checks++;
    if (bus_ready !== 1'b1) fail($sformatf("WINDOW write in cycle %0d not taken", at));
  endtask

  function automatic bit record_in(longint at, output port_record_t seen);
    foreach (port_records[index]) begin
      if (port_records[index].at == at) begin
        seen = port_records[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The record that restarts events at slot, number 0 with the restart flag
  function automatic void check_restart_record(longint slot, int window, bit [BCID_W-1:0] bcid,
                                               string point);
    port_record_t seen;
    checks++;
    if (!record_in(slot_start(slot) + window + LNK_DLY, seen) || seen.num !== 0
        || seen.restart !== 1'b1 || seen.bcid !== bcid)
      fail($sformatf("%s: no restart record of slot %0d in cycle %0d", point, slot,
                     slot_start(slot) + window + LNK_DLY));
  endfunction

  // Every row 0 in cycles from to to - 1 has its link record LNK_REC_LEAD
  // cycles before, and every record there its row 0 as many cycles after.
  function automatic void check_record_rows(longint from, longint to, string point);
    bit record_at[longint];
    bit row0_at[longint];
    foreach (port_records[index]) record_at[port_records[index].at] = 1'b1;
    foreach (port_first_rows[index]) row0_at[port_first_rows[index]] = 1'b1;
    foreach (port_first_rows[index]) begin
      automatic longint at = port_first_rows[index];
      if (at < from || at >= to) continue;
      checks++;
      if (!record_at.exists(at - LNK_REC_LEAD))
        fail($sformatf("%s: row 0 in cycle %0d without a link record in cycle %0d", point, at,
                       at - LNK_REC_LEAD));
    end
    foreach (port_records[index]) begin
      automatic longint at = port_records[index].at;
      if (at < from || at >= to) continue;
      checks++;
      if (!row0_at.exists(at + LNK_REC_LEAD))
        fail($sformatf("%s: link record in cycle %0d without row 0 in cycle %0d", point, at,
                       at + LNK_REC_LEAD));
    end
  endfunction

  // WINDOW WRITE DRAWS
  // The specification names no cycle in which a WINDOW write comes in force
  // for a window. A write whose handshake at the unit's bus is in cycle w is
  // in the register from w + 1, so a drawn write keeps every opening and tag
  // cycle that its test depends on more than WRITE_SETTLE + WRITE_MARGIN
  // cycles away from w + 1.
  localparam int WRITE_SETTLE = 2;  // either side of w + 1, as the marker test allows
  localparam int WRITE_MARGIN = 3;

  // Draws of a test from the simulator seed alone, so that processes added
  // elsewhere in the bench do not move them
  task automatic own_draws();
    process::self().srandom($get_initial_random_seed());
    num_base = $urandom();
  endtask

  function automatic bit write_clear(longint at, const ref longint critical[$]);
    foreach (critical[index]) begin
      if (critical[index] >= at + 1 - WRITE_SETTLE - WRITE_MARGIN
          && critical[index] <= at + 1 + WRITE_SETTLE + WRITE_MARGIN)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // A write cycle from first to last, drawn evenly among those clear of
  // every critical cycle, or -1 when none is
  function automatic longint draw_write(longint first, longint last, const ref longint critical[$]);
    longint clear[$];
    for (longint at = first; at <= last; at++) if (write_clear(at, critical)) clear.push_back(at);
    if (clear.size() == 0) return -1;
    return clear[$urandom_range(clear.size() - 1, 0)];
  endfunction

  `include "dv/tb/lnk/tb_lnk_window_random.svh"
  `include "dv/tb/lnk/tb_lnk_window_marker.svh"
  `include "dv/tb/lnk/tb_lnk_marker_vote.svh"
  `include "dv/tb/lnk/tb_lnk_two_markers.svh"

  // TESTS
  initial begin
    longint first;
    int link;
    int events;

    if (!$value$plusargs("test=%s", test_name)) test_name = "skew_random";
    if (!$value$plusargs("events=%d", events)) events = 60;
    reference_reset();
    foreach (slot_window[index]) slot_window[index] = LNK_WINDOW_RESET;
    foreach (slot_opened[index]) slot_opened[index] = -1;
    foreach (ring[link_index, at]) ring[link_index][at] = IDLE;
    foreach (skew[index]) skew[index] = 0;
    foreach (link_on[index]) link_on[index] = 1'b1;
    num_base = $urandom();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    first = cycle / SLOT_CYCLES + 3;

    case (test_name)
      "skew_random": begin
        random_skews();
        start_traffic(first);
        wait_slot(first + 20);
        check_registers();
        wait_slot(first + events);
        check_registers();
      end

      "skew_zero", "skew_max": begin
        foreach (skew[index]) skew[index] = test_name == "skew_zero" ? 0 : LNK_SKEW_MAX;
        start_traffic(first);
        wait_slot(first + 20);
        check_registers();
        wait_slot(first + events);
      end

      "errors_random": begin
        random_skews();
        random_faults(first + 18, first + events, 8);
        start_traffic(first);
        for (int block = 1; block <= 4; block++) begin
          wait_slot(first + 18 + (events - 18) * block / 4);
          check_registers();
        end
        wait_slot(first + events + 20);
        check_registers();
      end

      "crc_recovery": begin
        random_skews();
        link = 5;
        add_fault(first + 30, link, F_CRC);
        add_fault(first + 46, link, F_CRC);  // 15 good frames in between
        start_traffic(first);
        wait_slot(first + 31);
        check_registers();
        wait_slot(first + 70);
        check_registers();
        expect_record(first + 16, num_base + 16, link, 1'b0);
        expect_record(first + 30, num_base + 30, link, 1'b0);
        expect_record(first + 31, num_base + 31, link, 1'b1);
        expect_record(first + 46, num_base + 46, link, 1'b1);
        expect_record(first + 47, num_base + 47, link, 1'b1);
        expect_record(first + 62, num_base + 62, link, 1'b1);
        expect_record(first + 63, num_base + 63, link, 1'b0);
      end

      "dropout": begin
        random_skews();
        link = 7;
        add_fault(first + 25, link, F_DROP, 2 + NUM_ROWS / 2);
        add_fault(first + 26, link, F_SILENT);
        add_fault(first + 30, 30, F_DROP, FRAME_WORDS - 1);  // trailer only
        start_traffic(first);
        wait_slot(first + 28);
        check_registers();
        wait_slot(first + 50);
        check_registers();
        expect_record(first + 25, num_base + 25, link, 1'b0);
        expect_record(first + 26, num_base + 26, link, 1'b1);
        expect_record(first + 42, num_base + 42, link, 1'b1);
        expect_record(first + 43, num_base + 43, link, 1'b0);
      end

      "sof_missing", "bcid_wrong", "early_sof": begin
        random_skews();
        link = 11;
        if (skew[link] == LNK_SKEW_MAX) skew[link] = 3;
        add_fault(first + 25, link,
                  test_name == "sof_missing" ? F_NO_SOF : test_name == "bcid_wrong" ? F_BCID : F_EARLY,
                  1);
        start_traffic(first);
        wait_slot(first + 27);
        check_registers();
        wait_slot(first + 50);
        check_registers();
        expect_record(first + 24, num_base + 24, link, 1'b0);
        expect_record(first + 25, num_base + 25, link, 1'b1);
        expect_record(first + 41, num_base + 41, link, 1'b1);
        expect_record(first + 42, num_base + 42, link, 1'b0);
      end

      "number_wrong", "link0_bit_error": begin
        random_skews();
        link = test_name == "number_wrong" ? 20 : 0;
        add_fault(first + 25, link, F_NUMBER, test_name == "number_wrong" ? 'h35 : 'h10);
        add_fault(first + 30, NUM_LINKS - 1, F_NUMBER, 'h1);
        start_traffic(first);
        wait_slot(first + 27);
        check_registers();
        wait_slot(first + 40);
        expect_record(first + 25, num_base + 25, link, 1'b1);
        expect_record(first + 25, num_base + 25, link + 1, 1'b0);
        expect_record(first + 26, num_base + 26, link, 1'b0);
      end

      "startup_solo": begin
        random_skews();
        for (int index = 1; index < NUM_LINKS; index++) add_fault(first, index, F_SILENT);
        add_fault(first, 0, F_NUMBER, 'h5A5);
        start_traffic(first);
        wait_slot(first + 5);
        check_registers();
        wait_slot(first + 30);
        check_registers();
        expect_record(first, num_base ^ 'h5A5, 0, 1'b1);
        expect_record(first + 1, (num_base ^ 'h5A5) + 1, 3, 1'b1);
        expect_record(first + 2, num_base + 2, 3, 1'b1);
        expect_record(first + 17, num_base + 17, 3, 1'b1);
        expect_record(first + 18, num_base + 18, 3, 1'b0);
        expect_record(first + 17, num_base + 17, 0, 1'b1);
        expect_record(first + 18, num_base + 18, 0, 1'b0);
      end

      "predicted_start": begin
        random_skews();
        start_traffic(first);
        traffic_from = first + 4;
        num_slot0 = first + 4;
        run_from_slot = first;
        wait_slot(first + 2);
        check_registers(1'b0);
        wait_slot(first + 30);
        check_registers();
        expect_record(first, 0, 0, 1'b1);
        expect_record(first + 3, 3, 0, 1'b1);
        expect_record(first + 4, num_base, 0, 1'b1);
      end

      "resync_midframe": begin
        bit [31:0] old_base;
        longint restart;
        random_skews();
        start_traffic(first);
        old_base = num_base;
        wait_slot(first + 25);
        wait_cycle(slot_start(first + 25) + gen_window + LNK_DLY + 2 + NUM_ROWS / 2);
        resync_request = 1'b1;
        repeat (3) @(negedge clk);
        bus_read_now(lnk_tb_offset("LNK_COUNT_STATUS"));
        bus_read_now(lnk_tb_offset("LNK_LAST_EVENT"));
        run_from_slot = first + 29;
        wait_slot(first + 27);
        num_slot0 = first + 29;  // senders restart their numbering
        num_base = 0;
        wait_slot(first + 31);
        check_registers(1'b0);
        wait_slot(first + 45);
        check_registers();
        expect_record(first + 25, old_base + 25, 0, 1'b0);
        expect_record(first + 29, 0, 0, 1'b0);
        expect_record(first + 30, 1, 5, 1'b0);
        checks++;
        for (longint slot = first + 26; slot < first + 29; slot++) begin
          if (rec_seen.exists(slot)) fail($sformatf("reference started slot %0d in the resync", slot));
        end
        if (!rec_seen.exists(first + 29) || !rec_seen[first+29].restart
            || rec_seen[first+29].predicted || rec_seen[first+30].restart)
          fail("reference: restart flag not on the first event after the resync");
      end

      "reset_midtraffic": begin
        random_skews();
        start_traffic(first);
        traffic_to = first + 22;
        wait_slot(first + 20);
        check_registers(1'b0);
        wait_cycle(slot_start(first + 21) + gen_window + LNK_DLY + 2 + NUM_ROWS / 3);
        rst_n = 1'b0;
        tmg_run = 1'b0;
        run_since = -1;
        run_from_slot = -1;
        reference_reset();
        read_pending.delete();
        bus_quiet.delete();
        repeat (3) @(negedge clk);
        // read in the first cycle out of reset
        bus_valid = 1'b1;
        bus_write = 1'b0;
        bus_addr = CFGBUS_ADDR_W'(unit_address(lnk_tb_offset("LNK_WINDOW")));
        read_pending.push_back('{bus_addr, LNK_WINDOW_RESET, '1});
        bus_read_now(lnk_tb_link_offset(0, 4, 3));
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), 32'hFFFF_FF00 | 32'(LNK_WINDOW_RESET));
        bus_read_now(lnk_tb_offset("LNK_MASKED_LO"));
        bus_read_now(lnk_tb_offset("LNK_MASKED_HI"));
        bus_read_now(lnk_tb_offset("LNK_LOCKED_LO"));
        bus_read_now(lnk_tb_offset("LNK_WINDOW"));
        rst_n = 1'b1;
        wait_slot(first + 24);
        traffic_from = first + 27;
        traffic_to = 1 << 30;
        num_slot0 = first + 27;
        run_from_slot = first + 27;
        wait_slot(first + 28);
        check_registers();
        wait_slot(first + 50);
        check_registers();
        expect_record(first + 27, num_base, 0, 1'b1);
        expect_record(first + 44, num_base + 17, 0, 1'b0);
      end

      "window_change": begin
        automatic int new_window = LNK_WINDOW_RESET + 20;
        if (new_window > SLOT_CYCLES - 1) new_window = SLOT_CYCLES - 1;
        random_skews();
        start_traffic(first);
        traffic_to = first + 22;
        wait_slot(first + 23);
        wait_cycle(slot_start(first + 23) + 2);
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), new_window);
        gen_window = new_window;
        traffic_from = first + 25;
        num_slot0 = first + 25;
        num_base = num_base + 25;
        traffic_to = 1 << 30;
        wait_slot(first + 27);
        check_registers(1'b0);
        wait_slot(first + 50);
        check_registers();
        expect_record(first + 21, num_base - 4, 0, 1'b0);
        expect_record(first + 25, num_base, 0, 1'b1);
        expect_record(first + 42, num_base + 17, 0, 1'b0);
      end

      "window_edges": begin
        int window;
        if (!$value$plusargs("window=%d", window)) window = 0;
        if (window < 0) window = SLOT_CYCLES + window;
        random_skews();
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
        gen_window = window;
        start_traffic(first + 1);
        wait_slot(first + 30);
        check_registers();
        wait_slot(first + events);
        expect_record(first + 18, num_base + 17, 0, 1'b0);
      end

      // WINDOW below 16, links 0 to 17 leading so far that their words of
      // the first run slot come before its marker, with the crossing ID of
      // the free-running slot count. Links 18 to 35 are silent in that slot,
      // so its number is predicted. With +locked every link locks two slots
      // before the run instead, and links 0 to 17 are not checked in the
      // first run slot, so they recover one slot after links 18 to 35.
      "first_marker_early": begin
        automatic int window = 8;
        automatic int half = NUM_LINKS / 2;
        automatic bit locked_before = $test$plusargs("locked");
        void'($value$plusargs("window=%d", window));
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
        gen_window = window;
        foreach (skew[index]) begin
          if (index < half) skew[index] = $urandom_range(LNK_SKEW_MAX, window + 2);
          else skew[index] = $urandom_range(window + 1, 0);
        end
        skew[0] = LNK_SKEW_MAX;
        skew[half-1] = window + 2;
        if (locked_before) begin
          start_traffic(first);
          run_from_slot = first + 2;
          wait_slot(first + 20);
          check_registers();
          wait_slot(first + 40);
          expect_record(first + 2, num_base + 2, 0, 1'b1);
          expect_record(first + 15, num_base + 15, half, 1'b1);
          expect_record(first + 16, num_base + 16, half, 1'b0);
          expect_record(first + 16, num_base + 16, 0, 1'b1);
          expect_record(first + 16, num_base + 16, half - 1, 1'b1);
          expect_record(first + 17, num_base + 17, 0, 1'b0);
          expect_record(first + 17, num_base + 17, half - 1, 1'b0);
        end else begin
          for (int index = half; index < NUM_LINKS; index++) add_fault(first + 1, index, F_SILENT);
          start_traffic(first + 1);
          wait_slot(first + 20);
          check_registers();
          wait_slot(first + 40);
          expect_record(first + 1, 0, 0, 1'b1);
          expect_record(first + 2, num_base + 1, 0, 1'b1);
          expect_record(first + 17, num_base + 16, 0, 1'b1);
          expect_record(first + 18, num_base + 17, 0, 1'b0);
          expect_record(first + 18, num_base + 17, half, 1'b0);
          checks++;
          if (!rec_seen.exists(first + 1) || !rec_seen[first+1].predicted)
            fail("reference: the first run slot is not predicted");
        end
      end

      // WINDOW late in the slot, so that the tag cycle of a slot lies in the
      // next one. A resync at each offset of a slot is followed by a marker
      // in phase at its end, and the run rises again at the next slot start,
      // before the tag cycle of the slot the resync fell in.
      "resync_tag_after_marker": begin
        automatic int window = -2;
        automatic int last_offset;
        automatic longint slot;
        automatic string failing = "";
        void'($value$plusargs("window=%d", window));
        if (window < 0) window = SLOT_CYCLES + window;
        last_offset = window + 1 < SLOT_CYCLES ? window + 1 : SLOT_CYCLES - 1;
        random_skews();
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
        gen_window = window;
        start_traffic(first + 1);
        wait_slot(first + 20);
        check_registers();
        slot = (cycle - phase_base) / SLOT_CYCLES + 2;

        for (int offset = 1; offset <= last_offset; offset++) begin
          automatic longint resync_at = slot_start(slot) + offset;
          automatic longint record_at = slot_start(slot + 1) + window + LNK_DLY;
          automatic int index = 0;
          automatic int errors_before = errors;

          // marker in phase before slot + 1, senders number from 0 there
          wait_slot(slot - 1);
          orbit_marks.push_back(slot + 1);
          num_slot0 = slot + 1;
          num_base = 0;

          // resync pulse in cycle resync_at
          wait_cycle(resync_at - 1);
          resync_request = 1'b1;
          run_from_slot = slot + 1;

          // first record at the ports after the resync
          wait_cycle(record_at + 1);
          checks++;
          while (index < port_records.size() && port_records[index].at < resync_at) index++;
          if (index >= port_records.size()) begin
            fail($sformatf("resync at slot %0d + %0d: no link record after it", slot, offset));
          end else begin
            automatic port_record_t seen = port_records[index];
            if (seen.at != record_at || seen.bcid !== slot_bcid(slot + 1) || seen.restart !== 1'b1
                || seen.predicted !== 1'b0 || seen.num !== 0)
              fail($sformatf(
                   "resync at slot %0d + %0d: first record in cycle %0d bcid %0d num %0d restart %0d pred %0d, expected slot %0d in cycle %0d bcid %0d num 0 restart 1 pred 0",
                   slot, offset, seen.at, seen.bcid, seen.num, seen.restart, seen.predicted,
                   slot + 1, record_at, slot_bcid(slot + 1)));
          end
          checks++;
          if (rec_seen.exists(slot) || !rec_seen.exists(slot + 1) || !rec_seen[slot+1].restart)
            fail($sformatf("reference: slot %0d started or slot %0d without the restart flag", slot,
                           slot + 1));
          if (errors != errors_before) failing = {failing, $sformatf(" %0d", offset)};
          slot += 3;
        end
        $display("resync offsets 1 to %0d with a failure:%s", last_offset,
                 failing == "" ? " none" : failing);

        wait_slot(slot + 2);
        check_registers();
      end

      // Five links at skews 12 to 16 send a lone start-of-frame word of
      // slot target at the start of its window, and a marker then moves the
      // phase ahead of that slot's start. The links are silent for two slots
      // of the new phase and send good frames from the third (frame 1).
      // The reference has no cut and no slot 0, so it is off, and the
      // values below are those of the closed-window and recovery rules.
      "early_lock_closed_window": begin
        automatic int window = 8;
        automatic longint target = first + 5;
        automatic longint jump;  // slot 0 of the new phase starts here
        automatic longint reads_to;
        automatic int loop_reads = 0;
        automatic int ids[NUM_LINKS];
        automatic int last_k = 0;
        automatic bit [63:0] locked_want = 0;
        automatic longint locked_from[NUM_LINKS];
        automatic longint locked_to[NUM_LINKS];
        void'($value$plusargs("window=%d", window));
        if (window > LNK_SKEW_MAX - 7) fail($sformatf("WINDOW %0d leaves no room for the marker", window));
        hand_checked = 1'b1;
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
        gen_window = window;
        foreach (ids[index]) ids[index] = index;
        ids.shuffle();
        foreach (link_on[index]) link_on[index] = 1'b0;
        for (int index = 0; index < 5; index++) begin
          link = ids[index];
          skew[link] = LNK_SKEW_MAX - 4 + index;
          link_on[link] = 1'b1;
          hand_links[link] = 1'b1;
        end
        locked_want[NUM_LINKS-1:0] = hand_links;

        // The marker comes at least one cycle after the last lone word.
        jump = slot_start(target) - $urandom_range(LNK_SKEW_MAX - 6 - window, 1);
        $display("marker: phase 0 in cycle %0d, %0d cycles before the start of slot %0d", jump,
                 slot_start(target) - jump, target);
        run_from_slot = first;
        wait_slot(target - 1);
        foreach (skew[index]) begin
          if (hand_links[index])
            ring[index][int'((slot_start(target) + window - skew[index]) % RING)] =
                {1'b1, LNK_SOF_CODE, 12'd0, slot_bcid(target)};
        end

        // LOCKED in every cycle, until two cycles before frame 1
        reads_to = jump + 2 * SLOT_CYCLES + window - LNK_SKEW_MAX - 2;
        while (cycle < reads_to) begin
          if (cycle == jump - 1) begin
            phase_base = jump - target * SLOT_CYCLES;
            orbit_marks.push_back(target);
            traffic_from = target + 2;
            num_slot0 = target + 2;
          end
          bus_read_now(lnk_tb_offset(cycle % 2 ? "LNK_LOCKED_HI" : "LNK_LOCKED_LO"));
          loop_reads++;
          @(negedge clk);
        end

        // counters and status after frame 1 + 24
        wait_slot(target + 2 + LNK_RECOVER_FRAMES + 8);
        foreach (skew[index]) begin
          if (!hand_links[index]) continue;
          for (int field = 0; field < 4; field++) begin
            if (field != 2) bus_read_now(lnk_tb_link_offset(0, index, field));
          end
        end
        bus_read_now(lnk_tb_offset("LNK_LOCKED_LO"));
        bus_read_now(lnk_tb_offset("LNK_LOCKED_HI"));
        while (bus_now.size() > 0 || read_pending.size() > 0) @(negedge clk);

        foreach (locked_from[index]) locked_from[index] = -1;
        checks++;
        if (reads_seen.size() != loop_reads + 3 * 5 + 2)
          fail($sformatf("%0d register reads answered, %0d issued", reads_seen.size(),
                         loop_reads + 3 * 5 + 2));
        foreach (reads_seen[index]) begin
          automatic read_seen_t seen = reads_seen[index];
          automatic int unsigned host = seen.address * 4 + LINK_BLOCK;
          automatic bit [63:0] locked = 0;
          automatic bit [31:0] want;
          checks++;
          if (host == lnk_tb_offset("LNK_LOCKED_LO")) locked[31:0] = seen.value;
          else if (host == lnk_tb_offset("LNK_LOCKED_HI")) locked[63:32] = seen.value;
          if (index < loop_reads) begin
            locked &= locked_want;
            for (int link_index = 0; link_index < NUM_LINKS; link_index++) begin
              if (!locked[link_index]) continue;
              if (locked_from[link_index] < 0) locked_from[link_index] = seen.at;
              locked_to[link_index] = seen.at;
            end
            continue;
          end
          if (host == lnk_tb_offset("LNK_LOCKED_LO") || host == lnk_tb_offset("LNK_LOCKED_HI")) begin
            automatic bit [63:0] half = host == lnk_tb_offset("LNK_LOCKED_LO") ? 64'hFFFF_FFFF : 64'hFFFF_FFFF << 32;
            if ((locked & locked_want & half) != (locked_want & half))
              fail($sformatf("LOCKED (%0h) at the end %h, hand links %h", host, seen.value, hand_links));
            continue;
          end
          for (int link_index = 0; link_index < NUM_LINKS; link_index++) begin
            if (!hand_links[link_index]) continue;
            for (int field = 0; field < 4; field++) begin
              if (host != lnk_tb_link_offset(0, link_index, field)) continue;
              want = field == 3 ? lnk_tb_status(1, 0, LNK_RECOVER_FRAMES, skew[link_index]) : 0;
              if (seen.value != want)
                fail($sformatf("link %0d field %0d (%0h) at the end: seen %h expected %h", link_index,
                               field, host, seen.value, want));
            end
          end
        end

        foreach (locked_from[index]) begin
          if (locked_from[index] >= 0)
            fail($sformatf("link %0d (skew %0d) shown locked in reads from cycle %0d to %0d, marker seen in cycle %0d, frame 1 in cycle %0d",
                           index, skew[index], locked_from[index], locked_to[index], jump,
                           reads_to + 2 + LNK_SKEW_MAX - skew[index]));
        end

        // records of the new phase, slot k after its start at jump
        foreach (port_records[index]) begin
          automatic port_record_t seen = port_records[index];
          automatic longint offset = seen.at - jump - window - LNK_DLY;
          automatic int k = int'(offset / SLOT_CYCLES);
          automatic bit masked = k < 2 + LNK_RECOVER_FRAMES;
          if (seen.at <= jump) continue;
          checks++;
          if (offset < 0 || offset % SLOT_CYCLES != 0 || k != last_k + 1) begin
            fail($sformatf("record in cycle %0d is not that of slot %0d of the new phase", seen.at,
                           last_k + 1));
            break;
          end
          last_k = k;
          if (seen.bcid !== BCID_W'(k * SLOT_CROSSINGS)
              || (seen.masked & hand_links) !== (masked ? hand_links : '0)
              || seen.predicted !== (k < 2)
              || (k >= 2 && seen.num !== num_base + 32'(k - 2)))
            fail($sformatf(
                 "record of new slot %0d: bcid %0d num %0d pred %0d hand links masked %h, expected bcid %0d num %0d pred %0d masked %0d",
                 k, seen.bcid, seen.num, seen.predicted, seen.masked & hand_links, k * SLOT_CROSSINGS,
                 num_base + 32'(k - 2), k < 2, masked));
        end
        checks++;
        if (last_k < 2 + LNK_RECOVER_FRAMES + 2)
          fail($sformatf("only %0d records in the new phase", last_k));
      end

      // Events restart at slot A after a resync 1 to 6 cycles before a marker
      // in phase, and WINDOW is written in each cycle from A to the tag cycle
      // of A, one point per write. The write is undone in the cycle after
      // that tag cycle, before any window opens under the new value, so no
      // later window moves and the reference stays on. With +keep the new
      // value stays for two slots, whose events are then unspecified, so the
      // reference is off and only the record of A is checked, by hand.
      "window_write_after_resync": begin
        automatic int window = LNK_WINDOW_RESET;
        automatic bit locked = $test$plusargs("locked");
        automatic bit keep = $test$plusargs("keep");
        automatic int spacing = keep ? 3 : 2;  // slots per point
        automatic int candidates[4] = '{0, 39, 89, SLOT_CYCLES - 1};
        automatic int targets[$];
        automatic longint slot;
        automatic string failing = "";
        void'($value$plusargs("window=%d", window));
        if (window > LNK_SKEW_MAX) fail($sformatf("WINDOW %0d: the undo would come too late", window));
        if (keep && locked) fail("+keep runs with silent links only");
        foreach (candidates[index]) begin
          automatic bit taken = candidates[index] >= SLOT_CYCLES || candidates[index] == window;
          foreach (targets[target_index]) taken |= targets[target_index] == candidates[index];
          if (!taken) targets.push_back(candidates[index]);
        end
        hand_checked = keep;
        if (locked) random_skews();
        else foreach (link_on[index]) link_on[index] = 1'b0;
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
        gen_window = window;
        start_traffic(first + 1);
        wait_slot(first + (locked ? LNK_RECOVER_FRAMES + 4 : 4));
        if (!keep) check_registers(1'b0);
        slot = (cycle - phase_base) / SLOT_CYCLES + 3;

        // the link registers at the end take about 60 slots of quiet windows
        watchdog = cycle + longint'(targets.size() * (window + LNK_DLY + 1) * 6 * spacing + 100)
            * SLOT_CYCLES;

        foreach (targets[target_index]) begin
          for (int delay = 0; delay <= window + LNK_DLY; delay++) begin
            for (int lead = 1; lead <= 6; lead++) begin
              automatic longint restart = slot_start(slot);
              automatic longint resync_at = restart - 1 - lead;
              automatic longint tag = restart + window + LNK_DLY;
              automatic int errors_before = errors;
              automatic int index = 0;
              if ($test$plusargs("verbose"))
                $display("point WINDOW %0d in cycle %0d, resync in cycle %0d, slot %0d from cycle %0d",
                         targets[target_index], restart + delay, resync_at, slot, restart);

              // marker in phase before the slot, senders number from 0 there
              wait_slot(slot - 2);
              while (orbit_marks.size() > 1) void'(orbit_marks.pop_front());
              orbit_marks.push_back(slot);
              num_slot0 = slot;
              num_base = 0;

              // resync, restart at the slot start
              wait_cycle(resync_at - 1);
              resync_request = 1'b1;
              run_from_slot = slot;

              // WINDOW write, then the undo
              window_write_at(restart + delay, targets[target_index]);
              if (!keep) begin
                wait_cycle(tag);
                bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
              end

              // first record at the ports after the resync
              wait_cycle(tag + 1);
              checks++;
              while (index < port_records.size() && port_records[index].at < resync_at) index++;
              if (index >= port_records.size()) begin
                fail($sformatf("resync in cycle %0d: no link record after it", resync_at));
              end else begin
                automatic port_record_t seen = port_records[index];
                if (seen.at != tag || seen.bcid !== slot_bcid(slot) || seen.num !== 0
                    || seen.restart !== 1'b1 || seen.predicted !== !locked
                    || (!locked && seen.masked !== '1))
                  fail($sformatf(
                       "WINDOW %0d in cycle %0d, resync in cycle %0d: first record in cycle %0d bcid %0d num %0d restart %0d pred %0d mask %h, expected cycle %0d bcid %0d num 0 restart 1 pred %0d",
                       targets[target_index], restart + delay, resync_at, seen.at, seen.bcid,
                       seen.num, seen.restart, seen.predicted, seen.masked, tag, slot_bcid(slot),
                       !locked));
              end
              if (!keep) begin
                checks++;
                if (!rec_seen.exists(slot) || !rec_seen[slot].restart)
                  fail($sformatf("reference: slot %0d not started with the restart flag", slot));
              end

              // With +keep, the new value stays until the last cycle of the
              // next slot, and no second record of the slot may come.
              if (keep) begin
                wait_cycle(slot_start(slot + 2) - 2);
                bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
                for (int later = index + 1; later < port_records.size(); later++) begin
                  checks++;
                  if (port_records[later].bcid === slot_bcid(slot))
                    fail($sformatf("second record of slot %0d in cycle %0d", slot,
                                   port_records[later].at));
                end
              end
              if (errors != errors_before)
                failing = {failing, $sformatf(" %0d/%0d/%0d", targets[target_index], delay, lead)};
              slot += spacing;
            end
          end
        end
        $display("WINDOW writes from %0d, points with a failure (value/delay/lead):%s", window,
                 failing == "" ? " none" : failing);

        wait_slot(slot + 2);
        if (!keep) check_registers();
      end

      // WINDOW raised from 8 to 12 after the window of slot s has opened and
      // before s begins, with the senders on the new positions from s + 1.
      // The event of s keeps WINDOW 8, so its record leaves in phase 13 of s,
      // and s + 1 starts its event under WINDOW 12.
      "window_write_open": begin
        automatic int old_window = 8;
        automatic int new_window = 12;
        automatic longint slot = first + 20;
        automatic longint record_at = slot_start(slot) + old_window + LNK_DLY;
        automatic int index = 0;
        random_skews();
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), old_window);
        gen_window = old_window;
        start_traffic(first + 1);

        // taken in phase SLOT_CYCLES - 5 of slot s - 1
        wait_cycle(slot_start(slot) - 6);
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), new_window);
        gen_window = new_window;
        wait_slot(slot + 2);

        checks++;
        while (index < port_records.size() && port_records[index].at < slot_start(slot)) index++;
        if (index >= port_records.size() || port_records[index].at != record_at
            || port_records[index].bcid !== slot_bcid(slot))
          fail($sformatf("slot %0d: no record in cycle %0d under the WINDOW its window opened with",
                         slot, record_at));
        expect_record(slot, num_base + 19, 0, 1'b0);
        expect_record(slot + 1, num_base + 20, 0, 1'b0);
        wait_slot(slot + 20);
        check_registers();
      end

      // WINDOW lowered by 10 (small build) or 25 (large build) in slot s,
      // after the window of s has opened, with the senders on the new
      // positions from s + 1. The tag cycle of s + 1 comes NUM_ROWS + 6
      // (small) or NUM_ROWS + 9 (large) cycles after that of s, so s + 1
      // uses up its number and starts no event, and its frame is checked in
      // full. Link 9 sends a bad CRC in s + 1 and is masked from s + 2.
      "window_write_lower": begin
        automatic int old_window = SLOT_CYCLES == 40 ? 30 : 60;
        automatic int new_window = SLOT_CYCLES == 40 ? 20 : 35;
        automatic longint slot = first + 20;
        random_skews();
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), old_window);
        gen_window = old_window;
        start_traffic(first + 1);
        add_fault(slot + 1, 9, F_CRC);

        wait_cycle(slot_start(slot) - 1);
        gen_window = new_window;
        wait_cycle(slot_start(slot) + old_window);
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), new_window);
        wait_slot(slot + 3);
        check_registers(1'b0);
        wait_slot(slot + 20);
        check_registers();

        checks++;
        if (rec_seen.exists(slot + 1)) fail($sformatf("reference started slot %0d", slot + 1));
        expect_record(slot, num_base + 19, 9, 1'b0);
        expect_record(slot + 2, num_base + 21, 9, 1'b1);
        expect_record(slot + 2, num_base + 21, 10, 1'b0);
        expect_record(slot + 17, num_base + 36, 9, 1'b1);
        expect_record(slot + 18, num_base + 37, 9, 1'b0);
      end

      // Links silent, so the events run predicted. WINDOW is lowered in a
      // cycle from the opening of the window of slot s to the cycle before
      // its tag, one write per point. Slot s keeps the old value and sends
      // number 2 in its tag cycle. The window of s + 1 would open by that
      // tag cycle, so s + 1 has no window and no number, and s + 2 sends
      // number 3 under the new value. Between points a resync stops the
      // events and the old value is written back before the next restart.
      "window_write_lower_record": begin
        automatic int pairs[$] = SLOT_CYCLES == 40 ? '{25, 5, 34, 13} : '{77, 7, 84, 14};
        automatic int old_windows[$];
        automatic int new_windows[$];
        automatic int delays[$];
        automatic longint restart = first + 2;
        automatic longint resync_at = cycle + 2;
        automatic string failing = "";
        for (int pair = 0; pair + 1 < pairs.size(); pair += 2) begin
          for (int delay = pairs[pair] - LNK_SKEW_MAX; delay <= pairs[pair] + LNK_DLY - 1; delay++) begin
            old_windows.push_back(pairs[pair]);
            new_windows.push_back(pairs[pair+1]);
            delays.push_back(delay);
          end
        end
        hand_checked = 1'b1;
        foreach (link_on[index]) link_on[index] = 1'b0;
        watchdog = cycle + longint'(delays.size() + 4) * 7 * SLOT_CYCLES;
        restart_under(old_windows[0], resync_at, restart);

        foreach (delays[point]) begin
          automatic int old_window = old_windows[point];
          automatic int new_window = new_windows[point];
          automatic longint slot = restart + 2;
          automatic longint write_at = slot_start(slot) + delays[point];
          automatic longint tag = slot_start(slot) + old_window + LNK_DLY;
          automatic longint later_tag = slot_start(slot + 2) + new_window + LNK_DLY;
          automatic longint next_restart = slot + 4;
          automatic bit [BCID_W-1:0] restart_bcid = slot_bcid(restart);
          automatic bit [BCID_W-1:0] slot_id = slot_bcid(slot);
          automatic bit [BCID_W-1:0] later_id = slot_bcid(slot + 2);
          automatic int errors_before = errors;
          automatic string point_name = $sformatf("WINDOW %0d to %0d in phase %0d of slot %0d",
                                                  old_window, new_window, delays[point], slot);
          automatic port_record_t seen;

          window_write_at(write_at, new_window);
          gen_window = new_window;

          // resync after the tag of slot + 2, then the next point's value
          resync_at = later_tag + 1;
          restart_under(point + 1 < delays.size() ? old_windows[point+1] : old_window, resync_at,
                        next_restart);
          wait_slot(next_restart);

          check_record_rows(slot_start(restart), slot_start(next_restart), point_name);
          check_restart_record(restart, old_window, restart_bcid, point_name);
          checks++;
          if (!record_in(tag, seen) || seen.bcid !== slot_id || seen.num !== 2
              || seen.restart !== 1'b0 || seen.predicted !== 1'b1 || seen.masked !== '1)
            fail($sformatf("%s: no record of slot %0d in cycle %0d with bcid %0d num 2 pred 1", point_name,
                           slot, tag, slot_id));
          checks++;
          if (!record_in(later_tag, seen) || seen.bcid !== later_id || seen.num !== 3
              || seen.restart !== 1'b0 || seen.predicted !== 1'b1 || seen.masked !== '1)
            fail($sformatf("%s: no record of slot %0d in cycle %0d with bcid %0d num 3 pred 1",
                           point_name, slot + 2, later_tag, later_id));
          foreach (port_records[index]) begin
            automatic longint at = port_records[index].at;
            if (at <= tag || at >= later_tag) continue;
            fail($sformatf("%s: record in cycle %0d bcid %0d num %0d between those of slots %0d and %0d",
                           point_name, at, port_records[index].bcid, port_records[index].num, slot,
                           slot + 2));
          end

          if (errors != errors_before)
            failing = {failing, $sformatf(" %0d/%0d/%0d", old_window, new_window, delays[point])};
          restart = next_restart;
        end
        $display("WINDOW lowered after a window opened, points with a failure (old/new/phase):%s",
                 failing == "" ? " none" : failing);
        wait_slot(restart + 4);
      end

      // Links silent. A marker in phase starts slot s with crossing ID 0
      // while events run, or restarts events at s after a resync in cycle
      // s - 5. WINDOW 13 is raised in a cycle from the opening of the window
      // of s, in the slot before, to the last cycle before s, one write per
      // point. Slot s keeps WINDOW 13 and sends its record in s + 13 +
      // LNK_DLY with crossing ID 0. Slot s + 1 starts its event under the
      // new value with its own crossing ID and the next number.
      "window_write_raise_bcid": begin
        automatic int old_window = 13;
        automatic int targets[$] = SLOT_CYCLES == 40 ? '{27, 39} : '{27, 89};
        automatic bit after_resync[$];
        automatic int new_windows[$];
        automatic int delays[$];
        automatic longint restart = first + 2;
        automatic longint resync_at = cycle + 2;
        automatic string failing = "";
        for (int mode = 0; mode < 2; mode++) begin
          foreach (targets[target]) begin
            for (int delay = old_window - LNK_SKEW_MAX; delay < 0; delay++) begin
              after_resync.push_back(mode);
              new_windows.push_back(targets[target]);
              delays.push_back(delay);
            end
          end
        end
        hand_checked = 1'b1;
        foreach (link_on[index]) link_on[index] = 1'b0;
        watchdog = cycle + longint'(delays.size() + 4) * 8 * SLOT_CYCLES;
        restart_under(old_window, resync_at, restart);

        foreach (delays[point]) begin
          automatic int new_window = new_windows[point];
          automatic longint slot = restart + 3;
          automatic longint write_at = slot_start(slot) + delays[point];
          automatic longint tag = slot_start(slot) + old_window + LNK_DLY;
          automatic longint next_tag = slot_start(slot + 1) + new_window + LNK_DLY;
          automatic longint next_restart;
          automatic bit [BCID_W-1:0] restart_bcid = slot_bcid(restart);
          automatic bit [BCID_W-1:0] next_id;
          automatic int errors_before = errors;
          automatic string point_name = $sformatf("WINDOW %0d to %0d in cycle %0d of slot %0d%s",
                                                  old_window, new_window, delays[point], slot,
                                                  after_resync[point] ? " after a resync" : "");
          automatic port_record_t seen;

          // marker in phase at s, with a resync before it or while running
          wait_slot(slot - 1);
          orbit_marks.push_back(slot);
          next_id = slot_bcid(slot + 1);
          if (after_resync[point]) begin
            wait_cycle(slot_start(slot) - 6);
            resync_request = 1'b1;
            run_from_slot = slot;
          end
          window_write_at(write_at, new_window);
          gen_window = new_window;

          // resync after the tag of slot + 1, then WINDOW back to the old value
          resync_at = next_tag + 1;
          next_restart = (resync_at + 2 - phase_base) / SLOT_CYCLES + 2;
          restart_under(old_window, resync_at, next_restart);
          wait_slot(next_restart);

          check_record_rows(slot_start(restart), slot_start(next_restart), point_name);
          check_restart_record(restart, old_window, restart_bcid, point_name);
          checks++;
          if (!record_in(tag, seen)) begin
            fail($sformatf("%s: no record of slot %0d in cycle %0d", point_name, slot, tag));
          end else if (seen.bcid !== 0 || seen.num !== (after_resync[point] ? 0 : 3)
                       || seen.restart !== after_resync[point] || seen.predicted !== 1'b1
                       || seen.masked !== '1) begin
            fail($sformatf(
                 "%s: record of slot %0d bcid %0d num %0d restart %0d pred %0d, expected bcid 0 num %0d restart %0d pred 1",
                 point_name, slot, seen.bcid, seen.num, seen.restart, seen.predicted,
                 after_resync[point] ? 0 : 3, after_resync[point]));
          end
          checks++;
          if (!record_in(next_tag, seen) || seen.bcid !== next_id
              || seen.num !== (after_resync[point] ? 1 : 4) || seen.restart !== 1'b0
              || seen.predicted !== 1'b1 || seen.masked !== '1)
            fail($sformatf("%s: no record of slot %0d in cycle %0d with bcid %0d num %0d pred 1",
                           point_name, slot + 1, next_tag, next_id, after_resync[point] ? 1 : 4));
          foreach (port_records[index]) begin
            automatic longint at = port_records[index].at;
            if (at <= tag || at >= next_tag) continue;
            fail($sformatf("%s: record in cycle %0d bcid %0d num %0d between those of slots %0d and %0d",
                           point_name, at, port_records[index].bcid, port_records[index].num, slot,
                           slot + 1));
          end

          if (errors != errors_before)
            failing = {failing, $sformatf(" %0d/%0d/%0d", after_resync[point], new_window, delays[point])};
          restart = next_restart;
        end
        $display("WINDOW raised before a marker slot, points with a failure (resync/new/cycle):%s",
                 failing == "" ? " none" : failing);
        wait_slot(restart + 4);
      end

      // WINDOW lowered in slot s after its window has opened, with the
      // senders on the new positions from s + 1, so that the tag cycle of
      // s + 1 comes NUM_ROWS + spacing cycles after that of s. Below 14 that
      // slot uses up its number and starts no event, and below 4 only its
      // start-of-frame words are checked. In s + 1 one link sends a bad CRC,
      // one a wrong number and one no start-of-frame word, one link locks
      // there after a silent slot s, and one is in recovery from a CRC error
      // in s - 6.
      "window_write_spacing": begin
        automatic int old_window = -5;
        automatic int spacing = 3;
        automatic int new_window;
        automatic longint slot = first + 30;
        automatic longint opened;
        automatic longint write_at;
        automatic int ids[NUM_LINKS];
        automatic int crc_link;
        automatic int number_link;
        automatic int lost_link;
        automatic int locking_link;
        automatic int recovering_link;
        automatic bit framed;
        automatic bit started;
        automatic longint critical[$];
        own_draws();
        void'($value$plusargs("window=%d", old_window));
        void'($value$plusargs("spacing=%d", spacing));
        if (old_window < 0) old_window += SLOT_CYCLES;
        new_window = old_window + NUM_ROWS + spacing - SLOT_CYCLES;
        if (new_window < LNK_SKEW_MAX || new_window >= old_window)
          fail($sformatf("WINDOW %0d and spacing %0d give WINDOW %0d", old_window, spacing, new_window));
        framed = spacing >= 4;
        started = spacing >= 14;
        foreach (ids[index]) ids[index] = index;
        ids.shuffle();
        crc_link = ids[0];
        number_link = ids[1];
        lost_link = ids[2];
        locking_link = ids[3];
        recovering_link = ids[4];
        random_skews();
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), old_window);
        gen_window = old_window;
        start_traffic(first + 1);
        add_fault(slot - 6, recovering_link, F_CRC);
        add_fault(slot, locking_link, F_SILENT);
        add_fault(slot + 1, crc_link, F_CRC);
        add_fault(slot + 1, number_link, F_NUMBER, 'h100);
        add_fault(slot + 1, lost_link, F_NO_SOF);

        // from the opening of s to the cycle before that of s + 1, clear of
        // both openings, the tag of s and the tag of s + 1
        opened = slot_start(slot) + old_window - LNK_SKEW_MAX;
        critical = '{opened, slot_start(slot) + old_window + LNK_DLY,
                     slot_start(slot + 1) + new_window - LNK_SKEW_MAX,
                     slot_start(slot + 1) + old_window - LNK_SKEW_MAX,
                     slot_start(slot + 1) + new_window + LNK_DLY};
        write_at = draw_write(opened, slot_start(slot + 1) + new_window - LNK_SKEW_MAX - 1, critical);
        if (write_at < 0) begin
          fail($sformatf("WINDOW %0d to %0d leaves no write cycle clear of the openings and tags",
                         old_window, new_window));
          write_at = opened;
        end
        $display("WINDOW %0d to %0d in phase %0d of slot %0d", old_window, new_window,
                 write_at - slot_start(slot), slot);
        wait_cycle(slot_start(slot) - 1);
        gen_window = new_window;
        window_write_at(write_at, new_window);
        wait_slot(slot + 3);
        check_registers(1'b0);
        wait_slot(slot + 24);
        check_registers();

        checks++;
        if (rec_seen.exists(slot + 1) != started)
          fail($sformatf("reference: slot %0d started %0d", slot + 1, rec_seen.exists(slot + 1)));
        if (started) begin
          expect_record(slot + 1, num_base + 32'(slot - first), number_link, 1'b1);
          expect_record(slot + 1, num_base + 32'(slot - first), lost_link, 1'b1);
          expect_record(slot + 1, num_base + 32'(slot - first), crc_link, 1'b0);
        end
        expect_record(slot + 2, num_base + 32'(slot + 1 - first), crc_link, framed);
        expect_record(slot + 2, num_base + 32'(slot + 1 - first), number_link, 1'b0);
        expect_record(slot + 2, num_base + 32'(slot + 1 - first), lost_link, 1'b1);
        expect_record(slot + 17, num_base + 32'(slot + 16 - first), crc_link, framed);
        expect_record(slot + 18, num_base + 32'(slot + 17 - first), crc_link, 1'b0);
        expect_record(slot + 17, num_base + 32'(slot + 16 - first), lost_link, 1'b1);
        expect_record(slot + 18, num_base + 32'(slot + 17 - first), lost_link, 1'b0);
        expect_record(slot + 11 - framed, num_base + 32'(slot + 10 - framed - first),
                      recovering_link, 1'b1);
        expect_record(slot + 12 - framed, num_base + 32'(slot + 11 - framed - first),
                      recovering_link, 1'b0);
        expect_record(slot + 17 - framed, num_base + 32'(slot + 16 - framed - first), locking_link,
                      1'b1);
        expect_record(slot + 18 - framed, num_base + 32'(slot + 17 - framed - first), locking_link,
                      1'b0);
      end

      // WINDOW lowered after the window of slot s has opened and before the
      // opening of s + 1 under the new value, which comes by the tag cycle
      // of s. Slot s + 1 then has no window and no number, and the senders
      // skip it. The links send the number of s + 2 where the count gives
      // that of s + 1, so every link is masked and errored in s + 2 and
      // counts an alignment loss, and the count reloads in s + 3.
      "window_write_refused": begin
        automatic int old_window = -10;
        automatic int new_window = 5;
        automatic longint slot = first + 30;
        automatic longint opened;
        automatic longint refused_at;
        automatic longint write_at;
        void'($value$plusargs("window=%d", old_window));
        void'($value$plusargs("to=%d", new_window));
        if (old_window < 0) old_window += SLOT_CYCLES;
        opened = slot_start(slot) + old_window - LNK_SKEW_MAX;
        refused_at = slot_start(slot + 1) + new_window - LNK_SKEW_MAX;
        if (old_window < LNK_SKEW_MAX || refused_at <= opened
            || refused_at > slot_start(slot) + old_window + LNK_DLY)
          fail($sformatf("WINDOW %0d to %0d refuses no opening", old_window, new_window));
        random_skews();
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), old_window);
        gen_window = old_window;
        start_traffic(first + 1);
        foreach (skew[index]) add_fault(slot + 1, index, F_SILENT);

        write_at = opened + $urandom_range(refused_at - opened - 1, 0);
        $display("WINDOW %0d to %0d in phase %0d of slot %0d", old_window, new_window,
                 write_at - slot_start(slot), slot);
        wait_cycle(slot_start(slot) - 1);
        gen_window = new_window;
        window_write_at(write_at, new_window);
        wait_slot(slot + 4);
        check_registers(1'b0);
        wait_slot(slot + 20);
        check_registers();

        link = $urandom_range(NUM_LINKS - 1, 0);
        checks++;
        if (rec_seen.exists(slot + 1)) fail($sformatf("reference started slot %0d", slot + 1));
        else if (!rec_seen.exists(slot + 2) || rec_seen[slot+2].masked !== '1)
          fail($sformatf("reference: slot %0d not started with every link masked", slot + 2));
        expect_record(slot, num_base + 32'(slot - first - 1), link, 1'b0);
        expect_record(slot + 2, num_base + 32'(slot - first), link, 1'b1);
        expect_record(slot + 3, num_base + 32'(slot + 2 - first), link, 1'b0);
      end

      // WINDOW raised in steps of 1 to 5 from 0 to the end of the slot, one
      // step in every second slot s, each in a random cycle of the
      // SLOT_CYCLES cycles from the opening of the window of s, with the
      // senders on the new positions from s + 1. No event is lost.
      "window_write_raise": begin
        automatic int window = 0;
        automatic longint from = first + 20;
        automatic longint slot = from;
        automatic int steps = 0;
        own_draws();
        random_skews();
        bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
        gen_window = window;
        start_traffic(first + 1);

        // clear of the openings of s and s + 1 under both values and of their tags
        while (window + 1 < SLOT_CYCLES) begin
          automatic int new_window = window + $urandom_range(5, 1);
          automatic longint start = slot_start(slot);
          automatic longint opened = start + window - LNK_SKEW_MAX;
          automatic longint critical[$];
          automatic longint write_at;
          if (new_window >= SLOT_CYCLES) new_window = SLOT_CYCLES - 1;
          critical = '{opened, start + new_window - LNK_SKEW_MAX, start + window + LNK_DLY,
                       opened + SLOT_CYCLES, start + SLOT_CYCLES + new_window - LNK_SKEW_MAX,
                       start + SLOT_CYCLES + new_window + LNK_DLY};
          write_at = draw_write(opened, opened + SLOT_CYCLES - 1, critical);
          if (write_at < 0) begin
            fail($sformatf("WINDOW %0d to %0d leaves no write cycle clear of the openings and tags",
                           window, new_window));
            write_at = opened;
          end
          if ($test$plusargs("verbose"))
            $display("WINDOW %0d to %0d in cycle %0d, slot %0d from cycle %0d", window, new_window,
                     write_at, slot, start);
          if (write_at < start) window_write_at(write_at, new_window);
          wait_cycle(start - 1);
          gen_window = new_window;
          if (write_at >= start) window_write_at(write_at, new_window);
          window = new_window;
          slot += 2;
          steps++;
        end
        $display("%0d raises up to WINDOW %0d", steps, window);
        wait_slot(slot + 2);
        check_registers();

        link = $urandom_range(NUM_LINKS - 1, 0);
        for (longint started = from; started <= slot; started++)
          expect_record(started, num_base + 32'(started - first - 1), link, 1'b0);
      end

      "window_write_random": window_write_random();
      "window_write_at_marker": window_write_at_marker_test();
      "window_reserved_lock": window_reserved_lock_test();
      "marker_closed_vote": marker_closed_vote_test();
      "two_markers_slot0": two_markers_slot0_test();

      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    repeat (4 * SLOT_CYCLES) @(negedge clk);
    checks++;
    if (rec_exp.size() != 0 || row_exp.size() != 0 || err_exp.size() != 0 || read_pending.size() != 0)
      fail("expected outputs left over at the end");
    if (hand_checked) events_started = port_records.size();
    if (events_started < 10) fail($sformatf("only %0d events were started", events_started));
    $display("%s: %0d events, %0d checks, %0d errors", test_name, events_started, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
