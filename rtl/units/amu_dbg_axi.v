// AXI4 spy port: pipelined burst reads of the frozen spies, SLVERR for writes.
module amu_dbg_axi (
    clk_i,
    rst_ni,
    s_axi_awid_i,
    s_axi_awlen_i,
    s_axi_awvalid_i,
    s_axi_awready_o,
    s_axi_wvalid_i,
    s_axi_wready_o,
    s_axi_bid_o,
    s_axi_bresp_o,
    s_axi_bvalid_o,
    s_axi_bready_i,
    s_axi_arid_i,
    s_axi_araddr_i,
    s_axi_arlen_i,
    s_axi_arvalid_i,
    s_axi_arready_o,
    s_axi_rid_o,
    s_axi_rdata_o,
    s_axi_rresp_o,
    s_axi_rlast_o,
    s_axi_rvalid_o,
    s_axi_rready_i,
    input_readable_i,
    input_valid_i,
    input_row_read_o,
    input_row_addr_o,
    input_row_rdata_i,
    input_rec_read_o,
    input_rec_entry_o,
    input_rec_rdata_i,
    frame_readable_i,
    frame_valid_i,
    frame_read_o,
    frame_addr_o,
    frame_rdata_i
);

  `include "amu_defs.vh"

  localparam integer ID_W = 4;
  localparam integer LEN_W = 8;
  localparam integer DATA_W = 64;
  localparam integer BEAT_W = SPY_ADDR_W - 3;  // address of an eight-byte beat
  localparam integer ROW_ADDR_W = $clog2(SPY_IN_DEPTH);
  localparam integer FRAME_ADDR_W = $clog2(SPY_FRAME_DEPTH);
  localparam integer SEL_W = 5;
  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_PTR_W = 3;
  localparam integer FIFO_CNT_W = 4;
  localparam integer FIFO_W = ID_W + DATA_W + 2 + 1;
  localparam integer ROW_WORDS_W = (1 << SEL_W) * DATA_W;  // row words padded to the select range
  localparam integer FLAG_PAD_W = DATA_W - NUM_LINKS;
  localparam integer FRAME_WORD_LAST = OFM_FRAME_WORDS - 1;
  localparam integer FRAME_MAP_WORDS = SPY_FRAME_ENTRY_BYTES / (OFM_LINKS * 8);  // 16
  localparam integer FRAME_WORD_W = $clog2(SPY_FRAME_STRIDE);  // RAM words of an entry
  localparam integer ROW_LAST = NUM_ROWS - 1;
  localparam integer ROW_WORD_LAST = SPY_IN_ROW_WORDS - 1;
  localparam integer REC_WORD_LAST = SPY_REC_WORDS - 1;
  localparam integer RECORD_ROW = SPY_IN_RECORD_OFFSET / SPY_IN_ROW_BYTES;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Beat kinds
  localparam [1:0] KIND_ROW = 2'd0;
  localparam [1:0] KIND_RECORD = 2'd1;
  localparam [1:0] KIND_FRAME = 2'd2;

  // Write channel states
  localparam [1:0] WR_IDLE = 2'd0;
  localparam [1:0] WR_DATA = 2'd1;
  localparam [1:0] WR_RESP = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire [ID_W-1:0] s_axi_awid_i;
  input wire [LEN_W-1:0] s_axi_awlen_i;
  input wire s_axi_awvalid_i;
  output wire s_axi_awready_o;
  input wire s_axi_wvalid_i;
  output wire s_axi_wready_o;
  output reg [ID_W-1:0] s_axi_bid_o;
  output wire [1:0] s_axi_bresp_o;
  output wire s_axi_bvalid_o;
  input wire s_axi_bready_i;
  input wire [ID_W-1:0] s_axi_arid_i;
  // Bits 2:0 select a byte inside the beat and are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SPY_ADDR_W-1:0] s_axi_araddr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LEN_W-1:0] s_axi_arlen_i;
  input wire s_axi_arvalid_i;
  output wire s_axi_arready_o;
  output wire [ID_W-1:0] s_axi_rid_o;
  output wire [DATA_W-1:0] s_axi_rdata_o;
  output wire [1:0] s_axi_rresp_o;
  output wire s_axi_rlast_o;
  output wire s_axi_rvalid_o;
  input wire s_axi_rready_i;
  input wire input_readable_i;
  input wire [SPY_ENTRIES-1:0] input_valid_i;
  output wire input_row_read_o;
  output wire [ROW_ADDR_W-1:0] input_row_addr_o;
  input wire [SPY_IN_W-1:0] input_row_rdata_i;
  output wire input_rec_read_o;
  output wire [SPY_ENTRY_W-1:0] input_rec_entry_o;
  input wire [SPY_REC_W-1:0] input_rec_rdata_i;
  input wire frame_readable_i;
  input wire [SPY_ENTRIES-1:0] frame_valid_i;
  output wire frame_read_o;
  output wire [FRAME_ADDR_W-1:0] frame_addr_o;
  input wire [SPY_FRAME_W-1:0] frame_rdata_i;

  // PORT ENABLE
  // Low through reset and the first cycle after it, so that no ready is
  // raised while the logic behind the port is in reset.
  reg live_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // WRITE CHANNEL
  reg [1:0] wr_state_q;
  reg [LEN_W-1:0] wr_left_q;

  assign s_axi_awready_o = live_q & (wr_state_q == WR_IDLE);
  assign s_axi_wready_o  = wr_state_q == WR_DATA;
  assign s_axi_bvalid_o  = wr_state_q == WR_RESP;
  assign s_axi_bresp_o   = RESP_SLVERR;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q  <= WR_IDLE;
      wr_left_q   <= {LEN_W{1'b0}};
      s_axi_bid_o <= {ID_W{1'b0}};
    end else begin
      case (wr_state_q)
        WR_IDLE: begin
          if (s_axi_awvalid_i && s_axi_awready_o) begin
            wr_state_q  <= WR_DATA;
            wr_left_q   <= s_axi_awlen_i;
            s_axi_bid_o <= s_axi_awid_i;
          end
        end
        WR_DATA: begin
          if (s_axi_wvalid_i) begin
            if (wr_left_q == {LEN_W{1'b0}}) begin
              wr_state_q <= WR_RESP;
            end
            wr_left_q <= wr_left_q - 1'b1;
          end
        end
        default: begin
          if (s_axi_bready_i) begin
            wr_state_q <= WR_IDLE;
          end
        end
      endcase
    end
  end

  // READ ADDRESS HOLDING REGISTER
  reg ar_full_q;
  reg [ID_W-1:0] ar_id_q;
  reg [BEAT_W-1:0] ar_beat_q;
  reg [LEN_W-1:0] ar_len_q;
  wire ar_take = s_axi_arvalid_i & s_axi_arready_o;
  wire burst_load;

  assign s_axi_arready_o = live_q & ~ar_full_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
    end else if (ar_take) begin
      ar_full_q <= 1'b1;
    end else if (burst_load) begin
      ar_full_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (ar_take) begin
      ar_id_q   <= s_axi_arid_i;
      ar_beat_q <= s_axi_araddr_i[SPY_ADDR_W-1:3];
      ar_len_q  <= s_axi_arlen_i;
    end
  end

  // BEAT ISSUE
  // A beat is issued only when the return FIFO has room for it and for
  // every beat still in the pipeline, so rready never stalls the RAMs.
  reg burst_q;
  reg [ID_W-1:0] burst_id_q;
  reg [BEAT_W-1:0] beat_q;
  reg [LEN_W-1:0] beats_left_q;
  reg [FIFO_CNT_W-1:0] outstanding_q;
  wire fifo_pop;
  wire credit = outstanding_q != FIFO_DEPTH[FIFO_CNT_W-1:0];
  wire issue = burst_q & credit;
  wire issue_last = issue & (beats_left_q == {LEN_W{1'b0}});

  assign burst_load = ar_full_q & (~burst_q | issue_last);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q       <= 1'b0;
      outstanding_q <= {FIFO_CNT_W{1'b0}};
    end else begin
      if (burst_load) begin
        burst_q <= 1'b1;
      end else if (issue_last) begin
        burst_q <= 1'b0;
      end
      outstanding_q <= outstanding_q + {{(FIFO_CNT_W - 1) {1'b0}}, issue}
          - {{(FIFO_CNT_W - 1) {1'b0}}, fifo_pop};
    end
  end

  always @(posedge clk_i) begin
    if (burst_load) begin
      burst_id_q   <= ar_id_q;
      beat_q       <= ar_beat_q;
      beats_left_q <= ar_len_q;
    end else if (issue) begin
      beat_q       <= beat_q + 1'b1;
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  // BEAT DECODE
  // Input spy beat address: entry 15:11, row 10:5, word 4:0.
  // Frame spy beat address: zero 15:11, entry 10:6, word 5:2, link 1:0.
  wire is_frame = beat_q[BEAT_W-1];
  wire [SPY_ENTRY_W-1:0] input_entry = beat_q[15:11];
  wire [5:0] input_row = beat_q[10:5];
  wire [4:0] input_word = beat_q[4:0];
  wire [SPY_ENTRY_W-1:0] frame_entry = beat_q[10:6];
  wire [3:0] frame_word = beat_q[5:2];
  wire [1:0] frame_link = beat_q[1:0];

  wire row_in_map = (input_row <= ROW_LAST[5:0]) & (input_word <= ROW_WORD_LAST[4:0]);
  wire record_in_map = (input_row == RECORD_ROW[5:0]) & (input_word <= REC_WORD_LAST[4:0]);
  wire input_ok = (row_in_map | record_in_map) & input_readable_i & input_valid_i[input_entry];
  wire frame_word_in_map;
  wire frame_ok = (beat_q[15:11] == 5'd0) & frame_word_in_map & frame_readable_i
      & frame_valid_i[frame_entry];

  // A frame as long as the map's entry has no word outside the map, and the
  // compare is left out because it would be constant.
  generate
    if (OFM_FRAME_WORDS < FRAME_MAP_WORDS) begin : g_frame_gap
      assign frame_word_in_map = frame_word <= FRAME_WORD_LAST[3:0];
    end else begin : g_frame_full
      assign frame_word_in_map = 1'b1;
    end
  endgenerate
  wire [ROW_ADDR_W-1:0] entry_base = {{(ROW_ADDR_W - SPY_ENTRY_W) {1'b0}}, input_entry}
      * NUM_ROWS[ROW_ADDR_W-1:0];
  wire [ROW_ADDR_W-1:0] row_addr = entry_base + {{(ROW_ADDR_W - 6) {1'b0}}, input_row};

  // The row and frame RAMs register their port, so their reads leave from
  // here and the data come back in stage 2 as for the record RAM.
  assign input_row_read_o = issue & ~is_frame & row_in_map & input_ok;
  assign input_row_addr_o = row_addr;
  assign frame_read_o = issue & is_frame & frame_ok;
  assign frame_addr_o = {frame_entry, frame_word[FRAME_WORD_W-1:0]};

  // STAGE 1: RAM READ
  reg s1_valid_q;
  reg s1_ok_q;
  reg [1:0] s1_kind_q;
  reg [SEL_W-1:0] s1_sel_q;
  reg [SPY_ENTRY_W-1:0] s1_entry_q;
  reg [ID_W-1:0] s1_id_q;
  reg s1_last_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_ok_q    <= 1'b0;
      s1_kind_q  <= KIND_ROW;
    end else begin
      s1_valid_q <= issue;
      s1_ok_q    <= issue & (is_frame ? frame_ok : input_ok);
      if (is_frame) begin
        s1_kind_q <= KIND_FRAME;
      end else begin
        s1_kind_q <= record_in_map ? KIND_RECORD : KIND_ROW;
      end
    end
  end

  always @(posedge clk_i) begin
    if (issue) begin
      s1_id_q <= burst_id_q;
      s1_last_q <= issue_last;
      s1_sel_q <= is_frame ? {3'd0, frame_link} : input_word;
      s1_entry_q <= input_entry;
    end
  end

  assign input_rec_read_o  = s1_ok_q & (s1_kind_q == KIND_RECORD);
  assign input_rec_entry_o = s1_entry_q;

  // STAGE 2: WORD SELECT
  reg s2_valid_q;
  reg s2_ok_q;
  reg [1:0] s2_kind_q;
  reg [SEL_W-1:0] s2_sel_q;
  reg [ID_W-1:0] s2_id_q;
  reg s2_last_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_ok_q    <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_ok_q    <= s1_ok_q;
    end
  end

  always @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_kind_q <= s1_kind_q;
      s2_sel_q  <= s1_sel_q;
      s2_id_q   <= s1_id_q;
      s2_last_q <= s1_last_q;
    end
  end

  // Every select value has a word, so that the read never passes the end.
  // Only words up to the flag word can be sent, because row_in_map stops
  // the rest.
  wire [ROW_WORDS_W-1:0] row_words = {
    {(ROW_WORDS_W - SPY_IN_W) {1'b0}},
    input_row_rdata_i[SPY_IN_W-1:ROW_RAW_W],
    input_row_rdata_i[ROW_RAW_W-1:0]
  };

  // Record RAM word: cut, errored, masked, restart, predicted, bank, cfgid, bcid, number
  wire [EVT_NUM_W-1:0] rec_num = input_rec_rdata_i[EVT_NUM_W-1:0];
  wire [BCID_W-1:0] rec_bcid = input_rec_rdata_i[EVT_NUM_W+:BCID_W];
  wire [CFG_ID_W-1:0] rec_cfgid = input_rec_rdata_i[EVT_NUM_W+BCID_W+:CFG_ID_W];
  wire rec_bank = input_rec_rdata_i[EVT_NUM_W+BCID_W+CFG_ID_W];
  wire rec_predicted = input_rec_rdata_i[EVT_NUM_W+BCID_W+CFG_ID_W+1];
  wire rec_restart = input_rec_rdata_i[EVT_NUM_W+BCID_W+CFG_ID_W+2];
  wire [NUM_LINKS-1:0] rec_masked = input_rec_rdata_i[SPY_REC_W-1-2*NUM_LINKS+:NUM_LINKS];
  wire [NUM_LINKS-1:0] rec_errored = input_rec_rdata_i[SPY_REC_W-1-NUM_LINKS+:NUM_LINKS];
  wire rec_cut = input_rec_rdata_i[SPY_REC_W-1];
  wire [DATA_W-1:0] rec_word0 = {
    rec_restart, |rec_errored, 1'b0, rec_predicted, rec_bank, rec_cfgid, rec_bcid, rec_num
  };

  reg [DATA_W-1:0] beat_data;

  always @(*) begin
    beat_data = {DATA_W{1'b0}};
    if (s2_ok_q) begin
      case (s2_kind_q)
        KIND_ROW: beat_data = row_words[s2_sel_q*DATA_W+:DATA_W];
        KIND_RECORD: begin
          case (s2_sel_q[1:0])
            2'd0: beat_data = rec_word0;
            2'd1: beat_data = {{FLAG_PAD_W{1'b0}}, rec_masked};
            default: beat_data = {{(FLAG_PAD_W - 1) {1'b0}}, rec_cut, rec_errored};
          endcase
        end
        default:  beat_data = frame_rdata_i[s2_sel_q[1:0]*DATA_W+:DATA_W];
      endcase
    end
  end

  // STAGE 3: BEAT REGISTER
  reg s3_valid_q;
  reg [FIFO_W-1:0] s3_beat_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_beat_q <= {s2_id_q, s2_last_q, s2_ok_q ? RESP_OKAY : RESP_SLVERR, beat_data};
    end
  end

  // RETURN FIFO
  reg [FIFO_W-1:0] fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_wr_q;
  reg [FIFO_PTR_W-1:0] fifo_rd_q;
  reg [FIFO_CNT_W-1:0] fifo_count_q;
  wire [FIFO_W-1:0] fifo_head = fifo_q[fifo_rd_q];

  assign fifo_pop = s_axi_rvalid_o & s_axi_rready_i;

  always @(posedge clk_i) begin
    if (s3_valid_q) begin
      fifo_q[fifo_wr_q] <= s3_beat_q;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q    <= {FIFO_PTR_W{1'b0}};
      fifo_rd_q    <= {FIFO_PTR_W{1'b0}};
      fifo_count_q <= {FIFO_CNT_W{1'b0}};
    end else begin
      if (s3_valid_q) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + {{(FIFO_CNT_W - 1) {1'b0}}, s3_valid_q}
          - {{(FIFO_CNT_W - 1) {1'b0}}, fifo_pop};
    end
  end

  // The FIFO words are not reset, so the beat fields are held at zero
  // without rvalid to keep the pins known.
  wire [FIFO_W-1:0] beat_out = s_axi_rvalid_o ? fifo_head : {FIFO_W{1'b0}};

  assign s_axi_rvalid_o = fifo_count_q != {FIFO_CNT_W{1'b0}};
  assign s_axi_rdata_o  = beat_out[DATA_W-1:0];
  assign s_axi_rresp_o  = beat_out[DATA_W+:2];
  assign s_axi_rlast_o  = beat_out[DATA_W+2];
  assign s_axi_rid_o    = beat_out[DATA_W+3+:ID_W];

endmodule
