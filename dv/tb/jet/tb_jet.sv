module tb_jet;

  import jet_ref_pkg::*;

  `include "amu_defs.vh"

  localparam int GAP_MIN = 14;
  localparam int ERROR_SHOWN = 20;
  localparam int THR_MAX = (1 << JET_SEED_THR_W) - 1;

  // DUT
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b1;
  logic                               win_valid = 1'b0;
  logic                               win_first = 1'b0;
  logic                               win_last = 1'b0;
  logic [                  ETA_W-1:0] win_eta = '0;
  logic                               win_bank = 1'b0;
  logic [             WIN_FULL_W-1:0] win_full = WIN_FULL_W'(0);
  logic [            WIN_OUTER_W-1:0] win_outer = '0;
  logic [       2*JET_SEED_THR_W-1:0] seed_thr = '0;
  logic                               row_valid;
  logic                               row_first;
  logic                               row_last;
  logic [                  ETA_W-1:0] row_eta;
  logic                               row_bank;
  logic [              JET_SLOTS-1:0] slot_valid;
  logic [        JET_SLOTS*PHI_W-1:0] slot_phi;
  logic [    JET_SLOTS*JET_SUM_W-1:0] slot_sum;
  logic [JET_SLOTS*4*STRIP_SUM_W-1:0] slot_strips;
  logic [              JET_SLOTS-1:0] slot_sat;

  always #1.25 clk = ~clk;
  // the reset falls before the first clock edge, so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  amu_jet u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .win_valid_i       (win_valid),
      .win_first_i       (win_first),
      .win_last_i        (win_last),
      .win_eta_i         (win_eta),
      .win_bank_i        (win_bank),
      .win_full_i        (win_full),
      .win_outer_i       (win_outer),
      .cfg_jet_seed_thr_i(seed_thr),
      .jet_row_valid_o   (row_valid),
      .jet_row_first_o   (row_first),
      .jet_row_last_o    (row_last),
      .jet_row_eta_o     (row_eta),
      .jet_row_bank_o    (row_bank),
      .jet_slot_valid_o  (slot_valid),
      .jet_slot_phi_o    (slot_phi),
      .jet_slot_sum_o    (slot_sum),
      .jet_slot_strips_o (slot_strips),
      .jet_slot_sat_o    (slot_sat)
  );

  // SCOREBOARD
  typedef struct {
    longint      due;
    row_result_t row;
  } expect_t;

  longint      cycle = 0;
  int          errors = 0;
  int          rows_checked = 0;
  int          seeds_checked = 0;
  int          seeds_sat = 0;
  row_result_t sent              [$];  // queued for windows not yet sampled
  expect_t     pending           [$];

  function automatic void report_error(string text);
    errors++;
    if (errors <= ERROR_SHOWN) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void compare_row(row_result_t want);
    if (row_first !== want.first || row_last !== want.last || row_eta !== ETA_W'(want.eta) ||
        row_bank !== want.bank) begin
      report_error($sformatf(
                   "row %0d sideband first %b last %b eta %0d bank %b, expected %b %b %0d %b",
                   want.eta,
                   row_first,
                   row_last,
                   row_eta,
                   row_bank,
                   want.first,
                   want.last,
                   want.eta,
                   want.bank
                   ));
    end
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      slot_t item;
      item = want.slot[slot];
      if (slot_valid[slot] !== item.valid) begin
        report_error($sformatf(
                     "row %0d slot %0d valid %b, expected %b (seed phi %0d)",
                     want.eta,
                     slot,
                     slot_valid[slot],
                     item.valid,
                     item.phi
                     ));
      end else if (item.valid) begin
        logic [STRIP_SUM_W-1:0] strip_seen[STRIPS];
        bit strips_ok;
        strips_ok = 1'b1;
        for (int strip = 0; strip < STRIPS; strip++) begin
          strip_seen[strip] = slot_strips[(slot*STRIPS+strip)*STRIP_SUM_W+:STRIP_SUM_W];
          if (strip_seen[strip] !== STRIP_SUM_W'(item.strip[strip])) strips_ok = 1'b0;
        end
        if (slot_phi[slot*PHI_W+:PHI_W] !== PHI_W'(item.phi)) begin
          report_error($sformatf(
                       "row %0d slot %0d phi %0d, expected %0d",
                       want.eta,
                       slot,
                       slot_phi[slot*PHI_W+:PHI_W],
                       item.phi
                       ));
        end
        if (slot_sum[slot*JET_SUM_W+:JET_SUM_W] !== JET_SUM_W'(item.sum)) begin
          report_error($sformatf(
                       "row %0d phi %0d sum %h, expected %h",
                       want.eta,
                       item.phi,
                       slot_sum[slot*JET_SUM_W+:JET_SUM_W],
                       item.sum
                       ));
        end
        if (!strips_ok) begin
          report_error($sformatf(
                       "row %0d phi %0d strips %h %h %h %h, expected %h %h %h %h",
                       want.eta,
                       item.phi,
                       strip_seen[0],
                       strip_seen[1],
                       strip_seen[2],
                       strip_seen[3],
                       item.strip[0],
                       item.strip[1],
                       item.strip[2],
                       item.strip[3]
                       ));
        end
        if (slot_sat[slot] !== item.sat) begin
          report_error(
              $sformatf(
              "row %0d phi %0d sat %b, expected %b", want.eta, item.phi, slot_sat[slot], item.sat));
        end
        seeds_checked++;
        if (item.sat) seeds_sat++;
      end
    end
    rows_checked++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (win_valid) begin
        if (sent.size() == 0) begin
          report_error("bench: window without a reference row");
        end else begin
          expect_t item;
          item.due = cycle + JET_DLY;
          item.row = sent.pop_front();
          pending.push_back(item);
        end
      end
      if (pending.size() != 0 && pending[0].due == cycle) begin
        if (row_valid !== 1'b1)
          report_error($sformatf("no row %0d cycles after centre %0d", JET_DLY, pending[0].row.eta
                       ));
        else compare_row(pending[0].row);
        void'(pending.pop_front());
      end else if (row_valid !== 1'b0) begin
        report_error("jet_row_valid_o without a window JET_DLY cycles before");
      end
    end
  end

  // THRESHOLDS
  // A bank's threshold is set at the start of the gap before an event on it
  // and holds until that event's rows are out. With churn set, a bank that no
  // event in flight or about to start uses takes a random value every cycle,
  // as host writes to the shadow bank would.
  int threshold[2] = '{0, 0};
  bit churn_free[2] = '{1'b0, 1'b0};
  bit churn = 1'b0;
  bit last_bank = 1'b0;
  bit any_event = 1'b0;
  int events_sent = 0;

  always @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      seed_thr[bank*JET_SEED_THR_W+:JET_SEED_THR_W] <= (churn && churn_free[bank]) ?
          JET_SEED_THR_W'($urandom) : JET_SEED_THR_W'(threshold[bank]);
    end
  end

  // DRIVER
  int noise_mode = 1;  // 0 zero between events, 1 noise next to events, 2 noise throughout

  task automatic idle_cycle(bit noise);
    @(posedge clk);
    win_valid <= 1'b0;
    win_first <= 1'b0;
    win_last  <= 1'b0;
    win_eta   <= ETA_W'($urandom);
    if (noise) begin
      logic [ WIN_FULL_W+31:0] full;
      logic [WIN_OUTER_W+31:0] outer;
      for (int index = 0; index < WIN_FULL_W; index += 32) full[index+:32] = $urandom;
      for (int index = 0; index < WIN_OUTER_W; index += 32) outer[index+:32] = $urandom;
      win_full  <= full[WIN_FULL_W-1:0];
      win_outer <= outer[WIN_OUTER_W-1:0];
    end else begin
      win_full  <= WIN_FULL_W'(0);
      win_outer <= '0;
    end
  endtask

  // Gap before an event on bank, then the event's windows. The reference rows
  // are queued first so the monitor can pair them with the windows it samples.
  task automatic send_event(jet_grid grid, bit bank, int thr, int gap_cycles = 0,
                            int abort_at = -1);
    int cycles;
    if (gap_cycles == 0) begin
      case ($urandom % 3)
        0: cycles = GAP_MIN;
        default: cycles = GAP_MIN + $urandom % 24;
      endcase
    end else begin
      cycles = gap_cycles;
    end

    // an active bank keeps its threshold from event to event
    if (any_event && bank == last_bank) thr = threshold[bank];
    threshold[bank]  = thr;
    churn_free[bank] = 1'b0;
    for (int index = 0; index < cycles; index++) begin
      bit noise;
      noise = noise_mode == 2 || (noise_mode == 1 && (index == 0 || index == cycles - 1));
      if (index == JET_DLY + 2) churn_free[!bank] = 1'b1;
      idle_cycle(noise);
    end

    grid.evaluate(thr, bank);
    if (grid.errors != 0) report_error("reference placed two seeds in one slot");
    for (int eta = 0; eta < NUM_ROWS; eta++) sent.push_back(grid.result[eta]);
    for (int eta = 0; eta < NUM_ROWS; eta++) begin
      if (eta == abort_at) begin
        reset_for(3);
        sent.delete();
        break;
      end
      @(posedge clk);
      win_valid <= 1'b1;
      win_first <= eta == 0;
      win_last  <= eta == NUM_ROWS - 1;
      win_eta   <= ETA_W'(eta);
      win_bank  <= bank;
      win_full  <= grid.window_full(eta);
      win_outer <= grid.window_outer(eta);
    end
    last_bank = bank;
    any_event = 1'b1;
    events_sent++;
  endtask

  // Reset in the middle of an event drops the rows in flight
  task automatic reset_for(int cycles);
    @(posedge clk);
    win_valid <= 1'b0;
    win_first <= 1'b0;
    win_last  <= 1'b0;
    rst_n     <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // GRIDS

  function automatic void fill_ties(jet_grid grid, int unsigned scale, int unsigned top);
    foreach (grid.tower[eta, phi]) grid.set_et(eta, phi, scale * ($urandom % (top + 1)));
  endfunction

  function automatic void fill_sparse(jet_grid grid, int count);
    grid.clear();
    repeat (count) begin
      int unsigned et;
      case ($urandom % 6)
        0: et = ET_MAX;
        1: et = 256 * (1 + $urandom % 40);
        default: et = 1 + $urandom % ET_MAX;
      endcase
      grid.set_et($urandom % NUM_ROWS, $urandom % NUM_PHI, et);
    end
  endfunction

  function automatic void fill_random(jet_grid grid);
    foreach (grid.tower[eta, phi]) begin
      grid.set_et(eta, phi, ($urandom % 64 == 0) ? ET_MAX : $urandom % ET_MAX);
    end
  endfunction

  function automatic void fill_below(jet_grid grid, int unsigned limit);
    foreach (grid.tower[eta, phi]) grid.set_et(eta, phi, limit == 0 ? 0 : $urandom % limit);
  endfunction

  // Rows closed round the ring by equal towers at most four apart, on a lower floor
  function automatic void fill_rings(jet_grid grid, int rings);
    fill_below(grid, 1 + $urandom % 3000);
    repeat (rings) begin
      int eta;
      int start;
      int phi;
      int unsigned v;
      eta = $urandom % NUM_ROWS;
      v = 3000 + $urandom % 4000;
      start = $urandom % NUM_PHI;
      phi = start;
      while (phi < start + NUM_PHI - WIN_HALF) begin
        grid.set_et(eta, phi, v);
        phi += 1 + $urandom % WIN_HALF;
      end
      grid.set_et(eta, start + NUM_PHI - 1 - $urandom % WIN_HALF, v);
    end
  endfunction

  // Reference self-check on a directed grid: the seeds among the towers of
  // ET value (or among all towers for a negative value) must be exactly these
  function automatic void expect_seeds(jet_grid grid, int thr, string name, longint value,
                                       int where[$]);
    int found[$];
    grid.find_seeds(thr);
    foreach (grid.seed[eta, phi]) begin
      if (grid.seed[eta][phi] && (value < 0 || grid.et(eta, phi) == value)) begin
        found.push_back(eta * 128 + phi);
      end
    end
    if (found != where) begin
      string text;
      text = "";
      foreach (found[index])
      text = {text, $sformatf(" (%0d,%0d)", found[index] / 128, found[index] % 128)};
      report_error($sformatf("reference: %s gives seeds%s", name, text));
    end
  endfunction

  function automatic int at(int eta, int phi);
    return eta * 128 + jet_grid::wrap(phi);
  endfunction

  // DIRECTED CASES
  task automatic directed();
    jet_grid grid;
    int mid;
    int v;
    mid = NUM_ROWS / 2;
    v = 40 * 256;
    grid = new();

    // six towers round the 71/0 wrap
    grid.clear();
    for (int phi = -1; phi <= 4; phi++) grid.set_et(mid, phi, v);
    expect_seeds(grid, 1, "plateau 71..4", v, {at(mid, 4)});
    send_event(grid, 1'b0, 1);

    grid.clear();
    for (int phi = -1; phi <= 1; phi++) grid.set_et(mid, phi, v);
    expect_seeds(grid, 1, "plateau 71..1", v, {at(mid, 1)});
    send_event(grid, 1'b0, 1);

    // plateau round the ring
    grid.clear();
    for (int phi = 0; phi < NUM_PHI; phi++) grid.set_et(mid, phi, v);
    expect_seeds(grid, 1, "ring plateau", v, {at(mid, 71)});
    send_event(grid, 1'b0, 1);

    // ring plateau of every fourth tower, on a low floor
    fill_below(grid, 256);
    for (int phi = 2; phi < NUM_PHI; phi += 4) grid.set_et(mid, phi, v);
    expect_seeds(grid, 1, "ring of every fourth tower", v, {at(mid, 70)});
    send_event(grid, 1'b0, 1);

    // plateau along eta, then a block across rows
    grid.clear();
    for (int eta = mid - 3; eta <= mid; eta++) grid.set_et(eta, 30, v);
    expect_seeds(grid, 1, "eta plateau", v, {at(mid, 30)});
    send_event(grid, 1'b0, 1);

    grid.clear();
    for (int eta = mid - 2; eta <= mid; eta++) begin
      for (int phi = 70; phi <= 74; phi++) grid.set_et(eta, phi, v);
    end
    expect_seeds(grid, 1, "5x3 block", v, {at(mid, 2)});
    send_event(grid, 1'b0, 1);

    // equal towers above and below the row of the plateau
    fill_below(grid, v);
    for (int phi = 10; phi <= 12; phi++) grid.set_et(mid, phi, v);
    grid.set_et(mid + 1, 15, v);
    grid.set_et(mid - 1, 8, v);
    grid.set_et(mid - 4, 14, v);
    expect_seeds(grid, 1, "plateau with rows above and below", v, {at(mid + 1, 15)});
    send_event(grid, 1'b0, 1);

    // equal towers four and five apart, also across the wrap
    grid.clear();
    grid.set_et(mid, 20, v);
    grid.set_et(mid, 25, v);
    grid.set_et(mid, 69, v);
    grid.set_et(mid, 2, v);
    grid.set_et(mid - 6, 40, v);
    grid.set_et(mid - 6, 44, v);
    expect_seeds(grid, 1, "towers five apart", v, {
                 at(mid - 6, 44), at(mid, 2), at(mid, 20), at(mid, 25), at(mid, 69)});
    send_event(grid, 1'b0, 1);

    // a connected plateau whose top row holds towers five apart seeds twice
    grid.clear();
    for (int phi = 10; phi <= 15; phi++) grid.set_et(mid, phi, v);
    grid.set_et(mid + 1, 10, v);
    grid.set_et(mid + 1, 15, v);
    expect_seeds(grid, 1, "connected 2x6 plateau", v, {at(mid + 1, 10), at(mid + 1, 15)});
    send_event(grid, 1'b1, 1);

    // saturated seed beside a masked tower
    fill_below(grid, 2000);
    grid.set_et(mid, 33, ET_MAX);
    grid.set_masked(mid, 34);
    grid.set_masked(mid + 1, 33);
    expect_seeds(grid, 0, "saturated seed", ET_MAX, {at(mid, 33)});
    send_event(grid, 1'b1, 0);

    // every tower saturated: only the top row can seed
    foreach (grid.tower[eta, phi]) grid.set_et(eta, phi, ET_MAX);
    expect_seeds(grid, 0, "all saturated", -1, {at(NUM_ROWS - 1, 71)});
    send_event(grid, 1'b0, 0);

    // a 9x9 sum that needs all JET_SUM_W bits
    foreach (grid.tower[eta, phi]) grid.set_et(eta, phi, ET_MAX - 1);
    for (int eta = mid - 4; eta < mid; eta++) begin
      for (int phi = 29; phi <= 37; phi++) grid.set_et(eta, phi, ET_MAX);
    end
    grid.set_et(mid, 33, ET_MAX);
    expect_seeds(grid, 0, "wide sum", -1, {at(mid, 33), at(NUM_ROWS - 1, 71)});
    grid.evaluate(0, 1'b0);
    if (grid.result[mid].slot[33/GROUP].sum < (1 << (JET_SUM_W - 1))) begin
      report_error("reference: wide sum does not reach the top bit");
    end
    send_event(grid, 1'b0, 0);

    // ties to the threshold
    grid.clear();
    grid.set_et(mid, 5, 7 * 256);
    grid.set_et(mid, 40, 7 * 256 - 1);
    grid.set_et(mid - 5, 60, 7 * 256 + 1);
    expect_seeds(grid, 7, "threshold ties", -1, {at(mid - 5, 60), at(mid, 5)});
    send_event(grid, 1'b1, 7);

    // eta edges
    grid.clear();
    grid.set_et(0, 0, v);
    grid.set_et(0, 9, 1);
    grid.set_et(NUM_ROWS - 1, 71, v);
    grid.set_et(3, 30, v + 1);
    grid.set_et(NUM_ROWS - 4, 50, v + 1);
    grid.set_et(1, 50, ET_MAX);
    grid.set_et(NUM_ROWS - 2, 20, ET_MAX);
    expect_seeds(grid, 0, "eta edges", -1, {
                 at(0, 0),
                 at(0, 9),
                 at(1, 50),
                 at(3, 30),
                 at(NUM_ROWS - 4, 50),
                 at(NUM_ROWS - 2, 20),
                 at(NUM_ROWS - 1, 71)
                 });
    send_event(grid, 1'b0, 0);
    fill_random(grid);
    for (int eta = 0; eta < NUM_ROWS; eta++) begin
      if (eta > 4 && eta < NUM_ROWS - 5) begin
        for (int phi = 0; phi < NUM_PHI; phi++) grid.set_et(eta, phi, 0);
      end
    end
    send_event(grid, 1'b0, 0);

    // reset part way through an event, then the same grid whole
    fill_sparse(grid, 400);
    send_event(grid, 1'b0, 0, 0, NUM_ROWS / 2);
    send_event(grid, 1'b0, 0);

    // per-bank thresholds on the same grid, banks alternating
    fill_ties(grid, 256, 60);
    repeat (3) begin
      send_event(grid, 1'b0, 5);
      send_event(grid, 1'b1, 50);
    end
    fill_sparse(grid, 300);
    send_event(grid, 1'b0, 0);
    send_event(grid, 1'b1, 1023);
  endtask

  // PLATEAU SELF-CHECK
  // Plateaus whose towers all lie within reach of each other must seed
  // exactly once. With connected set, the plateaus are any connected shape
  // within a 9x9 box instead, as the note under the seed rule puts it.
  int plateaus_checked = 0;
  int plateaus_failed = 0;

  function automatic void plateau_grid(jet_grid grid, bit connected, ref int cells[$]);
    int height;
    int width;
    int eta0;
    int phi0;
    int unsigned v;
    bit member[9][9];
    v = 256 + $urandom % (ET_MAX - 256);
    if ($urandom % 2) v = 256 * (2 + $urandom % 8);
    case ($urandom % 3)
      0: grid.clear();
      1: fill_below(grid, v);
      default: fill_below(grid, 1 + $urandom % 4);
    endcase
    height = connected ? 9 : 1 + $urandom % 5;
    width  = connected ? 9 : 1 + $urandom % 5;
    eta0   = $urandom % NUM_ROWS;
    if (eta0 > NUM_ROWS - height) eta0 = NUM_ROWS - height;
    phi0 = $urandom % NUM_PHI;
    foreach (member[row, column]) member[row][column] = 1'b0;
    if (connected) begin
      int row = $urandom % 9;
      int column = $urandom % 9;
      int size = 2 + $urandom % 20;
      member[row][column] = 1'b1;
      for (int step = 0; step < 200 && size > 0; step++) begin
        int next_row = row + int'($urandom % 3) - 1;
        int next_column = column + int'($urandom % 3) - 1;
        if (next_row >= 0 && next_row < 9 && next_column >= 0 && next_column < 9) begin
          row = next_row;
          column = next_column;
          if (!member[row][column]) size--;
          member[row][column] = 1'b1;
        end
      end
    end else begin
      for (int row = 0; row < height; row++) begin
        for (int column = 0; column < width; column++) member[row][column] = ($urandom % 3) != 0;
      end
      member[$urandom%height][$urandom%width] = 1'b1;
    end
    cells.delete();
    for (int row = 0; row < height; row++) begin
      for (int column = 0; column < width; column++) begin
        if (member[row][column]) begin
          grid.set_et(eta0 + row, phi0 + column, v);
          cells.push_back(at(eta0 + row, phi0 + column));
        end
      end
    end
  endfunction

  function automatic void plateau_check(jet_grid grid, bit connected, bit fixed = 1'b0);
    int cells [$];
    int count;
    if (fixed) begin
      grid.clear();
      cells.delete();
      for (int phi = 10; phi <= 15; phi++) cells.push_back(at(NUM_ROWS / 2, phi));
      cells.push_back(at(NUM_ROWS / 2 + 1, 10));
      cells.push_back(at(NUM_ROWS / 2 + 1, 15));
      foreach (cells[index]) grid.set_et(cells[index] / 128, cells[index] % 128, 1000);
    end else begin
      plateau_grid(grid, connected, cells);
    end
    grid.find_seeds(0);
    count = 0;
    foreach (cells[index]) if (grid.seed[cells[index]/128][cells[index]%128]) count++;
    plateaus_checked++;
    if (count != 1) begin
      string text;
      text = "";
      foreach (cells[index])
      text = {text, $sformatf(" (%0d,%0d)", cells[index] / 128, cells[index] % 128)};
      plateaus_failed++;
      report_error($sformatf("reference: plateau%s gives %0d seeds", text, count));
    end
  endfunction

  // MAIN
  initial begin
    jet_grid grid;
    string mode;
    int events;
    int checks;
    longint watchdog;

    mode = "mixed";
    events = 40;
    checks = 0;
    watchdog = 2_000_000;
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("plateaus=%d", checks));
    void'($value$plusargs("noise=%d", noise_mode));
    void'($value$plusargs("watchdog=%d", watchdog));
    churn = $test$plusargs("churn");

    fork
      begin
        @(posedge clk);
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog: no end after %0d cycles", watchdog);
      end
    join_none

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    grid = new();

    if ($test$plusargs("connected")) plateau_check(grid, 1'b1, 1'b1);
    for (int index = 0; index < checks; index++) plateau_check(grid, $test$plusargs("connected"));
    if (checks != 0) begin
      $display("jet: %0d plateaus checked in the reference, %0d without exactly one seed",
               plateaus_checked, plateaus_failed);
    end

    if (mode == "directed") directed();

    for (int index = 0; index < events; index++) begin
      int kind;
      int thr;
      bit bank;
      int cells[$];
      kind = $urandom % 7;
      if (mode == "ties") kind = 0;
      if (mode == "sparse") kind = 1;
      if (mode == "random") kind = 2;
      if (mode == "plateau") kind = 4;
      if (mode == "rings") kind = 5;
      bank = ($urandom % 3) == 0 ? !last_bank : last_bank;
      case (kind)
        0: begin
          if ($urandom % 2) begin
            fill_ties(grid, 256, 1 + $urandom % 4);
            thr = $urandom % 3;
          end else begin
            fill_ties(grid, 1, 1 + $urandom % 3);
            thr = 0;
          end
        end
        1: begin
          fill_sparse(grid, 5 + $urandom % 200);
          thr = ($urandom % 2) ? 0 : $urandom % 200;
        end
        2: begin
          fill_random(grid);
          thr = $urandom % (THR_MAX + 1);
        end
        3: begin
          fill_ties(grid, 64, 1 + $urandom % 12);
          thr = $urandom % 3;
        end
        5: begin
          fill_rings(grid, 1 + $urandom % 12);
          thr = $urandom % 12;
        end
        default: begin
          plateau_grid(grid, $urandom % 2, cells);
          thr = 0;
        end
      endcase
      send_event(grid, bank, thr);
    end

    repeat (GAP_MIN + JET_DLY) idle_cycle(1'b0);
    if (sent.size() != 0 || pending.size() != 0) report_error("rows left unchecked at the end");
    $display("jet: %0d events, %0d rows, %0d seeds checked (%0d saturated)", events_sent,
             rows_checked, seeds_checked, seeds_sat);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
