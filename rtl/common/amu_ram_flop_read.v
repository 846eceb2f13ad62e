// Read select of a flop array, zero past the last entry.
module amu_ram_flop_read #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire [DEPTH*WIDTH-1:0] words_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    output wire [      WIDTH-1:0] word_o
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer SLOTS = 1 << ADDR_W;

  // Where DEPTH is not a power of two, the read selects from the entries
  // padded with zero words up to the address range, so an address past the
  // last entry reads zero and never x.
  generate
    if (SLOTS > DEPTH) begin : g_padded
      wire [SLOTS*WIDTH-1:0] slot_words;
      assign slot_words[DEPTH*WIDTH-1:0] = words_i;
      assign slot_words[SLOTS*WIDTH-1:DEPTH*WIDTH] = {((SLOTS - DEPTH) * WIDTH) {1'b0}};
      assign word_o = slot_words[addr_i*WIDTH+:WIDTH];
    end else begin : g_direct
      assign word_o = words_i[addr_i*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
