module tb_spy;

  `include "amu_defs.vh"

  localparam int ADDR_W = $clog2(SPY_FRAME_DEPTH);
  localparam logic [EVT_NUM_W-1:0] FIRST_EVENT = 32'd100;
  localparam logic [EVT_NUM_W-1:0] OLD_EVENT = 32'd50;
  localparam int FILL_FRAMES = 24;  // enough to fill entries past 16

  // RAM words per entry, 16 when the frame is longer than eight words
  localparam int STRIDE = (NUM_ROWS == 56) ? 16 : 8;
  localparam int FRAME_WORDS = (NUM_ROWS == 56) ? 10 : 7;

  logic clk;
  logic rst_n = 1'b0;
  logic [SPY_FRAME_W-1:0] ofm_data = '0;
  logic ofm_valid = 1'b0;
  logic ofm_sof = 1'b0;
  logic freeze = 1'b0;
  logic [EVT_NUM_W-1:0] freeze_num = '0;
  logic rearm = 1'b0;
  logic readable;
  logic [SPY_ENTRIES-1:0] entry_valid;
  logic [CFGBUS_DATA_W-1:0] status;
  logic [EVT_NUM_W-1:0] event_num;
  logic read = 1'b0;
  logic [ADDR_W-1:0] read_addr = '0;
  logic [SPY_FRAME_W-1:0] rdata;
  int errors = 0;

  amu_dbg_spy_frame u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ofm_data_i   (ofm_data),
      .ofm_valid_i  (ofm_valid),
      .ofm_sof_i    (ofm_sof),
      .evt_valid_i  (1'b0),
      .evt_num_i    ('0),
      .freeze_i     (freeze),
      .freeze_lane_i(1'b0),
      .freeze_next_i(1'b0),
      .freeze_num_i (freeze_num),
      .rearm_i      (rearm),
      .read_i       (read),
      .addr_i       (read_addr),
      .rdata_o      (rdata),
      .readable_o   (readable),
      .entry_valid_o(entry_valid),
      .status_o     (status),
      .event_o      (event_num)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Frame word w of event n. Word 0 carries the event number in its header
  // field, and every word differs across events and words.
  function automatic logic [SPY_FRAME_W-1:0] frame_word(logic [EVT_NUM_W-1:0] number, int word);
    logic [SPY_FRAME_W-1:0] data;
    for (int lane = 0; lane < SPY_FRAME_W / 32; lane++)
    data[lane*32+:32] = {number[15:0], 8'(lane), 8'(word)};
    if (word == 0) data[HDR0_EVT_LSB+:EVT_NUM_W] = number;
    return data;
  endfunction

  // One frame on the links, with a freeze request in the cycle of its CRC
  // word when freeze_at_crc is set
  task automatic send_frame(input logic [EVT_NUM_W-1:0] number, input bit freeze_at_crc);
    for (int word = 0; word < FRAME_WORDS; word++) begin
      ofm_valid <= 1'b1;
      ofm_sof <= word == 0;
      ofm_data <= frame_word(number, word);
      freeze <= freeze_at_crc && word == FRAME_WORDS - 1;
      freeze_num <= OLD_EVENT;
      @(posedge clk);
    end
    ofm_valid <= 1'b0;
    ofm_sof <= 1'b0;
    ofm_data <= '0;
    freeze <= 1'b0;
  endtask

  // One RAM read, a frozen spy only
  task automatic read_word(input int entry, input int word, output logic [SPY_FRAME_W-1:0] data);
    @(negedge clk);
    read = 1'b1;
    read_addr = ADDR_W'(entry * STRIDE + word);
    @(negedge clk);
    read = 1'b0;
    repeat (3) @(negedge clk);
    data = rdata;
  endtask

  task automatic expect_value(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, expected);
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // FREEZE IN THE CYCLE A FRAME CLOSES
    // The request names an older event, so the spy stops at once on the
    // latest complete frame. The frame closing in that cycle is abandoned.
    send_frame(FIRST_EVENT, 1'b0);
    repeat (4) @(posedge clk);
    send_frame(FIRST_EVENT + 1, 1'b1);
    repeat (12) @(posedge clk);
    #1;
    expect_value("state", 32'(status[1:0]), 32'(SPY_FROZEN));
    expect_value("entry field", 32'(status[SPY_STATUS_ENTRY_LSB+:SPY_ENTRY_W]), 32'd0);
    expect_value("entries held", 32'(status[SPY_STATUS_HELD_LSB+:SPY_ENTRY_W+1]), 32'd1);
    expect_value("valid entries", entry_valid, 32'h1);
    expect_value("event", event_num, FIRST_EVENT);
    expect_value("readable", 32'(readable), 32'd1);

    // RE-ARM
    @(negedge clk);
    rearm = 1'b1;
    @(negedge clk);
    rearm = 1'b0;
    @(posedge clk);
    send_frame(FIRST_EVENT + 2, 1'b0);
    repeat (4) @(posedge clk);
    #1;
    expect_value("state after re-arm", 32'(status[1:0]), 32'(SPY_ARMED));
    expect_value("entries held after re-arm", 32'(status[SPY_STATUS_HELD_LSB+:SPY_ENTRY_W+1]),
                 32'd2);

    // READ BACK ACROSS EVERY ENTRY
    // Enough frames to fill entries past 16, then a freeze in the cycle the
    // last one closes, which abandons it. Every held entry must read back
    // as one frame sent, each frame at most once, and the held frames must
    // be the latest ones.
    for (int frame = 0; frame < FILL_FRAMES; frame++) begin
      send_frame(FIRST_EVENT + 3 + frame, frame == FILL_FRAMES - 1);
      repeat (4) @(posedge clk);
    end
    repeat (12) @(posedge clk);
    #1;
    expect_value("state after fill", 32'(status[1:0]), 32'(SPY_FROZEN));
    begin
      bit seen [logic [EVT_NUM_W-1:0]];
      int held;
      held = 0;
      for (int entry = 0; entry < SPY_ENTRIES; entry++) begin
        logic [SPY_FRAME_W-1:0] data;
        logic [  EVT_NUM_W-1:0] number;
        if (!entry_valid[entry]) continue;
        held++;
        read_word(entry, 0, data);
        number = data[HDR0_EVT_LSB+:EVT_NUM_W];
        if (seen.exists(number)) begin
          errors++;
          $error("entry %0d: event %0d held twice", entry, number);
        end
        seen[number] = 1'b1;
        if (number != FIRST_EVENT
            && (number < FIRST_EVENT + 2 || number > FIRST_EVENT + 2 + FILL_FRAMES - 1)) begin
          errors++;
          $error("entry %0d: event %0d is not one of the frames held", entry, number);
        end
        for (int word = 0; word < FRAME_WORDS; word++) begin
          read_word(entry, word, data);
          if (data !== frame_word(number, word)) begin
            errors++;
            $error("entry %0d word %0d: got %h, expected %h", entry, word, data, frame_word(number,
                                                                                            word));
          end
        end
      end
      expect_value("entries held after fill", 32'(held), 32'd25);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (20000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
