// Backdoor to the stored words of amu_ram_sp flop arrays and macro tiles, and of amu_ecc_ram_sp

module amu_ram_backdoor #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit FLOPS = 1'b1,
    parameter int MACRO_INDEX = 0
) ();

  // Words above 512 bits belong to no protected table and are cut.
  localparam int MAX_W = (WIDTH > 512) ? WIDTH : 512;

  // Macro shapes in the order of amu_ram_sp's candidates
  function automatic int tile_depth(int index);
    case (index)
      0: return 128;
      1: return 256;
      2: return 64;
      3: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int tile_width(int index);
    case (index)
      0: return 64;
      1: return 32;
      2, 3: return 256;
      default: return 39;
    endcase
  endfunction

  if (FLOPS) begin : g_bd

    function automatic logic [MAX_W-1:0] peek(int addr);
      return MAX_W'(amu_ram_sp.g_flops.mem_q[addr]);
    endfunction

    task automatic flip(int addr, int bit_index);
      amu_ram_sp.g_flops.mem_q[addr][bit_index] = ~amu_ram_sp.g_flops.mem_q[addr][bit_index];
    endtask

  end else begin : g_bd

    localparam int TILE_DEPTH = tile_depth(MACRO_INDEX);
    localparam int TILE_WIDTH = tile_width(MACRO_INDEX);
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int TILES = ((DEPTH + TILE_DEPTH - 1) / TILE_DEPTH) * COLUMNS;

    // TILES
    // A generate index must be constant, so every tile passes a request on to
    // the tile before it, and the one the request names answers it.
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      localparam int ROW = tile / COLUMNS;
      localparam int COLUMN = tile % COLUMNS;

      case (MACRO_INDEX)
        0: begin : g_core
          function automatic logic [TILE_WIDTH-1:0] read(int local_addr);
            return amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_128x64.u_macro.u_core.mem[local_addr];
          endfunction
          task automatic invert(int local_addr, int tile_bit);
            amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_128x64.u_macro.u_core.mem[local_addr][tile_bit] =
                ~amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_128x64.u_macro.u_core.mem[local_addr][tile_bit];
          endtask
        end
        1: begin : g_core
          function automatic logic [TILE_WIDTH-1:0] read(int local_addr);
            return amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_256x32.u_macro.u_core.mem[local_addr];
          endfunction
          task automatic invert(int local_addr, int tile_bit);
            amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_256x32.u_macro.u_core.mem[local_addr][tile_bit] =
                ~amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_256x32.u_macro.u_core.mem[local_addr][tile_bit];
          endtask
        end
        2: begin : g_core
          function automatic logic [TILE_WIDTH-1:0] read(int local_addr);
            return amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_64x256.u_macro.u_core.mem[local_addr];
          endfunction
          task automatic invert(int local_addr, int tile_bit);
            amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_64x256.u_macro.u_core.mem[local_addr][tile_bit] =
                ~amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_64x256.u_macro.u_core.mem[local_addr][tile_bit];
          endtask
        end
        3: begin : g_core
          function automatic logic [TILE_WIDTH-1:0] read(int local_addr);
            return amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_256x256.u_macro.u_core.mem[local_addr];
          endfunction
          task automatic invert(int local_addr, int tile_bit);
            amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_256x256.u_macro.u_core.mem[local_addr][tile_bit] =
                ~amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_256x256.u_macro.u_core.mem[local_addr][tile_bit];
          endtask
        end
        default: begin : g_core
          function automatic logic [TILE_WIDTH-1:0] read(int local_addr);
            return amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_2048x39.u_macro.u_core.mem[local_addr];
          endfunction
          task automatic invert(int local_addr, int tile_bit);
            amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_2048x39.u_macro.u_core.mem[local_addr][tile_bit] =
                ~amu_ram_sp.g_macros.g_row[ROW].g_column[COLUMN].g_2048x39.u_macro.u_core.mem[local_addr][tile_bit];
          endtask
        end
      endcase

      function automatic logic [MAX_W-1:0] own(int row, int local_addr);
        if (row != ROW) return '0;
        return MAX_W'(amu_ram_backdoor.g_bd.g_tile[tile].g_core.read(local_addr)) << (COLUMN * TILE_WIDTH);
      endfunction

      task automatic own_flip(int row, int local_addr, int column, int tile_bit);
        if (row == ROW && column == COLUMN) amu_ram_backdoor.g_bd.g_tile[tile].g_core.invert(local_addr, tile_bit);
      endtask

      if (tile == 0) begin : g_chain
        function automatic logic [MAX_W-1:0] peek(int row, int local_addr);
          return amu_ram_backdoor.g_bd.g_tile[tile].own(row, local_addr);
        endfunction
        task automatic flip(int row, int local_addr, int column, int tile_bit);
          amu_ram_backdoor.g_bd.g_tile[tile].own_flip(row, local_addr, column, tile_bit);
        endtask
      end else begin : g_chain
        function automatic logic [MAX_W-1:0] peek(int row, int local_addr);
          return amu_ram_backdoor.g_bd.g_tile[tile].own(row, local_addr) |
              amu_ram_backdoor.g_bd.g_tile[tile-1].g_chain.peek(row, local_addr);
        endfunction
        task automatic flip(int row, int local_addr, int column, int tile_bit);
          amu_ram_backdoor.g_bd.g_tile[tile].own_flip(row, local_addr, column, tile_bit);
          amu_ram_backdoor.g_bd.g_tile[tile-1].g_chain.flip(row, local_addr, column, tile_bit);
        endtask
      end
    end

    localparam logic [MAX_W-1:0] WORD_MASK = {WIDTH{1'b1}};

    function automatic logic [MAX_W-1:0] peek(int addr);
      return amu_ram_backdoor.g_bd.g_tile[TILES-1].g_chain.peek(addr / TILE_DEPTH, addr % TILE_DEPTH) & WORD_MASK;
    endfunction

    task automatic flip(int addr, int bit_index);
      amu_ram_backdoor.g_bd.g_tile[TILES-1].g_chain.flip(addr / TILE_DEPTH, addr % TILE_DEPTH,
                                                         bit_index / TILE_WIDTH, bit_index % TILE_WIDTH);
    endtask

  end

endmodule

module amu_ecc_ram_backdoor #(
    parameter int RAMS = 2,
    parameter int DEPTH = 64,
    parameter int WIDTH = 72
) ();

  localparam int MAX_W = 512;

  // RAM CHAIN
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    if (ram == 0) begin : g_chain
      function automatic logic [MAX_W-1:0] peek(int index, int addr);
        return (index == ram) ? amu_ecc_ram_sp.g_ram[ram].u_ram.u_backdoor.g_bd.peek(addr) : '0;
      endfunction
      task automatic flip(int index, int addr, int bit_index);
        if (index == ram) amu_ecc_ram_sp.g_ram[ram].u_ram.u_backdoor.g_bd.flip(addr, bit_index);
      endtask
    end else begin : g_chain
      function automatic logic [MAX_W-1:0] peek(int index, int addr);
        if (index == ram) return amu_ecc_ram_sp.g_ram[ram].u_ram.u_backdoor.g_bd.peek(addr);
        return amu_ecc_ram_backdoor.g_ram[ram-1].g_chain.peek(index, addr);
      endfunction
      task automatic flip(int index, int addr, int bit_index);
        if (index == ram) amu_ecc_ram_sp.g_ram[ram].u_ram.u_backdoor.g_bd.flip(addr, bit_index);
        else amu_ecc_ram_backdoor.g_ram[ram-1].g_chain.flip(index, addr, bit_index);
      endtask
    end
  end

  function automatic bit in_range(int index, int addr, int bit_index);
    return index >= 0 && index < RAMS && addr >= 0 && addr < DEPTH && bit_index >= 0 &&
        bit_index < WIDTH;
  endfunction

  function automatic logic [MAX_W-1:0] peek(int index, int addr);
    if (!in_range(index, addr, 0)) begin
      $error("ecc backdoor: RAM %0d word %0d is outside %m", index, addr);
      return '0;
    end
    return amu_ecc_ram_backdoor.g_ram[RAMS-1].g_chain.peek(index, addr);
  endfunction

  task automatic flip(int index, int addr, int bit_index);
    if (!in_range(index, addr, bit_index)) begin
      $error("ecc backdoor: RAM %0d word %0d bit %0d is outside %m", index, addr, bit_index);
      return;
    end
    amu_ecc_ram_backdoor.g_ram[RAMS-1].g_chain.flip(index, addr, bit_index);
  endtask

endmodule

// The netlist run has no RAM wrappers to bind into
`ifndef AMU_GLS
bind amu_ram_sp amu_ram_backdoor #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .FLOPS(ARRAY_BITS <= FLOP_MAX_BITS),
    .MACRO_INDEX(MACRO_INDEX)
) u_backdoor ();

bind amu_ecc_ram_sp amu_ecc_ram_backdoor #(
    .RAMS (RAMS),
    .DEPTH(DEPTH),
    .WIDTH(WORD_W)
) u_backdoor ();
`endif
