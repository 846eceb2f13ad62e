// Merges two ordered candidate lists by rank and keeps the best LIST_N

module amu_srt_pick #(
    parameter integer LIST_N = 12
) (
    input  wire [    LIST_N*32-1:0] list_x_i,
    input  wire [    LIST_N*32-1:0] list_y_i,
    input  wire [LIST_N*LIST_N-1:0] wins_i,    // from amu_srt_cmp on the same lists
    output wire [    LIST_N*32-1:0] list_o
);

  `include "amu_defs.vh"

  // Both lists are in key order, so each entry's row and column of wins is
  // a thermometer code. An entry lands at its own index plus the number of
  // entries of the other list above it, which is where its code steps.
  genvar entry;
  genvar source;
  generate
    for (entry = 0; entry < LIST_N; entry = entry + 1) begin : g_entry
      wire [entry:0] hit_x;
      wire [entry:0] hit_y;
      reg [CAND_W-1:0] merged;
      integer n;

      for (source = 0; source <= entry; source = source + 1) begin : g_source
        localparam integer STEP = entry - source;

        if (STEP == 0) begin : g_own
          assign hit_x[source] = wins_i[source*LIST_N];
          assign hit_y[source] = ~wins_i[source];
        end else begin : g_step
          assign hit_x[source] = ~wins_i[source*LIST_N+STEP-1] & wins_i[source*LIST_N+STEP];
          assign hit_y[source] = wins_i[(STEP-1)*LIST_N+source] & ~wins_i[STEP*LIST_N+source];
        end
      end

      always @* begin
        merged = {CAND_W{1'b0}};
        for (n = 0; n <= entry; n = n + 1) begin
          merged = merged | ({CAND_W{hit_x[n]}} & list_x_i[n*CAND_W+:CAND_W])
              | ({CAND_W{hit_y[n]}} & list_y_i[n*CAND_W+:CAND_W]);
        end
      end

      assign list_o[entry*CAND_W+:CAND_W] = merged;
    end
  endgenerate

endmodule
