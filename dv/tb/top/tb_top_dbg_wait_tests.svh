  // BRIDGE ACCESSES THAT WAIT FOR THE HOST

  function automatic jtag_bits_t access_value(bit [DBG_OP_W-1:0] op, bit [15:0] address,
                                              bit [31:0] data);
    jtag_bits_t value = '0;
    value[DBG_OP_LSB+:DBG_OP_W] = op;
    value[DBG_ADDR_LSB+:DBG_ADDR_W] = address;
    value[DBG_DATA_LSB+:DBG_DATA_W] = data;
    return value;
  endfunction

  task automatic expect_captured(string what, jtag_bits_t captured, bit [DBG_STATUS_W-1:0] status,
                                 bit [15:0] address, bit [31:0] data);
    expect_value($sformatf("%s, captured status", what), captured[DBG_STATUS_LSB+:DBG_STATUS_W],
                 status);
    expect_value($sformatf("%s, captured address", what), captured[DBG_ADDR_LSB+:DBG_ADDR_W],
                 address);
    expect_value($sformatf("%s, captured data", what), captured[DBG_DATA_LSB+:DBG_DATA_W], data);
    expect_value($sformatf("%s, captured operation", what), captured[DBG_OP_LSB+:DBG_OP_W], 0);
  endtask

  // DBG_ACCESS shift from Select-DR, ending in Exit1-DR
  task automatic access_shift(jtag_bits_t value, output jtag_bits_t captured);
    bit tdo;
    captured = '0;
    debugger.move(1'b0);
    debugger.move(1'b0);
    for (int i = 0; i < DBG_ACCESS_W; i++) begin
      debugger.clock(i == DBG_ACCESS_W - 1, value[i], tdo);
      captured[i] = tdo;
    end
  endtask

  // Waits until the W beat of the host write in progress has been taken
  task automatic wait_host_w_taken();
    @(posedge clk);
    while (axil_wvalid === 1'b1) @(posedge clk);
  endtask

  function automatic bit [15:0] shadow_word(int row, int segment);
    return reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", row, segment);
  endfunction

  // The bridge write that is expected to land, applied to the model once it
  // has ended and checked against the model's response
  task automatic expect_bridge_write(string what, bit [15:0] address, bit [31:0] value);
    bit [DBG_STATUS_W-1:0] status;
    bit [31:0] data;
    bit [1:0] resp;
    jtag_wait(address, status, data);
    resp = model.host_write(cycle, address, value, 4'hF);
    expect_value($sformatf("%s, status", what), status, jtag_expected_status(resp));
    expect_value($sformatf("%s, captured data of a write", what), data, 0);
  endtask

  // BANK_CRC after a bridge write that may have been performed once or not
  // at all, which the model then follows
  task automatic follow_bank_crc(bit [31:0] old_value, bit [31:0] value, ref int performed);
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    jtag_read(reg_address("BANK_CRC"), data, status, 0);
    expect_value("BANK_CRC read status", status, DBG_ST_DONE);
    if (data == value) performed++;
    else if (data != old_value)
      fail($sformatf("BANK_CRC 0x%08h, expected 0x%08h or 0x%08h", data, old_value, value));
    model.bank_crc = data;
  endtask

  // Passes of every kind while a bridge write waits behind the host: the
  // access passes capture BUSY with the waiting write's address and data 0,
  // and their updates, with or without an operation, change nothing
  task automatic passes_while_busy(bit [15:0] waiting, bit [15:0] other, int passes);
    jtag_bits_t captured;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] address;
    bit [31:0] data;
    for (int p = 0; p < passes; p++) begin
      // The last pass is a DBG_ACCESS pass, so the register last shifted
      // holds another access than the waiting one.
      int kind = (p == passes - 1) ? $urandom_range(1) : $urandom_range(4);
      case (kind)
        0: begin
          jtag_pass($urandom_range(1) ? 2'd0 : 2'd3, other, $urandom, status, address, data);
          expect_value("empty pass while busy, status", status, DBG_ST_BUSY);
          expect_value("empty pass while busy, address", address, waiting);
          expect_value("empty pass while busy, data", data, 0);
        end
        1: begin
          jtag_pass($urandom_range(1) ? DBG_OP_WRITE : DBG_OP_READ, other, $urandom, status,
                    address, data);
          expect_value("dropped pass while busy, status", status, DBG_ST_BUSY);
          expect_value("dropped pass while busy, address", address, waiting);
          expect_value("dropped pass while busy, data", data, 0);
        end
        2: begin
          jtag_select(DBG_IR_STATUS);
          debugger.scan_dr(jtag_bits_t'($urandom), DBG_STATUS_W, captured);
          expect_value("DBG_STATUS while busy", captured[DBG_STATUS_W-1:0], DBG_ST_BUSY);
        end
        3: begin
          jtag_select(DBG_IR_IDCODE);
          expect_idcode("while busy");
        end
        default: expect_bypass(DBG_IR_BYPASS);
      endcase
    end
  endtask

  // TCK reset while a bridge write waits behind a host write whose AW is
  // held back. The next bridge write waits for the old one, and passes of
  // every instruction go by meanwhile. Only the waiting write lands.
  task automatic test_jtag_busy_passes();
    jtag_bits_t captured;
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] address;
    int performed = 0;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    jtag_after_reset();
    for (int round = 0; round < 8; round++) begin
      bit [31:0] crc_value = {16'hC4C0, 16'(round)};
      bit [31:0] old_crc = model.bank_crc;
      bit [31:0] host_value = $urandom;
      bit [31:0] bridge_value = $urandom;
      bit [15:0] host_word = shadow_word($urandom_range(NUM_ROWS - 1), 0);
      bit [15:0] bridge_word = shadow_word($urandom_range(NUM_ROWS - 1), 1);
      bit [15:0] other_word = shadow_word($urandom_range(NUM_ROWS - 1), 2);
      wait_shadow_writable();
      host_aw_hold = 1;
      fork
        axil_write(host_word, host_value, resp, 4'hF, 0, 0);
        begin
          wait_host_w_taken();
          jtag_issue(1, reg_address("BANK_CRC"), crc_value);
          repeat (20) @(posedge clk);
          jtag_trst_and_idle();

          jtag_select(DBG_IR_STATUS);
          debugger.scan_dr('0, DBG_STATUS_W, captured);
          expect_value("DBG_STATUS after TRST", captured[DBG_STATUS_W-1:0], DBG_ST_DONE);
          jtag_pass(DBG_OP_WRITE, bridge_word, bridge_value, status, address, data);
          expect_value("first pass after TRST, status", status, DBG_ST_DONE);
          expect_value("first pass after TRST, address", address, 0);
          expect_value("first pass after TRST, data", data, 0);
          passes_while_busy(bridge_word, other_word, $urandom_range(1, 5));
          host_aw_hold = 0;
        end
      join
      expect_value("held host write response", resp, RESP_OKAY);
      expect_bridge_write("bridge write after TRST", bridge_word, bridge_value);
      follow_bank_crc(old_crc, crc_value, performed);

      read_reg("BANK_CRC", data);
      axil_read(bridge_word, data, resp);
      axil_read(other_word, data, resp);
      axil_read(host_word, data, resp);
      jtag_read(bridge_word, data, status);
      jtag_read(other_word, data, status);
    end
    $display("writes cut by TRST behind the host and performed: %0d of 8", performed);
    read_registers();
    dbg_finish(10);
  endtask

  // A core reset short enough that the TCK domain sees it only after it has
  // raised the next bridge write. The TCK domain ends that write FAILED, and
  // the core side, which waits for the TCK domain to see the reset, never
  // performs it. A second write, held behind a host write with its AW held
  // back, gets its own outcome.
  task automatic test_jtag_late_core_reset();
    jtag_bits_t captured;
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] address;
    bit [15:0] crc_address = reg_address("BANK_CRC");
    int performed = 0;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    jtag_after_reset();
    for (int round = 0; round < 6; round++) begin
      bit [31:0] crc_value = {16'hC5C0, 16'(round)};
      bit [31:0] host_value = $urandom;
      bit [31:0] bridge_value = $urandom;
      bit [15:0] host_word = shadow_word($urandom_range(NUM_ROWS - 1), 3);
      bit [15:0] bridge_word = shadow_word($urandom_range(NUM_ROWS - 1), 4);
      wait_slots(2);
      jtag_select(DBG_IR_ACCESS);
      debugger.move(1'b1);
      access_shift(access_value(DBG_OP_WRITE, crc_address, crc_value), captured);
      if (captured[DBG_STATUS_LSB+:DBG_STATUS_W] == DBG_ST_BUSY)
        fail("bridge busy before the reset");

      // the core reset spans the rising edge of TCK into Update-DR and no other
      @(posedge clk);
      accept_per_mille = 0;
      rst_n <= 0;
      @(posedge clk);
      debugger.move(1'b1);
      @(posedge clk);
      rst_n <= 1;
      reset_release = cycle + 1;
      @(posedge clk);

      host_aw_hold = 1;
      fork
        axil_write(host_word, host_value, resp, 4'hF, 0, 0);
        begin
          repeat (12) @(posedge clk);
          // Update-DR, with TCK stopped from the reset to here
          debugger.move(1'b1);
          repeat (30) @(posedge clk);
          access_shift(access_value(DBG_OP_WRITE, bridge_word, bridge_value), captured);
          expect_captured("pass after the late reset", captured, DBG_ST_FAILED, crc_address, 0);
          debugger.move(1'b1);
          debugger.move(1'b0);
          jtag_accesses++;
          repeat (40) @(posedge clk);
          jtag_pass('0, '0, '0, status, address, data);
          expect_value("second write while the host holds the channel", status, DBG_ST_BUSY);
          host_aw_hold = 0;
        end
      join
      expect_value("held host write response", resp, RESP_OKAY);
      expect_bridge_write("second write after the late reset", bridge_word, bridge_value);
      follow_bank_crc(0, crc_value, performed);
      if (performed != 0) fail("bridge write ended FAILED by the core reset was performed");

      read_reg("BANK_CRC", data);
      axil_read(bridge_word, data, resp);
      axil_read(host_word, data, resp);
      jtag_read(bridge_word, data, status);
      fill_shadow(identity_bank(15'h0C00 + 15'(round), 1, 0), 0);
      commit(tx_base + 32'(tx_slot) + 2);
      wait_armed();
      start_orbit();
    end
    wait_slots(22);
    read_registers();
    dbg_finish(18);
  endtask

  // Host writes with W and AW 16 to 100 cycles apart, in either order,
  // while a bridge write to another word asks for the channel in between
  task automatic test_jtag_host_w_apart();
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    int w_first = 0;
    watchdog_cycles = 1000000;
    bring_up(random_bank());
    jtag_after_reset();
    wait_shadow_writable();
    jtag_select(DBG_IR_ACCESS);
    for (int round = 0; round < 24; round++) begin
      bit [31:0] host_value = $urandom;
      bit [31:0] bridge_value = $urandom;
      bit [15:0] host_word = shadow_word($urandom_range(NUM_ROWS - 1), 5);
      bit [15:0] bridge_word = shadow_word($urandom_range(NUM_ROWS - 1), 6);
      // the bridge write reaches the arbiter a few cycles after the
      // Update-DR edge, which ends the 57th TCK period of its scan
      int update_cycles = int'(56.5 * 2.0 * debugger.half_ns / 4.0);
      int early = update_cycles - $urandom_range(4, 40);
      int late = update_cycles + $urandom_range(12, 60);
      bit w_leads = (round % 4 != 3);
      if (w_leads) w_first++;
      fork
        if (w_leads) axil_write(host_word, host_value, resp, 4'hF, late, early);
        else axil_write(host_word, host_value, resp, 4'hF, early, late);
        begin
          jtag_write(bridge_word, bridge_value, status);
          expect_value("bridge write status", status, DBG_ST_DONE);
        end
      join
      expect_value("host write response", resp, RESP_OKAY);
      axil_read(host_word, data, resp);
      axil_read(bridge_word, data, resp);
      jtag_read(host_word, data, status);
      jtag_read(bridge_word, data, status);
    end
    $display("host writes with W first: %0d of 24", w_first);
    read_registers();
    dbg_finish(10);
  endtask

  function automatic bit dbg_wait_test(string name);
    case (name)
      "jtag_busy_passes", "jtag_late_core_reset", "jtag_host_w_apart": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_dbg_wait_test(string name);
    case (name)
      "jtag_busy_passes": test_jtag_busy_passes();
      "jtag_late_core_reset": test_jtag_late_core_reset();
      "jtag_host_w_apart": test_jtag_host_w_apart();
      default: ;
    endcase
  endtask
