// Ranks the candidates of one row and places the best LIST_N in order

module amu_srt_row #(
    parameter integer SLOTS  = 18,
    parameter integer LIST_N = 12
) (
    input  wire                 clk_i,
    input  wire [ SLOTS*32-1:0] row_cand_i,
    output wire [LIST_N*32-1:0] row_list_o   // unregistered
);

  `include "amu_defs.vh"

  localparam integer ROW_W = SLOTS * CAND_W;
  localparam integer PAIRS = SLOTS * (SLOTS - 1) / 2;
  localparam integer RANK_W = $clog2(SLOTS);
  localparam [CAND_ET_W-1:0] ET_EMPTY = {CAND_ET_W{1'b0}};

  // Flags take no part in the order
  function automatic [SRT_KEY_W-1:0] cand_key;
    input [CAND_FLAG_LSB-1:0] cand;
    begin
      cand_key = {
        cand[CAND_ET_LSB+:CAND_ET_W], ~cand[CAND_ETA_LSB+:ETA_W], ~cand[CAND_PHI_LSB+:PHI_W]
      };
    end
  endfunction

  // Pairs (upper, lower) with upper < lower, numbered row by row
  function automatic integer pair_index;
    input integer upper;
    input integer lower;
    begin
      pair_index = upper * (2 * SLOTS - upper - 1) / 2 + lower - upper - 1;
    end
  endfunction

  function automatic [RANK_W-1:0] count_ones;
    input [SLOTS-2:0] bits;
    integer n;
    begin
      count_ones = {RANK_W{1'b0}};
      for (n = 0; n < SLOTS - 1; n = n + 1) begin
        count_ones = count_ones + {{(RANK_W - 1) {1'b0}}, bits[n]};
      end
    end
  endfunction

  // PAIRWISE COMPARE
  // A tie goes to the lower slot, so the ranks are a permutation even for
  // equal keys. Empty slots have the lowest keys and are zeroed here.
  wire [          PAIRS-1:0] above_d;  // upper slot ranks above lower slot
  wire [SLOTS*SRT_KEY_W-1:0] keys;
  wire [          ROW_W-1:0] cand_d;
  reg  [          PAIRS-1:0] above_q;
  reg  [          ROW_W-1:0] cand_pair_q;

  genvar upper;
  genvar lower;
  generate
    for (upper = 0; upper < SLOTS; upper = upper + 1) begin : g_slot
      wire [CAND_W-1:0] cand = row_cand_i[upper*CAND_W+:CAND_W];

      assign keys[upper*SRT_KEY_W+:SRT_KEY_W] = cand_key(cand[CAND_FLAG_LSB-1:0]);
      assign cand_d[upper*CAND_W+:CAND_W] =
          (cand[CAND_ET_LSB+:CAND_ET_W] == ET_EMPTY) ? {CAND_W{1'b0}} : cand;
    end

    for (upper = 0; upper < SLOTS; upper = upper + 1) begin : g_upper
      for (lower = upper + 1; lower < SLOTS; lower = lower + 1) begin : g_lower
        localparam integer PAIR = pair_index(upper, lower);

        assign above_d[PAIR] = keys[upper*SRT_KEY_W+:SRT_KEY_W] >= keys[lower*SRT_KEY_W+:SRT_KEY_W];
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    above_q     <= above_d;
    cand_pair_q <= cand_d;
  end

  // RANK COUNT
  wire [SLOTS*RANK_W-1:0] rank_d;
  reg  [SLOTS*RANK_W-1:0] rank_q;
  reg  [       ROW_W-1:0] cand_rank_q;

  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_rank
      wire [SLOTS-2:0] beaten_by;

      for (other = 0; other < SLOTS; other = other + 1) begin : g_other
        if (other < slot) begin : g_above
          assign beaten_by[other] = above_q[pair_index(other, slot)];
        end else if (other > slot) begin : g_below
          assign beaten_by[other-1] = ~above_q[pair_index(slot, other)];
        end
      end

      assign rank_d[slot*RANK_W+:RANK_W] = count_ones(beaten_by);
    end
  endgenerate

  always @(posedge clk_i) begin
    rank_q      <= rank_d;
    cand_rank_q <= cand_pair_q;
  end

  // PLACE BY RANK
  genvar entry;
  generate
    for (entry = 0; entry < LIST_N; entry = entry + 1) begin : g_place
      if (entry < SLOTS) begin : g_filled
        localparam [RANK_W-1:0] ENTRY_RANK = entry;
        reg [CAND_W-1:0] placed;
        integer source;

        always @* begin
          placed = {CAND_W{1'b0}};
          for (source = 0; source < SLOTS; source = source + 1) begin
            placed = placed | ({CAND_W{rank_q[source*RANK_W+:RANK_W] == ENTRY_RANK}}
                & cand_rank_q[source*CAND_W+:CAND_W]);
          end
        end

        assign row_list_o[entry*CAND_W+:CAND_W] = placed;
      end else begin : g_empty
        assign row_list_o[entry*CAND_W+:CAND_W] = {CAND_W{1'b0}};
      end
    end
  endgenerate

endmodule
