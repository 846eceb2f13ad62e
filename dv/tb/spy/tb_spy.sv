module tb_spy;

  `include "amu_defs.vh"

  localparam int ADDR_W = $clog2(SPY_FRAME_DEPTH);
  localparam logic [EVT_NUM_W-1:0] FIRST_EVENT = 32'd100;
  localparam logic [EVT_NUM_W-1:0] OLD_EVENT = 32'd50;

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
      .read_i       (1'b0),
      .addr_i       ('0),
      .rdata_o      (),
      .readable_o   (readable),
      .entry_valid_o(entry_valid),
      .status_o     (status),
      .event_o      (event_num)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One frame on the links, with a freeze request in the cycle of its CRC
  // word when freeze_at_crc is set
  task automatic send_frame(input logic [EVT_NUM_W-1:0] number, input bit freeze_at_crc);
    for (int word = 0; word < OFM_FRAME_WORDS; word++) begin
      ofm_valid <= 1'b1;
      ofm_sof <= word == 0;
      ofm_data <= word == 0 ? SPY_FRAME_W'(number) : SPY_FRAME_W'(word);
      freeze <= freeze_at_crc && word == OFM_FRAME_WORDS - 1;
      freeze_num <= OLD_EVENT;
      @(posedge clk);
    end
    ofm_valid <= 1'b0;
    ofm_sof <= 1'b0;
    ofm_data <= '0;
    freeze <= 1'b0;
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

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (2000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
