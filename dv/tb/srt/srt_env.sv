module srt_env #(
    parameter int SLOTS  = 18,
    parameter int LIST_N = 12
);

  `include "amu_defs.vh"

  localparam int GAP_MIN = 14;  // idle cycles between events
  localparam int ERROR_SHOWN = 20;
  localparam int PHI_SPAN = (NUM_PHI / SLOTS > 0) ? NUM_PHI / SLOTS : 1;

  typedef logic [CAND_W-1:0] cand_t;
  typedef logic [SRT_KEY_W-1:0] key_t;
  typedef logic [LIST_N*CAND_W-1:0] list_t;

  typedef struct {
    longint due;
    list_t  list;
  } expect_t;

  // STIMULUS KINDS
  typedef enum int {
    FILL_RANDOM,
    FILL_TIES,
    FILL_WIDE,
    FILL_FULL,
    FILL_FEW,
    FILL_NONE,
    FILL_ZERO_ET,
    FILL_SATURATED
  } fill_t;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b1;
  logic                 row_valid = 1'b0;
  logic                 row_first = 1'b0;
  logic                 row_last = 1'b0;
  logic  [SLOTS*32-1:0] row_cand = '0;
  logic                 list_valid;
  list_t                list;

  always #1.25 clk = ~clk;
  // the reset falls before the first clock edge, so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  amu_srt #(
      .SLOTS (SLOTS),
      .LIST_N(LIST_N)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .row_valid_i (row_valid),
      .row_first_i (row_first),
      .row_last_i  (row_last),
      .row_cand_i  (row_cand),
      .list_valid_o(list_valid),
      .list_o      (list)
  );

  // REFERENCE

  function automatic key_t cand_key(cand_t cand);
    return {cand[CAND_ET_LSB+:CAND_ET_W], ~cand[CAND_ETA_LSB+:ETA_W], ~cand[CAND_PHI_LSB+:PHI_W]};
  endfunction

  function automatic list_t reference_list(cand_t pool[$]);
    cand_t kept[$];
    list_t result;
    foreach (pool[index]) begin
      if (pool[index][CAND_ET_LSB+:CAND_ET_W] != '0) kept.push_back(pool[index]);
    end
    kept.rsort() with (cand_key(item));
    result = '0;
    for (int entry = 0; entry < LIST_N && entry < kept.size(); entry++) begin
      result[entry*CAND_W+:CAND_W] = kept[entry];
    end
    return result;
  endfunction

  // SCOREBOARD
  longint  cycle = 0;
  int      errors = 0;
  int      lists_checked = 0;
  int      lists_full = 0;
  int      lists_short = 0;
  int      lists_empty = 0;
  cand_t   pool              [$];
  expect_t pending           [$];
  list_t   held;
  bit      held_valid = 1'b0;

  function automatic string list_text(list_t value);
    string text = "";
    for (int entry = 0; entry < LIST_N; entry++) begin
      text = {text, $sformatf(" %08h", value[entry*CAND_W+:CAND_W])};
    end
    return text;
  endfunction

  function automatic void report_error(string text);
    errors++;
    if (errors <= ERROR_SHOWN) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pool.delete();
      pending.delete();
      held_valid = 1'b0;
    end else begin
      if (row_valid) begin
        if (row_first) pool.delete();
        for (int slot = 0; slot < SLOTS; slot++) pool.push_back(row_cand[slot*CAND_W+:CAND_W]);
        if (row_last) begin
          expect_t item;
          item.due  = cycle + SRT_DLY;
          item.list = reference_list(pool);
          pending.push_back(item);
          pool.delete();
        end
      end

      if (list_valid === 1'b1) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          report_error("list_valid_o without a list due in this cycle");
        end else begin
          if (list !== pending[0].list) begin
            report_error($sformatf(
                         "list differs\n  expected%s\n  seen    %s",
                         list_text(
                             pending[0].list
                         ),
                         list_text(
                             list
                         )
                         ));
          end
          if (pending[0].list[CAND_W-1:0] == '0) lists_empty++;
          else if (pending[0].list[(LIST_N-1)*CAND_W+:CAND_W] == '0) lists_short++;
          else lists_full++;
          lists_checked++;
          void'(pending.pop_front());
        end
        held = list;
        held_valid = 1'b1;
      end else begin
        if (list_valid !== 1'b0) report_error("list_valid_o unknown");
        if (pending.size() != 0 && pending[0].due == cycle) begin
          report_error($sformatf("no list %0d cycles after the last row", SRT_DLY));
          void'(pending.pop_front());
        end
        if (held_valid && list !== held) report_error("list_o changed between list pulses");
      end
    end
  end

  // DRIVER

  int gap_mode = 0;  // 0 random, 1 always the minimum
  bit idle_zero = 1'b0;  // zero candidates between events instead of noise
  bit row_gaps = 1'b0;  // idle cycles between the rows of an event
  int burst_left = 0;  // rows still to come back to back

  task automatic idle(int cycles);
    repeat (cycles) begin
      logic [SLOTS*32-1:0] noise;
      for (int slot = 0; slot < SLOTS; slot++) noise[slot*32+:32] = idle_zero ? 32'h0 : $urandom;
      @(posedge clk);
      row_valid <= 1'b0;
      row_first <= 1'b0;
      row_last  <= 1'b0;
      row_cand  <= noise;
    end
  endtask

  task automatic gap();
    int cycles;
    case ($urandom % 4)
      0: cycles = GAP_MIN;
      1: cycles = GAP_MIN + 1;
      default: cycles = GAP_MIN + $urandom % 30;
    endcase
    if (gap_mode == 1) cycles = GAP_MIN;
    idle(cycles);
  endtask

  function automatic cand_t make_word(int et, int eta, int phi, int flags);
    cand_t word = '0;
    word[CAND_ET_LSB+:CAND_ET_W] = et[CAND_ET_W-1:0];
    word[CAND_ETA_LSB+:ETA_W] = eta[ETA_W-1:0];
    word[CAND_PHI_LSB+:PHI_W] = phi[PHI_W-1:0];
    word[CAND_FLAG_LSB+:2] = flags[1:0];
    return word;
  endfunction

  // ET 0 with a position and flags, to be dropped
  function automatic cand_t dropped_word();
    return make_word(0, $urandom % (1 << ETA_W), $urandom % (1 << PHI_W), $urandom % 4) |
        cand_t'($urandom % 2 ? 32'h0 : 32'h0040_0000);
  endfunction

  function automatic int pick_et(fill_t fill);
    case (fill)
      FILL_TIES: return 1 + $urandom % 4;
      FILL_WIDE: return 1 + $urandom % 16'hFFFF;
      FILL_SATURATED: return ($urandom % 2) ? 16'hFFFF : 16'hFFFE + $urandom % 2;
      default: begin
        case ($urandom % 8)
          0: return 16'hFFFF;
          1, 2: return 1 + $urandom % 8;
          3: return 1 + $urandom % 16'hFFFF;
          default: return 1 + $urandom % 200;
        endcase
      end
    endcase
  endfunction

  // Idle cycles before a row that is not an event's first. Rows come every
  // third cycle, in bursts of up to three on consecutive cycles, or after a
  // random gap of up to four cycles.
  task automatic row_gap();
    int cycles;
    if (!row_gaps) return;
    if (burst_left > 0) begin
      burst_left--;
      return;
    end
    case ($urandom % 4)
      0: begin
        burst_left = 1 + $urandom % 2;
        cycles = 2;
      end
      1: cycles = $urandom % 5;
      default: cycles = 2;
    endcase
    idle(cycles);
  endtask

  // Rows of one event, position fields as the jet finder makes them unless
  // scrambled, where every candidate takes a unique random position.
  task automatic send_event(fill_t fill, int rows, bit scramble, output int candidates,
                            input bit cut = 1'b0);
    int occupancy;
    bit used[int];
    candidates = 0;
    case (fill)
      FILL_FULL, FILL_SATURATED: occupancy = 100;
      FILL_FEW: occupancy = 0;
      FILL_NONE, FILL_ZERO_ET: occupancy = 0;
      default: begin
        case ($urandom % 5)
          0: occupancy = 2;
          1: occupancy = 10;
          2: occupancy = 40;
          3: occupancy = 80;
          default: occupancy = 100;
        endcase
      end
    endcase

    for (int row = 0; row < rows; row++) begin
      logic [SLOTS*32-1:0] data;
      int row_kind;
      row_kind = $urandom % 8;
      for (int slot = 0; slot < SLOTS; slot++) begin
        bit present;
        int eta;
        int phi;
        present = ($urandom % 100) < occupancy;
        if (fill == FILL_FEW) present = ($urandom % (rows * SLOTS)) < LIST_N / 2 + 1;
        if (fill == FILL_RANDOM || fill == FILL_TIES || fill == FILL_WIDE) begin
          if (row_kind == 0) present = 1'b0;
          if (row_kind == 1) present = 1'b1;
        end
        eta = row;
        phi = slot * PHI_SPAN + $urandom % PHI_SPAN;
        if (scramble) begin
          do begin
            eta = $urandom % (1 << ETA_W);
            phi = $urandom % (1 << PHI_W);
          end while (used.exists(
              eta * 128 + phi
          ));
          used[eta*128+phi] = 1'b1;
        end
        if (present) begin
          data[slot*CAND_W+:CAND_W] = make_word(pick_et(fill), eta, phi, $urandom % 4);
          candidates++;
        end else if (fill == FILL_ZERO_ET || $urandom % 4 == 0) begin
          data[slot*CAND_W+:CAND_W] = dropped_word();
        end else begin
          data[slot*CAND_W+:CAND_W] = '0;
        end
      end
      if (row != 0) row_gap();
      @(posedge clk);
      row_valid <= 1'b1;
      row_first <= row == 0;
      row_last  <= row == rows - 1 && !cut;
      row_cand  <= data;
    end
  endtask

  // Rows with chosen words in the first slots and nothing elsewhere
  task automatic send_words(cand_t words[$], int rows);
    int next = 0;
    for (int row = 0; row < rows; row++) begin
      logic [SLOTS*32-1:0] data = '0;
      for (int slot = 0; slot < SLOTS && next < words.size(); slot++) begin
        if (row == rows - 1 || $urandom % 3 == 0) begin
          data[slot*CAND_W+:CAND_W] = words[next];
          next++;
        end
      end
      @(posedge clk);
      row_valid <= 1'b1;
      row_first <= row == 0;
      row_last  <= row == rows - 1;
      row_cand  <= data;
    end
  endtask

  task automatic send_first_row(cand_t words[$]);
    for (int row = 0; row < NUM_ROWS; row++) begin
      logic [SLOTS*32-1:0] data = '0;
      if (row == 0) begin
        foreach (words[index]) data[index*CAND_W+:CAND_W] = words[index];
      end
      @(posedge clk);
      row_valid <= 1'b1;
      row_first <= row == 0;
      row_last  <= row == NUM_ROWS - 1;
      row_cand  <= data;
    end
  endtask

  task automatic reset_for(int cycles);
    @(posedge clk);
    row_valid <= 1'b0;
    row_first <= 1'b0;
    row_last  <= 1'b0;
    rst_n     <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // DIRECTED CASES

  task automatic directed();
    int count;
    cand_t words[$];

    // one row holds the whole event
    send_event(FILL_RANDOM, 1, 1'b0, count);
    gap();
    send_event(FILL_FULL, 1, 1'b0, count);
    gap();

    // full lists followed by short, empty and zero-ET lists
    send_event(FILL_SATURATED, NUM_ROWS, 1'b0, count);
    gap();
    send_event(FILL_FEW, NUM_ROWS, 1'b0, count);
    gap();
    send_event(FILL_FULL, NUM_ROWS, 1'b0, count);
    gap();
    send_event(FILL_NONE, NUM_ROWS, 1'b0, count);
    gap();
    send_event(FILL_FULL, NUM_ROWS, 1'b0, count);
    gap();
    send_event(FILL_ZERO_ET, NUM_ROWS, 1'b0, count);
    gap();

    // exact ties on ET, then on η, broken by φ and η
    words.delete();
    for (int index = 0; index < LIST_N + 3; index++) begin
      words.push_back(make_word(16'h0100, 5 + index % 3, 70 - index, index % 4));
    end
    send_words(words, NUM_ROWS);
    gap();

    // the same ET in every entry, lower positions must win
    words.delete();
    for (int index = 0; index < SLOTS; index++) begin
      words.push_back(make_word(16'hFFFF, NUM_ROWS - 1 - index % 4, 127 - index, 3));
    end
    send_words(words, 1);
    gap();

    // one candidate of ET 1 at the highest position
    words.delete();
    words.push_back(make_word(1, (1 << ETA_W) - 1, (1 << PHI_W) - 1, 3));
    send_words(words, NUM_ROWS);
    gap();

    // lists just short of, at and just over LIST_N entries
    for (int size = LIST_N - 1; size <= LIST_N + 1; size++) begin
      words.delete();
      for (int index = 0; index < size; index++) begin
        words.push_back(make_word(1 + $urandom % 3, index / NUM_PHI, index % NUM_PHI, $urandom % 4
                        ));
      end
      words.shuffle();
      send_words(words, NUM_ROWS);
      gap();
    end

    // candidates in row 0 only
    words.delete();
    for (int index = 0; index < SLOTS; index++)
      words.push_back(make_word(1 + index % 2, 0, index, 0));
    send_first_row(words);
    gap();

    // events back to back with no shared candidate
    repeat (4) begin
      send_event(FILL_WIDE, NUM_ROWS, 1'b0, count);
      idle(GAP_MIN);
      send_event(FILL_TIES, NUM_ROWS, 1'b0, count);
      idle(GAP_MIN);
      send_event(FILL_FEW, NUM_ROWS, 1'b0, count);
      idle(GAP_MIN);
    end

    // reset part way through the rows, then a clean event
    send_event(FILL_SATURATED, NUM_ROWS / 2, 1'b0, count);
    reset_for(3);
    gap();
    send_event(FILL_FEW, NUM_ROWS, 1'b0, count);
    gap();

    // a long reset counts as the idle gap, so the next event may follow at once
    send_event(FILL_SATURATED, NUM_ROWS - 1, 1'b0, count);
    reset_for(GAP_MIN);
    send_event(FILL_FEW, NUM_ROWS, 1'b0, count);
    gap();

    // reset while a list is on its way out, no list may follow
    send_event(FILL_FULL, NUM_ROWS, 1'b0, count);
    reset_for(2);
    idle(SRT_DLY + GAP_MIN);
    send_event(FILL_TIES, NUM_ROWS, 1'b0, count);
    gap();
  endtask

  // MAIN
  int events = 1000;
  int scramble_share = 0;  // percent of events with scrambled positions
  int resets = 0;
  int cuts = 0;  // events that end without their last row
  int event_rows = NUM_ROWS;
  bit finished = 1'b0;

  initial begin
    int count;
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("scramble=%d", scramble_share));
    void'($value$plusargs("gap_mode=%d", gap_mode));
    idle_zero = $test$plusargs("idle_zero");
    row_gaps  = $test$plusargs("row_gaps");
    void'($value$plusargs("rows=%d", event_rows));

    idle(3);
    rst_n <= 1'b1;
    idle(GAP_MIN);

    if (!$test$plusargs("no_directed")) directed();

    for (int event_index = 0; event_index < events; event_index++) begin
      fill_t fill;
      int rows;
      case ($urandom % 16)
        0: fill = FILL_FULL;
        1: fill = FILL_FEW;
        2: fill = FILL_NONE;
        3: fill = FILL_ZERO_ET;
        4: fill = FILL_SATURATED;
        5, 6, 7: fill = FILL_TIES;
        8, 9: fill = FILL_WIDE;
        default: fill = FILL_RANDOM;
      endcase
      rows = ($urandom % 64 == 0) ? 1 : event_rows;
      if ($test$plusargs("mid_reset") && $urandom % 32 == 0) begin
        send_event(FILL_RANDOM, 1 + $urandom % NUM_ROWS, 1'b0, count);
        reset_for(1 + $urandom % 4);
        resets++;
        gap();
      end
      // an event dropped after some of its rows, as a resync upstream leaves it
      if ($test$plusargs("cut_events") && $urandom % 8 == 0) begin
        send_event(FILL_SATURATED, 1 + $urandom % event_rows, 1'b0, count, 1'b1);
        cuts++;
        gap();
      end
      send_event(fill, rows, ($urandom % 100) < scramble_share, count);
      gap();
    end

    idle(SRT_DLY + 4);
    if (pending.size() != 0) report_error($sformatf("%0d lists never came", pending.size()));
    $display(
        "srt SLOTS=%0d LIST_N=%0d: %0d lists checked (%0d full, %0d short, %0d empty), %0d resets, %0d cut events",
        SLOTS, LIST_N, lists_checked, lists_full, lists_short, lists_empty, resets, cuts);
    finished = 1'b1;
  end

endmodule
