// Large-radius jet finder on blocks of 3 x 3 towers, one candidate slot per block-column triple.
module amu_lrj (
    clk_i,
    rst_ni,
    cal_row_valid_i,
    cal_row_first_i,
    cal_row_last_i,
    cal_row_eta_i,
    cal_row_bank_i,
    cal_row_data_i,
    tmg_resync_i,
    cfg_lrj_seed_thr_i,
    cfg_lrj_thr_i,
    lrj_row_valid_o,
    lrj_row_first_o,
    lrj_row_last_o,
    lrj_row_eta_o,
    lrj_row_cand_o
);

  `include "amu_defs.vh"

  localparam integer COLS = LRJ_BLOCK_COLS;
  localparam integer NEWEST = 0;  // window row k holds block row r + 2 - k
  localparam integer CENTRE = LRJ_REACH;
  localparam integer TRIPLE = 3;
  localparam integer SIDE_W = ETA_W + 4;  // valid, first, last, eta, bank
  localparam integer PLACE_W = 2;
  localparam integer PLACE_LAST_INT = LRJ_BLOCK - 1;
  localparam [PLACE_W-1:0] PLACE_FIRST = 0;
  localparam [PLACE_W-1:0] PLACE_LAST = PLACE_LAST_INT[PLACE_W-1:0];
  localparam integer FLUSH_W = 2;
  localparam integer FLUSH_ROWS_INT = LRJ_REACH;  // zero block rows after the last
  localparam [FLUSH_W-1:0] FLUSH_ROWS = FLUSH_ROWS_INT[FLUSH_W-1:0];
  localparam [FLUSH_W-1:0] FLUSH_LAST = 1;
  localparam integer SEEN_W = 2;
  localparam [SEEN_W-1:0] SEEN_FULL = FLUSH_ROWS_INT[SEEN_W-1:0];  // closes before the first centre
  localparam integer ETA_FIRST_INT = LRJ_BLOCK / 2;  // centre tower row of block row 0
  localparam [ETA_W-1:0] ETA_FIRST = ETA_FIRST_INT[ETA_W-1:0];
  localparam [ETA_W-1:0] ETA_STEP = LRJ_BLOCK[ETA_W-1:0];
  localparam integer SUM_INT_W = LRJ_SUM_W - CAL_FRAC_W;
  localparam [CAND_ET_W-1:0] ET_FULL = {CAND_ET_W{1'b1}};

  // Side stage s holds a step s + 1 cycles after its close. The step has
  // exactly three stages, so LRJ_STEP_DLY must stay 4 unless stages are added.
  localparam integer STEP_STAGES = LRJ_STEP_DLY - 1;
  localparam integer SIDE_THR = 2;  // threshold test on S

  input wire clk_i;
  input wire rst_ni;
  input wire cal_row_valid_i;
  input wire cal_row_first_i;
  input wire cal_row_last_i;
  // Rows are counted from the event's first row, so eta is not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ETA_W-1:0] cal_row_eta_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cal_row_bank_i;
  // The hadronic codes and fine-grain bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ROW_CAL_W-1:0] cal_row_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tmg_resync_i;
  input wire [2*LRJ_SEED_THR_W-1:0] cfg_lrj_seed_thr_i;
  input wire [2*LRJ_THR_W-1:0] cfg_lrj_thr_i;
  output wire lrj_row_valid_o;
  output wire lrj_row_first_o;
  output wire lrj_row_last_o;
  output wire [ETA_W-1:0] lrj_row_eta_o;
  output reg [LRJ_SLOTS*CAND_W-1:0] lrj_row_cand_o;

  function [CAL_ET_W-1:0] tower_et;
    input [ROW_CAL_W-1:0] row;
    input integer phi;
    begin
      tower_et = row[phi*CTW_W+CTW_ET_LSB+:CAL_ET_W];
    end
  endfunction

  function [LRJ_BLOCK_W-1:0] block_max;
    input [LRJ_BLOCK_W-1:0] a;
    input [LRJ_BLOCK_W-1:0] b;
    begin
      block_max = (a > b) ? a : b;
    end
  endfunction

  function [LRJ_SUM_W-1:0] carry_up;  // majority, one place up
    input [LRJ_SUM_W-1:0] a;
    input [LRJ_SUM_W-1:0] b;
    input [LRJ_SUM_W-1:0] c;
    begin
      carry_up = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  genvar col;
  genvar j;
  genvar slot;
  integer row;

  // ROW ACCEPTANCE
  // Rows count from the event's first row. After a resync the rest of the
  // event is ignored until the next first row.
  reg in_event_q;
  reg [PLACE_W-1:0] place_q;  // place of the next row inside its block row
  reg bank_q;

  wire row_first = cal_row_valid_i & cal_row_first_i & ~tmg_resync_i;
  wire row_taken = cal_row_valid_i & ~tmg_resync_i & (cal_row_first_i | in_event_q);
  wire row_last = row_taken & cal_row_last_i;
  wire [PLACE_W-1:0] place = cal_row_first_i ? PLACE_FIRST : place_q;
  wire block_open = place == PLACE_FIRST;
  wire close = row_taken & (place == PLACE_LAST | cal_row_last_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_event_q <= 1'b0;
      place_q    <= PLACE_FIRST;
      bank_q     <= 1'b0;
    end else begin
      if (tmg_resync_i) begin
        in_event_q <= 1'b0;
      end else if (row_taken) begin
        in_event_q <= ~cal_row_last_i;
      end
      if (row_taken) begin
        place_q <= (place == PLACE_LAST) ? PLACE_FIRST : place + 1'b1;
      end
      if (row_first) begin
        bank_q <= cal_row_bank_i;
      end
    end
  end

  // BLOCK ACCUMULATION
  // The three towers of each block column and the rows before them in the
  // block row are added in one carry-save tree. A block row's first row
  // ignores the accumulator, so it needs no clear.
  reg [COLS*LRJ_BLOCK_W-1:0] acc_q;
  reg [COLS-1:0] acc_sat_q;
  wire [COLS*LRJ_BLOCK_W-1:0] block;  // block row with this row
  wire [COLS-1:0] block_sat;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_block
      localparam integer PHI0 = TRIPLE * col;
      localparam integer TOWERS = (NUM_PHI - PHI0 < TRIPLE) ? NUM_PHI - PHI0 : TRIPLE;
      wire [LRJ_BLOCK_W-1:0] base = block_open ? {LRJ_BLOCK_W{1'b0}}
          : acc_q[col*LRJ_BLOCK_W+:LRJ_BLOCK_W];
      wire base_sat = ~block_open & acc_sat_q[col];
      wire [TOWERS*LRJ_BLOCK_W-1:0] et;
      wire [TOWERS-1:0] sat;

      for (j = 0; j < TOWERS; j = j + 1) begin : g_tower
        assign et[j*LRJ_BLOCK_W+:LRJ_BLOCK_W] = {
          {(LRJ_BLOCK_W - CAL_ET_W) {1'b0}}, tower_et(cal_row_data_i, PHI0 + j)
        };
        assign sat[j] = cal_row_data_i[(PHI0+j)*CTW_W+CTW_SAT_BIT];
      end

      if (TOWERS == 3) begin : g_three
        assign block[col*LRJ_BLOCK_W+:LRJ_BLOCK_W] = base + et[0+:LRJ_BLOCK_W]
            + et[LRJ_BLOCK_W+:LRJ_BLOCK_W] + et[2*LRJ_BLOCK_W+:LRJ_BLOCK_W];
      end else if (TOWERS == 2) begin : g_two
        assign block[col*LRJ_BLOCK_W+:LRJ_BLOCK_W] = base + et[0+:LRJ_BLOCK_W]
            + et[LRJ_BLOCK_W+:LRJ_BLOCK_W];
      end else begin : g_one
        assign block[col*LRJ_BLOCK_W+:LRJ_BLOCK_W] = base + et;
      end
      assign block_sat[col] = base_sat | |sat;
    end
  endgenerate

  always @(posedge clk_i) begin
    if (row_taken) begin
      acc_q     <= block;
      acc_sat_q <= block_sat;
    end
  end

  // CLOSES
  // The last block row is followed by two zero block rows, one a cycle, so
  // that its centre and the one before it reach the middle of the window.
  reg [FLUSH_W-1:0] flush_q;
  wire flush = flush_q != {FLUSH_W{1'b0}};
  wire shift = close | flush;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= {FLUSH_W{1'b0}};
    end else if (tmg_resync_i) begin
      flush_q <= {FLUSH_W{1'b0}};
    end else if (row_last) begin
      flush_q <= FLUSH_ROWS;
    end else if (flush) begin
      flush_q <= flush_q - 1'b1;
    end
  end

  // WINDOW
  // The rows behind the first block row are cleared at the event's first
  // row, so block row 0 never meets the previous event's rows.
  reg [COLS*LRJ_BLOCK_W-1:0] win_et_q[0:LRJ_WIN_ROWS-1];
  reg [COLS-1:0] win_sat_q[0:LRJ_WIN_ROWS-1];
  wire win_clear = row_first | tmg_resync_i;

  always @(posedge clk_i) begin
    if (tmg_resync_i) begin
      win_et_q[NEWEST]  <= {(COLS * LRJ_BLOCK_W) {1'b0}};
      win_sat_q[NEWEST] <= {COLS{1'b0}};
    end else if (close) begin
      win_et_q[NEWEST]  <= block;
      win_sat_q[NEWEST] <= block_sat;
    end else if (row_first | flush) begin
      win_et_q[NEWEST]  <= {(COLS * LRJ_BLOCK_W) {1'b0}};
      win_sat_q[NEWEST] <= {COLS{1'b0}};
    end
    for (row = 1; row < LRJ_WIN_ROWS; row = row + 1) begin
      if (win_clear) begin
        win_et_q[row]  <= {(COLS * LRJ_BLOCK_W) {1'b0}};
        win_sat_q[row] <= {COLS{1'b0}};
      end else if (shift) begin
        win_et_q[row]  <= win_et_q[row-1];
        win_sat_q[row] <= win_sat_q[row-1];
      end
    end
  end

  // STEP SIDEBAND
  // The first two closes of an event fill the window up to its centre and
  // give no row. The second zero block row gives the event's last row.
  reg [SEEN_W-1:0] seen_q;
  reg [ETA_W-1:0] centre_eta_q;
  wire [SEEN_W-1:0] seen = row_first ? {SEEN_W{1'b0}} : seen_q;
  wire [ETA_W-1:0] centre_eta = row_first ? ETA_FIRST : centre_eta_q;
  wire step_valid = shift & ~tmg_resync_i & (seen == SEEN_FULL);
  wire step_last = flush & (flush_q == FLUSH_LAST);
  wire step_bank = row_first ? cal_row_bank_i : bank_q;
  wire [SIDE_W-1:0] side_in = {
    step_valid,
    step_valid & (centre_eta == ETA_FIRST),
    step_valid & step_last,
    centre_eta,
    step_bank
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= {SEEN_W{1'b0}};
      centre_eta_q <= ETA_FIRST;
    end else if (row_first | (shift & ~tmg_resync_i)) begin
      if (shift & (seen != SEEN_FULL)) begin
        seen_q <= seen + 1'b1;
      end else begin
        seen_q <= seen;
      end
      if (step_valid) begin
        centre_eta_q <= centre_eta + ETA_STEP;
      end else begin
        centre_eta_q <= centre_eta;
      end
    end
  end

  reg [STEP_STAGES*SIDE_W-1:0] side_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= {(STEP_STAGES * SIDE_W) {1'b0}};
    end else if (tmg_resync_i) begin
      side_q <= {(STEP_STAGES * SIDE_W) {1'b0}};
    end else begin
      side_q <= {side_q[(STEP_STAGES-1)*SIDE_W-1:0], side_in};
    end
  end

  wire seed_bank = side_q[0];
  wire thr_bank = side_q[SIDE_THR*SIDE_W];
  wire [SIDE_W-1:0] side_last = side_q[(STEP_STAGES-1)*SIDE_W+:SIDE_W];

  // STAGE 1: COLUMN SUMS, ROW MAXIMA AND SEED THRESHOLD
  wire [COLS*LRJ_BLOCK_W-1:0] centre_et = win_et_q[CENTRE];
  wire [LRJ_SEED_THR_W-1:0] seed_thr = cfg_lrj_seed_thr_i[seed_bank*LRJ_SEED_THR_W+:LRJ_SEED_THR_W];

  reg [COLS*LRJ_COL_W-1:0] column1_q;  // five block rows
  reg [COLS*LRJ_BLOCK_W-1:0] upper1_q;  // block rows r + 1 and r + 2
  reg [COLS*LRJ_BLOCK_W-1:0] lower1_q;  // block rows r - 1 and r - 2
  reg [COLS*LRJ_BLOCK_W-1:0] centre1_q;
  reg [COLS-1:0] thr1_q;
  reg [COLS-1:0] sat1_q;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_stage1
      wire [LRJ_COL_W-1:0] column = {{(LRJ_COL_W - LRJ_BLOCK_W) {1'b0}},
                                     win_et_q[0][col*LRJ_BLOCK_W+:LRJ_BLOCK_W]}
          + {{(LRJ_COL_W - LRJ_BLOCK_W) {1'b0}}, win_et_q[1][col*LRJ_BLOCK_W+:LRJ_BLOCK_W]}
          + {{(LRJ_COL_W - LRJ_BLOCK_W) {1'b0}}, win_et_q[2][col*LRJ_BLOCK_W+:LRJ_BLOCK_W]}
          + {{(LRJ_COL_W - LRJ_BLOCK_W) {1'b0}}, win_et_q[3][col*LRJ_BLOCK_W+:LRJ_BLOCK_W]}
          + {{(LRJ_COL_W - LRJ_BLOCK_W) {1'b0}}, win_et_q[4][col*LRJ_BLOCK_W+:LRJ_BLOCK_W]};
      wire [LRJ_BLOCK_W-1:0] e = centre_et[col*LRJ_BLOCK_W+:LRJ_BLOCK_W];

      always @(posedge clk_i) begin
        column1_q[col*LRJ_COL_W+:LRJ_COL_W] <= column;
        upper1_q[col*LRJ_BLOCK_W+:LRJ_BLOCK_W] <= block_max(
            win_et_q[CENTRE-1][col*LRJ_BLOCK_W+:LRJ_BLOCK_W],
            win_et_q[CENTRE-2][col*LRJ_BLOCK_W+:LRJ_BLOCK_W]
        );
        lower1_q[col*LRJ_BLOCK_W+:LRJ_BLOCK_W] <= block_max(
            win_et_q[CENTRE+1][col*LRJ_BLOCK_W+:LRJ_BLOCK_W],
            win_et_q[CENTRE+2][col*LRJ_BLOCK_W+:LRJ_BLOCK_W]
        );
        centre1_q[col*LRJ_BLOCK_W+:LRJ_BLOCK_W] <= e;
        thr1_q[col] <= e[LRJ_BLOCK_W-1:CAL_FRAC_W] >= seed_thr;
        sat1_q[col] <= win_sat_q[0][col] | win_sat_q[1][col] | win_sat_q[2][col]
            | win_sat_q[3][col] | win_sat_q[4][col];
      end
    end
  endgenerate

  // STAGES 1 AND 2: CENTRE-ROW CONDITION
  wire [COLS-1:0] centre_ok;

  amu_seed_row #(
      .COLUMNS(COLS),
      .REACH  (LRJ_REACH),
      .WIDTH  (LRJ_BLOCK_W)
  ) u_seed_row (
      .clk_i      (clk_i),
      .values_i   (centre_et),
      .centre_ok_o(centre_ok)
  );

  // STAGE 2: FIVE-COLUMN SUMS AND THE SEED TEST
  // The centre is compared with the row maxima of each of the five block
  // columns, so no five-column maximum is formed. S is formed by three
  // carry-save steps and one carry chain. The compressor outputs are kept,
  // because synthesis would otherwise join the tree back into a series of
  // carry chains.
  wire [COLS-1:0] seed;
  wire [COLS*LRJ_SUM_W-1:0] sum;  // S of every block column
  wire [COLS-1:0] sum_sat;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_stage2
      wire [LRJ_BLOCK_W-1:0] e = centre1_q[col*LRJ_BLOCK_W+:LRJ_BLOCK_W];
      wire [2*LRJ_REACH:0] beats_upper;
      wire [2*LRJ_REACH:0] holds_lower;
      wire [2*LRJ_REACH:0] near_sat;
      wire [(2*LRJ_REACH+1)*LRJ_SUM_W-1:0] near_column;

      for (j = 0; j <= 2 * LRJ_REACH; j = j + 1) begin : g_near
        localparam integer NEAR = (col + COLS + j - LRJ_REACH) % COLS;
        assign beats_upper[j] = e > upper1_q[NEAR*LRJ_BLOCK_W+:LRJ_BLOCK_W];
        assign holds_lower[j] = e >= lower1_q[NEAR*LRJ_BLOCK_W+:LRJ_BLOCK_W];
        assign near_sat[j] = sat1_q[NEAR];
        assign near_column[j*LRJ_SUM_W+:LRJ_SUM_W] = {
          {(LRJ_SUM_W - LRJ_COL_W) {1'b0}}, column1_q[NEAR*LRJ_COL_W+:LRJ_COL_W]
        };
      end

      assign seed[col] = thr1_q[col] & centre_ok[col] & &beats_upper & &holds_lower;

      // CARRY-SAVE TREE
      wire [LRJ_SUM_W-1:0] term0 = near_column[0+:LRJ_SUM_W];
      wire [LRJ_SUM_W-1:0] term1 = near_column[LRJ_SUM_W+:LRJ_SUM_W];
      wire [LRJ_SUM_W-1:0] term2 = near_column[2*LRJ_SUM_W+:LRJ_SUM_W];
      wire [LRJ_SUM_W-1:0] term3 = near_column[3*LRJ_SUM_W+:LRJ_SUM_W];
      wire [LRJ_SUM_W-1:0] term4 = near_column[4*LRJ_SUM_W+:LRJ_SUM_W];
      (* keep *) wire [LRJ_SUM_W-1:0] save1 = term0 ^ term1 ^ term2;
      (* keep *) wire [LRJ_SUM_W-1:0] carry1 = carry_up(term0, term1, term2);
      (* keep *) wire [LRJ_SUM_W-1:0] save2 = save1 ^ carry1 ^ term3;
      (* keep *) wire [LRJ_SUM_W-1:0] carry2 = carry_up(save1, carry1, term3);
      (* keep *) wire [LRJ_SUM_W-1:0] save3 = save2 ^ carry2 ^ term4;
      (* keep *) wire [LRJ_SUM_W-1:0] carry3 = carry_up(save2, carry2, term4);

      assign sum[col*LRJ_SUM_W+:LRJ_SUM_W] = save3 + carry3;
      assign sum_sat[col] = |near_sat;
    end
  endgenerate

  // STAGE 2: COMPACTION
  // Seeds of a block row are at least three block columns apart, so a triple
  // holds at most one and its fields are merged with AND-OR.
  reg [LRJ_SLOTS-1:0] found2_q;
  reg [LRJ_SLOTS*LRJ_SUM_W-1:0] sum2_q;
  reg [LRJ_SLOTS-1:0] sat2_q;
  reg [LRJ_SLOTS*PHI_W-1:0] phi2_q;

  generate
    for (slot = 0; slot < LRJ_SLOTS; slot = slot + 1) begin : g_merge
      localparam integer FIRST = TRIPLE * slot;
      localparam integer MEMBERS = (COLS - FIRST < TRIPLE) ? COLS - FIRST : TRIPLE;
      wire [MEMBERS*LRJ_SUM_W-1:0] member_sum;  // masked by the seed
      wire [MEMBERS*PHI_W-1:0] member_phi;
      wire [MEMBERS-1:0] member_sat;
      reg [LRJ_SUM_W-1:0] merged_sum;
      reg [PHI_W-1:0] merged_phi;
      integer member;

      for (j = 0; j < MEMBERS; j = j + 1) begin : g_member
        localparam integer PHI_INT = TRIPLE * (FIRST + j) + LRJ_BLOCK / 2;
        localparam [PHI_W-1:0] PHI = PHI_INT[PHI_W-1:0];
        wire member_seed = seed[FIRST+j];
        assign member_sum[j*LRJ_SUM_W+:LRJ_SUM_W] = sum[(FIRST+j)*LRJ_SUM_W+:LRJ_SUM_W]
            & {LRJ_SUM_W{member_seed}};
        assign member_phi[j*PHI_W+:PHI_W] = PHI & {PHI_W{member_seed}};
        assign member_sat[j] = sum_sat[FIRST+j] & member_seed;
      end

      always @* begin
        merged_sum = {LRJ_SUM_W{1'b0}};
        merged_phi = {PHI_W{1'b0}};
        for (member = 0; member < MEMBERS; member = member + 1) begin
          merged_sum = merged_sum | member_sum[member*LRJ_SUM_W+:LRJ_SUM_W];
          merged_phi = merged_phi | member_phi[member*PHI_W+:PHI_W];
        end
      end

      always @(posedge clk_i) begin
        found2_q[slot] <= |seed[FIRST+:MEMBERS];
        sum2_q[slot*LRJ_SUM_W+:LRJ_SUM_W] <= merged_sum;
        sat2_q[slot] <= |member_sat;
        phi2_q[slot*PHI_W+:PHI_W] <= merged_phi;
      end
    end
  endgenerate

  // STAGE 3: THRESHOLD, ROUNDING AND THE CANDIDATE WORD
  wire [LRJ_THR_W-1:0] jet_thr = cfg_lrj_thr_i[thr_bank*LRJ_THR_W+:LRJ_THR_W];
  wire [ETA_W-1:0] out_eta = side_last[1+:ETA_W];
  wire out_valid = side_last[SIDE_W-1];

  generate
    for (slot = 0; slot < LRJ_SLOTS; slot = slot + 1) begin : g_stage3
      wire [SUM_INT_W-1:0] sum_int = sum2_q[slot*LRJ_SUM_W+CAL_FRAC_W+:SUM_INT_W];
      wire over_thr = sum_int >= {{(SUM_INT_W - LRJ_THR_W) {1'b0}}, jet_thr};
      wire [SUM_INT_W-1:0] et_int = sum_int
          + {{(SUM_INT_W - 1) {1'b0}}, sum2_q[slot*LRJ_SUM_W+CAL_FRAC_W-1]};  // halves up
      wire clamp = sat2_q[slot] | (et_int[SUM_INT_W-1:CAND_ET_W] != {(SUM_INT_W - CAND_ET_W) {1'b0}});
      wire [CAND_ET_W-1:0] cand_et = clamp ? ET_FULL : et_int[CAND_ET_W-1:0];
      wire cand_full = cand_et == ET_FULL;
      wire keep = out_valid & ~tmg_resync_i & found2_q[slot] & (over_thr | sat2_q[slot])
          & (cand_et != {CAND_ET_W{1'b0}});
      wire [CAND_W-1:0] cand = {1'b0, 1'b0, cand_full, phi2_q[slot*PHI_W+:PHI_W], out_eta, cand_et};

      always @(posedge clk_i) begin
        lrj_row_cand_o[slot*CAND_W+:CAND_W] <= keep ? cand : {CAND_W{1'b0}};
      end
    end
  endgenerate

  // OUTPUTS
  reg [SIDE_W-2:0] side_out_q;  // valid, first, last, eta

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_out_q <= {(SIDE_W - 1) {1'b0}};
    end else if (tmg_resync_i) begin
      side_out_q <= {(SIDE_W - 1) {1'b0}};
    end else begin
      side_out_q <= side_last[SIDE_W-1:1];
    end
  end

  assign lrj_row_valid_o = side_out_q[SIDE_W-2];
  assign lrj_row_first_o = side_out_q[SIDE_W-3];
  assign lrj_row_last_o  = side_out_q[SIDE_W-4];
  assign lrj_row_eta_o   = side_out_q[0+:ETA_W];

endmodule
