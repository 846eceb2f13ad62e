// Two-port RAM with one read and one write port on one clock.
module amu_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk_i,
    // Only the macro branch holds flags to reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] waddr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    input  wire                     re_i,
    input  wire [$clog2(DEPTH)-1:0] raddr_i,
    output wire [        WIDTH-1:0] rdata_o
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer ARRAY_BITS = DEPTH * WIDTH;
  localparam integer FLOP_MAX_BITS = 4096;

  // MACRO CHOICE
  // Same rule as amu_ram_sp: fewest um2 of macro footprint plus a 2 um halo
  // over the whole tiling, lower index on a tie.
  localparam integer MACRO_COUNT = 3;

  function integer macro_depth(input integer index);
    begin
      case (index)
        0: macro_depth = 32;
        1: macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width(input integer index);
    begin
      case (index)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area(input integer index);
    begin
      case (index)
        0: macro_area = 210;  // fakeregfile_32x46, 6.08 x 16.8 um
        1: macro_area = 396;  // fakeregfile_64x64, 8.36 x 28.0 um
        default: macro_area = 465;  // fakeregfile_128x64, 8.36 x 33.6 um
      endcase
    end
  endfunction

  `include "amu_ram_tiling.vh"

  localparam integer MACRO_INDEX = cheapest_macro(DEPTH, WIDTH);

  generate
    if (ARRAY_BITS <= FLOP_MAX_BITS) begin : g_flops

      // FLOP ARRAY
      // The read samples the array before this edge's write lands, so a read
      // of the address being written returns the old word.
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
          .addr_i (raddr_i),
          .word_o (read_word)
      );

      always @(posedge clk_i) begin
        if (we_i) begin
          mem_q[waddr_i] <= wdata_i;
        end
        if (re_i) begin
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

      reg                        pending_q;
      reg  [         ADDR_W-1:0] pending_addr_q;
      reg  [          WIDTH-1:0] pending_data_q;
      reg                        forward_q;
      reg  [          WIDTH-1:0] forward_data_q;
      reg  [      ROW_SEL_W-1:0] read_row_q;
      wire [          ROW_W-1:0] wdata_padded;
      wire [    TILE_ADDR_W-1:0] tile_waddr;
      wire [    TILE_ADDR_W-1:0] tile_raddr;
      wire [      ROW_SEL_W-1:0] write_row;
      wire [      ROW_SEL_W-1:0] read_row;
      wire [ROW_SLOTS*ROW_W-1:0] row_rdata;
      wire                       read_hits_pending;

      // WRITE STAGING
      // The macros give no defined result for a read and a write of one
      // address at the same edge. Every write therefore reaches the macros one
      // cycle late from pending_q, and a read that meets it takes the word from
      // the staging register. A read in the cycle of its write still finds the
      // old word in the macros, as the port promises.
      assign read_hits_pending = pending_q && (pending_addr_q == raddr_i);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pending_q <= 1'b0;
          forward_q <= 1'b0;
        end else begin
          pending_q <= we_i;
          if (re_i) begin
            forward_q <= read_hits_pending;
          end
        end
      end

      always @(posedge clk_i) begin
        if (we_i) begin
          pending_addr_q <= waddr_i;
          pending_data_q <= wdata_i;
        end
        if (re_i) begin
          forward_data_q <= pending_data_q;
          read_row_q <= read_row;
        end
      end

      // ADDRESS AND DATA SPLIT
      assign wdata_padded[WIDTH-1:0] = pending_data_q;
      if (ROW_W > WIDTH) begin : g_wdata_pad
        assign wdata_padded[ROW_W-1:WIDTH] = {(ROW_W - WIDTH) {1'b0}};
      end
      assign tile_waddr[LOCAL_ADDR_W-1:0] = pending_addr_q[LOCAL_ADDR_W-1:0];
      assign tile_raddr[LOCAL_ADDR_W-1:0] = raddr_i[LOCAL_ADDR_W-1:0];
      if (TILE_ADDR_W > LOCAL_ADDR_W) begin : g_addr_pad
        assign tile_waddr[TILE_ADDR_W-1:LOCAL_ADDR_W] = {(TILE_ADDR_W - LOCAL_ADDR_W) {1'b0}};
        assign tile_raddr[TILE_ADDR_W-1:LOCAL_ADDR_W] = {(TILE_ADDR_W - LOCAL_ADDR_W) {1'b0}};
      end
      if (ROWS > 1) begin : g_row_sel
        assign write_row = pending_addr_q[ADDR_W-1:TILE_ADDR_W];
        assign read_row  = raddr_i[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign write_row = 1'b0;
        assign read_row  = 1'b0;
      end

      // MACRO ARRAY
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_SEL_W-1:0] ROW_ID = row;
        wire row_write = pending_q && (write_row == ROW_ID);
        wire row_read = re_i && (read_row == ROW_ID);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer LSB = row * ROW_W + column * TILE_WIDTH;
          if (MACRO_INDEX == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_write),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_read),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[LSB+:TILE_WIDTH])
            );
          end else if (MACRO_INDEX == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_write),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_read),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[LSB+:TILE_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_write),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_read),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[LSB+:TILE_WIDTH])
            );
          end
        end
      end

      // READ RETURN
      // rdata_o is defined only in the cycle after a read.
      if (ROW_SLOTS > ROWS) begin : g_row_pad
        assign row_rdata[ROW_SLOTS*ROW_W-1:ROWS*ROW_W] = {((ROW_SLOTS - ROWS) * ROW_W) {1'b0}};
      end

      assign rdata_o = forward_q ? forward_data_q : row_rdata[read_row_q*ROW_W+:WIDTH];

    end
  endgenerate

endmodule
