module tb_spy;

  `include "amu_defs.vh"

  localparam int ADDR_W = $clog2(SPY_FRAME_DEPTH);
  localparam int ROW_ADDR_W = $clog2(SPY_IN_DEPTH);
  localparam logic [EVT_NUM_W-1:0] FIRST_EVENT = 32'd100;
  localparam logic [EVT_NUM_W-1:0] OLD_EVENT = 32'd50;
  localparam int FILL_FRAMES = 24;  // enough to fill entries past 16
  localparam int NO_FREEZE = -1;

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
  logic evt_valid = 1'b0;
  logic [EVT_NUM_W-1:0] evt_num = '0;
  logic row_valid = 1'b0;
  logic [SPY_IN_W-1:0] row_data = '0;
  logic err_valid = 1'b0;
  logic in_freeze = 1'b0;
  logic [EVT_NUM_W-1:0] in_freeze_num = '0;
  logic in_rearm = 1'b0;
  logic in_readable;
  logic [SPY_ENTRIES-1:0] in_entry_valid;
  logic [CFGBUS_DATA_W-1:0] in_status;
  logic [EVT_NUM_W-1:0] in_event_num;
  logic row_read = 1'b0;
  logic [ROW_ADDR_W-1:0] row_addr = '0;
  logic [SPY_IN_W-1:0] row_rdata;
  logic [SPY_REC_W-1:0] rec_rdata;
  int errors = 0;

  amu_dbg_spy_in u_in (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .evt_valid_i    (evt_valid),
      .evt_num_i      (evt_num),
      .evt_bcid_i     ('0),
      .evt_masked_i   ('0),
      .evt_predicted_i(1'b0),
      .evt_restart_i  (1'b0),
      .evt_bank_i     (1'b0),
      .evt_cfgid_i    ('0),
      .row_valid_i    (row_valid),
      .raw_data_i     (row_data[ROW_RAW_W-1:0]),
      .raw_ctrl_i     (row_data[SPY_IN_W-1:ROW_RAW_W]),
      .err_valid_i    (err_valid),
      .err_links_i    ('0),
      .err_cut_i      (1'b0),
      .freeze_i       (in_freeze),
      .freeze_lane_i  (1'b0),
      .freeze_next_i  (1'b0),
      .freeze_num_i   (in_freeze_num),
      .rearm_i        (in_rearm),
      .row_read_i     (row_read),
      .row_addr_i     (row_addr),
      .row_rdata_o    (row_rdata),
      .rec_read_i     (1'b0),
      .rec_entry_i    ('0),
      .rec_rdata_o    (rec_rdata),
      .readable_o     (in_readable),
      .entry_valid_o  (in_entry_valid),
      .status_o       (in_status),
      .event_o        (in_event_num)
  );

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

  // Row r of event n, control flags in the top bits as the spy stores them
  function automatic logic [SPY_IN_W-1:0] row_word(logic [EVT_NUM_W-1:0] number, int row);
    logic [SPY_IN_W+31:0] data;
    for (int lane = 0; lane <= SPY_IN_W / 32; lane++)
    data[lane*32+:32] = {number[15:0], 8'(lane), 8'(row)};
    return data[SPY_IN_W-1:0];
  endfunction

  // One frame on the links, with a freeze request in the cycle of word
  // freeze_word (NO_FREEZE for none)
  task automatic send_frame(input logic [EVT_NUM_W-1:0] number, input int freeze_word,
                            input logic [EVT_NUM_W-1:0] named = OLD_EVENT);
    for (int word = 0; word < FRAME_WORDS; word++) begin
      ofm_valid <= 1'b1;
      ofm_sof <= word == 0;
      ofm_data <= frame_word(number, word);
      freeze <= word == freeze_word;
      freeze_num <= named;
      @(posedge clk);
    end
    ofm_valid <= 1'b0;
    ofm_sof <= 1'b0;
    ofm_data <= '0;
    freeze <= 1'b0;
  endtask

  // One input spy event: the tagged record, every row, then the error
  // record, with a freeze request in the cycle of row freeze_row
  task automatic send_event(input logic [EVT_NUM_W-1:0] number, input int freeze_row,
                            input logic [EVT_NUM_W-1:0] named = OLD_EVENT,
                            input bit back_to_back = 1'b0);
    evt_valid <= 1'b1;
    evt_num   <= number;
    @(posedge clk);
    evt_valid <= 1'b0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      row_valid <= 1'b1;
      row_data <= row_word(number, row);
      in_freeze <= row == freeze_row;
      in_freeze_num <= named;
      @(posedge clk);
    end
    row_valid <= 1'b0;
    row_data  <= '0;
    in_freeze <= 1'b0;
    err_valid <= 1'b1;
    @(posedge clk);
    err_valid <= 1'b0;
    if (!back_to_back) @(posedge clk);
  endtask

  // A read decided in the first cycle after a freeze request is taken, while
  // the write of that request's cycle is still staged. The RAM output holds
  // the word until the next read.
  task automatic frame_read_after_freeze(input int entry, input int word,
                                         output logic [SPY_FRAME_W-1:0] data);
    @(posedge clk iff freeze);
    read <= 1'b1;
    read_addr <= ADDR_W'(entry * STRIDE + word);
    @(posedge clk);
    read <= 1'b0;
    repeat (3) @(posedge clk);
    #1;
    data = rdata;
  endtask

  task automatic row_read_after_freeze(input int entry, input int row,
                                       output logic [SPY_IN_W-1:0] data);
    @(posedge clk iff in_freeze);
    row_read <= 1'b1;
    row_addr <= ROW_ADDR_W'(entry * NUM_ROWS + row);
    @(posedge clk);
    row_read <= 1'b0;
    repeat (3) @(posedge clk);
    #1;
    data = row_rdata;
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

  task automatic read_row(input int entry, input int row, output logic [SPY_IN_W-1:0] data);
    @(negedge clk);
    row_read = 1'b1;
    row_addr = ROW_ADDR_W'(entry * NUM_ROWS + row);
    @(negedge clk);
    row_read = 1'b0;
    repeat (3) @(negedge clk);
    data = row_rdata;
  endtask

  task automatic expect_value(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, expected);
    end
  endtask

  task automatic expect_data(input string what, input logic [SPY_IN_W-1:0] actual,
                             input logic [SPY_IN_W-1:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, expected);
    end
  endtask

  task automatic expect_status(input string what, input logic [CFGBUS_DATA_W-1:0] actual_status,
                               input int entry, input int held);
    expect_value({what, " state"}, 32'(actual_status[1:0]), 32'(SPY_FROZEN));
    expect_value({what, " entry field"}, 32'(actual_status[SPY_STATUS_ENTRY_LSB+:SPY_ENTRY_W]),
                 32'(entry));
    expect_value({what, " entries held"}, 32'(actual_status[SPY_STATUS_HELD_LSB+:SPY_ENTRY_W+1]),
                 32'(held));
  endtask

  task automatic freeze_at_close();
    // FREEZE IN THE CYCLE A FRAME CLOSES
    // The request names an older event, so the spy stops at once on the
    // latest complete frame. The frame closing in that cycle is abandoned.
    send_frame(FIRST_EVENT, NO_FREEZE);
    repeat (4) @(posedge clk);
    send_frame(FIRST_EVENT + 1, FRAME_WORDS - 1);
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
    send_frame(FIRST_EVENT + 2, NO_FREEZE);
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
      send_frame(FIRST_EVENT + 3 + frame, (frame == FILL_FRAMES - 1) ? FRAME_WORDS - 1 : NO_FREEZE);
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
  endtask

  // READ MEETS A STAGED WRITE
  // Each spy is frozen by a request that names an older event, in a cycle
  // that decides a RAM write, and a read is decided in the next cycle. The
  // read must take the port and return the latest complete event, while the
  // staged write of the abandoned entry is dropped. The first freeze of each
  // spy comes after the ring has wrapped, so the abandoned entry held an
  // event until it was opened again.
  task automatic read_meets_stage();
    logic [SPY_IN_W-1:0] row;
    logic [SPY_FRAME_W-1:0] word;
    logic [SPY_FRAME_W-1:0] expected;

    // Input spy at row 0 of the event that reopens entry 0
    for (int event_index = 0; event_index < SPY_ENTRIES; event_index++) begin
      send_event(FIRST_EVENT + event_index, NO_FREEZE);
    end
    fork
      send_event(FIRST_EVENT + SPY_ENTRIES, 0);
      row_read_after_freeze(SPY_ENTRIES - 1, 0, row);
    join
    expect_data("input spy first meet", row, row_word(FIRST_EVENT + SPY_ENTRIES - 1, 0));
    expect_status("input spy first meet", in_status, SPY_ENTRIES - 1, SPY_ENTRIES - 1);
    expect_value("input spy first meet abandoned entry", 32'(in_entry_valid[0]), 32'd0);
    expect_value("input spy first meet event", in_event_num, FIRST_EVENT + SPY_ENTRIES - 1);

    // Input spy at the last row, after a re-arm
    @(negedge clk);
    in_rearm = 1'b1;
    @(negedge clk);
    in_rearm = 1'b0;
    @(posedge clk);
    send_event(FIRST_EVENT + 40, NO_FREEZE);
    send_event(FIRST_EVENT + 41, NO_FREEZE);
    fork
      send_event(FIRST_EVENT + 42, NUM_ROWS - 1);
      row_read_after_freeze(2, NUM_ROWS - 1, row);
    join
    expect_data("input spy second meet", row, row_word(FIRST_EVENT + 41, NUM_ROWS - 1));
    expect_status("input spy second meet", in_status, 2, SPY_ENTRIES - 2);
    expect_value("input spy second meet abandoned entry", 32'(in_entry_valid[3]), 32'd0);

    // Frame spy at word 0 of the frame that reopens entry 0
    for (int frame = 0; frame < SPY_ENTRIES; frame++) begin
      send_frame(FIRST_EVENT + frame, NO_FREEZE);
      @(posedge clk);
    end
    fork
      send_frame(FIRST_EVENT + SPY_ENTRIES, 0);
      frame_read_after_freeze(SPY_ENTRIES - 1, 0, word);
    join
    expected = frame_word(FIRST_EVENT + SPY_ENTRIES - 1, 0);
    expect_data("frame spy first meet", SPY_IN_W'(word), SPY_IN_W'(expected));
    expect_status("frame spy first meet", status, SPY_ENTRIES - 1, SPY_ENTRIES - 1);
    expect_value("frame spy first meet abandoned entry", 32'(entry_valid[0]), 32'd0);
    expect_value("frame spy first meet event", event_num, FIRST_EVENT + SPY_ENTRIES - 1);

    // Frame spy in the middle of a frame, after a re-arm
    @(negedge clk);
    rearm = 1'b1;
    @(negedge clk);
    rearm = 1'b0;
    @(posedge clk);
    send_frame(FIRST_EVENT + 40, NO_FREEZE);
    @(posedge clk);
    send_frame(FIRST_EVENT + 41, NO_FREEZE);
    @(posedge clk);
    fork
      send_frame(FIRST_EVENT + 42, 3);
      frame_read_after_freeze(2, 3, word);
    join
    expected = frame_word(FIRST_EVENT + 41, 3);
    expect_data("frame spy second meet", SPY_IN_W'(word), SPY_IN_W'(expected));
    expect_status("frame spy second meet", status, 2, SPY_ENTRIES - 2);
    expect_value("frame spy second meet abandoned entry", 32'(entry_valid[3]), 32'd0);

    // Each read above met a staged write exactly once in its spy
    expect_value("input spy meetings", u_in.u_amu_dbg_spy_chk.stage_meet_count, 32'd2);
    expect_value("frame spy meetings", u_dut.u_amu_dbg_spy_chk.stage_meet_count, 32'd2);
  endtask

  // OLDER EVENT AFTER AN ABANDONED ENTRY
  // Events 100 and 101 complete in entries 0 and 1. A request naming 101
  // while 102 is open stops the spy at once on entry 1 and abandons entry 2.
  // The re-arm comes in the cycle 103 opens, so 103 is not recorded and 104
  // opens in entry 3. A request naming 103 while 104 is open names an older
  // event, so the spy must stop at once on the latest complete event, 101 in
  // entry 1, with 100 one entry below it.
  task automatic older_after_abandon();
    logic [SPY_IN_W-1:0] row;
    logic [SPY_FRAME_W-1:0] word;
    logic [SPY_FRAME_W-1:0] expected;

    // Input spy
    send_event(FIRST_EVENT, NO_FREEZE);
    send_event(FIRST_EVENT + 1, NO_FREEZE);
    send_event(FIRST_EVENT + 2, 1, FIRST_EVENT + 1);
    #1;
    expect_status("input spy first stop", in_status, 1, 2);
    expect_value("input spy first stop event", in_event_num, FIRST_EVENT + 1);
    fork
      send_event(FIRST_EVENT + 3, NO_FREEZE);
      begin
        in_rearm <= 1'b1;
        @(posedge clk);
        in_rearm <= 1'b0;
      end
    join
    send_event(FIRST_EVENT + 4, 1, FIRST_EVENT + 3);
    #1;
    expect_status("input spy older stop", in_status, 1, 2);
    expect_value("input spy older stop event", in_event_num, FIRST_EVENT + 1);
    expect_value("input spy older stop valid entries", in_entry_valid, 32'h3);
    expect_value("input spy older stop readable", 32'(in_readable), 32'd1);
    read_row(1, 0, row);
    expect_data("input spy entry 1 row 0", row, row_word(FIRST_EVENT + 1, 0));
    read_row(0, NUM_ROWS - 1, row);
    expect_data("input spy entry 0 last row", row, row_word(FIRST_EVENT, NUM_ROWS - 1));

    // Frame spy
    send_frame(FIRST_EVENT, NO_FREEZE);
    @(posedge clk);
    send_frame(FIRST_EVENT + 1, NO_FREEZE);
    @(posedge clk);
    send_frame(FIRST_EVENT + 2, 2, FIRST_EVENT + 1);
    repeat (4) @(posedge clk);
    #1;
    expect_status("frame spy first stop", status, 1, 2);
    expect_value("frame spy first stop event", event_num, FIRST_EVENT + 1);
    fork
      send_frame(FIRST_EVENT + 3, NO_FREEZE);
      begin
        rearm <= 1'b1;
        @(posedge clk);
        rearm <= 1'b0;
      end
    join
    @(posedge clk);
    send_frame(FIRST_EVENT + 4, 2, FIRST_EVENT + 3);
    repeat (4) @(posedge clk);
    #1;
    expect_status("frame spy older stop", status, 1, 2);
    expect_value("frame spy older stop event", event_num, FIRST_EVENT + 1);
    expect_value("frame spy older stop valid entries", entry_valid, 32'h3);
    expect_value("frame spy older stop readable", 32'(readable), 32'd1);
    read_word(1, 0, word);
    expected = frame_word(FIRST_EVENT + 1, 0);
    expect_data("frame spy entry 1 word 0", SPY_IN_W'(word), SPY_IN_W'(expected));
    read_word(0, FRAME_WORDS - 1, word);
    expected = frame_word(FIRST_EVENT, FRAME_WORDS - 1);
    expect_data("frame spy entry 0 last word", SPY_IN_W'(word), SPY_IN_W'(expected));
  endtask

  // PREVIOUS EVENT BACK TO BACK
  // Event 50 opens in the cycle after event 100 closes, as after a restart
  // of the count. A request naming 100 while 50 is open names the event
  // before the latest recorded one, which has closed, so the spy must stop
  // at once on 100 in entry 0 although 100 is later in serial order.
  task automatic previous_back_to_back();
    send_event(FIRST_EVENT, NO_FREEZE, OLD_EVENT, 1'b1);
    send_event(OLD_EVENT, 1, FIRST_EVENT);
    #1;
    expect_status("input spy", in_status, 0, 1);
    expect_value("input spy event", in_event_num, FIRST_EVENT);

    send_frame(FIRST_EVENT, NO_FREEZE);
    send_frame(OLD_EVENT, 2, FIRST_EVENT);
    repeat (4) @(posedge clk);
    #1;
    expect_status("frame spy", status, 0, 1);
    expect_value("frame spy event", event_num, FIRST_EVENT);
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("read_meets_stage")) begin
      read_meets_stage();
    end else if ($test$plusargs("older_after_abandon")) begin
      older_after_abandon();
    end else if ($test$plusargs("previous_back_to_back")) begin
      previous_back_to_back();
    end else begin
      freeze_at_close();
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
