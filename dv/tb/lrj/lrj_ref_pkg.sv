package lrj_ref_pkg;

  `include "amu_defs.vh"

  localparam logic [CAL_ET_W-1:0] ET_MAX = CAL_ET_MAX;
  localparam int unsigned TOWER_TOP = CAL_ET_MAX - 1;  // largest ET that is not saturated
  localparam int unsigned CAND_ET_MAX = (1 << CAND_ET_W) - 1;
  localparam int ROWS = LRJ_BLOCK_ROWS;
  localparam int COLUMNS = LRJ_BLOCK_COLS;

  typedef logic [CTW_W-1:0] ctw_t;
  typedef logic [CAND_W-1:0] cand_t;

  typedef struct {
    int    block_row;
    int    eta;
    bit    first;
    bit    last;
    cand_t cand[LRJ_SLOTS];
  } row_result_t;

  // Input row, counted from the event's first row, at which a block row
  // closes. The two zero block rows after the last one close in the two
  // cycles after the event's last row.
  function automatic int close_row(int block_row);
    if (block_row < ROWS) begin
      return (LRJ_BLOCK * block_row + LRJ_BLOCK - 1 < NUM_ROWS) ?
          LRJ_BLOCK * block_row + LRJ_BLOCK - 1 : NUM_ROWS - 1;
    end
    return NUM_ROWS - 1 + block_row - (ROWS - 1);
  endfunction

  // Cycles from the event's first input row to the output row of a centre
  function automatic int out_offset(int centre);
    return close_row(centre + LRJ_REACH) + LRJ_STEP_DLY;
  endfunction

  function automatic int wrap_column(int column);
    return ((column % COLUMNS) + COLUMNS) % COLUMNS;
  endfunction

  function automatic int wrap_phi(int phi);
    return ((phi % NUM_PHI) + NUM_PHI) % NUM_PHI;
  endfunction

  // Calibrated tower with its saturated bit and random hadronic and fine-grain bits
  function automatic ctw_t make_tower(int unsigned et);
    ctw_t word;
    word = '0;
    word[CTW_ET_LSB+:CAL_ET_W] = et[CAL_ET_W-1:0];
    word[CTW_HAD_LSB+:3] = 3'($urandom);
    word[CTW_FG_BIT] = 1'($urandom);
    word[CTW_SAT_BIT] = et[CAL_ET_W-1:0] == ET_MAX;
    return word;
  endfunction

  class lrj_grid;
    ctw_t tower[NUM_ROWS][NUM_PHI];
    int unsigned block_et[ROWS][COLUMNS];
    bit block_sat[ROWS][COLUMNS];
    bit seed[ROWS][COLUMNS];
    row_result_t result[ROWS];
    int seeds;
    int jets;
    int jets_sat;  // from a saturated tower
    int jets_clamped;  // ET 0xFFFF without a saturated tower
    int jets_rounded_out;  // jets whose rounded ET is 0
    int errors;  // two seeds in one block-column triple

    function new();
      clear();
    endfunction

    function void clear();
      foreach (tower[eta, phi]) tower[eta][phi] = '0;
    endfunction

    function void set_et(int eta, int phi, int unsigned et);
      tower[eta][wrap_phi(phi)] = make_tower(et);
    endfunction

    function int unsigned et(int eta, int phi);
      ctw_t value;
      if (eta < 0 || eta >= NUM_ROWS) return 0;
      value = tower[eta][wrap_phi(phi)];
      return int'(value[CTW_ET_LSB+:CAL_ET_W]);
    endfunction

    // Towers of a block that exist in this build
    function int block_towers(int row);
      int count;
      count = 0;
      for (int eta = LRJ_BLOCK * row; eta < LRJ_BLOCK * row + LRJ_BLOCK; eta++) begin
        for (int phi = 0; phi < LRJ_BLOCK; phi++) begin
          if (eta < NUM_ROWS && phi < NUM_PHI) count++;
        end
      end
      return count;
    endfunction

    // Spread a block ET over the block's towers, none of them saturated.
    // Returns 0 when the value does not fit.
    function bit set_block(int row, int column, int unsigned value);
      int count;
      int index;
      column = wrap_column(column);
      count  = block_towers(row);
      if (row < 0 || row >= ROWS || value > count * TOWER_TOP) return 1'b0;
      index = 0;
      for (int eta = LRJ_BLOCK * row; eta < LRJ_BLOCK * row + LRJ_BLOCK; eta++) begin
        for (int offset = 0; offset < LRJ_BLOCK; offset++) begin
          int phi;
          phi = LRJ_BLOCK * column + offset;
          if (eta < NUM_ROWS && phi < NUM_PHI) begin
            set_et(eta, phi, value / count + ((index < value % count) ? 1 : 0));
            index++;
          end
        end
      end
      return 1'b1;
    endfunction

    // BLOCKS
    function void make_blocks();
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < COLUMNS; column++) begin
          block_et[row][column]  = 0;
          block_sat[row][column] = 1'b0;
          for (int eta = LRJ_BLOCK * row; eta < LRJ_BLOCK * row + LRJ_BLOCK; eta++) begin
            for (int offset = 0; offset < LRJ_BLOCK; offset++) begin
              int phi;
              phi = LRJ_BLOCK * column + offset;
              if (eta < NUM_ROWS && phi < NUM_PHI) begin
                block_et[row][column] += et(eta, phi);
                if (tower[eta][phi][CTW_SAT_BIT]) block_sat[row][column] = 1'b1;
              end
            end
          end
        end
      end
    endfunction

    function int unsigned block(int row, int column);
      if (row < 0 || row >= ROWS) return 0;
      return block_et[row][wrap_column(column)];
    endfunction

    function bit sat(int row, int column);
      if (row < 0 || row >= ROWS) return 1'b0;
      return block_sat[row][wrap_column(column)];
    endfunction

    // CENTRE ROW CONDITION
    function void row_condition(int row, ref bit condition[COLUMNS]);
      bit top[COLUMNS];
      bit follow[COLUMNS];
      bit any_alone;
      int highest;
      any_alone = 1'b0;
      highest   = -1;
      for (int column = 0; column < COLUMNS; column++) begin
        int unsigned value;
        value = block(row, column);
        top[column] = 1'b1;
        follow[column] = 1'b0;
        for (int k = 1; k <= LRJ_REACH; k++) begin
          if (value < block(row, column + k) || value < block(row, column - k)) top[column] = 1'b0;
          if (value == block(row, column + k)) follow[column] = 1'b1;
        end
        if (top[column] && !follow[column]) any_alone = 1'b1;
        if (top[column]) highest = column;
      end
      for (int column = 0; column < COLUMNS; column++) begin
        condition[column] = top[column] && (!follow[column] || (!any_alone && column == highest));
      end
    endfunction

    // SEED RULE
    function bit seed_rule(int row, int column, int seed_thr, const ref bit condition[COLUMNS]);
      int unsigned value;
      value = block(row, column);
      if (value < seed_thr * 256) return 1'b0;
      for (int d_row = 1; d_row <= LRJ_REACH; d_row++) begin
        for (int d_column = -LRJ_REACH; d_column <= LRJ_REACH; d_column++) begin
          if (value <= block(row + d_row, column + d_column)) return 1'b0;
          if (value < block(row - d_row, column + d_column)) return 1'b0;
        end
      end
      return condition[column];
    endfunction

    function void find_seeds(int seed_thr);
      bit condition[COLUMNS];
      make_blocks();
      seeds = 0;
      for (int row = 0; row < ROWS; row++) begin
        row_condition(row, condition);
        for (int column = 0; column < COLUMNS; column++) begin
          seed[row][column] = seed_rule(row, column, seed_thr, condition);
          if (seed[row][column]) seeds++;
        end
      end
    endfunction

    // JETS
    function int unsigned window_sum(int row, int column);
      int unsigned total;
      total = 0;
      for (int d_row = -LRJ_REACH; d_row <= LRJ_REACH; d_row++) begin
        for (int d_column = -LRJ_REACH; d_column <= LRJ_REACH; d_column++) begin
          total += block(row + d_row, column + d_column);
        end
      end
      return total;
    endfunction

    function bit window_sat(int row, int column);
      for (int d_row = -LRJ_REACH; d_row <= LRJ_REACH; d_row++) begin
        for (int d_column = -LRJ_REACH; d_column <= LRJ_REACH; d_column++) begin
          if (sat(row + d_row, column + d_column)) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Candidate word of a seed, zero when it gives no jet or rounds to 0
    function cand_t candidate(int row, int column, int thr);
      int unsigned total;
      int unsigned jet_et;
      bit saturated;
      cand_t word;
      total = window_sum(row, column);
      saturated = window_sat(row, column);
      if (total < thr * 256 && !saturated) return '0;
      if (saturated) jet_et = CAND_ET_MAX;
      else jet_et = (total + 128) / 256;
      if (jet_et > CAND_ET_MAX) jet_et = CAND_ET_MAX;
      if (jet_et == 0) begin
        jets_rounded_out++;
        return '0;
      end
      jets++;
      if (saturated) jets_sat++;
      else if (jet_et == CAND_ET_MAX) jets_clamped++;
      word = '0;
      word[CAND_ET_LSB+:CAND_ET_W] = CAND_ET_W'(jet_et);
      word[CAND_ETA_LSB+:ETA_W] = ETA_W'(LRJ_BLOCK * row + 1);
      word[CAND_PHI_LSB+:PHI_W] = PHI_W'(LRJ_BLOCK * column + 1);
      word[CAND_SAT_BIT] = jet_et == CAND_ET_MAX;
      return word;
    endfunction

    // Output rows of the event for one bank's thresholds
    function void evaluate(int seed_thr, int thr);
      errors = 0;
      jets = 0;
      jets_sat = 0;
      jets_clamped = 0;
      jets_rounded_out = 0;
      find_seeds(seed_thr);
      for (int row = 0; row < ROWS; row++) begin
        result[row].block_row = row;
        result[row].eta = LRJ_BLOCK * row + 1;
        result[row].first = row == 0;
        result[row].last = row == ROWS - 1;
        for (int slot = 0; slot < LRJ_SLOTS; slot++) begin
          bit taken;
          taken = 1'b0;
          result[row].cand[slot] = '0;
          for (int column = 3 * slot; column < 3 * slot + 3 && column < COLUMNS; column++) begin
            if (seed[row][column]) begin
              if (taken) begin
                errors++;
                $display("REFERENCE: two seeds in slot %0d of block row %0d", slot, row);
              end
              taken = 1'b1;
              result[row].cand[slot] = candidate(row, column, thr);
            end
          end
        end
      end
    endfunction

    // ROW AS AMU_CAL PRESENTS IT
    function logic [ROW_CAL_W-1:0] row_data(int eta);
      logic [ROW_CAL_W-1:0] bits;
      for (int phi = 0; phi < NUM_PHI; phi++) bits[phi*CTW_W+:CTW_W] = tower[eta][phi];
      return bits;
    endfunction
  endclass

endpackage
