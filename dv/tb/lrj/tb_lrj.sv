module tb_lrj;

  import lrj_ref_pkg::*;

  `include "amu_defs.vh"

  localparam int GAP_MIN = 14;
  localparam int GAP_SLOT = SLOT_CYCLES - NUM_ROWS;  // gap of the real schedule
  localparam int SEED_THR_MAX = (1 << LRJ_SEED_THR_W) - 1;
  localparam int THR_MAX = (1 << LRJ_THR_W) - 1;
  localparam int SETTLE = LRJ_DLY + 2;  // gap cycle from which the next event's thresholds hold

  // DUT
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b1;
  logic                        cal_valid = 1'b0;
  logic                        cal_first = 1'b0;
  logic                        cal_last = 1'b0;
  logic [           ETA_W-1:0] cal_eta = '0;
  logic                        cal_bank = 1'b0;
  logic [       ROW_CAL_W-1:0] cal_data = '0;
  logic                        resync = 1'b0;
  logic [2*LRJ_SEED_THR_W-1:0] seed_thr_port = '0;
  logic [     2*LRJ_THR_W-1:0] thr_port = '0;
  logic                        row_valid;
  logic                        row_first;
  logic                        row_last;
  logic [           ETA_W-1:0] row_eta;
  logic [LRJ_SLOTS*CAND_W-1:0] row_cand;

  always #1.25 clk = ~clk;
  // the reset falls before the first clock edge, so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  amu_lrj u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cal_row_valid_i   (cal_valid),
      .cal_row_first_i   (cal_first),
      .cal_row_last_i    (cal_last),
      .cal_row_eta_i     (cal_eta),
      .cal_row_bank_i    (cal_bank),
      .cal_row_data_i    (cal_data),
      .tmg_resync_i      (resync),
      .cfg_lrj_seed_thr_i(seed_thr_port),
      .cfg_lrj_thr_i     (thr_port),
      .lrj_row_valid_o   (row_valid),
      .lrj_row_first_o   (row_first),
      .lrj_row_last_o    (row_last),
      .lrj_row_eta_o     (row_eta),
      .lrj_row_cand_o    (row_cand)
  );

  // SCOREBOARD
  class event_rows;
    int          number;
    row_result_t row    [ROWS];
  endclass

  typedef struct {
    longint      due;
    int          number;
    row_result_t row;
  } expect_t;

  longint cycle = 0;
  int errors_shown = 20;
  int errors = 0;
  int rows_checked = 0;
  int jets_checked = 0;
  int jets_sat_checked = 0;
  int events_out = 0;
  int rows_dropped = 0;
  int resyncs_seen = 0;
  int sequence_index = -1;  // block row expected next at the output, -1 between events
  bit event_live = 1'b0;  // an event's rows are entering and no resync has cut it
  event_rows sent[$];  // queued for events whose first row is not yet sampled
  expect_t pending[$];
  longint last_in[$];  // cycles of the last input rows of live events

  function automatic void report_error(string text);
    errors++;
    if (errors <= errors_shown) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic string describe(cand_t word);
    return $sformatf(
        "ET %0d eta %0d phi %0d sat %b iso %b bit31 %b",
        word[CAND_ET_LSB+:CAND_ET_W],
        word[CAND_ETA_LSB+:ETA_W],
        word[CAND_PHI_LSB+:PHI_W],
        word[CAND_SAT_BIT],
        word[CAND_ISO_BIT],
        word[CAND_W-1]
    );
  endfunction

  function automatic void compare_row(expect_t item);
    row_result_t want;
    want = item.row;
    if (row_first !== want.first || row_last !== want.last || row_eta !== ETA_W'(want.eta)) begin
      report_error($sformatf(
                   "event %0d block row %0d sideband first %b last %b eta %0d, expected %b %b %0d",
                   item.number,
                   want.block_row,
                   row_first,
                   row_last,
                   row_eta,
                   want.first,
                   want.last,
                   want.eta
                   ));
    end
    for (int slot = 0; slot < LRJ_SLOTS; slot++) begin
      cand_t seen;
      seen = row_cand[slot*CAND_W+:CAND_W];
      if (seen !== want.cand[slot]) begin
        report_error($sformatf(
                     "event %0d block row %0d slot %0d: %s (%h), expected %s (%h)",
                     item.number,
                     want.block_row,
                     slot,
                     describe(
                         seen
                     ),
                     seen,
                     describe(
                         want.cand[slot]
                     ),
                     want.cand[slot]
                     ));
      end
      if (want.cand[slot] != '0) begin
        jets_checked++;
        if (want.cand[slot][CAND_SAT_BIT]) jets_sat_checked++;
      end
    end
    rows_checked++;
  endfunction

  // Order and count of the rows of one event, apart from the schedule
  function automatic void track_sequence();
    if (row_first === 1'b1) begin
      if (sequence_index != -1) begin
        report_error($sformatf("first row after %0d rows of an unfinished event", sequence_index));
      end
      sequence_index = 0;
    end else if (sequence_index == -1) begin
      report_error("row outside an event");
      return;
    end
    if (row_eta !== ETA_W'(LRJ_BLOCK * sequence_index + 1)) begin
      report_error($sformatf(
                   "row %0d of the event has eta %0d, expected %0d",
                   sequence_index,
                   row_eta,
                   LRJ_BLOCK * sequence_index + 1
                   ));
    end
    sequence_index++;
    if (row_last === 1'b1) begin
      if (sequence_index != ROWS) begin
        report_error($sformatf("event of %0d rows, expected %0d", sequence_index, ROWS));
      end
      if (last_in.size() == 0) begin
        report_error("last row without a live event");
      end else begin
        longint lag;
        lag = cycle - last_in.pop_front();
        if (lag != LRJ_DLY) begin
          report_error($sformatf(
                       "last row %0d cycles after the last input row, expected %0d", lag, LRJ_DLY));
        end
      end
      events_out++;
      sequence_index = -1;
    end else if (sequence_index >= ROWS) begin
      report_error($sformatf("row %0d of the event without last", sequence_index - 1));
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
      last_in.delete();
      sequence_index = -1;
      event_live = 1'b0;
    end else begin
      // OUTPUT ROWS
      if (pending.size() != 0 && pending[0].due == cycle) begin
        if (row_valid === 1'b1) begin
          compare_row(pending[0]);
        end else if (resync === 1'b1) begin
          // the row due in the pulse's own cycle may leave or not
          rows_dropped++;
        end else begin
          report_error($sformatf(
                       "no row for block row %0d of event %0d (%0d cycles after its first row)",
                       pending[0].row.block_row,
                       pending[0].number,
                       out_offset(
                           pending[0].row.block_row
                       )
                       ));
        end
        void'(pending.pop_front());
      end else if (row_valid !== 1'b0) begin
        report_error($sformatf(
                     "lrj_row_valid_o %b in a cycle without a row due (first %b last %b eta %0d)",
                     row_valid,
                     row_first,
                     row_last,
                     row_eta
                     ));
      end
      if (row_valid === 1'b1) track_sequence();

      // RESYNC
      // Every row still to come belongs to an event in progress.
      if (resync === 1'b1) begin
        resyncs_seen++;
        rows_dropped += pending.size();
        pending.delete();
        last_in.delete();
        sequence_index = -1;
        event_live = 1'b0;
      end

      // INPUT ROWS
      if (cal_valid === 1'b1 && cal_first === 1'b1) begin
        if (resync === 1'b1) report_error("bench: resync in the cycle of a first row");
        if (sent.size() == 0) begin
          report_error("bench: first row without a reference event");
        end else begin
          event_rows item;
          item = sent.pop_front();
          for (int row = 0; row < ROWS; row++) begin
            expect_t next;
            next.due = cycle + out_offset(row);
            next.number = item.number;
            next.row = item.row[row];
            pending.push_back(next);
          end
          event_live = 1'b1;
        end
      end
      if (cal_valid === 1'b1 && cal_last === 1'b1 && event_live) begin
        last_in.push_back(cycle);
        event_live = 1'b0;
      end
    end
  end

  // THRESHOLDS
  // A bank's thresholds are set in the gap before an event on it, once the
  // previous event's rows are out, and hold until that event's rows are out.
  // With churn set, the other bank takes random values every cycle from
  // then on, as host writes to the shadow bank would.
  int seed_threshold[2] = '{0, 0};
  int threshold[2] = '{0, 0};
  bit churn_free[2] = '{1'b0, 1'b0};
  bit churn = 1'b0;

  always @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      seed_thr_port[bank*LRJ_SEED_THR_W+:LRJ_SEED_THR_W] <= (churn && churn_free[bank]) ?
          LRJ_SEED_THR_W'($urandom) : LRJ_SEED_THR_W'(seed_threshold[bank]);
      thr_port[bank*LRJ_THR_W+:LRJ_THR_W] <= (churn && churn_free[bank]) ?
          LRJ_THR_W'($urandom) : LRJ_THR_W'(threshold[bank]);
    end
  end

  // DRIVER
  int noise_mode = 1;  // 0 zero between events, 1 noise next to events, 2 noise throughout
  int gap_fixed = 0;
  int events_sent = 0;
  int seeds_sent = 0;
  int resyncs_sent = 0;
  int resets_sent = 0;
  bit last_bank = 1'b0;

  task automatic idle_cycle(bit noise, bit pulse = 1'b0);
    logic [ROW_CAL_W+31:0] bits;
    @(posedge clk);
    cal_valid <= 1'b0;
    cal_first <= 1'b0;
    cal_last  <= 1'b0;
    cal_eta   <= ETA_W'($urandom);
    cal_bank  <= 1'($urandom);
    resync    <= pulse;
    if (noise) begin
      for (int index = 0; index < ROW_CAL_W; index += 32) bits[index+:32] = $urandom;
      cal_data <= bits[ROW_CAL_W-1:0];
    end else begin
      cal_data <= '0;
    end
    if (pulse) resyncs_sent++;
  endtask

  function automatic int pick_gap();
    if (gap_fixed != 0) return gap_fixed;
    case ($urandom % 4)
      0: return GAP_MIN;
      1: return GAP_SLOT;
      default: return GAP_MIN + $urandom % 30;
    endcase
  endfunction

  // Gap before an event on bank, then the event's rows. A resync pulse can go
  // with gap cycle resync_gap or with row resync_row, and a reset can cut the
  // event at row reset_row. Rows after a resync still come, as they do from
  // amu_cal.
  task automatic send_event(lrj_grid grid, bit bank, int seed_thr, int thr, int gap = 0,
                            int resync_gap = -1, int resync_row = -1, int reset_row = -1);
    event_rows item;
    if (gap == 0) gap = pick_gap();
    if (gap < GAP_MIN) $fatal(1, "bench: gap of %0d cycles", gap);
    for (int index = 0; index < gap; index++) begin
      bit noise;
      if (index == SETTLE) begin
        seed_threshold[bank] = seed_thr;
        threshold[bank] = thr;
        churn_free[bank] = 1'b0;
        churn_free[!bank] = 1'b1;
      end
      noise = noise_mode == 2 || (noise_mode == 1 && (index == 0 || index == gap - 1));
      idle_cycle(noise, index == resync_gap);
    end

    grid.evaluate(seed_thr, thr);
    if (grid.errors != 0) report_error("reference placed two seeds in one slot");
    item = new();
    item.number = events_sent;
    item.row = grid.result;
    sent.push_back(item);
    seeds_sent += grid.seeds;
    for (int eta = 0; eta < NUM_ROWS; eta++) begin
      if (eta == reset_row) begin
        reset_for(3);
        break;
      end
      @(posedge clk);
      cal_valid <= 1'b1;
      cal_first <= eta == 0;
      cal_last  <= eta == NUM_ROWS - 1;
      cal_eta   <= ETA_W'(eta);
      cal_bank  <= bank;
      cal_data  <= grid.row_data(eta);
      resync    <= eta == resync_row && eta != 0;
      if (eta == resync_row && eta != 0) resyncs_sent++;
    end
    last_bank = bank;
    events_sent++;
  endtask

  // Reset in the middle of an event drops the rows in flight
  task automatic reset_for(int cycles);
    @(posedge clk);
    cal_valid <= 1'b0;
    cal_first <= 1'b0;
    cal_last  <= 1'b0;
    resync    <= 1'b0;
    rst_n     <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    resets_sent++;
  endtask

  // GRIDS
  function automatic void fill_dense(lrj_grid grid, int unsigned top, bit saturate);
    foreach (grid.tower[eta, phi]) begin
      grid.set_et(eta, phi, (saturate && $urandom % 512 == 0) ? ET_MAX : $urandom % top);
    end
  endfunction

  function automatic void fill_sparse(lrj_grid grid, int count, int unsigned top);
    grid.clear();
    repeat (count) begin
      int unsigned et;
      case ($urandom % 8)
        0: et = ET_MAX;
        1: et = 256 * (1 + $urandom % 40);
        2: et = $urandom % 256;
        default: et = 1 + $urandom % top;
      endcase
      grid.set_et($urandom % NUM_ROWS, $urandom % NUM_PHI, et);
    end
  endfunction

  // Blocks of a few levels, so that equal blocks meet often
  function automatic void fill_blocks(lrj_grid grid, int levels, int unsigned scale, bit spread);
    grid.clear();
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < COLUMNS; column++) begin
        int unsigned value;
        value = scale * ($urandom % (levels + 1));
        if (spread) begin
          void'(grid.set_block(row, column, value));
        end else begin
          int eta;
          eta = LRJ_BLOCK * row + $urandom % LRJ_BLOCK;
          if (eta >= NUM_ROWS) eta = NUM_ROWS - 1;
          grid.set_et(eta, LRJ_BLOCK * column + $urandom % LRJ_BLOCK, value);
        end
      end
    end
  endfunction

  // Raise one tower of a seed block so that value, the block's ET or its
  // window sum, ends in the given fraction. A seed stays a seed when it
  // grows, and no other seed's window holds its block.
  function automatic bit bump_seed(lrj_grid grid, int row, int column, int unsigned value,
                                   int unsigned fraction);
    int unsigned delta;
    delta = (fraction + 256 - value % 256) % 256;
    for (
        int eta = LRJ_BLOCK * row; eta < LRJ_BLOCK * row + LRJ_BLOCK && eta < NUM_ROWS; eta++
    ) begin
      for (
          int phi = LRJ_BLOCK * column; phi < LRJ_BLOCK * column + LRJ_BLOCK && phi < NUM_PHI; phi++
      ) begin
        if (grid.et(eta, phi) + delta <= TOWER_TOP) begin
          grid.set_et(eta, phi, grid.et(eta, phi) + delta);
          grid.make_blocks();
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic int pick_seed(lrj_grid grid);
    int picks[$];
    foreach (grid.seed[row, column]) if (grid.seed[row][column]) picks.push_back(at(row, column));
    return picks.size() == 0 ? -1 : picks[$urandom%picks.size()];
  endfunction

  // Thresholds at zero, at random, or on the limit of a seed of the event:
  // the seed threshold exactly at a seed's block ET or one above it, and
  // the jet threshold exactly at a seed's sum S or one above it
  function automatic void pick_thresholds(lrj_grid grid, output int seed_thr, output int thr);
    int pick;
    bit below;
    seed_thr = 0;
    case ($urandom % 4)
      0: seed_thr = 0;
      1: seed_thr = $urandom % (SEED_THR_MAX + 1);
      default: begin
        grid.find_seeds(0);
        pick  = pick_seed(grid);
        below = $urandom % 2;
        if (pick >= 0 && bump_seed(
                grid, pick / 32, pick % 32, grid.block(pick / 32, pick % 32), below ? 255 : 0
            )) begin
          seed_thr = (grid.block(pick / 32, pick % 32) + 1) / 256;
          if (seed_thr > SEED_THR_MAX) seed_thr = SEED_THR_MAX;
        end
      end
    endcase
    grid.find_seeds(seed_thr);
    thr = 0;
    case ($urandom % 4)
      0: thr = 0;
      1: thr = $urandom % (THR_MAX + 1);
      default: begin
        pick  = pick_seed(grid);
        below = $urandom % 2;
        if (pick >= 0 && bump_seed(
                grid, pick / 32, pick % 32, grid.window_sum(pick / 32, pick % 32), below ? 255 : 0
            )) begin
          thr = int'((grid.window_sum(pick / 32, pick % 32) + 1) / 256);
          if (thr > THR_MAX) thr = THR_MAX;
        end
      end
    endcase
  endfunction

  function automatic int unsigned random_top();
    case ($urandom % 6)
      0: return 64;
      1: return 256;
      2: return 2048;
      3: return 16384;
      4: return 65536;
      default: return TOWER_TOP;
    endcase
  endfunction

  // REFERENCE SELF-CHECKS
  function automatic int at(int row, int column);
    return row * 32 + wrap_column(column);
  endfunction

  // The seeds of a directed grid must be exactly these, in row order
  function automatic void expect_seeds(lrj_grid grid, int seed_thr, string name, int where[$]);
    int found[$];
    grid.find_seeds(seed_thr);
    foreach (grid.seed[row, column]) if (grid.seed[row][column]) found.push_back(at(row, column));
    if (found != where) begin
      string text;
      text = "";
      foreach (found[index])
      text = {text, $sformatf(" (%0d,%0d)", found[index] / 32, found[index] % 32)};
      report_error($sformatf("reference: %s gives seeds%s", name, text));
    end
  endfunction

  // The candidate word of a seed, worked out by hand
  function automatic void expect_jet(lrj_grid grid, int seed_thr, int thr, string name, int row,
                                     int column, int unsigned et, bit sat);
    cand_t want;
    cand_t got;
    grid.evaluate(seed_thr, thr);
    got  = grid.result[row].cand[wrap_column(column)/3];
    want = '0;
    if (et != 0) begin
      want[CAND_ET_LSB+:CAND_ET_W] = CAND_ET_W'(et);
      want[CAND_ETA_LSB+:ETA_W] = ETA_W'(LRJ_BLOCK * row + 1);
      want[CAND_PHI_LSB+:PHI_W] = PHI_W'(LRJ_BLOCK * wrap_column(column) + 1);
      want[CAND_SAT_BIT] = sat;
    end
    if (got != want) report_error($sformatf("reference: %s gives %s", name, describe(got)));
  endfunction

  // A seed block and the other 24 blocks of its window, which share the rest
  // of total as evenly as they can and stay below the seed
  function automatic void deposit(lrj_grid grid, int row, int column, int unsigned centre,
                                  int unsigned total);
    int unsigned rest;
    int index;
    rest  = total - centre;
    index = 0;
    if (!grid.set_block(row, column, centre)) report_error("bench: seed block does not fit");
    for (int d_row = -LRJ_REACH; d_row <= LRJ_REACH; d_row++) begin
      for (int d_column = -LRJ_REACH; d_column <= LRJ_REACH; d_column++) begin
        if (d_row != 0 || d_column != 0) begin
          int unsigned share;
          share = rest / 24 + ((index < rest % 24) ? 1 : 0);
          if (share >= centre || !grid.set_block(row + d_row, column + d_column, share)) begin
            report_error("bench: window block does not fit");
          end
          index++;
        end
      end
    end
  endfunction

  // DIRECTED CASES
  task automatic directed();
    lrj_grid grid;
    int mid;
    int last;
    int v;
    int unsigned full;
    int unsigned edge_total;
    mid  = ROWS / 2;
    last = ROWS - 1;
    v    = 100 * 256;
    full = 9 * TOWER_TOP;
    grid = new();

    // first event after reset: a deposit in block row 0 gives the jet of eta 1
    grid.clear();
    grid.set_et(1, 37, 1000 * 256 + 77);
    grid.set_et(LRJ_BLOCK * last + 1, 10, 5 * 256 + 128);
    expect_seeds(grid, 0, "first event", {at(0, 12), at(last, 3)});
    expect_jet(grid, 0, 0, "first event, row 0", 0, 12, 1000, 1'b0);
    expect_jet(grid, 0, 0, "first event, last row", last, 3, 6, 1'b0);
    send_event(grid, 1'b0, 0, 0, GAP_MIN);

    // seeds in block rows 0, 1 and the last two, the last block row spread
    // over its towers (only two tower rows in the large build)
    grid.clear();
    void'(grid.set_block(0, 2, 300 * 256 + 5));
    void'(grid.set_block(1, 8, 400 * 256 + 200));
    void'(grid.set_block(last - 1, 14, 500 * 256));
    void'(grid.set_block(last, 20, 600 * 256 + 127));
    grid.set_et(NUM_ROWS - 1, LRJ_BLOCK * 5 + 2, 700 * 256);
    expect_seeds(grid, 0, "edge rows", {
                 at(0, 2), at(1, 8), at(last - 1, 14), at(last, 5), at(last, 20)});
    expect_jet(grid, 0, 0, "edge rows, row 1", 1, 8, 401, 1'b0);
    expect_jet(grid, 0, 0, "edge rows, last row", last, 20, 600, 1'b0);
    send_event(grid, 1'b0, 0, 0, GAP_MIN);

    // equal blocks one, two and three block columns apart, also across the wrap
    grid.clear();
    void'(grid.set_block(mid - 3, 10, v));
    void'(grid.set_block(mid - 3, 13, v));
    void'(grid.set_block(mid, 5, v));
    void'(grid.set_block(mid, 7, v));
    void'(grid.set_block(mid, 16, v));
    void'(grid.set_block(mid, 17, v));
    void'(grid.set_block(mid + 3, 23, v));
    void'(grid.set_block(mid + 3, 1, v));
    expect_seeds(grid, 0, "equal blocks", {
                 at(mid - 3, 10), at(mid - 3, 13), at(mid, 7), at(mid, 17), at(mid + 3, 1)});
    expect_jet(grid, 0, 0, "two apart", mid, 7, 200, 1'b0);
    expect_jet(grid, 0, 0, "two apart across the wrap", mid + 3, 1, 200, 1'b0);
    expect_jet(grid, 0, 0, "three apart", mid - 3, 13, 100, 1'b0);
    send_event(grid, 1'b1, 0, 0, GAP_MIN);

    // plateaus across block column 23/0
    grid.clear();
    for (int column = -2; column <= 1; column++) void'(grid.set_block(mid, column, v));
    for (int column = -1; column <= 0; column++) void'(grid.set_block(mid - 3, column, v));
    for (int column = 21; column <= 23; column++) void'(grid.set_block(mid + 3, column, v));
    expect_seeds(grid, 0, "plateaus across the wrap", {at(mid - 3, 0), at(mid, 1), at(mid + 3, 23)
                 });
    send_event(grid, 1'b0, 0, 0, GAP_MIN);

    // plateaus round the ring: whole row, every second and every third block
    grid.clear();
    for (int column = 0; column < COLUMNS; column++) begin
      void'(grid.set_block(mid, column, v));
      if (column % 2 == 1) void'(grid.set_block(mid + 3, column, v));
      if (column % 3 == 0) void'(grid.set_block(mid - 3, column, v + 1));
    end
    begin
      int where[$];
      for (int column = 0; column < COLUMNS; column += 3) where.push_back(at(mid - 3, column));
      where.push_back(at(mid, 23));
      where.push_back(at(mid + 3, 23));
      expect_seeds(grid, 0, "ring plateaus", where);
    end
    expect_jet(grid, 0, 0, "ring plateau", mid, 23, 500, 1'b0);
    expect_jet(grid, 0, 0, "every second block", mid + 3, 23, 300, 1'b0);
    send_event(grid, 1'b1, 0, 0, GAP_SLOT);

    // ties along eta: equal blocks in the row above and two above, and on the diagonal
    grid.clear();
    void'(grid.set_block(mid - 1, 5, v));
    void'(grid.set_block(mid, 5, v));
    void'(grid.set_block(mid - 2, 12, v));
    void'(grid.set_block(mid, 12, v));
    void'(grid.set_block(mid - 1, 19, v));
    void'(grid.set_block(mid, 20, v));
    expect_seeds(grid, 0, "eta ties", {at(mid, 5), at(mid, 12), at(mid, 20)});
    send_event(grid, 1'b0, 0, 0, GAP_MIN);

    // one seed in each place of a block-column triple
    grid.clear();
    for (int column = 0; column < COLUMNS; column += 4)
      void'(grid.set_block(mid, column, v + column));
    begin
      int where[$];
      for (int column = 0; column < COLUMNS; column += 4) where.push_back(at(mid, column));
      expect_seeds(grid, 0, "triples", where);
    end
    send_event(grid, 1'b1, 0, 0, GAP_MIN);

    // thresholds at the limit and one below, on bank 1
    grid.clear();
    deposit(grid, mid, 2, 40 * 256, 58240);
    deposit(grid, mid, 8, 40 * 256 - 1, 58240);
    deposit(grid, mid, 14, 11200, 200 * 256);
    deposit(grid, mid, 20, 11199, 200 * 256 - 1);
    expect_seeds(grid, 40, "thresholds", {at(mid, 2), at(mid, 14), at(mid, 20)});
    expect_jet(grid, 40, 200, "seed at its threshold", mid, 2, 228, 1'b0);
    expect_jet(grid, 40, 200, "sum at its threshold", mid, 14, 200, 1'b0);
    expect_jet(grid, 40, 200, "sum below its threshold", mid, 20, 0, 1'b0);
    send_event(grid, 1'b1, 40, 200, GAP_MIN);

    // the largest thresholds: a sum of 0xFFFF exactly without saturation
    edge_total = 256 * THR_MAX;
    grid.clear();
    deposit(grid, mid, 3, 2000000, edge_total);
    deposit(grid, mid, 15, 2000000, edge_total - 1);
    expect_seeds(grid, 0, "largest jet threshold", {at(mid, 3), at(mid, 15)});
    expect_jet(grid, 0, THR_MAX, "sum of 0xFFFF", mid, 3, CAND_ET_MAX, 1'b1);
    expect_jet(grid, 0, THR_MAX, "sum below 0xFFFF", mid, 15, 0, 1'b0);
    send_event(grid, 1'b0, 0, THR_MAX, GAP_MIN);
    grid.set_et(LRJ_BLOCK * mid + 1, 22, ET_MAX);
    begin
      int none[$];
      expect_seeds(grid, SEED_THR_MAX, "largest seed threshold", none);
    end
    send_event(grid, 1'b1, SEED_THR_MAX, 0, GAP_MIN);

    // clamp without saturation, rounding up to 0xFFFF, and rounding to 0
    grid.clear();
    deposit(grid, mid, 2, 2300000, edge_total + 128);
    deposit(grid, mid, 8, 2300000, 40000000);
    deposit(grid, mid, 14, 2000000, 256 * (THR_MAX - 1) + 128);
    deposit(grid, mid, 20, 2000000, 256 * (THR_MAX - 1) + 127);
    expect_jet(grid, 0, 0, "clamp", mid, 2, CAND_ET_MAX, 1'b1);
    expect_jet(grid, 0, 0, "large clamp", mid, 8, CAND_ET_MAX, 1'b1);
    expect_jet(grid, 0, 0, "rounded up to 0xFFFF", mid, 14, CAND_ET_MAX, 1'b1);
    expect_jet(grid, 0, 0, "rounded to 0xFFFE", mid, 20, CAND_ET_MAX - 1, 1'b0);
    send_event(grid, 1'b0, 0, 0, GAP_MIN);
    grid.clear();
    grid.set_et(1, 4, 127);
    grid.set_et(1, 22, 128);
    grid.set_et(LRJ_BLOCK * mid, 40, 383);
    expect_seeds(grid, 0, "small sums", {at(0, 1), at(0, 7), at(mid, 13)});
    expect_jet(grid, 0, 0, "rounded to 0", 0, 1, 0, 1'b0);
    expect_jet(grid, 0, 0, "rounded to 1", 0, 7, 1, 1'b0);
    expect_jet(grid, 0, 0, "rounded to 1 from below", mid, 13, 1, 1'b0);
    send_event(grid, 1'b1, 0, 0, GAP_MIN);

    // saturated towers: alone below the jet threshold, which a saturated jet
    // passes, beside a larger seed, and above a seed of the same ET
    grid.clear();
    grid.set_et(LRJ_BLOCK * mid, 4, ET_MAX);
    void'(grid.set_block(mid, 8, full));
    grid.set_et(LRJ_BLOCK * mid + 2, LRJ_BLOCK * 9, ET_MAX);
    grid.set_et(LRJ_BLOCK * (mid + 2) + 1, LRJ_BLOCK * 18 + 1, ET_MAX - 256);
    grid.set_et(LRJ_BLOCK * (mid + 2) + 2, LRJ_BLOCK * 18 + 2, 1);
    grid.set_et(LRJ_BLOCK * (mid + 2), LRJ_BLOCK * 18, 255);
    grid.set_et(LRJ_BLOCK * (mid + 1) + 1, LRJ_BLOCK * 17, ET_MAX);
    expect_seeds(grid, 0, "saturated", {at(mid, 1), at(mid, 8), at(mid + 2, 18)});
    expect_jet(grid, 0, THR_MAX, "saturated tower", mid, 1, CAND_ET_MAX, 1'b1);
    expect_jet(grid, 0, THR_MAX, "saturated tower beside the seed", mid, 8, CAND_ET_MAX, 1'b1);
    expect_jet(grid, 0, THR_MAX, "saturated tower above an equal seed", mid + 2, 18, CAND_ET_MAX,
               1'b1);
    send_event(grid, 1'b1, 0, THR_MAX, GAP_MIN);

    // every tower saturated: the top block row with nine towers seeds at 23
    foreach (grid.tower[eta, phi]) grid.set_et(eta, phi, ET_MAX);
    if (NUM_ROWS % LRJ_BLOCK == 0) expect_seeds(grid, 0, "all saturated", {at(last, 23)});
    else expect_seeds(grid, 0, "all saturated", {at(last - 1, 23)});
    send_event(grid, 1'b0, 0, 0, GAP_MIN);

    // a full last block row, then small seeds in block row 0 at the minimum
    // gap, then the same on the real schedule's gap
    for (int round = 0; round < 2; round++) begin
      grid.clear();
      for (int eta = NUM_ROWS - 6; eta < NUM_ROWS; eta++) begin
        for (int phi = 0; phi < NUM_PHI; phi++) grid.set_et(eta, phi, TOWER_TOP - $urandom % 16);
      end
      send_event(grid, 1'b0, 0, 0, round == 0 ? GAP_MIN : GAP_SLOT);
      grid.clear();
      grid.set_et(0, 4, 2 * 256);
      grid.set_et(2, 40, 3 * 256 + 200);
      grid.set_et(LRJ_BLOCK * last, 60, 7 * 256);
      expect_seeds(grid, 0, "after a full event", {at(0, 1), at(0, 13), at(last, 20)});
      send_event(grid, 1'b1, 0, 0, round == 0 ? GAP_MIN : GAP_SLOT);
    end

    // adjacent events with different banks and thresholds on one grid
    fill_blocks(grid, 6, 64 * 256, 1'b1);
    repeat (3) begin
      send_event(grid, 1'b0, 64, 600, GAP_MIN);
      send_event(grid, 1'b1, 256, 2000, GAP_MIN);
    end
    fill_dense(grid, 4096, 1'b0);
    send_event(grid, 1'b1, 0, 0, GAP_MIN);
    send_event(grid, 1'b0, SEED_THR_MAX, THR_MAX, GAP_MIN);
    send_event(grid, 1'b1, 0, 0, GAP_MIN);
  endtask

  // RESYNC CASES
  // Pulses with a middle row, right after an event's last row, with an
  // event's last output row and last input row, just before a first row and
  // with row 1, and a reset inside an event. Each is followed by an event
  // that must come out whole.
  task automatic resync_directed();
    lrj_grid grid;
    grid = new();
    fill_dense(grid, 16384, 1'b1);
    send_event(grid, 1'b0, 0, 0, GAP_MIN);
    send_event(grid, 1'b1, 0, 0, GAP_MIN, 0, NUM_ROWS / 2);
    send_event(grid, 1'b1, 0, 0, GAP_MIN);
    send_event(grid, 1'b0, 0, 0, GAP_MIN, LRJ_DLY - 1, NUM_ROWS - 1);
    send_event(grid, 1'b0, 0, 0, GAP_MIN, GAP_MIN - 1);
    send_event(grid, 1'b1, 0, 0, GAP_MIN, -1, 1);
    send_event(grid, 1'b0, 0, 0, GAP_MIN, -1, -1, NUM_ROWS / 3);
    send_event(grid, 1'b0, 0, 0, GAP_MIN);
  endtask

  // RANDOM EVENTS
  task automatic random_event(string mode);
    lrj_grid grid;
    int kind;
    int seed_thr;
    int thr;
    bit bank;
    int resync_gap;
    int resync_row;
    int reset_row;
    int gap;
    grid = new();
    kind = $urandom % 4;
    if (mode == "dense") kind = 0;
    if (mode == "sparse") kind = 1;
    if (mode == "ties") kind = 2 + $urandom % 2;
    case (kind)
      0: fill_dense(grid, random_top(), $urandom % 2);
      1: fill_sparse(grid, 3 + $urandom % 120, random_top());
      2: fill_blocks(grid, 1 + $urandom % 3, 256 * (1 + $urandom % 200), $urandom % 2);
      default: fill_blocks(grid, 1 + $urandom % 6, 1 + $urandom % 3, 1'b0);
    endcase
    pick_thresholds(grid, seed_thr, thr);
    bank = ($urandom % 3) == 0 ? !last_bank : last_bank;
    gap = pick_gap();
    resync_gap = -1;
    resync_row = -1;
    reset_row = -1;
    if (mode == "resync") begin
      case ($urandom % 8)
        0, 1, 2: resync_row = 1 + $urandom % (NUM_ROWS - 1);
        3: resync_gap = $urandom % LRJ_DLY;
        4: resync_gap = LRJ_DLY + $urandom % (gap - LRJ_DLY);
        5: reset_row = 1 + $urandom % (NUM_ROWS - 1);
        default: ;
      endcase
    end
    send_event(grid, bank, seed_thr, thr, gap, resync_gap, resync_row, reset_row);
  endtask

  // MAIN
  initial begin
    string mode;
    int events;
    longint watchdog;

    mode = "mixed";
    events = 40;
    watchdog = 0;
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("noise=%d", noise_mode));
    void'($value$plusargs("gap=%d", gap_fixed));
    void'($value$plusargs("errors_shown=%d", errors_shown));
    churn = $test$plusargs("churn");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20_000 + 150 * longint'(events);

    fork
      begin
        @(posedge clk);
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog: no end after %0d cycles", watchdog);
      end
    join_none

    // The step delay places every row, and the last row must then meet LRJ_DLY.
    if (out_offset(ROWS - 1) != NUM_ROWS - 1 + LRJ_DLY) begin
      $fatal(
          1,
          "bench: LRJ_STEP_DLY %0d puts the last row %0d cycles after the last input row, LRJ_DLY is %0d",
          LRJ_STEP_DLY, out_offset(ROWS - 1) - NUM_ROWS + 1, LRJ_DLY);
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    if (mode == "directed") directed();
    if (mode == "resync") resync_directed();
    for (int index = 0; index < events; index++) random_event(mode);

    repeat (GAP_MIN + LRJ_DLY) idle_cycle(1'b0);
    if (sent.size() != 0 || pending.size() != 0) report_error("rows left unchecked at the end");
    $display(
        "lrj: %0d events, %0d seeds, %0d events out, %0d rows and %0d jets checked (%0d saturated)",
        events_sent, seeds_sent, events_out, rows_checked, jets_checked, jets_sat_checked);
    $display("lrj: %0d resync pulses, %0d resets, %0d rows dropped", resyncs_sent, resets_sent,
             rows_dropped);
    if (jets_checked == 0) report_error("no jet was checked");
    if (mode == "resync" && (resyncs_seen == 0 || rows_dropped == 0)) begin
      report_error("no resync dropped a row");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
