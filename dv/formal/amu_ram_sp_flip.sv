// Proof model of amu_ram_sp whose stored bits the environment can flip

module amu_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk_i,
    input  wire                     rst_ni,
    input  wire                     en_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    output reg  [        WIDTH-1:0] rdata_o
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer BIT_W = $clog2(WIDTH);

  // FREE CHOICES
  // One bit of a word may flip in any cycle, once between writes of that
  // word. The read data after a write is left free, as the macros leave it
  // unknown.
  (* anyseq *) wire              flip_en;
  (* anyseq *) wire [ADDR_W-1:0] flip_addr;
  (* anyseq *) wire [ BIT_W-1:0] flip_bit;
  (* anyseq *) wire [ WIDTH-1:0] junk;

  reg  [DEPTH*WIDTH-1:0] mem;
  reg  [      DEPTH-1:0] flipped;

  wire write = en_i && we_i;
  wire flip = flip_en && !flipped[flip_addr] && {{(32 - BIT_W) {1'b0}}, flip_bit} < WIDTH
      && {{(32 - ADDR_W) {1'b0}}, flip_addr} < DEPTH && !(write && addr_i == flip_addr);

  always @(posedge clk_i) begin
    if (write) begin
      mem[addr_i*WIDTH+:WIDTH] <= wdata_i;
      flipped[addr_i] <= 1'b0;
      rdata_o <= junk;
    end else if (en_i) begin
      rdata_o <= mem[addr_i*WIDTH+:WIDTH];
    end
    if (flip) begin
      mem[flip_addr*WIDTH+flip_bit] <= !mem[flip_addr*WIDTH+flip_bit];
      flipped[flip_addr] <= 1'b1;
    end
  end

endmodule
