// Assertions on the AXI4 spy port of amu_dbg: handshakes, beat counts, rlast, IDs and reset
module amu_dbg_axi_chk #(
    parameter int BEAT_W       = 17,
    parameter int FRAME_ADDR_W = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [             3:0] s_axi_awid_i,
    input logic [             7:0] s_axi_awlen_i,
    input logic                    s_axi_awvalid_i,
    input logic                    s_axi_awready_o,
    input logic                    s_axi_wvalid_i,
    input logic                    s_axi_wready_o,
    input logic [             3:0] s_axi_bid_o,
    input logic [             1:0] s_axi_bresp_o,
    input logic                    s_axi_bvalid_o,
    input logic                    s_axi_bready_i,
    input logic [             3:0] s_axi_arid_i,
    input logic [             7:0] s_axi_arlen_i,
    input logic                    s_axi_arvalid_i,
    input logic                    s_axi_arready_o,
    input logic [             3:0] s_axi_rid_o,
    input logic [            63:0] s_axi_rdata_o,
    input logic [             1:0] s_axi_rresp_o,
    input logic                    s_axi_rlast_o,
    input logic                    s_axi_rvalid_o,
    input logic                    s_axi_rready_i,
    // internal
    input logic [             3:0] outstanding_q,
    input logic [             3:0] fifo_count_q,
    input logic                    s1_valid_q,
    input logic                    s2_valid_q,
    input logic                    s3_valid_q,
    input logic                    s2_ok_q,
    input logic [             1:0] s2_kind_q,
    input logic [             4:0] s2_sel_q,
    input logic                    input_row_read_o,
    input logic                    input_rec_read_o,
    input logic                    frame_read_o,
    input logic [      BEAT_W-1:0] issue_beat,        // beat address of the port's issue stage
    input logic [FRAME_ADDR_W-1:0] frame_addr_o
);

  `include "amu_defs.vh"

  localparam int FIFO_DEPTH = 8;
  localparam logic [1:0] KIND_ROW = 2'd0;
  localparam int BURSTS = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic in_reset;
  assign in_reset = !rst_ni;

  logic ar_take, r_take, aw_take, w_take, b_take;
  assign ar_take = s_axi_arvalid_i && s_axi_arready_o;
  assign r_take  = s_axi_rvalid_o && s_axi_rready_i;
  assign aw_take = s_axi_awvalid_i && s_axi_awready_o;
  assign w_take  = s_axi_wvalid_i && s_axi_wready_o;
  assign b_take  = s_axi_bvalid_o && s_axi_bready_i;

  // RESET
  // No ready or valid in reset, nor in the first cycle after it.
  a_quiet_in_reset :
  assert property (@(posedge clk_i) in_reset && $past(
      in_reset
  ) |-> !(s_axi_arready_o || s_axi_awready_o || s_axi_wready_o || s_axi_rvalid_o || s_axi_bvalid_o))
  else $error("amu_dbg: spy port ready or valid in reset");

  a_quiet_after_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 rst_ni |-> !(s_axi_arready_o || s_axi_awready_o))
  else $error("amu_dbg: spy port ready in the first cycle after reset");

  // HANDSHAKE STABILITY
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o
      && $stable(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  ))
  else $error("amu_dbg: read beat changed or dropped before it was taken");

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      {s_axi_bid_o, s_axi_bresp_o}
  ))
  else $error("amu_dbg: write response changed or dropped before it was taken");

  a_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(
      {s_axi_arready_o, s_axi_awready_o, s_axi_wready_o, s_axi_rvalid_o, s_axi_bvalid_o}
  ) && (!s_axi_rvalid_o || !$isunknown(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  )) && (!s_axi_bvalid_o || !$isunknown(
      {s_axi_bid_o, s_axi_bresp_o}
  )))
  else $error("amu_dbg: spy port output unknown");

  // READ BURSTS
  // Accepted bursts in order, with the beats of the oldest counted.
  logic [3:0] burst_id_q[BURSTS];
  logic [7:0] burst_len_q[BURSTS];
  int unsigned burst_count_q;
  int unsigned beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_count_q <= 0;
      beat_q <= 0;
    end else begin
      automatic int unsigned count = burst_count_q;
      if (r_take && count != 0) begin
        if (beat_q == int'(burst_len_q[0])) begin
          for (int entry = 0; entry < BURSTS - 1; entry++) begin
            burst_id_q[entry]  <= burst_id_q[entry+1];
            burst_len_q[entry] <= burst_len_q[entry+1];
          end
          count = count - 1;
          beat_q <= 0;
        end else begin
          beat_q <= beat_q + 1;
        end
      end
      if (ar_take && count < BURSTS) begin
        burst_id_q[count]  <= s_axi_arid_i;
        burst_len_q[count] <= s_axi_arlen_i;
        count = count + 1;
      end
      burst_count_q <= count;
    end
  end

  a_r_after_ar :
  assert property (@(posedge clk_i) disable iff (in_reset) s_axi_rvalid_o |-> burst_count_q != 0)
  else $error("amu_dbg: read beat without an accepted burst");

  a_r_id :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axi_rvalid_o && burst_count_q != 0 |-> s_axi_rid_o == burst_id_q[0])
  else $error("amu_dbg: read beat with the wrong ID");

  a_r_last :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axi_rvalid_o && burst_count_q != 0 |-> s_axi_rlast_o == (beat_q == int'(burst_len_q[0])))
  else $error("amu_dbg: rlast not on beat arlen of the burst");

  a_r_resp :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axi_rvalid_o |-> s_axi_rresp_o == RESP_OKAY
      || (s_axi_rresp_o == RESP_SLVERR && s_axi_rdata_o == '0))
  else $error("amu_dbg: read response neither OKAY nor SLVERR with zero data");

  a_burst_model_room :
  assert property (@(posedge clk_i) disable iff (in_reset) burst_count_q < BURSTS)
  else $error("amu_dbg: more bursts open than the checker follows");

  // WRITE BURSTS
  logic aw_open_q;
  logic [3:0] aw_id_q;
  int unsigned w_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= 1'b0;
      w_left_q  <= 0;
    end else begin
      if (aw_take) begin
        aw_open_q <= 1'b1;
        aw_id_q   <= s_axi_awid_i;
        w_left_q  <= int'(s_axi_awlen_i) + 1;
      end else if (w_take && w_left_q != 0) begin
        w_left_q <= w_left_q - 1;
      end
      if (b_take) begin
        aw_open_q <= 1'b0;
      end
    end
  end

  a_aw_one_open :
  assert property (@(posedge clk_i) disable iff (in_reset) aw_take |-> !aw_open_q)
  else $error("amu_dbg: second write address taken before the response");

  a_w_in_burst :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axi_wready_o |-> aw_open_q && w_left_q != 0)
  else $error("amu_dbg: write data ready outside a write burst");

  a_b_after_data :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s_axi_bvalid_o |-> aw_open_q && w_left_q == 0 && s_axi_bid_o == aw_id_q
      && s_axi_bresp_o == RESP_SLVERR)
  else $error("amu_dbg: write response before its data, or with the wrong ID or response");

  // RETURN PIPELINE AND FIFO
  a_credit :
  assert property (@(posedge clk_i) disable iff (in_reset)
      int'(outstanding_q) == int'(s1_valid_q) + int'(s2_valid_q) + int'(s3_valid_q)
      + int'(fifo_count_q) && outstanding_q <= FIFO_DEPTH)
  else $error("amu_dbg: issued beats differ from the beats in the pipeline and FIFO");

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s3_valid_q |-> fifo_count_q < FIFO_DEPTH || r_take)
  else $error("amu_dbg: return FIFO written while full");

  a_one_ram_read :
  assert property (@(posedge clk_i) disable iff (in_reset) !(input_row_read_o && frame_read_o))
  else $error("amu_dbg: one beat read two spy RAMs");

  a_record_read_alone :
  assert property (@(posedge clk_i) disable iff (in_reset) input_rec_read_o |-> !$past(
      input_row_read_o || frame_read_o
  ))
  else $error("amu_dbg: one beat read the record RAM and another spy RAM");

  // FRAME SPY ADDRESS
  // Every entry takes SPY_FRAME_ENTRY_BYTES of the map in both builds and
  // SPY_FRAME_STRIDE words of the RAM, and only the frame's own words are read.
  int unsigned frame_offset;
  int unsigned frame_entry;
  int unsigned frame_word;

  assign frame_offset = {issue_beat, 3'b000} - SPY_FRAME_BASE;
  assign frame_entry  = frame_offset / SPY_FRAME_ENTRY_BYTES;
  assign frame_word   = (frame_offset % SPY_FRAME_ENTRY_BYTES) / (OFM_LINKS * 8);

  a_frame_read_in_map :
  assert property (@(posedge clk_i) disable iff (in_reset)
      frame_read_o |-> {issue_beat, 3'b000} >= SPY_FRAME_BASE && frame_entry < SPY_ENTRIES
      && frame_word < OFM_FRAME_WORDS)
  else $error("amu_dbg: frame spy RAM read for a beat outside the frames");

  a_frame_addr :
  assert property (@(posedge clk_i) disable iff (in_reset)
      frame_read_o |-> frame_addr_o == FRAME_ADDR_W'(frame_entry * SPY_FRAME_STRIDE + frame_word))
  else $error("amu_dbg: frame spy RAM address differs from the beat's entry and word");

  // ROW WORD INSIDE THE ROW
  a_row_word_inside :
  assert property (@(posedge clk_i) disable iff (in_reset)
      s2_ok_q && s2_kind_q == KIND_ROW |-> int'(s2_sel_q) < SPY_IN_ROW_WORDS)
  else $error("amu_dbg: row beat selects word %0d of %0d", s2_sel_q, SPY_IN_ROW_WORDS);

endmodule
