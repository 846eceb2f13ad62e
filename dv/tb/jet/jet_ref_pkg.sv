package jet_ref_pkg;

  `include "amu_defs.vh"

  localparam int GROUP = NUM_PHI / JET_SLOTS;  // columns per output slot
  localparam int STRIPS = 4;
  localparam logic [CAL_ET_W-1:0] ET_MAX = CAL_ET_MAX;

  typedef logic [CTW_W-1:0] ctw_t;

  typedef struct {
    bit          valid;
    int          phi;
    int unsigned sum;
    int unsigned strip[STRIPS];
    bit          sat;
  } slot_t;

  typedef struct {
    int    eta;
    bit    first;
    bit    last;
    bit    bank;
    slot_t slot[JET_SLOTS];
  } row_result_t;

  class jet_grid;
    ctw_t tower[NUM_ROWS][NUM_PHI];
    bit seed[NUM_ROWS][NUM_PHI];
    row_result_t result[NUM_ROWS];
    int seeds;
    int errors;  // seeds the reference could not place in a slot

    function new();
      clear();
    endfunction

    function void clear();
      foreach (tower[eta, phi]) tower[eta][phi] = '0;
    endfunction

    static function int wrap(int phi);
      return ((phi % NUM_PHI) + NUM_PHI) % NUM_PHI;
    endfunction

    // Calibrated tower with its saturated bit and random hadronic and fine-grain bits
    static function ctw_t make_tower(int unsigned et);
      ctw_t word;
      word = '0;
      word[CTW_ET_LSB+:CAL_ET_W] = et[CAL_ET_W-1:0];
      word[CTW_HAD_LSB+:3] = 3'($urandom);
      word[CTW_FG_BIT] = 1'($urandom);
      word[CTW_SAT_BIT] = et[CAL_ET_W-1:0] == ET_MAX;
      return word;
    endfunction

    function void set_et(int eta, int phi, int unsigned et);
      tower[eta][wrap(phi)] = make_tower(et);
    endfunction

    function void set_masked(int eta, int phi);
      tower[eta][wrap(phi)] = '0;
    endfunction

    function ctw_t word(int eta, int phi);
      if (eta < 0 || eta >= NUM_ROWS) return '0;
      return tower[eta][wrap(phi)];
    endfunction

    function int unsigned et(int eta, int phi);
      ctw_t value;
      value = word(eta, phi);
      return int'(value[CTW_ET_LSB+:CAL_ET_W]);
    endfunction

    // CENTRE ROW CONDITION
    function void row_condition(int eta, ref bit condition[NUM_PHI]);
      bit top[NUM_PHI];
      bit follow[NUM_PHI];
      bit any_alone;
      int highest;
      any_alone = 1'b0;
      highest   = -1;
      for (int phi = 0; phi < NUM_PHI; phi++) begin
        int unsigned e;
        e = et(eta, phi);
        top[phi] = 1'b1;
        follow[phi] = 1'b0;
        for (int k = 1; k <= WIN_HALF; k++) begin
          if (e < et(eta, phi + k) || e < et(eta, phi - k)) top[phi] = 1'b0;
          if (e == et(eta, phi + k)) follow[phi] = 1'b1;
        end
        if (top[phi] && !follow[phi]) any_alone = 1'b1;
        if (top[phi]) highest = phi;
      end
      for (int phi = 0; phi < NUM_PHI; phi++) begin
        condition[phi] = top[phi] && (!follow[phi] || (!any_alone && phi == highest));
      end
    endfunction

    // SEED RULE
    function bit seed_rule(int eta, int phi, int threshold, const ref bit condition[NUM_PHI]);
      int unsigned e;
      e = et(eta, phi);
      if (e < threshold * 256) return 1'b0;
      for (int d_eta = 1; d_eta <= WIN_HALF; d_eta++) begin
        for (int d_phi = -WIN_HALF; d_phi <= WIN_HALF; d_phi++) begin
          if (e <= et(eta + d_eta, phi + d_phi)) return 1'b0;
          if (e < et(eta - d_eta, phi + d_phi)) return 1'b0;
        end
      end
      return condition[phi];
    endfunction

    function void find_seeds(int threshold);
      bit condition[NUM_PHI];
      seeds = 0;
      for (int eta = 0; eta < NUM_ROWS; eta++) begin
        row_condition(eta, condition);
        for (int phi = 0; phi < NUM_PHI; phi++) begin
          seed[eta][phi] = seed_rule(eta, phi, threshold, condition);
          if (seed[eta][phi]) seeds++;
        end
      end
    endfunction

    // SUMS
    function int unsigned box_sum(int eta_low, int eta_high, int phi_low, int phi_high);
      int unsigned total;
      total = 0;
      for (int eta = eta_low; eta <= eta_high; eta++) begin
        for (int phi = phi_low; phi <= phi_high; phi++) total += et(eta, phi);
      end
      return total;
    endfunction

    function bit box_sat(int eta_low, int eta_high, int phi_low, int phi_high);
      for (int eta = eta_low; eta <= eta_high; eta++) begin
        for (int phi = phi_low; phi <= phi_high; phi++) begin
          ctw_t value;
          value = word(eta, phi);
          if (value[CTW_SAT_BIT]) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Seeds, sums and slots of every centre for the threshold of the event's bank
    function void evaluate(int threshold, bit bank);
      errors = 0;
      find_seeds(threshold);
      for (int eta = 0; eta < NUM_ROWS; eta++) begin
        result[eta].eta   = eta;
        result[eta].first = eta == 0;
        result[eta].last  = eta == NUM_ROWS - 1;
        result[eta].bank  = bank;
        for (int slot = 0; slot < JET_SLOTS; slot++) begin
          result[eta].slot[slot].valid = 1'b0;
          result[eta].slot[slot].phi   = 0;
          result[eta].slot[slot].sum   = 0;
          result[eta].slot[slot].sat   = 1'b0;
          for (int strip = 0; strip < STRIPS; strip++) result[eta].slot[slot].strip[strip] = 0;
          for (int phi = slot * GROUP; phi < (slot + 1) * GROUP; phi++) begin
            if (seed[eta][phi]) begin
              if (result[eta].slot[slot].valid) begin
                errors++;
                $display("REFERENCE: two seeds in slot %0d of row %0d", slot, eta);
              end
              result[eta].slot[slot].valid = 1'b1;
              result[eta].slot[slot].phi = phi;
              result[eta].slot[slot].sum =
                  box_sum(eta - WIN_HALF, eta + WIN_HALF, phi - WIN_HALF, phi + WIN_HALF);
              result[eta].slot[slot].strip[0] =
                  box_sum(eta - WIN_REACH, eta - WIN_HALF - 1, phi - WIN_HALF, phi + WIN_HALF);
              result[eta].slot[slot].strip[1] =
                  box_sum(eta + WIN_HALF + 1, eta + WIN_REACH, phi - WIN_HALF, phi + WIN_HALF);
              result[eta].slot[slot].strip[2] =
                  box_sum(eta - WIN_HALF, eta + WIN_HALF, phi - WIN_REACH, phi - WIN_HALF - 1);
              result[eta].slot[slot].strip[3] =
                  box_sum(eta - WIN_HALF, eta + WIN_HALF, phi + WIN_HALF + 1, phi + WIN_REACH);
              result[eta].slot[slot].sat =
                  box_sat(eta - WIN_HALF, eta + WIN_HALF, phi - WIN_HALF, phi + WIN_HALF);
            end
          end
        end
      end
    endfunction

    // WINDOW AS THE LINE BUFFER PRESENTS IT
    function logic [WIN_FULL_W-1:0] window_full(int eta);
      logic [WIN_FULL_W-1:0] bits;
      for (int row = 0; row < WIN_FULL_ROWS; row++) begin
        for (int phi = 0; phi < NUM_PHI; phi++) begin
          bits[(row*NUM_PHI+phi)*CTW_W+:CTW_W] = word(eta - WIN_HALF + row, phi);
        end
      end
      return bits;
    endfunction

    function logic [WIN_OUTER_W-1:0] window_outer(int eta);
      logic [WIN_OUTER_W-1:0] bits;
      for (int index = 0; index < WIN_OUTER_ROWS; index++) begin
        int row;
        row = index < WIN_OUTER_SIDE ? eta - WIN_REACH + index :
            eta + WIN_HALF + 1 + index - WIN_OUTER_SIDE;
        for (int phi = 0; phi < NUM_PHI; phi++) begin
          bits[(index*NUM_PHI+phi)*CAL_ET_W+:CAL_ET_W] = CAL_ET_W'(et(row, phi));
        end
      end
      return bits;
    endfunction
  endclass

endpackage
