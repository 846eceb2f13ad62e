  localparam integer SLOT = 40;           // cycles between the rounds of a test

  task automatic wait_slots(int slots);
    repeat (slots * SLOT) @(posedge clk);
  endtask

  function automatic bit [15:0] shadow_word(int row, int segment);
    return reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", row, segment);
  endfunction

  // Waits until the W beat of the host write in progress has been taken
  task automatic wait_host_w_taken();
    @(posedge clk);
    while (axil_wvalid === 1'b1) @(posedge clk);
  endtask

  // The bridge write that is expected to land, checked once it has ended
  task automatic expect_bridge_write(string what, bit [15:0] address, bit [31:0] value);
    bit [DBG_STATUS_W-1:0] status;
    bit [31:0] data;
    jtag_wait(address, status, data);
    expect_value($sformatf("%s, status", what), status,
                 jtag_expected_status(window_write_resp(address)));
    expect_value($sformatf("%s, captured data of a write", what), data, 0);
    expect_performed(what, address, value);
  endtask

  // BANK_CRC after a bridge write that may have been performed once or not at all
  task automatic follow_bank_crc(bit [31:0] old_value, bit [31:0] value, ref int performed);
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    jtag_read(reg_address("BANK_CRC"), data, status, 0);
    expect_value("BANK_CRC read status", status, DBG_ST_DONE);
    if (data == value) performed++;
    else if (data != old_value)
      fail($sformatf("BANK_CRC 0x%08h, expected 0x%08h or 0x%08h", data, old_value, value));
  endtask

  // TAP
  task automatic test_jtag_tap();
    jtag_bits_t captured;
    bit [DBG_IR_W-1:0] instruction;
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    bit [DBG_ACCESS_W-1:0] shifted;
    bit [15:0] cut_address;
    reset_dut();
    jtag_after_reset();
    debugger.stop_per_mille = 300;
    debugger.mid_stop_per_mille = 10;
    expect_idcode("after reset");

    expect_bypass(DBG_IR_BYPASS);
    for (int i = 0; i < 6; i++) begin
      do instruction = $urandom; while (instruction inside {DBG_IR_IDCODE, DBG_IR_ACCESS,
                                                             DBG_IR_STATUS});
      expect_bypass(instruction);
    end

    // Update-DR of IDCODE changes nothing
    jtag_select(DBG_IR_IDCODE);
    debugger.scan_dr({$urandom, $urandom}, 32, captured);
    expect_idcode("after an update");

    jtag_select(DBG_IR_STATUS);
    debugger.scan_dr('1, DBG_STATUS_W, captured);
    expect_value("status after reset", captured[DBG_STATUS_W-1:0], DBG_ST_DONE);

    // TMS reset and TRST both bring back IDCODE, at any TCK rate
    for (int i = 0; i < 8; i++) begin
      debugger.set_mhz(real'($urandom_range(2, 50)));
      jtag_select(DBG_IR_BYPASS);
      if (i % 2 == 0) begin
        tms_reset_idcode();
      end else begin
        jtag_trst_and_idle();
        expect_idcode("after TRST");
      end
    end

    // TRST in the middle of a shift
    jtag_select(DBG_IR_BYPASS);
    add_scan(1'b0, '1, 100);
    run_steps_until($realtime + real'($urandom_range(200, 1500)));
    jtag_trst_and_idle();
    expect_idcode("after TRST in a shift");

    // A TMS reset four shifts into a DBG_ACCESS pass updates it with the
    // captured fields moved down four bits. Address bit 4 of the BUILD read
    // lands in the operation field as a read, and BUILD bits 3:0 in address
    // bits 15:12.
    jtag_read_reg("BUILD", data);
    shifted = {2'b00, data, 16'h0004, 2'b00} >> 4;
    expect_value("operation of the cut pass", shifted[DBG_OP_LSB+:DBG_OP_W], DBG_OP_READ);
    cut_address = shifted[DBG_ADDR_LSB+:DBG_ADDR_W];
    open_read(BRIDGE, cut_address);
    debugger.shift_then_reset('0, 4);
    jtag_instruction = DBG_IR_IDCODE;
    expect_idcode("after a TMS reset in a shift");
    jtag_wait(cut_address, status, data);
    read_open[BRIDGE] = 0;
    expect_value("status of the cut pass", status, jtag_expected_status(read_resp[BRIDGE]));
    finish_test();
  endtask

  // Every arc of the TAP through Pause and Exit2, and the zero-length passes
  task automatic test_jtag_pause();
    jtag_bits_t captured;
    jtag_bits_t pattern;
    reset_dut();
    jtag_after_reset();

    for (int pause_at = 0; pause_at < 32; pause_at += 7) begin
      jtag_paused_scan(1'b0, jtag_bits_t'(32'hFFFF_FFFF), 32, pause_at, captured);
      expect_value($sformatf("IDCODE paused after bit %0d", pause_at), captured[31:0],
                   DBG_IDCODE);
    end

    // BYPASS chosen by a paused IR scan, then a paused DR scan through it
    jtag_paused_scan(1'b1, jtag_bits_t'(DBG_IR_BYPASS), DBG_IR_W, 1, captured);
    expect_value("IR capture of a paused scan", captured[DBG_IR_W-1:0], DBG_IR_CAPTURE);
    jtag_instruction = DBG_IR_BYPASS;
    pattern = {$urandom, $urandom};
    jtag_paused_scan(1'b0, pattern, 65, 30, captured);
    expect_value("BYPASS through a paused scan", captured[64:0], {pattern[63:0], 1'b0});

    // a zero-length DR pass leaves the instruction as it was
    jtag_paused_scan(1'b0, '0, 0, 0, captured);
    expect_bypass(DBG_IR_BYPASS);

    // a zero-length IR pass updates the IR with its capture value
    jtag_paused_scan(1'b1, '0, 0, 0, captured);
    jtag_instruction = DBG_IR_CAPTURE;
    jtag_select(DBG_IR_IDCODE);
    expect_idcode("after the zero-length passes");
    finish_test();
  endtask

  // CSR WINDOW
  task automatic test_jtag_csr();
    bit [31:0] data;
    bit [31:0] value;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] address;
    reset_dut();
    jtag_after_reset();
    debugger.stop_per_mille = 200;

    jtag_read_reg("ID", data);
    expect_value("ID over JTAG", data, amu_regs_offset("ID_VALUE", 0, 0));
    jtag_read_reg("BUILD", data);
    jtag_read_reg("STATUS", data);
    jtag_read_reg("LNK_WINDOW", data);
    jtag_read_reg("BANK_CRC", data);

    // a bridge write seen by the host, and a host write seen by the bridge
    jtag_write_reg("BANK_CRC", 32'hC0DE_0001);
    read_reg("BANK_CRC", data);
    expect_value("BANK_CRC over the host port", data, 32'hC0DE_0001);
    write_reg("BANK_CRC", 32'hC0DE_0002);
    jtag_read_reg("BANK_CRC", data);
    expect_value("BANK_CRC over JTAG", data, 32'hC0DE_0002);

    for (int i = 0; i < 12; i++) begin
      address = reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", $urandom_range(15),
                                                           $urandom_range(7));
      value = $urandom;
      jtag_write(address, value, status);
      jtag_read(address, data, status);
      expect_value("shadow word read back", data, value);
      jtag_read(address + 16'h4000, data, status);
    end

    // refused accesses end FAILED
    jtag_write(reg_address("ID"), 32'h1, status);
    expect_value("write to ID", status, DBG_ST_FAILED);
    jtag_write(16'h3FF0, 32'h1, status);
    expect_value("write outside the map", status, DBG_ST_FAILED);
    jtag_read(16'h3FF0, data, status);
    expect_value("read outside the map", status, DBG_ST_FAILED);
    jtag_write(reg_address("BANK_ACTIVE"), 32'h1, status);
    expect_value("write to the active view", status, DBG_ST_FAILED);
    jtag_read_reg("ID", data);

    // counters change while they are read
    for (int i = 0; i < COUNTER_COUNT; i++) begin
      jtag_read(16'h0040 + 16'(4 * i), data, status);
      expect_value("counter read status", status, DBG_ST_DONE);
    end
    finish_test();
  endtask

  // Fill, CRC and commit, every step over JTAG. The window model takes any
  // COMMIT and reports SWITCHED a fixed time later, because the commit rules
  // belong to the configuration bench.
  task automatic test_jtag_commit();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    bit [31:0] image[bit [15:0]];
    int tries;
    reset_dut();
    jtag_after_reset();
    debugger.stop_per_mille = 100;
    for (int c = 0; c < 2; c++) begin
      image.delete();
      for (int i = 0; i < 24; i++) image[shadow_word($urandom_range(15), $urandom_range(7))] = $urandom;
      do begin
        jtag_read_reg("STATUS", data);
      end while (!data[3] || data[5:4] != 0);
      foreach (image[address]) begin
        jtag_write(address, image[address], status);
        expect_value("shadow write over JTAG", status, DBG_ST_DONE);
      end
      jtag_write_reg("BANK_CRC", $urandom);
      jtag_read_reg("ID", data);
      jtag_write(reg_address("COMMIT"), 32'h1000 + 32'(c * 64), status);
      expect_value("COMMIT over JTAG", status, DBG_ST_DONE);
      tries = 0;
      do begin
        jtag_read_reg("COMMIT_STATUS", data);
        tries++;
      end while (data[2:0] != OUTCOME_SWITCHED && tries < 200);
      expect_value("commit outcome", data[2:0], OUTCOME_SWITCHED);
      foreach (image[address]) begin
        jtag_read(address, data, status);
        expect_value("shadow word after the commit", data, image[address]);
      end
    end
    finish_test();
  endtask

  // ARBITER
  // Host and debugger together: apart on different registers, then both
  // writing BANK_CRC at once, where either order is legal
  task automatic test_jtag_host_mix();
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] host_words[$];
    bit [15:0] jtag_words[$];
    int first_host = 0;
    int first_jtag = 0;
    reset_dut();
    jtag_after_reset();
    for (int r = 0; r < 4; r++)
      for (int s = 0; s < 4; s++) begin
        host_words.push_back(shadow_word(r, s));
        jtag_words.push_back(shadow_word(r, s + 4));
      end

    fork
      for (int i = 0; i < 60; i++) begin
        bit [1:0] host_resp;
        bit [31:0] host_data;
        bit [15:0] address = host_words[$urandom_range(host_words.size() - 1)];
        case ($urandom_range(3))
          0: axil_write(address, $urandom, host_resp);
          1: axil_read(address, host_data, host_resp);
          2: read_reg("ID", host_data);
          default: read_reg("BUILD", host_data);
        endcase
        repeat ($urandom_range(3)) @(posedge clk);
      end
      for (int i = 0; i < 16; i++) begin
        bit [31:0] jtag_data;
        bit [DBG_STATUS_W-1:0] jtag_status;
        bit [15:0] address = jtag_words[$urandom_range(jtag_words.size() - 1)];
        case ($urandom_range(2))
          0: jtag_write(address, $urandom, jtag_status);
          1: jtag_read(address, jtag_data, jtag_status);
          default:
          jtag_read(host_words[$urandom_range(host_words.size() - 1)], jtag_data, jtag_status);
        endcase
      end
    join
    foreach (jtag_words[i]) axil_read(jtag_words[i], data, resp);

    // The same register from both masters, the host write placed around the
    // Update-DR edge of the bridge write, which ends the 57th TCK period of its scan.
    jtag_select(DBG_IR_ACCESS);
    for (int i = 0; i < 24; i++) begin
      bit [31:0] host_value = {16'hA000, 16'(i)};
      bit [31:0] jtag_value = {16'hB000, 16'(i)};
      int update_cycles = int'(56.5 * 2.0 * debugger.half_ns / 4.0);
      fork
        begin
          repeat (update_cycles + $urandom_range(0, 24) - 8) @(posedge clk);
          write_reg("BANK_CRC", host_value);
        end
        begin
          jtag_write(reg_address("BANK_CRC"), jtag_value, status);
          expect_value("bridge write status", status, DBG_ST_DONE);
        end
      join
      jtag_read(reg_address("BANK_CRC"), data, status);
      if (data == host_value) first_jtag++;
      else if (data == jtag_value) first_host++;
      else fail($sformatf("BANK_CRC 0x%08h after writes of 0x%08h and 0x%08h", data, host_value,
                          jtag_value));
    end
    $display("same register: host last %0d times, bridge last %0d times", first_jtag, first_host);
    finish_test();
  endtask

  // Host writes with W and AW 16 to 100 cycles apart, in either order,
  // while a bridge write to another word asks for the channel in between
  task automatic test_jtag_host_w_apart();
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    int w_first = 0;
    reset_dut();
    jtag_after_reset();
    jtag_select(DBG_IR_ACCESS);
    for (int round = 0; round < 24; round++) begin
      bit [31:0] host_value = $urandom;
      bit [31:0] bridge_value = $urandom;
      bit [15:0] host_word = shadow_word($urandom_range(15), 5);
      bit [15:0] bridge_word = shadow_word($urandom_range(15), 6);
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
      expect_value("host word", data, host_value);
      axil_read(bridge_word, data, resp);
      expect_value("bridge word", data, bridge_value);
      jtag_read(host_word, data, status);
      jtag_read(bridge_word, data, status);
    end
    $display("host writes with W first: %0d of 24", w_first);
    finish_test();
  endtask

  // Passes of every kind while a bridge write waits behind the host. The
  // access passes capture BUSY with the waiting write's address and data 0,
  // and their updates, with or without an operation, change nothing.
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
    reset_dut();
    jtag_after_reset();
    for (int round = 0; round < 8; round++) begin
      bit [31:0] crc_value = {16'hC4C0, 16'(round)};
      bit [31:0] old_crc = window_word(reg_address("BANK_CRC"));
      bit [31:0] host_value = $urandom;
      bit [31:0] bridge_value = $urandom;
      bit [15:0] host_word = shadow_word($urandom_range(15), 0);
      bit [15:0] bridge_word = shadow_word($urandom_range(15), 1);
      bit [15:0] other_word = shadow_word($urandom_range(15), 2);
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
          issue_write(1, bridge_word, bridge_value);
          jtag_pass(DBG_OP_WRITE, bridge_word, bridge_value, status, address, data);
          expect_value("first pass after TRST, status", status, DBG_ST_DONE);
          expect_value("first pass after TRST, address", address, 0);
          expect_value("first pass after TRST, data", data, 0);
          jtag_accesses++;
          passes_while_busy(bridge_word, other_word, $urandom_range(1, 5));
          host_aw_hold = 0;
        end
      join
      expect_value("held host write response", resp, RESP_OKAY);
      expect_bridge_write("bridge write after TRST", bridge_word, bridge_value);
      follow_bank_crc(old_crc, crc_value, performed);

      read_reg("BANK_CRC", data);
      axil_read(bridge_word, data, resp);
      expect_value("bridge word", data, bridge_value);
      axil_read(other_word, data, resp);
      axil_read(host_word, data, resp);
      expect_value("host word", data, host_value);
      jtag_read(bridge_word, data, status);
      jtag_read(other_word, data, status);
    end
    $display("writes cut by TRST behind the host and performed: %0d of 8", performed);
    finish_test();
  endtask

  // DEBUG DISABLE
  task automatic test_jtag_disable();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    int disabled = 0;
    reset_dut();
    jtag_after_reset();

    dbg_disable <= 1;
    repeat (20) @(posedge clk);
    debugger.idle(4);
    jtag_write(reg_address("BANK_CRC"), 32'hD15A_0001, status, 0);
    expect_value("write while disabled", status, DBG_ST_DISABLED);
    jtag_read(reg_address("ID"), data, status, 0);
    expect_value("read while disabled", status, DBG_ST_DISABLED);
    expect_value("read data while disabled", data, 0);
    read_reg("BANK_CRC", data);
    expect_value("BANK_CRC after a disabled write", data, 0);
    jtag_select(DBG_IR_IDCODE);
    expect_idcode("while disabled");
    dbg_disable <= 0;
    repeat (20) @(posedge clk);
    debugger.idle(4);
    jtag_read_reg("ID", data);

    for (int round = 0; round < 12; round++) begin
      bit [31:0] value = {16'hD150, 16'(round)};
      bit [31:0] old_value = window_word(reg_address("BANK_CRC"));
      fork
        jtag_write(reg_address("BANK_CRC"), value, status, 0);
        begin
          #(real'($urandom_range(0, 3000)));
          dbg_disable <= 1;
        end
      join
      if (status == DBG_ST_DISABLED) disabled++;
      else if (status != DBG_ST_DONE) fail($sformatf("write with disable rising ended %0d", status));
      read_reg("BANK_CRC", data);
      expect_value("BANK_CRC after the write", data, (status == DBG_ST_DONE) ? value : old_value);
      dbg_disable <= 0;
      repeat (20) @(posedge clk);
      debugger.idle(4);
    end
    $display("writes refused by a rising disable: %0d of 12", disabled);
    jtag_read_reg("BANK_CRC", data);
    finish_test();
  endtask

  // CORE RESET
  // Core reset alone with a bridge access in flight, then accesses at once
  task automatic test_jtag_core_reset();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    reset_dut();
    jtag_after_reset();
    for (int round = 0; round < 6; round++) begin
      wait_slots(4);
      // the reset falls somewhere after the write was raised
      jtag_issue(1, reg_address("BANK_CRC"), {16'hDEAD, 16'(round)});
      fork
        begin
          jtag_wait(reg_address("BANK_CRC"), status, data);
          if (status != DBG_ST_DONE && status != DBG_ST_FAILED)
            fail($sformatf("bridge write across a core reset ended %0d", status));
        end
        begin
          repeat ($urandom_range(0, 600)) @(posedge clk);
          core_reset($urandom_range(1, 6));
        end
      join
      // a write performed after the reset would be unissued here
      read_reg("BANK_CRC", data);
      expect_value("BANK_CRC after the reset", data, 0);

      // accesses raised as the reset ends
      core_reset(3);
      fork
        begin
          jtag_write(reg_address("BANK_CRC"), {16'hF00D, 16'(round)}, status, 0);
          if (status != DBG_ST_DONE && status != DBG_ST_FAILED)
            fail($sformatf("bridge write at the reset release ended %0d", status));
        end
        begin
          read_reg("ID", data);
          expect_value("ID read at the reset release", data, amu_regs_offset("ID_VALUE", 0, 0));
        end
      join
      jtag_read_reg("ID", data);
      read_reg("BANK_CRC", data);
    end
    finish_test();
  endtask

  // Core reset just after the core side has answered a bridge read, while
  // the answer is still on its way to TCK. The reset falls one more cycle
  // after the answer in each round, so some rounds meet the TCK edge that
  // takes it.
  task automatic test_jtag_answer_reset();
    bit [31:0] data;
    bit [31:0] value;
    bit [DBG_STATUS_W-1:0] status;
    int own = 0;
    int failed = 0;
    reset_dut();
    jtag_after_reset();
    for (int round = 0; round < 16; round++) begin
      value = {16'hA5C3, 16'(round)} | 32'h1;
      wait_slots(2);
      write_reg("BANK_CRC", value);
      jtag_issue(0, reg_address("BANK_CRC"), 0);
      fork
        jtag_wait(reg_address("BANK_CRC"), status, data);
        begin
          @(posedge dut.core_ack);
          repeat (round) @(posedge clk);
          core_reset(1);
        end
      join
      if (status == DBG_ST_DONE) begin
        own++;
        expect_value("bridge read answered before the reset", data, value);
      end else if (status == DBG_ST_FAILED) begin
        failed++;
        expect_value("bridge read failed by the reset", data, 0);
      end else begin
        fail($sformatf("bridge read across a core reset ended %0d", status));
      end
      read_reg("BANK_CRC", data);
      expect_value("BANK_CRC after the reset", data, 0);
    end
    $display("read across a core reset: %0d own outcomes, %0d FAILED", own, failed);
    finish_test();
  endtask

  // A write raised, TCK stopped, core reset and released: the write is
  // never performed after the reset
  task automatic test_jtag_stopped_reset();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    reset_dut();
    jtag_after_reset();
    for (int round = 0; round < 8; round++) begin
      bit [31:0] value = {16'h5700, 16'(round)};
      wait_slots(2);
      jtag_issue(1, reg_address("BANK_CRC"), value);
      // TCK stays stopped from here to after the reset
      repeat ($urandom_range(0, 40)) @(posedge clk);
      core_reset($urandom_range(1, 8));
      read_reg("STATUS", data);
      repeat ($urandom_range(10, 300)) @(posedge clk);
      read_reg("BANK_CRC", data);
      expect_value("BANK_CRC with TCK stopped over the reset", data, 0);
      jtag_wait(reg_address("BANK_CRC"), status, data);
      if (status != DBG_ST_FAILED && status != DBG_ST_DONE)
        fail($sformatf("stopped write ended %0d", status));
      read_reg("BANK_CRC", data);
      expect_value("BANK_CRC once TCK runs again", data, 0);
      // the next access is taken
      jtag_write_reg("BANK_CRC", value ^ 32'hFFFF);
      read_reg("BANK_CRC", data);
      expect_value("BANK_CRC after the next write", data, value ^ 32'hFFFF);
    end
    finish_test();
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
    reset_dut();
    jtag_after_reset();
    for (int round = 0; round < 6; round++) begin
      bit [31:0] crc_value = {16'hC5C0, 16'(round)};
      bit [31:0] host_value = $urandom;
      bit [31:0] bridge_value = $urandom;
      bit [15:0] host_word = shadow_word($urandom_range(15), 3);
      bit [15:0] bridge_word = shadow_word($urandom_range(15), 4);
      wait_slots(2);
      jtag_select(DBG_IR_ACCESS);
      debugger.move(1'b1);
      issue_write(1, crc_address, crc_value);
      access_shift(access_value(DBG_OP_WRITE, crc_address, crc_value), captured);
      if (captured[DBG_STATUS_LSB+:DBG_STATUS_W] == DBG_ST_BUSY)
        fail("bridge busy before the reset");

      // the core reset spans the rising edge of TCK into Update-DR and no other
      @(posedge clk);
      rst_n <= 0;
      @(posedge clk);
      debugger.move(1'b1);
      @(posedge clk);
      rst_n <= 1;
      @(posedge clk);

      host_aw_hold = 1;
      fork
        axil_write(host_word, host_value, resp, 4'hF, 0, 0);
        begin
          repeat (12) @(posedge clk);
          // Update-DR, with TCK stopped from the reset to here
          debugger.move(1'b1);
          repeat (30) @(posedge clk);
          issue_write(1, bridge_word, bridge_value);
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
    end
    finish_test();
  endtask

  // TCK RESET
  // TCK reset alone in the middle of a bridge write, then a read whose IR scan
  // leaves Run-Test/Idle as soon as the TAP has entered it after the release
  task automatic test_jtag_tck_reset();
    bit [31:0] data;
    bit [31:0] old_value;
    bit [DBG_STATUS_W-1:0] status;
    int performed = 0;
    reset_dut();
    jtag_after_reset();
    for (int round = 0; round < 10; round++) begin
      bit [31:0] value = {16'h7C00, 16'(round)};
      old_value = window_word(reg_address("BANK_CRC"));
      jtag_write_cut(reg_address("BANK_CRC"), value, real'($urandom_range(100, 4000)));
      jtag_trst_then_select();
      // the first access after the TCK reset waits for the old one and has its own outcome
      jtag_read(reg_address("BANK_CRC"), data, status, 0);
      expect_value("read after TRST status", status, DBG_ST_DONE);
      if (data == value) performed++;
      else if (data != old_value)
        fail($sformatf("BANK_CRC 0x%08h after TRST, expected 0x%08h or 0x%08h", data, old_value,
                       value));
      if (data != value && find_issued(reg_address("BANK_CRC"), value) >= 0)
        expect_dropped("write cut by TRST", reg_address("BANK_CRC"), value);
      read_reg("BANK_CRC", data);
      tms_reset_idcode();
    end
    $display("writes cut by TRST and performed: %0d of 10", performed);
    finish_test();
  endtask

  // MEETINGS AT UPDATE-DR
  // A bridge write to BANK_CRC, with debug disable (+meet=disable) or a core
  // reset (+meet=reset) rising from one TCK period before its Update-DR
  // edge to 17.5 ns after it, in steps of 2.5 ns. In four more disable
  // rounds the access waits behind a host write whose AW is held back, and
  // the disable comes 20 to 23 core cycles after the controller enters
  // Update-DR. After half of the resets the next write is raised at once.
  task automatic test_jtag_wait_meet();
    string meet = "disable";
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    int own = 0;
    int refused = 0;
    bit host_done;
    void'($value$plusargs("meet=%s", meet));
    reset_dut();
    jtag_after_reset();
    for (int round = 0; round < ((meet == "disable") ? 20 : 16); round++) begin
      bit [31:0] value = {16'hE700, 16'(round)};
      bit [31:0] old_value = window_word(reg_address("BANK_CRC"));
      bit held = (round >= 16);
      int delay = round % 16;
      host_done = 1;
      if (held) begin
        host_done = 0;
        host_aw_hold = 1;
        fork
          begin
            axil_write(shadow_word($urandom_range(15), 6), $urandom, resp, 4'hF, 0, 0);
            host_done = 1;
          end
        join_none
        wait_host_w_taken();
      end
      fork
        jtag_issue(1, reg_address("BANK_CRC"), value);
        begin
          // the Update-DR edge comes one TCK period after the controller enters Update-DR
          while (debugger.state != TAP_UPDATE_DR) #0.5;
          if (held) repeat (20 + delay) @(posedge clk);
          else repeat (delay) #2.5;
          if (meet == "disable") dbg_disable <= 1;
          else core_reset(2);
        end
      join
      repeat (30) @(posedge clk);
      host_aw_hold = 0;
      while (!host_done) @(posedge clk);

      if (meet == "disable") begin
        jtag_wait(reg_address("BANK_CRC"), status, data);
        if (status == DBG_ST_DONE) begin
          own++;
          expect_performed("write met by debug disable", reg_address("BANK_CRC"), value);
        end else if (status == DBG_ST_DISABLED) begin
          refused++;
          expect_dropped("write met by debug disable", reg_address("BANK_CRC"), value);
        end else begin
          fail($sformatf("round %0d: write met by debug disable ended %0d", round, status));
        end
        read_reg("BANK_CRC", data);
        dbg_disable <= 0;
        repeat (8) @(posedge clk);
      end else begin
        if (round % 2 == 0) begin
          jtag_wait(reg_address("BANK_CRC"), status, data);
          if (status == DBG_ST_DONE) own++;
          else if (status == DBG_ST_FAILED) refused++;
          else fail($sformatf("round %0d: write met by a core reset ended %0d", round, status));
        end else begin
          value = ~value;
          jtag_write(reg_address("BANK_CRC"), value, status, 0);
          if (status != DBG_ST_DONE && status != DBG_ST_FAILED)
            fail($sformatf("round %0d: write raised after a core reset ended %0d", round, status));
        end
        read_reg("BANK_CRC", data);
      end
      jtag_read_reg("BANK_CRC", data);
      if (meet != "disable" && round % 2 == 0)
        expect_value("BANK_CRC after the reset", data, 0);
      else if (meet == "disable" && data != old_value && data != value)
        fail($sformatf("BANK_CRC 0x%08h, expected 0x%08h or 0x%08h", data, old_value, value));
    end
    $display("accesses met by %s: %0d own outcomes, %0d refused", meet, own, refused);
    finish_test();
  endtask

  task automatic run_test(string name);
    case (name)
      "jtag_tap": test_jtag_tap();
      "jtag_pause": test_jtag_pause();
      "jtag_csr": test_jtag_csr();
      "jtag_commit": test_jtag_commit();
      "jtag_host_mix": test_jtag_host_mix();
      "jtag_host_w_apart": test_jtag_host_w_apart();
      "jtag_busy_passes": test_jtag_busy_passes();
      "jtag_disable": test_jtag_disable();
      "jtag_core_reset": test_jtag_core_reset();
      "jtag_answer_reset": test_jtag_answer_reset();
      "jtag_stopped_reset": test_jtag_stopped_reset();
      "jtag_late_core_reset": test_jtag_late_core_reset();
      "jtag_tck_reset": test_jtag_tck_reset();
      "jtag_wait_meet": test_jtag_wait_meet();
      default: begin
        $display("ERROR: unknown test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask
