// Single-port RAM, flops for small arrays and tiled SRAM macros above.
module amu_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk_i,
    // Only the macro branch holds flags to reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     en_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    output wire [        WIDTH-1:0] rdata_o
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer ARRAY_BITS = DEPTH * WIDTH;
  localparam integer FLOP_MAX_BITS = 4096;

  // MACRO CHOICE
  // Candidates are indexed 0 to MACRO_COUNT-1. The cost of a tiling is the
  // number of macros times the macro's LEF footprint grown by 2 um on every
  // side for the keep-out halo, in um2. The cheapest wins and the lower index
  // breaks a tie.
  localparam integer MACRO_COUNT = 5;

  function integer macro_depth(input integer index);
    begin
      case (index)
        0: macro_depth = 128;
        1: macro_depth = 256;
        2: macro_depth = 64;
        3: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width(input integer index);
    begin
      case (index)
        0: macro_width = 64;
        1: macro_width = 32;
        2: macro_width = 256;
        3: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_area(input integer index);
    begin
      case (index)
        0: macro_area = 530;  // fakeram7_128x64, 16.72 x 21.6 um
        1: macro_area = 569;  // fakeram7_256x32, 8.36 x 42.0 um
        2: macro_area = 1892;  // fakeram7_64x256, 33.25 x 46.8 um
        3: macro_area = 3278;  // fakeram7_256x256, 33.25 x 84.0 um
        default: macro_area = 4151;  // fakeram7_2048x39, 20.33 x 166.6 um
      endcase
    end
  endfunction

  `include "amu_ram_tiling.vh"

  localparam integer MACRO_INDEX = cheapest_macro(DEPTH, WIDTH);

  generate
    if (ARRAY_BITS <= FLOP_MAX_BITS) begin : g_flops

      // FLOP ARRAY
      reg  [WIDTH-1:0] mem_q     [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_q;
      wire [WIDTH-1:0] read_word;

      // READ SELECT
      wire [DEPTH*WIDTH-1:0] mem_words;
      genvar entry;
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
        assign mem_words[entry*WIDTH+:WIDTH] = mem_q[entry];
      end

      amu_ram_flop_read #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_read (
          .words_i(mem_words),
          .addr_i (addr_i),
          .word_o (read_word)
      );

      always @(posedge clk_i) begin
        if (en_i && we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
        if (en_i && !we_i) begin
          rdata_q <= read_word;
        end
      end

      assign rdata_o = rdata_q;

    end else begin : g_macros

      localparam integer TILE_DEPTH = macro_depth(MACRO_INDEX);
      localparam integer TILE_WIDTH = macro_width(MACRO_INDEX);
      localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer ROW_W = COLUMNS * TILE_WIDTH;
      localparam integer ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer LOCAL_ADDR_W = (ADDR_W < TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;
      localparam integer ROW_SLOTS = 1 << ROW_SEL_W;  // rows padded to a power of two

      wire [          ROW_W-1:0] wdata_padded;
      wire [    TILE_ADDR_W-1:0] tile_addr;
      wire [      ROW_SEL_W-1:0] row_sel;
      wire [ROW_SLOTS*ROW_W-1:0] row_rdata;
      wire [          WIDTH-1:0] read_word;
      reg                        read_q;
      reg  [      ROW_SEL_W-1:0] row_sel_q;
      reg  [          WIDTH-1:0] hold_q;

      // ADDRESS AND DATA SPLIT
      assign wdata_padded[WIDTH-1:0] = wdata_i;
      if (ROW_W > WIDTH) begin : g_wdata_pad
        assign wdata_padded[ROW_W-1:WIDTH] = {(ROW_W - WIDTH) {1'b0}};
      end
      assign tile_addr[LOCAL_ADDR_W-1:0] = addr_i[LOCAL_ADDR_W-1:0];
      if (TILE_ADDR_W > LOCAL_ADDR_W) begin : g_addr_pad
        assign tile_addr[TILE_ADDR_W-1:LOCAL_ADDR_W] = {(TILE_ADDR_W - LOCAL_ADDR_W) {1'b0}};
      end
      if (ROWS > 1) begin : g_row_sel
        assign row_sel = addr_i[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign row_sel = 1'b0;
      end

      // MACRO ARRAY
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_SEL_W-1:0] ROW_ID = row;
        wire row_enable = en_i && (row_sel == ROW_ID);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer LSB = row * ROW_W + column * TILE_WIDTH;
          if (MACRO_INDEX == 0) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[LSB+:TILE_WIDTH])
            );
          end else if (MACRO_INDEX == 1) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[LSB+:TILE_WIDTH])
            );
          end else if (MACRO_INDEX == 2) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[LSB+:TILE_WIDTH])
            );
          end else if (MACRO_INDEX == 3) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[LSB+:TILE_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[LSB+:TILE_WIDTH])
            );
          end
        end
      end

      // READ RETURN
      if (ROW_SLOTS > ROWS) begin : g_row_pad
        assign row_rdata[ROW_SLOTS*ROW_W-1:ROWS*ROW_W] = {((ROW_SLOTS - ROWS) * ROW_W) {1'b0}};
      end

      // The macro output is only defined in the cycle after a read, so the
      // wrapper keeps the last read word itself.
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_q <= 1'b0;
        end else begin
          read_q <= en_i && !we_i;
        end
      end

      always @(posedge clk_i) begin
        if (en_i && !we_i) begin
          row_sel_q <= row_sel;
        end
        if (read_q) begin
          hold_q <= read_word;
        end
      end

      assign read_word = row_rdata[row_sel_q*ROW_W+:WIDTH];
      assign rdata_o   = read_q ? read_word : hold_q;

    end
  endgenerate

endmodule
