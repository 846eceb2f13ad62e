// Banked jet calibration table with its configuration bus port

module amu_pus_table (
    clk_i,
    rst_ni,
    read_i,
    read_bank_i,
    read_ring_i,
    table_o,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    clear_done_o
);

  `include "amu_defs.vh"

  localparam integer SEG_W = JCAL_BP_W + JCAL_SLOPE_W + JCAL_OFS_W;
  localparam integer SEG_OFS_LSB = JCAL_BP_W + JCAL_SLOPE_W;
  localparam integer WORD0_W = JCAL_SLOPE_LSB + JCAL_SLOPE_W;  // breakpoint and slope
  localparam integer RING_W = JCAL_SEGMENTS * SEG_W;
  localparam integer RING_ADDR_W = $clog2(NUM_ROWS);
  localparam integer SEG_SEL_W = $clog2(JCAL_SEGMENTS);
  localparam integer RING_LSB = SEG_SEL_W + 1;  // address is ring*16 + seg*2 + word
  localparam integer RING_SEL_W = CFGBUS_ADDR_W - RING_LSB;
  localparam [RING_SEL_W-1:0] RING_END = NUM_ROWS[RING_SEL_W-1:0];
  localparam integer LAST_RING_INT = NUM_ROWS - 1;
  localparam [RING_ADDR_W-1:0] LAST_RING = LAST_RING_INT[RING_ADDR_W-1:0];

  localparam [1:0] ST_CLEAR = 2'd0;  // zeroing both banks after reset
  localparam [1:0] ST_IDLE = 2'd1;  // taking requests
  localparam [1:0] ST_MERGE = 2'd2;  // write half of a read-modify-write
  localparam [1:0] ST_REREAD = 2'd3;  // read again after the pipeline took the bank

  input wire clk_i;
  input wire rst_ni;
  input wire read_i;  // pipeline row read
  input wire read_bank_i;
  input wire [RING_ADDR_W-1:0] read_ring_i;
  output reg [RING_W-1:0] table_o;  // ring word, two cycles after read_i
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire cfgbus_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  // Word 0 holds 29 field bits and word 1 holds 16
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfgbus_rvalid_o;
  output reg [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  output reg clear_done_o;

  reg [1:0] state_q;

  // REQUEST DECODE
  wire [RING_SEL_W-1:0] req_ring_full = cfgbus_addr_i[CFGBUS_ADDR_W-1:RING_LSB];
  wire req_in_range = req_ring_full < RING_END;
  wire pipe_conflict = read_i & (read_bank_i == cfgbus_bank_i);

  assign cfgbus_ready_o = (state_q == ST_IDLE) & ~pipe_conflict;

  wire accept = cfgbus_valid_i & cfgbus_ready_o;
  wire host_access = accept & req_in_range;

  reg req_bank_q;
  reg [RING_ADDR_W-1:0] req_ring_q;
  reg [SEG_SEL_W-1:0] req_seg_q;
  reg req_word_q;
  reg req_in_range_q;
  reg [WORD0_W-1:0] req_wdata_q;
  reg read_pending_q;  // host read data leaves the RAM this cycle

  always @(posedge clk_i) begin
    if (accept) begin
      req_bank_q     <= cfgbus_bank_i;
      req_ring_q     <= req_ring_full[RING_ADDR_W-1:0];
      req_seg_q      <= cfgbus_addr_i[SEG_SEL_W:1];
      req_word_q     <= cfgbus_addr_i[0];
      req_in_range_q <= req_in_range;
      req_wdata_q    <= cfgbus_wdata_i[WORD0_W-1:0];
    end
  end

  // RAM PORTS
  // The pipeline read always wins. Host requests are refused for its bank,
  // and the write half of a host update waits and reads again when the
  // pipeline has taken the bank in between.
  wire merge_blocked = read_i & (read_bank_i == req_bank_q);
  reg [RING_ADDR_W-1:0] clear_ring_q;
  wire clear_write = (state_q == ST_CLEAR) & ~read_i;
  wire [RING_W-1:0] ram_rdata[0:1];
  wire [RING_W-1:0] update_base = ram_rdata[req_bank_q];
  reg [RING_W-1:0] update_word;

  integer seg;

  always @* begin
    update_word = update_base;
    for (seg = 0; seg < JCAL_SEGMENTS; seg = seg + 1) begin
      if (req_seg_q == seg[SEG_SEL_W-1:0]) begin
        if (req_word_q) begin
          update_word[seg*SEG_W+SEG_OFS_LSB+:JCAL_OFS_W] = req_wdata_q[JCAL_OFS_LSB+:JCAL_OFS_W];
        end else begin
          update_word[seg*SEG_W+:WORD0_W] = req_wdata_q;
        end
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire pipe_read = read_i & (read_bank_i == bank);
      wire own_request = cfgbus_bank_i == bank;
      wire own_update = req_bank_q == bank;
      wire host_read = ((state_q == ST_IDLE) & host_access & own_request)
          | ((state_q == ST_REREAD) & ~merge_blocked & own_update);
      wire host_write = (state_q == ST_MERGE) & ~merge_blocked & own_update;
      reg ram_write;
      reg [RING_ADDR_W-1:0] ram_addr;
      reg [RING_W-1:0] ram_wdata;

      always @* begin
        ram_write = 1'b0;
        ram_addr  = req_ring_q;
        ram_wdata = update_word;
        if (pipe_read) begin
          ram_addr = read_ring_i;
        end else if (state_q == ST_CLEAR) begin
          ram_write = 1'b1;
          ram_addr  = clear_ring_q;
          ram_wdata = {RING_W{1'b0}};
        end else if (state_q == ST_IDLE) begin
          ram_addr = req_ring_full[RING_ADDR_W-1:0];
        end else begin
          ram_write = host_write;
        end
      end

      amu_ram_sp #(
          .DEPTH(NUM_ROWS),
          .WIDTH(RING_W)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (pipe_read | host_read | host_write | clear_write),
          .we_i   (ram_write),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(ram_rdata[bank])
      );
    end
  endgenerate

  // CONTROL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_CLEAR;
      clear_ring_q   <= {RING_ADDR_W{1'b0}};
      clear_done_o   <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= accept & ~cfgbus_write_i;
      case (state_q)
        ST_CLEAR: begin
          if (clear_write) begin
            clear_ring_q <= clear_ring_q + 1'b1;
            if (clear_ring_q == LAST_RING) begin
              state_q      <= ST_IDLE;
              clear_done_o <= 1'b1;
            end
          end
        end
        ST_IDLE: begin
          if (host_access & cfgbus_write_i) begin
            state_q <= ST_MERGE;
          end
        end
        ST_MERGE: begin
          if (merge_blocked) begin
            state_q <= ST_REREAD;
          end else begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (!merge_blocked) begin
            state_q <= ST_MERGE;
          end
        end
      endcase
    end
  end

  // HOST READ DATA
  wire [SEG_W-1:0] read_seg = update_base[req_seg_q*SEG_W+:SEG_W];
  wire [CFGBUS_DATA_W-1:0] read_field = req_word_q ?
      {{(CFGBUS_DATA_W - JCAL_OFS_W) {1'b0}}, read_seg[SEG_OFS_LSB+:JCAL_OFS_W]} :
      {{(CFGBUS_DATA_W - WORD0_W) {1'b0}}, read_seg[WORD0_W-1:0]};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfgbus_rvalid_o <= 1'b0;
      cfgbus_rdata_o  <= {CFGBUS_DATA_W{1'b0}};
    end else begin
      cfgbus_rvalid_o <= read_pending_q;
      cfgbus_rdata_o  <= (read_pending_q & req_in_range_q) ? read_field : {CFGBUS_DATA_W{1'b0}};
    end
  end

  // PIPELINE READ DATA
  reg read_q;
  reg read_bank_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      read_q      <= read_i;
      read_bank_q <= read_bank_i;
    end
  end

  always @(posedge clk_i) begin
    if (read_q) begin
      table_o <= ram_rdata[read_bank_q];
    end
  end

endmodule
