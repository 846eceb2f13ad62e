// Compacts the seeds of one row to a slot per four columns and finishes their sums

module amu_jet_pack (
    clk_i,
    rst_ni,
    row_valid_i,
    seed_i,
    block_sum_i,
    lower_sum_i,
    upper_sum_i,
    block_sat_i,
    slot_valid_o,
    slot_phi_o,
    slot_sum_o,
    slot_strips_o,
    slot_sat_o
);

  `include "amu_defs.vh"

  localparam integer GROUP = NUM_PHI / JET_SLOTS;  // phi positions per slot
  localparam integer GROUP_W = $clog2(GROUP);
  localparam integer OUTER_W = CAL_ET_W + 4;
  localparam integer BLOCK_W = STRIP_SUM_W;
  localparam integer STEP = 3;  // columns per block
  localparam integer BLOCKS = 5;  // blocks at phi-6, phi-3, phi, phi+3, phi+6
  localparam integer THIRDS = 3;  // blocks at phi-3, phi, phi+3
  localparam integer STRIPS = 4;
  localparam integer SLOT_STRIPS_W = STRIPS * STRIP_SUM_W;

  input wire clk_i;
  input wire rst_ni;
  input wire row_valid_i;
  input wire [NUM_PHI-1:0] seed_i;
  input wire [NUM_PHI*BLOCK_W-1:0] block_sum_i;
  input wire [NUM_PHI*OUTER_W-1:0] lower_sum_i;
  input wire [NUM_PHI*OUTER_W-1:0] upper_sum_i;
  input wire [NUM_PHI-1:0] block_sat_i;
  output reg [JET_SLOTS-1:0] slot_valid_o;
  output reg [JET_SLOTS*PHI_W-1:0] slot_phi_o;
  output reg [JET_SLOTS*JET_SUM_W-1:0] slot_sum_o;
  output reg [JET_SLOTS*SLOT_STRIPS_W-1:0] slot_strips_o;
  output reg [JET_SLOTS-1:0] slot_sat_o;

  genvar slot;
  genvar index;
  genvar block;

  // STAGE 4: SEED PICK AND OPERAND SELECT
  // The rule leaves at most one seed in a group, and the lowest phi is taken
  // if there were more so that the select stays one-hot.
  wire [JET_SLOTS-1:0] pick_any;
  wire [JET_SLOTS*PHI_W-1:0] pick_phi;
  wire [JET_SLOTS*BLOCKS*BLOCK_W-1:0] pick_block;
  wire [JET_SLOTS*THIRDS*OUTER_W-1:0] pick_lower;
  wire [JET_SLOTS*THIRDS*OUTER_W-1:0] pick_upper;
  wire [JET_SLOTS*THIRDS-1:0] pick_sat;

  generate
    for (slot = 0; slot < JET_SLOTS; slot = slot + 1) begin : g_pick
      localparam [PHI_W-GROUP_W-1:0] SLOT_ID = slot;
      wire [  GROUP-1:0] group_seed = seed_i[slot*GROUP+:GROUP];
      wire [  GROUP-1:0] pick;
      wire [GROUP_W-1:0] pick_index;

      assign pick[0] = group_seed[0];
      for (index = 1; index < GROUP; index = index + 1) begin : g_first
        assign pick[index] = group_seed[index] & ~|group_seed[index-1:0];
      end
      assign pick_index = {pick[3] | pick[2], pick[3] | pick[1]};
      assign pick_any[slot] = |group_seed;
      assign pick_phi[slot*PHI_W+:PHI_W] = {SLOT_ID, pick_index};

      for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
        wire [GROUP*BLOCK_W-1:0] choice;
        for (index = 0; index < GROUP; index = index + 1) begin : g_index
          localparam integer PHI = (slot * GROUP + index + NUM_PHI + (block - 2) * STEP) % NUM_PHI;
          assign choice[index*BLOCK_W+:BLOCK_W] =
              block_sum_i[PHI*BLOCK_W+:BLOCK_W] & {BLOCK_W{pick[index]}};
        end
        assign pick_block[(slot*BLOCKS+block)*BLOCK_W+:BLOCK_W] =
            choice[0*BLOCK_W+:BLOCK_W] | choice[1*BLOCK_W+:BLOCK_W]
            | choice[2*BLOCK_W+:BLOCK_W] | choice[3*BLOCK_W+:BLOCK_W];
      end

      for (block = 0; block < THIRDS; block = block + 1) begin : g_third
        wire [GROUP*OUTER_W-1:0] lower_choice;
        wire [GROUP*OUTER_W-1:0] upper_choice;
        wire [GROUP-1:0] sat_choice;
        for (index = 0; index < GROUP; index = index + 1) begin : g_index
          localparam integer PHI = (slot * GROUP + index + NUM_PHI + (block - 1) * STEP) % NUM_PHI;
          assign lower_choice[index*OUTER_W+:OUTER_W] =
              lower_sum_i[PHI*OUTER_W+:OUTER_W] & {OUTER_W{pick[index]}};
          assign upper_choice[index*OUTER_W+:OUTER_W] =
              upper_sum_i[PHI*OUTER_W+:OUTER_W] & {OUTER_W{pick[index]}};
          assign sat_choice[index] = block_sat_i[PHI] & pick[index];
        end
        assign pick_lower[(slot*THIRDS+block)*OUTER_W+:OUTER_W] =
            lower_choice[0*OUTER_W+:OUTER_W] | lower_choice[1*OUTER_W+:OUTER_W]
            | lower_choice[2*OUTER_W+:OUTER_W] | lower_choice[3*OUTER_W+:OUTER_W];
        assign pick_upper[(slot*THIRDS+block)*OUTER_W+:OUTER_W] =
            upper_choice[0*OUTER_W+:OUTER_W] | upper_choice[1*OUTER_W+:OUTER_W]
            | upper_choice[2*OUTER_W+:OUTER_W] | upper_choice[3*OUTER_W+:OUTER_W];
        assign pick_sat[slot*THIRDS+block] = |sat_choice;
      end
    end
  endgenerate

  reg [JET_SLOTS-1:0] valid4_q;
  reg [JET_SLOTS*PHI_W-1:0] phi4_q;
  reg [JET_SLOTS*BLOCKS*BLOCK_W-1:0] block4_q;
  reg [JET_SLOTS*THIRDS*OUTER_W-1:0] lower4_q;
  reg [JET_SLOTS*THIRDS*OUTER_W-1:0] upper4_q;
  reg [JET_SLOTS*THIRDS-1:0] sat4_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= {JET_SLOTS{1'b0}};
    end else begin
      valid4_q <= pick_any & {JET_SLOTS{row_valid_i}};
    end
  end

  always @(posedge clk_i) begin
    phi4_q   <= pick_phi;
    block4_q <= pick_block;
    lower4_q <= pick_lower;
    upper4_q <= pick_upper;
    sat4_q   <= pick_sat;
  end

  // STAGE 5: NINE-COLUMN SUMS OF THE SEEDS
  wire [JET_SLOTS*JET_SUM_W-1:0] jet_sum;
  wire [JET_SLOTS*SLOT_STRIPS_W-1:0] strips;
  wire [JET_SLOTS-1:0] jet_sat;

  generate
    for (slot = 0; slot < JET_SLOTS; slot = slot + 1) begin : g_finish
      wire [BLOCKS*BLOCK_W-1:0] blocks = block4_q[slot*BLOCKS*BLOCK_W+:BLOCKS*BLOCK_W];
      wire [THIRDS*OUTER_W-1:0] lower = lower4_q[slot*THIRDS*OUTER_W+:THIRDS*OUTER_W];
      wire [THIRDS*OUTER_W-1:0] upper = upper4_q[slot*THIRDS*OUTER_W+:THIRDS*OUTER_W];
      wire [STRIP_SUM_W-1:0] lower_strip;
      wire [STRIP_SUM_W-1:0] upper_strip;

      assign jet_sum[slot*JET_SUM_W+:JET_SUM_W] =
          {2'b00, blocks[1*BLOCK_W+:BLOCK_W]}
          + {2'b00, blocks[2*BLOCK_W+:BLOCK_W]}
          + {2'b00, blocks[3*BLOCK_W+:BLOCK_W]};

      // 27 towers fit STRIP_SUM_W, so no carry is lost
      assign lower_strip =
          {1'b0, lower[0*OUTER_W+:OUTER_W]}
          + {1'b0, lower[1*OUTER_W+:OUTER_W]}
          + {1'b0, lower[2*OUTER_W+:OUTER_W]};
      assign upper_strip =
          {1'b0, upper[0*OUTER_W+:OUTER_W]}
          + {1'b0, upper[1*OUTER_W+:OUTER_W]}
          + {1'b0, upper[2*OUTER_W+:OUTER_W]};

      assign strips[slot*SLOT_STRIPS_W+:SLOT_STRIPS_W] = {
        blocks[4*BLOCK_W+:BLOCK_W], blocks[0*BLOCK_W+:BLOCK_W], upper_strip, lower_strip
      };
      assign jet_sat[slot] = |sat4_q[slot*THIRDS+:THIRDS];
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_o <= {JET_SLOTS{1'b0}};
    end else begin
      slot_valid_o <= valid4_q;
    end
  end

  always @(posedge clk_i) begin
    slot_phi_o    <= phi4_q;
    slot_sum_o    <= jet_sum;
    slot_strips_o <= strips;
    slot_sat_o    <= jet_sat;
  end

endmodule
