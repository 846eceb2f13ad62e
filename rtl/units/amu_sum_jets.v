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
  localparam integer GROUPS = 2;
  localparam integer GROUP_SLOTS = JET_SLOTS / GROUPS;
  localparam integer GROUP_W = 4;  // bits added by the slots of a group
  localparam integer HALF_W = CAND_ET_W / 2;
  localparam integer KINDS = 2;  // halves of the ET
  localparam integer PRODUCT_W = HALF_W + TRIG_W;  // half of the ET by a coefficient
  localparam integer GROUP_SUM_W = PRODUCT_W + GROUP_W;
  localparam integer ROW_SUM_W = CAND_ET_W + TRIG_W + SLOT_W;
  localparam integer ROW_TO_TOTAL = SUM_MHT_ACC_W - ROW_SUM_W;
  localparam integer GROUP_HT_W = CAND_ET_W + GROUP_W;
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

  // STAGE 1: JETS TAKEN
  reg [CAND_ET_W-1:0] taken_et_q[0:JET_SLOTS-1];
  reg [PHI_W-1:0] taken_phi_q[0:JET_SLOTS-1];

  // STAGE 2: COEFFICIENTS
  reg [CAND_ET_W-1:0] jet_et_q[0:JET_SLOTS-1];
  reg [TRIG_W-1:0] jet_cos_q[0:JET_SLOTS-1];
  reg [TRIG_W-1:0] jet_sin_q[0:JET_SLOTS-1];

  // STAGE 3: HALF PRODUCTS
  // Each product is formed as the products of the two halves of the ET, to
  // fit the cycle. Entry s * KINDS + k holds half k of slot s.
  reg signed [PRODUCT_W-1:0] cos_product_q[0:JET_SLOTS*KINDS-1];
  reg signed [PRODUCT_W-1:0] sin_product_q[0:JET_SLOTS*KINDS-1];

  genvar slot;
  genvar kind;
  generate
    for (slot = 0; slot < JET_SLOTS; slot = slot + 1) begin : g_slot
      wire [CAND_ET_W-1:0] et = row_cand_i[slot*CAND_W+CAND_ET_LSB+:CAND_ET_W];
      wire [PHI_W-1:0] phi = row_cand_i[slot*CAND_W+CAND_PHI_LSB+:PHI_W];
      wire [TRIG_W-1:0] cos_value;
      wire [TRIG_W-1:0] sin_value;

      amu_sum_trig u_trig (
          .phi_i(taken_phi_q[slot]),
          .cos_o(cos_value),
          .sin_o(sin_value)
      );

      always @(posedge clk_i) begin
        taken_et_q[slot]  <= (row_taken && et >= threshold) ? et : {CAND_ET_W{1'b0}};
        taken_phi_q[slot] <= phi;
        jet_et_q[slot]    <= taken_et_q[slot];
        jet_cos_q[slot]   <= cos_value;
        jet_sin_q[slot]   <= sin_value;
      end

      for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
        wire signed [HALF_W:0] et_part = {1'b0, jet_et_q[slot][kind*HALF_W+:HALF_W]};

        always @(posedge clk_i) begin
          cos_product_q[slot*KINDS+kind] <= et_part * $signed(jet_cos_q[slot]);
          sin_product_q[slot*KINDS+kind] <= et_part * $signed(jet_sin_q[slot]);
        end
      end
    end
  endgenerate

  // GROUP HT
  reg [GROUP_HT_W-1:0] group_ht_q[0:GROUPS-1];
  reg [GROUP_HT_W-1:0] group_ht[0:GROUPS-1];
  integer group;
  integer jet;
  integer index;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_ht[group] = {GROUP_HT_W{1'b0}};
      for (jet = group * GROUP_SLOTS; jet < (group + 1) * GROUP_SLOTS; jet = jet + 1) begin
        group_ht[group] = group_ht[group] + {{GROUP_W{1'b0}}, jet_et_q[jet]};
      end
    end
  end

  always @(posedge clk_i) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_ht_q[group] <= group_ht[group];
    end
  end

  // STAGE 4: GROUP SUMS OF EACH HALF AND ROW HT
  // Entry g * KINDS + k holds the sum of half k over the slots of group g.
  reg signed [GROUP_SUM_W-1:0] cos_group_q[0:GROUPS*KINDS-1];
  reg signed [GROUP_SUM_W-1:0] sin_group_q[0:GROUPS*KINDS-1];
  reg [GROUP_SUM_W-1:0] cos_group[0:GROUPS*KINDS-1];
  reg [GROUP_SUM_W-1:0] sin_group[0:GROUPS*KINDS-1];
  reg [ROW_HT_W-1:0] row_ht_q;

  always @(*) begin
    for (index = 0; index < GROUPS * KINDS; index = index + 1) begin
      cos_group[index] = {GROUP_SUM_W{1'b0}};
      sin_group[index] = {GROUP_SUM_W{1'b0}};
      for (
          jet = index / KINDS * GROUP_SLOTS; jet < (index / KINDS + 1) * GROUP_SLOTS; jet = jet + 1
      ) begin
        cos_group[index] = cos_group[index] + {
          {GROUP_W{cos_product_q[jet*KINDS+index%KINDS][PRODUCT_W-1]}},
          cos_product_q[jet*KINDS+index%KINDS]
        };
        sin_group[index] = sin_group[index] + {
          {GROUP_W{sin_product_q[jet*KINDS+index%KINDS][PRODUCT_W-1]}},
          sin_product_q[jet*KINDS+index%KINDS]
        };
      end
    end
  end

  always @(posedge clk_i) begin
    for (index = 0; index < GROUPS * KINDS; index = index + 1) begin
      cos_group_q[index] <= cos_group[index];
      sin_group_q[index] <= sin_group[index];
    end
    row_ht_q <= {1'b0, group_ht_q[0]} + {1'b0, group_ht_q[1]};
  end

  // STAGE 5: ROW SUMS
  // The high halves weigh 2^HALF_W.
  reg signed [ROW_SUM_W-1:0] row_cos_q;
  reg signed [ROW_SUM_W-1:0] row_sin_q;
  reg [ROW_HT_W-1:0] row_ht_late_q;
  reg [ROW_SUM_W-1:0] row_cos;
  reg [ROW_SUM_W-1:0] row_sin;

  always @(*) begin
    row_cos = {ROW_SUM_W{1'b0}};
    row_sin = {ROW_SUM_W{1'b0}};
    for (index = 0; index < GROUPS * KINDS; index = index + 1) begin
      row_cos = row_cos + ({{(ROW_SUM_W - GROUP_SUM_W) {cos_group_q[index][GROUP_SUM_W-1]}},
                            cos_group_q[index]}
                           << (index % KINDS * HALF_W));
      row_sin = row_sin + ({{(ROW_SUM_W - GROUP_SUM_W) {sin_group_q[index][GROUP_SUM_W-1]}},
                            sin_group_q[index]}
                           << (index % KINDS * HALF_W));
    end
  end

  always @(posedge clk_i) begin
    row_cos_q <= row_cos;
    row_sin_q <= row_sin;
    row_ht_late_q <= row_ht_q;
  end

  // STAGE 6: EVENT SUMS
  // X and Y are accumulated negated, because the missing vector is minus the
  // sum. The first row is chosen after the adders, which keeps its wide select
  // off the carry chains. The vector outputs are zero but in the cycle of vec_valid_o, so that
  // the caller can merge them with the tower vector by an OR.
  reg signed [SUM_MHT_ACC_W-1:0] total_x_q;
  reg signed [SUM_MHT_ACC_W-1:0] total_y_q;
  reg [SUM_HT_ACC_W-1:0] total_ht_q;
  reg [5:1] stage_valid_q;
  reg [5:1] stage_first_q;
  reg [5:1] stage_last_q;

  wire restart = stage_first_q[5];
  wire vector_done = stage_valid_q[5] && stage_last_q[5];
  wire [SUM_MHT_ACC_W-1:0] row_x = {{ROW_TO_TOTAL{row_cos_q[ROW_SUM_W-1]}}, row_cos_q};
  wire [SUM_MHT_ACC_W-1:0] row_y = {{ROW_TO_TOTAL{row_sin_q[ROW_SUM_W-1]}}, row_sin_q};
  wire [SUM_HT_ACC_W-1:0] row_ht = {{(SUM_HT_ACC_W - ROW_HT_W) {1'b0}}, row_ht_late_q};
  wire [SUM_MHT_ACC_W-1:0] next_x = restart ? -row_x : total_x_q - row_x;
  wire [SUM_MHT_ACC_W-1:0] next_y = restart ? -row_y : total_y_q - row_y;

  always @(posedge clk_i) begin
    if (stage_valid_q[5]) begin
      total_x_q  <= next_x;
      total_y_q  <= next_y;
      total_ht_q <= restart ? row_ht : total_ht_q + row_ht;
    end
  end

  always @(posedge clk_i) begin
    if (vector_done) begin
      vec_x_o <= {
        {(VEC_W - MHT_VEC_W) {next_x[SUM_MHT_ACC_W-1]}}, next_x[SUM_MHT_ACC_W-1:MHT_SHIFT]
      };
      vec_y_o <= {
        {(VEC_W - MHT_VEC_W) {next_y[SUM_MHT_ACC_W-1]}}, next_y[SUM_MHT_ACC_W-1:MHT_SHIFT]
      };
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
