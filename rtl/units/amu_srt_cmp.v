// Compares every entry of one candidate list with every entry of another

module amu_srt_cmp #(
    parameter integer LIST_N = 12
) (
    // Flags travel with a candidate but take no part in the order
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    LIST_N*32-1:0] list_x_i,
    input  wire [    LIST_N*32-1:0] list_y_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [LIST_N*LIST_N-1:0] wins_o     // bit x*LIST_N+y: x entry ranks above y entry
);

  `include "amu_defs.vh"

  function automatic [SRT_KEY_W-1:0] cand_key;
    input [CAND_FLAG_LSB-1:0] cand;
    begin
      cand_key = {
        cand[CAND_ET_LSB+:CAND_ET_W], ~cand[CAND_ETA_LSB+:ETA_W], ~cand[CAND_PHI_LSB+:PHI_W]
      };
    end
  endfunction

  // KEYS
  wire [LIST_N*SRT_KEY_W-1:0] keys_x;
  wire [LIST_N*SRT_KEY_W-1:0] keys_y;

  genvar entry;
  generate
    for (entry = 0; entry < LIST_N; entry = entry + 1) begin : g_key
      assign keys_x[entry*SRT_KEY_W+:SRT_KEY_W] = cand_key(list_x_i[entry*CAND_W+:CAND_FLAG_LSB]);
      assign keys_y[entry*SRT_KEY_W+:SRT_KEY_W] = cand_key(list_y_i[entry*CAND_W+:CAND_FLAG_LSB]);
    end
  endgenerate

  // ALL PAIRS
  // A tie goes to the x list, which keeps the merge positions a permutation
  genvar x;
  genvar y;
  generate
    for (x = 0; x < LIST_N; x = x + 1) begin : g_x
      for (y = 0; y < LIST_N; y = y + 1) begin : g_y
        assign wins_o[x*LIST_N+y] =
            keys_x[x*SRT_KEY_W+:SRT_KEY_W] >= keys_y[y*SRT_KEY_W+:SRT_KEY_W];
      end
    end
  endgenerate

endmodule
