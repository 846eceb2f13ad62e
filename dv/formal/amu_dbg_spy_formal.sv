// Formal harness of one spy's control and the spy port against the freeze and read rules

module amu_dbg_spy_formal (
    input wire        clk_i,
    // events of the spy and tagged records
    input wire        open,
    input wire        close,
    input wire [31:0] open_num,
    input wire        tag_valid,
    input wire [31:0] tag_num,
    // freeze requests and re-arm
    input wire        freeze,
    input wire        freeze_lane,
    input wire        freeze_next,
    input wire [31:0] freeze_num,
    input wire        rearm,
    // spy port master
    input wire [ 3:0] awid,
    input wire [ 7:0] awlen,
    input wire        awvalid,
    input wire        wvalid,
    input wire        bready,
    input wire [ 3:0] arid,
    input wire [19:0] araddr,
    input wire [ 7:0] arlen,
    input wire        arvalid,
    input wire        rready
);

  `include "amu_defs.vh"

  localparam integer ROW_ADDR_W = $clog2(SPY_IN_DEPTH);
  localparam integer FRAME_ADDR_W = $clog2(SPY_FRAME_DEPTH);
  localparam integer BEAT_W = SPY_ADDR_W - 3;
  localparam [1:0] RESP_OKAY = 2'b00;

  // RESET
  reg  started_q = 1'b0;
  wire rst_n = started_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // SPY CONTROL
  wire open_record;
  wire write;
  wire [SPY_ENTRY_W-1:0] write_entry;
  wire closing;
  wire readable;
  wire [SPY_ENTRIES-1:0] entry_valid;
  wire [CFGBUS_DATA_W-1:0] status;

  amu_dbg_spy_ctl u_spy (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .open_i       (open),
      .close_i      (close),
      .open_num_i   (open_num),
      .tag_valid_i  (tag_valid),
      .tag_num_i    (tag_num),
      .freeze_i     (freeze),
      .freeze_lane_i(freeze_lane),
      .freeze_next_i(freeze_next),
      .freeze_num_i (freeze_num),
      .rearm_i      (rearm),
      .open_record_o(open_record),
      .write_o      (write),
      .write_entry_o(write_entry),
      .closing_o    (closing),
      .readable_o   (readable),
      .entry_valid_o(entry_valid),
      .status_o     (status),
      .event_o      ()
  );

  // SPY PORT
  // Both halves of the address map read the one spy. The RAMs are replaced by
  // a token that says whether the beat was allowed when it was read.
  reg token_read_q = 1'b0;  // RAM read cycle
  reg token_data_q = 1'b0;  // data cycle
  wire frame_read;
  wire [FRAME_ADDR_W-1:0] frame_addr;
  wire s_rvalid;
  wire [1:0] s_rresp;
  wire [63:0] s_rdata;

  amu_dbg_axi u_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .s_axi_awid_i     (awid),
      .s_axi_awlen_i    (awlen),
      .s_axi_awvalid_i  (awvalid),
      .s_axi_awready_o  (),
      .s_axi_wvalid_i   (wvalid),
      .s_axi_wready_o   (),
      .s_axi_bid_o      (),
      .s_axi_bresp_o    (),
      .s_axi_bvalid_o   (),
      .s_axi_bready_i   (bready),
      .s_axi_arid_i     (arid),
      .s_axi_araddr_i   (araddr),
      .s_axi_arlen_i    (arlen),
      .s_axi_arvalid_i  (arvalid),
      .s_axi_arready_o  (),
      .s_axi_rid_o      (),
      .s_axi_rdata_o    (s_rdata),
      .s_axi_rresp_o    (s_rresp),
      .s_axi_rlast_o    (),
      .s_axi_rvalid_o   (s_rvalid),
      .s_axi_rready_i   (rready),
      .input_readable_i (readable),
      .input_valid_i    (entry_valid),
      .input_row_read_o (),
      .input_row_addr_o (),
      .input_row_rdata_i({SPY_IN_W{token_data_q}}),
      .input_rec_read_o (),
      .input_rec_entry_o(),
      .input_rec_rdata_i({SPY_REC_W{token_data_q}}),
      .frame_readable_i (readable),
      .frame_valid_i    (entry_valid),
      .frame_read_o     (frame_read),
      .frame_addr_o     (frame_addr),
      .frame_rdata_i    ({SPY_FRAME_W{token_data_q}})
  );

  // ADDRESS MAP
  // The beat being read now, decoded from the byte address of the map.
  wire [BEAT_W-1:0] beat = u_port.beat_q;
  wire beat_issue = u_port.issue;
  wire [SPY_ADDR_W-1:0] byte_addr = {beat, 3'b000};
  wire in_frame_spy = byte_addr >= SPY_FRAME_BASE;
  wire [SPY_ADDR_W-1:0] frame_offset = byte_addr - SPY_FRAME_BASE;
  wire [SPY_ADDR_W-1:0] input_offset = byte_addr % SPY_IN_ENTRY_BYTES;
  wire [SPY_ADDR_W-1:0] input_row = input_offset / SPY_IN_ROW_BYTES;
  wire [SPY_ADDR_W-1:0] input_word = (input_offset % SPY_IN_ROW_BYTES) / 8;
  wire [SPY_ADDR_W-1:0] frame_word = (frame_offset % SPY_FRAME_ENTRY_BYTES) / 32;
  wire input_in_map = (input_row < NUM_ROWS && input_word < SPY_IN_ROW_WORDS)
      || (input_offset >= SPY_IN_RECORD_OFFSET
      && input_offset < SPY_IN_RECORD_OFFSET + 8 * SPY_REC_WORDS);
  wire frame_in_map = frame_offset < SPY_ENTRIES * SPY_FRAME_ENTRY_BYTES
      && frame_word < OFM_FRAME_WORDS;
  wire [SPY_ENTRY_W-1:0] beat_entry = in_frame_spy ? frame_offset / SPY_FRAME_ENTRY_BYTES
      : byte_addr / SPY_IN_ENTRY_BYTES;
  wire in_map = in_frame_spy ? frame_in_map : input_in_map;

  // ENTRY MODEL
  // Events take the entries in turn from entry 0. An entry holds a complete
  // event from the second cycle after the close of an event that was still
  // recorded, until another event opens into it. A close in the cycle the
  // spy stops is abandoned.
  wire frozen = status[1:0] == SPY_FROZEN;
  reg [SPY_ENTRY_W-1:0] model_next_q = {SPY_ENTRY_W{1'b0}};
  reg [SPY_ENTRY_W-1:0] model_entry_q = {SPY_ENTRY_W{1'b0}};
  reg model_recording_q = 1'b0;
  reg model_closing_q = 1'b0;
  reg [SPY_ENTRIES-1:0] model_complete_q = {SPY_ENTRIES{1'b0}};
  reg [SPY_ENTRY_W-1:0] model_latest_q = {SPY_ENTRY_W{1'b0}};  // latest complete event
  reg model_have_latest_q = 1'b0;
  reg [SPY_ENTRIES-1:0] model_after_q = {SPY_ENTRIES{1'b0}};  // opened after the latest
  wire model_open = open && !frozen;
  wire model_completes = model_closing_q && !frozen;
  wire [SPY_ENTRIES-1:0] model_after_kept = model_completes ? {SPY_ENTRIES{1'b0}} : model_after_q;
  wire [SPY_ENTRIES-1:0] model_opened = {{(SPY_ENTRIES - 1) {1'b0}}, model_open} << model_next_q;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      model_next_q        <= {SPY_ENTRY_W{1'b0}};
      model_entry_q       <= {SPY_ENTRY_W{1'b0}};
      model_recording_q   <= 1'b0;
      model_closing_q     <= 1'b0;
      model_complete_q    <= {SPY_ENTRIES{1'b0}};
      model_latest_q      <= {SPY_ENTRY_W{1'b0}};
      model_have_latest_q <= 1'b0;
      model_after_q       <= {SPY_ENTRIES{1'b0}};
    end else begin
      model_closing_q <= close && model_recording_q && !frozen;
      model_after_q   <= model_after_kept | model_opened;
      if (model_open) begin
        model_next_q <= model_next_q + 1'b1;
        model_entry_q <= model_next_q;
        model_recording_q <= 1'b1;
        model_complete_q[model_next_q] <= 1'b0;
      end else if (close || frozen) begin
        model_recording_q <= 1'b0;
      end
      if (model_completes) begin
        model_complete_q[model_entry_q] <= 1'b1;
        model_latest_q <= model_entry_q;
        model_have_latest_q <= 1'b1;
      end
    end
  end

  // READ TOKEN
  wire allowed = in_map && frozen && !rearm && model_complete_q[beat_entry];

  always @(posedge clk_i) begin
    token_read_q <= beat_issue && allowed;
    token_data_q <= token_read_q;
  end

  // INPUT RULES
  // Events of the spy do not overlap, and an event closes after the cycle it
  // opened in.
  reg event_open_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      event_open_q <= 1'b0;
    end else if (open) begin
      event_open_q <= 1'b1;
    end else if (close) begin
      event_open_q <= 1'b0;
    end
  end

  always @(*) begin
    if (!rst_n) assume (!open && !close && !freeze && !rearm && !tag_valid);
    if (open) assume (!event_open_q && !close);
    if (close) assume (event_open_q);
  end

  // PROPERTIES
  reg was_frozen_q = 1'b0;
  reg was_rearm_q = 1'b0;
  reg [SPY_ENTRIES-1:0] was_valid_q = {SPY_ENTRIES{1'b0}};
  reg [SPY_ENTRY_W-1:0] was_write_entry_q = {SPY_ENTRY_W{1'b0}};

  always @(posedge clk_i) begin
    was_frozen_q <= rst_n && frozen;
    was_rearm_q <= rearm;
    was_valid_q <= entry_valid;
    was_write_entry_q <= write_entry;
  end

  always @(*) begin
    if (rst_n) begin
      p_entry_complete : assert (entry_valid == model_complete_q);
      if (frozen) p_frozen_no_write : assert (!open_record && !write && !closing);
      if (was_frozen_q && !was_rearm_q) begin
        p_frozen_stays : assert (frozen);
        p_frozen_entries_kept :
        assert (entry_valid == was_valid_q && write_entry == was_write_entry_q);
      end
      if (frozen && entry_valid != 0)
        p_stop_complete : assert (entry_valid[status[SPY_STATUS_ENTRY_LSB+:SPY_ENTRY_W]]);
      if (rearm) p_rearm_refuses : assert (!readable);
      if (s_rvalid && s_rresp == RESP_OKAY) p_read_complete_frozen : assert (s_rdata[0]);
      if (frame_read) begin
        p_frame_read_in_map : assert (beat_issue && in_frame_spy && frame_in_map);
        p_frame_addr : assert (frame_addr == beat_entry * SPY_FRAME_STRIDE + frame_word);
      end
    end
  end

  // INDUCTION AIDS
  // These tie the entry model to the spy's registers and the read token to
  // the port's pipeline and return FIFO. The entries opened after the latest
  // complete event run on from it without a gap, so once that event's own
  // entry has been opened again no entry holds an event.
  localparam integer FIFO_DEPTH = 8;
  reg [FIFO_DEPTH-1:0] fifo_live;
  reg [FIFO_DEPTH-1:0] fifo_token_ok;
  wire [SPY_ENTRY_W-1:0] run_start = model_have_latest_q ? model_latest_q + 1'b1
      : {SPY_ENTRY_W{1'b0}};
  wire [SPY_ENTRIES-1:0] run_first = {{(SPY_ENTRIES - 1) {1'b0}}, 1'b1} << run_start;
  wire [SPY_ENTRIES-1:0] after_below = {
    model_after_q[SPY_ENTRIES-2:0], model_after_q[SPY_ENTRIES-1]
  };
  integer slot;

  always @(*) begin
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin
      fifo_live[slot] = 3'(slot - u_port.fifo_rd_q) < u_port.fifo_count_q;
      fifo_token_ok[slot] = !fifo_live[slot] || u_port.fifo_q[slot][65:64] != RESP_OKAY
          || u_port.fifo_q[slot][0];
    end
  end

  always @(*) begin
    if (rst_n) begin
      i_next_entry : assert (u_spy.next_entry_q == model_next_q);
      i_entry : assert (u_spy.entry_q == model_entry_q);
      i_recording : assert (u_spy.record_q == model_recording_q);
      i_closing : assert (u_spy.closing_o == (model_closing_q && !frozen));
      i_state : assert (u_spy.state_q != 2'd3);
      i_ring :
      assert (u_spy.seen_q ? model_next_q == model_entry_q + 1'b1 : model_next_q == 0
          && !model_recording_q && !model_closing_q && !model_have_latest_q);
      i_after_empty : assert ((model_complete_q & model_after_q) == 0);
      i_after_run : assert ((model_after_q & ~after_below & ~run_first) == 0);
      if (u_spy.seen_q && !u_spy.complete_q)
        i_after_current : assert (model_after_q[model_entry_q]);
      if (model_have_latest_q && !model_after_q[model_latest_q])
        i_latest_held : assert (model_complete_q[model_latest_q]);
      if (!model_have_latest_q) i_none_held : assert (model_complete_q == 0);
      if (u_spy.complete_q)
        i_latest_current :
        assert (model_have_latest_q && model_latest_q == model_entry_q && model_after_q == 0);
      if (!u_spy.complete_q && model_have_latest_q)
        i_latest_prev : assert (u_spy.prev_entry_q == model_latest_q);
      if (u_spy.prev_valid_q)
        i_prev_held :
        assert (model_complete_q[u_spy.prev_entry_q] && u_spy.prev_entry_q == model_entry_q - 1'b1);
      if (u_port.s1_ok_q) i_token_read : assert (token_read_q);
      if (u_port.s2_ok_q) i_token_data : assert (token_data_q);
      if (u_port.s2_ok_q && u_port.s2_kind_q == 2'd0)
        i_row_word : assert (u_port.s2_sel_q < SPY_IN_ROW_WORDS);
      if (u_port.s3_valid_q && u_port.s3_beat_q[65:64] == RESP_OKAY)
        i_beat_token : assert (u_port.s3_beat_q[0]);
      i_fifo_count :
      assert (u_port.fifo_count_q <= FIFO_DEPTH
          && u_port.fifo_wr_q == u_port.fifo_rd_q + u_port.fifo_count_q[2:0]);
      i_fifo_token : assert (&fifo_token_ok);
      i_outstanding : assert (u_port.outstanding_q == u_port.fifo_count_q + u_port.s1_valid_q
          + u_port.s2_valid_q + u_port.s3_valid_q && u_port.outstanding_q <= FIFO_DEPTH);
    end
  end

  // COVER
  always @(*) begin
    if (rst_n) begin
      c_okay_beat : cover (s_rvalid && s_rresp == RESP_OKAY);
      c_rearm_in_burst : cover (rearm && u_port.burst_q);
    end
  end

endmodule
