// Jet sums: HT and the missing-HT vector, accumulated row by row.
module amu_sum_jets (
    clk_i,
    rst_ni,
    row_valid_i,
    row_first_i,
    row_last_i,
    row_eta_i,
    row_bank_i,
    row_cand_i,
    cfg_ht_eta_i,
    cfg_ht_thr_i,
    vec_valid_o,
    vec_x_o,
    vec_y_o,
    ht_value_o,
    ht_overflow_o
);

  `include "amu_defs.vh"

  localparam integer SLOT_W = 5;  // bits added by the 18 slots of a row
  localparam integer SLOT_PHI = NUM_PHI / JET_SLOTS;
  localparam integer SLOT_PHI_W = 2;  // φ inside the slot
  localparam integer HALF_W = CAND_ET_W / 2;
  localparam integer HALVES = 2;  // low and high half of the ET
  localparam integer COEF_LOW_W = 13;
  localparam integer COEF_HIGH_W = TRIG_W - COEF_LOW_W;
  localparam integer PARTS = 2;  // low and high part of the coefficient
  localparam integer KINDS = HALVES * PARTS;
  localparam integer PRODUCT_W = HALF_W + COEF_LOW_W + 1;
  localparam integer GROUPS = 2;
  localparam integer GROUP_SLOTS = JET_SLOTS / GROUPS;
  localparam integer GROUP_W = 4;  // bits added by the slots of a group
  localparam integer GROUP_SUM_W = PRODUCT_W + GROUP_W;
  localparam integer GROUP_HT_W = CAND_ET_W + GROUP_W;
  localparam integer KIND_ACC_W = PRODUCT_W + SLOT_W + ETA_W;
  localparam integer TOTAL_LOW_W = (KIND_ACC_W + 1) / 2;
  localparam integer TOTAL_HIGH_W = KIND_ACC_W - TOTAL_LOW_W;
  localparam [TOTAL_LOW_W+1:0] TWO_LOW = 2;
  localparam [TOTAL_HIGH_W-1:0] ONE_HIGH = 1;
  localparam [TOTAL_HIGH_W-1:0] TWO_HIGH = 2;
  localparam integer SPLIT = 26;  // low and high sums of the event
  localparam integer ROW_HT_W = CAND_ET_W + SLOT_W;
  localparam integer MHT_SHIFT = TRIG_FRAC - VEC_FRAC;
  localparam integer MHT_VEC_W = SUM_MHT_ACC_W - MHT_SHIFT;

  input wire clk_i;
  input wire rst_ni;
  input wire row_valid_i;
  input wire row_first_i;
  input wire row_last_i;
  input wire [ETA_W-1:0] row_eta_i;
  input wire row_bank_i;
  // The jet's η is the row's, and its flags do not enter the sums.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [JET_SLOTS*CAND_W-1:0] row_cand_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*SUM_RANGE_W-1:0] cfg_ht_eta_i;
  input wire [2*SUM_THR_W-1:0] cfg_ht_thr_i;
  output reg vec_valid_o;
  output reg [VEC_W-1:0] vec_x_o;
  output reg [VEC_W-1:0] vec_y_o;
  output wire [SUM_VAL_W-1:0] ht_value_o;
  output wire ht_overflow_o;

  // ROW RANGE AND THRESHOLD
  wire [SUM_RANGE_W-1:0] range = cfg_ht_eta_i[row_bank_i*SUM_RANGE_W+:SUM_RANGE_W];
  wire [ETA_W-1:0] range_first = range[ETA_W-1:0];
  wire [ETA_W-1:0] range_last = range[SUM_RANGE_W-1:ETA_W];
  wire [SUM_THR_W-1:0] threshold = cfg_ht_thr_i[row_bank_i*SUM_THR_W+:SUM_THR_W];
  wire row_taken = row_valid_i && row_eta_i >= range_first && row_eta_i <= range_last;

  // STAGE 1: JETS TAKEN AND COEFFICIENTS
  // Slot s holds a jet of φ 4s to 4s + 3, so the slot fixes the upper bits of
  // φ and each table shrinks to four entries, which are read at the input.
  // The SIN products read a copy of the taken ET, which halves the load on
  // each ET bit and its product digits. The copy holds between rows, so that
  // it is not a twin that synthesis would merge.
  reg [CAND_ET_W-1:0] taken_et_q[0:JET_SLOTS-1];
  reg [CAND_ET_W-1:0] taken_et_sin_q[0:JET_SLOTS-1];
  reg [TRIG_W-1:0] jet_cos_q[0:JET_SLOTS-1];
  reg [TRIG_W-1:0] jet_sin_q[0:JET_SLOTS-1];

  // STAGE 2: PART PRODUCTS
  // Each half of the ET is multiplied by the low and high part of each
  // coefficient on its own, to keep the carry chains short. Entry
  // (s * PARTS + p) * HALVES + h holds half h of slot s by part p.
  reg signed [PRODUCT_W-1:0] cos_product_q[0:JET_SLOTS*KINDS-1];
  reg signed [PRODUCT_W-1:0] sin_product_q[0:JET_SLOTS*KINDS-1];

  genvar slot;
  genvar part;
  genvar half;
  generate
    for (slot = 0; slot < JET_SLOTS; slot = slot + 1) begin : g_slot
      wire [CAND_ET_W-1:0] et = row_cand_i[slot*CAND_W+CAND_ET_LSB+:CAND_ET_W];
      localparam integer BASE = slot * SLOT_PHI;
      localparam [PHI_W-1:0] SLOT_BASE = BASE[PHI_W-1:0];
      wire [SLOT_PHI_W-1:0] offset = row_cand_i[slot*CAND_W+CAND_PHI_LSB+:SLOT_PHI_W];
      wire [TRIG_W-1:0] cos_value;
      wire [TRIG_W-1:0] sin_value;

      amu_sum_trig u_trig (
          .phi_i({SLOT_BASE[PHI_W-1:SLOT_PHI_W], offset}),
          .cos_o(cos_value),
          .sin_o(sin_value)
      );

      wire [CAND_ET_W-1:0] taken_et = (row_taken && et >= threshold) ? et : {CAND_ET_W{1'b0}};

      always @(posedge clk_i) begin
        taken_et_q[slot] <= taken_et;
        if (row_valid_i) begin
          taken_et_sin_q[slot] <= taken_et;
        end
        jet_cos_q[slot] <= cos_value;
        jet_sin_q[slot] <= sin_value;
      end

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire signed [COEF_LOW_W:0] cos_part;
        wire signed [COEF_LOW_W:0] sin_part;

        if (part == 0) begin : g_low
          assign cos_part = {1'b0, jet_cos_q[slot][COEF_LOW_W-1:0]};
          assign sin_part = {1'b0, jet_sin_q[slot][COEF_LOW_W-1:0]};
        end else begin : g_high
          assign cos_part = {
            {(COEF_LOW_W + 1 - COEF_HIGH_W) {jet_cos_q[slot][TRIG_W-1]}},
            jet_cos_q[slot][TRIG_W-1:COEF_LOW_W]
          };
          assign sin_part = {
            {(COEF_LOW_W + 1 - COEF_HIGH_W) {jet_sin_q[slot][TRIG_W-1]}},
            jet_sin_q[slot][TRIG_W-1:COEF_LOW_W]
          };
        end

        for (half = 0; half < HALVES; half = half + 1) begin : g_half
          localparam integer ENTRY = (slot * PARTS + part) * HALVES + half;
          wire signed [HALF_W:0] cos_half = {1'b0, taken_et_q[slot][half*HALF_W+:HALF_W]};
          wire signed [HALF_W:0] sin_half = {1'b0, taken_et_sin_q[slot][half*HALF_W+:HALF_W]};

          always @(posedge clk_i) begin
            cos_product_q[ENTRY] <= cos_half * cos_part;
            sin_product_q[ENTRY] <= sin_half * sin_part;
          end
        end
      end
    end
  endgenerate

  // GROUP HT
  reg [GROUP_HT_W-1:0] group_ht[0:GROUPS-1];
  integer group;
  integer jet;
  integer kind;
  integer entry;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_ht[group] = {GROUP_HT_W{1'b0}};
      for (jet = group * GROUP_SLOTS; jet < (group + 1) * GROUP_SLOTS; jet = jet + 1) begin
        group_ht[group] = group_ht[group] + {{GROUP_W{1'b0}}, taken_et_q[jet]};
      end
    end
  end

  // STAGE 3: GROUP SUMS OF EACH KIND AND ROW HT
  // Entry g * KINDS + p * HALVES + h sums half h of the ET by part p over the
  // nine slots of group g.
  reg signed [GROUP_SUM_W-1:0] cos_group_q[0:GROUPS*KINDS-1];
  reg signed [GROUP_SUM_W-1:0] sin_group_q[0:GROUPS*KINDS-1];
  reg [GROUP_SUM_W-1:0] cos_group[0:GROUPS*KINDS-1];
  reg [GROUP_SUM_W-1:0] sin_group[0:GROUPS*KINDS-1];
  reg [GROUP_HT_W-1:0] group_ht_q[0:GROUPS-1];
  reg [ROW_HT_W-1:0] row_ht_q[3:5];

  always @(*) begin
    for (entry = 0; entry < GROUPS * KINDS; entry = entry + 1) begin
      cos_group[entry] = {GROUP_SUM_W{1'b0}};
      sin_group[entry] = {GROUP_SUM_W{1'b0}};
      for (
          jet = entry / KINDS * GROUP_SLOTS; jet < (entry / KINDS + 1) * GROUP_SLOTS; jet = jet + 1
      ) begin
        cos_group[entry] = cos_group[entry] + {
          {GROUP_W{cos_product_q[jet*KINDS+entry%KINDS][PRODUCT_W-1]}},
          cos_product_q[jet*KINDS+entry%KINDS]
        };
        sin_group[entry] = sin_group[entry] + {
          {GROUP_W{sin_product_q[jet*KINDS+entry%KINDS][PRODUCT_W-1]}},
          sin_product_q[jet*KINDS+entry%KINDS]
        };
      end
    end
  end

  always @(posedge clk_i) begin
    for (entry = 0; entry < GROUPS * KINDS; entry = entry + 1) begin
      cos_group_q[entry] <= cos_group[entry];
      sin_group_q[entry] <= sin_group[entry];
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_ht_q[group] <= group_ht[group];
    end
    row_ht_q[3] <= {1'b0, group_ht_q[0]} + {1'b0, group_ht_q[1]};
    row_ht_q[4] <= row_ht_q[3];
    row_ht_q[5] <= row_ht_q[4];
  end

  // STAGE 4: EVENT SUMS OF EACH KIND
  // X and Y are accumulated negated, because the missing vector is minus the
  // sum. Both groups are taken off at once, and the sum is split at
  // TOTAL_LOW_W. Its upper half is formed for each carry of the lower half
  // (0 to 2) and picked by it. The upper halves are kept, because synthesis
  // would otherwise join the halves into one chain of the full width. Entry
  // a * KINDS + k holds kind k of X (a = 0) or Y (a = 1).
  reg [5:1] stage_valid_q;
  reg [5:1] stage_first_q;
  reg [5:1] stage_last_q;
  reg signed [KIND_ACC_W-1:0] total_cos_q[0:KINDS-1];
  reg signed [KIND_ACC_W-1:0] total_sin_q[0:KINDS-1];
  wire [2*KINDS*KIND_ACC_W-1:0] total_next;

  genvar total_index;
  generate
    for (total_index = 0; total_index < 2 * KINDS; total_index = total_index + 1) begin : g_total
      wire [GROUP_SUM_W-1:0] first_term = total_index < KINDS ? cos_group_q[total_index%KINDS]
          : sin_group_q[total_index%KINDS];
      wire [GROUP_SUM_W-1:0] second_term = total_index < KINDS
          ? cos_group_q[KINDS+total_index%KINDS] : sin_group_q[KINDS+total_index%KINDS];
      wire [KIND_ACC_W-1:0] total = total_index < KINDS ? total_cos_q[total_index%KINDS]
          : total_sin_q[total_index%KINDS];
      wire [KIND_ACC_W-1:0] a = stage_first_q[3] ? {KIND_ACC_W{1'b0}} : total;
      wire [KIND_ACC_W-1:0] b = ~{
        {(KIND_ACC_W - GROUP_SUM_W) {first_term[GROUP_SUM_W-1]}}, first_term
      };
      wire [KIND_ACC_W-1:0] c = ~{
        {(KIND_ACC_W - GROUP_SUM_W) {second_term[GROUP_SUM_W-1]}}, second_term
      };
      wire [TOTAL_LOW_W+1:0] low = {2'b00, a[TOTAL_LOW_W-1:0]} + {2'b00, b[TOTAL_LOW_W-1:0]}
          + {2'b00, c[TOTAL_LOW_W-1:0]} + TWO_LOW;
      (* keep *)
      wire [TOTAL_HIGH_W-1:0] high = a[KIND_ACC_W-1:TOTAL_LOW_W] + b[KIND_ACC_W-1:TOTAL_LOW_W]
          + c[KIND_ACC_W-1:TOTAL_LOW_W];
      (* keep *)
      wire [TOTAL_HIGH_W-1:0] high_carried = a[KIND_ACC_W-1:TOTAL_LOW_W]
          + b[KIND_ACC_W-1:TOTAL_LOW_W] + c[KIND_ACC_W-1:TOTAL_LOW_W] + ONE_HIGH;
      (* keep *)
      wire [TOTAL_HIGH_W-1:0] high_twice = a[KIND_ACC_W-1:TOTAL_LOW_W]
          + b[KIND_ACC_W-1:TOTAL_LOW_W] + c[KIND_ACC_W-1:TOTAL_LOW_W] + TWO_HIGH;
      reg [TOTAL_HIGH_W-1:0] high_picked;

      always @(*) begin
        case (low[TOTAL_LOW_W+1:TOTAL_LOW_W])
          2'd0: high_picked = high;
          2'd1: high_picked = high_carried;
          default: high_picked = high_twice;
        endcase
      end

      assign total_next[total_index*KIND_ACC_W+:KIND_ACC_W] = {high_picked, low[TOTAL_LOW_W-1:0]};
    end
  endgenerate

  always @(posedge clk_i) begin
    for (kind = 0; kind < KINDS; kind = kind + 1) begin
      if (stage_valid_q[3]) begin
        total_cos_q[kind] <= total_next[kind*KIND_ACC_W+:KIND_ACC_W];
        total_sin_q[kind] <= total_next[(KINDS+kind)*KIND_ACC_W+:KIND_ACC_W];
      end
    end
  end

  // STAGE 5: LOW AND HIGH SUMS
  // Kind k weighs (k % HALVES) * HALF_W + (k / HALVES) * COEF_LOW_W bits. The
  // split sums are registered here and joined by their carries in stage 6.
  wire [KINDS*KIND_ACC_W-1:0] kinds_x;
  wire [KINDS*KIND_ACC_W-1:0] kinds_y;
  wire [MHT_VEC_W-1:0] event_x;
  wire [MHT_VEC_W-1:0] event_y;

  genvar kind_index;
  generate
    for (kind_index = 0; kind_index < KINDS; kind_index = kind_index + 1) begin : g_kind
      assign kinds_x[kind_index*KIND_ACC_W+:KIND_ACC_W] = total_cos_q[kind_index];
      assign kinds_y[kind_index*KIND_ACC_W+:KIND_ACC_W] = total_sin_q[kind_index];
    end
  endgenerate

  amu_sum_split #(
      .TERMS(KINDS),
      .TERM_W(KIND_ACC_W),
      .SUM_W(SUM_MHT_ACC_W),
      .SPLIT(SPLIT),
      .DROP(MHT_SHIFT),
      .COLUMNS(HALVES),
      .COLUMN_STEP(HALF_W),
      .ROW_STEP(COEF_LOW_W)
  ) u_split_x (
      .clk_i(clk_i),
      .terms_i(kinds_x),
      .sum_o(event_x)
  );

  amu_sum_split #(
      .TERMS(KINDS),
      .TERM_W(KIND_ACC_W),
      .SUM_W(SUM_MHT_ACC_W),
      .SPLIT(SPLIT),
      .DROP(MHT_SHIFT),
      .COLUMNS(HALVES),
      .COLUMN_STEP(HALF_W),
      .ROW_STEP(COEF_LOW_W)
  ) u_split_y (
      .clk_i(clk_i),
      .terms_i(kinds_y),
      .sum_o(event_y)
  );

  // STAGE 6: VECTOR AND HT
  // The vector outputs are zero but in the cycle of vec_valid_o, so that the
  // caller can merge them with the tower vector by an OR.
  reg [SUM_HT_ACC_W-1:0] total_ht_q;

  wire restart = stage_first_q[5];
  wire vector_done = stage_valid_q[5] && stage_last_q[5];
  wire [SUM_HT_ACC_W-1:0] row_ht_late = {{(SUM_HT_ACC_W - ROW_HT_W) {1'b0}}, row_ht_q[5]};

  always @(posedge clk_i) begin
    if (stage_valid_q[5]) begin
      total_ht_q <= restart ? row_ht_late : total_ht_q + row_ht_late;
    end
  end

  always @(posedge clk_i) begin
    if (vector_done) begin
      vec_x_o <= {{(VEC_W - MHT_VEC_W) {event_x[MHT_VEC_W-1]}}, event_x};
      vec_y_o <= {{(VEC_W - MHT_VEC_W) {event_y[MHT_VEC_W-1]}}, event_y};
    end else begin
      vec_x_o <= {VEC_W{1'b0}};
      vec_y_o <= {VEC_W{1'b0}};
    end
  end

  // PIPELINE CONTROL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 5'b00000;
      stage_first_q <= 5'b00000;
      stage_last_q  <= 5'b00000;
      vec_valid_o   <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[4:1], row_valid_i};
      stage_first_q <= {stage_first_q[4:1], row_valid_i && row_first_i};
      stage_last_q  <= {stage_last_q[4:1], row_valid_i && row_last_i};
      vec_valid_o   <= vector_done;
    end
  end

  // HT
  assign ht_overflow_o = |total_ht_q[SUM_HT_ACC_W-1:SUM_VAL_W];
  assign ht_value_o = ht_overflow_o ? SUM_VAL_MAX : total_ht_q[SUM_VAL_W-1:0];

endmodule
