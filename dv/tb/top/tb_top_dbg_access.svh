  // DEBUG ACCESS TESTS

  // After reset_dut, which drives TRST with the core reset. TMS is high over
  // the two edges that release TRST inside the TAP.
  task automatic jtag_after_reset();
    debugger.state = TAP_RESET;
    debugger.state_known = 1;
    debugger.reset_tms();
    jtag_instruction = DBG_IR_IDCODE;
  endtask

  // Stops a scan where it is, with TCK low
  function automatic void jtag_abandon();
    jtag.tck = 1'b0;
    jtag.tms = 1'b1;
    jtag_read_open = 0;
    debugger.state_known = 0;
  endfunction

  task automatic jtag_trst_and_idle();
    cover_tck_reset();
    debugger.trst($urandom_range(20, 200));
    // TMS stays high over the edges that release TRST
    debugger.reset_tms();
    jtag_instruction = DBG_IR_IDCODE;
  endtask

  // TRST, Run-Test/Idle at the first edge after the release, and the IR scan
  // of DBG_ACCESS straight after it, the earliest a debugger can start an access
  task automatic jtag_trst_then_select();
    cover_tck_reset();
    debugger.trst_to_idle($urandom_range(20, 200));
    jtag_instruction = DBG_IR_IDCODE;
    jtag_select(DBG_IR_ACCESS, 1);
  endtask

  task automatic expect_idcode(string when);
    jtag_bits_t captured;
    if (jtag_instruction != DBG_IR_IDCODE) fail("IDCODE not selected");
    debugger.scan_dr(jtag_bits_t'(32'hFFFF_FFFF), 32, captured);
    expect_value($sformatf("IDCODE %s", when), captured[31:0], DBG_IDCODE);
  endtask

  task automatic expect_bypass(bit [DBG_IR_W-1:0] instruction);
    jtag_bits_t captured;
    jtag_bits_t pattern = {$urandom, $urandom};
    jtag_select(instruction);
    debugger.scan_dr(pattern, 65, captured);
    expect_value($sformatf("BYPASS under IR 0x%02h", instruction), captured[64:0],
                 {pattern[63:0], 1'b0});
  endtask

  task automatic test_jtag_tap();
    jtag_bits_t captured;
    bit [DBG_IR_W-1:0] instruction;
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    bit [DBG_ACCESS_W-1:0] shifted;
    bring_up(identity_bank(15'h0D01, 1, 0));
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

    // the status of a fresh bridge is DONE
    jtag_select(DBG_IR_STATUS);
    debugger.scan_dr('1, DBG_STATUS_W, captured);
    expect_value("status after reset", captured[DBG_STATUS_W-1:0], DBG_ST_DONE);

    // TMS reset and TRST both bring back IDCODE, at any TCK rate
    for (int i = 0; i < 8; i++) begin
      debugger.set_mhz(real'($urandom_range(2, 50)));
      jtag_select(DBG_IR_BYPASS);
      if (i % 2 == 0) begin
        debugger.reset_tms();
        jtag_instruction = DBG_IR_IDCODE;
        expect_idcode("after a TMS reset");
      end else begin
        jtag_trst_and_idle();
        expect_idcode("after TRST");
      end
    end

    // TRST in the middle of a shift
    jtag_select(DBG_IR_BYPASS);
    fork
      begin : shifting
        debugger.scan_dr('1, 100, captured);
      end
      begin
        #(real'($urandom_range(200, 1500)));
        disable shifting;
      end
    join
    jtag_abandon();
    jtag_trst_and_idle();
    expect_idcode("after TRST in a shift");

    // A TMS reset four shifts into a DBG_ACCESS pass updates it with the
    // captured fields moved down four bits: address bit 4 of the BUILD read
    // lands in the operation field as a read, of BUILD bits 3:0 shifted to
    // address bits 15:12.
    jtag_read_reg("BUILD", data);
    shifted = {2'b00, data, 16'h0004, 2'b00} >> 4;
    expect_value("operation of the cut pass", shifted[DBG_OP_LSB+:DBG_OP_W], DBG_OP_READ);
    debugger.shift_then_reset('0, 4);
    jtag_instruction = DBG_IR_IDCODE;
    expect_idcode("after a TMS reset in a shift");
    jtag_read_address = shifted[DBG_ADDR_LSB+:DBG_ADDR_W];
    jtag_seen_data.delete();
    jtag_seen_care.delete();
    jtag_read_open = 1;
    jtag_wait(shifted[DBG_ADDR_LSB+:DBG_ADDR_W], status, data);
    jtag_read_open = 0;
    expect_value("status of the cut pass", status, jtag_expected_status(jtag_read_resp));
    wait_slots(4);
    dbg_finish(10);
  endtask

  task automatic test_jtag_csr();
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] address;
    bring_up(random_bank());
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
    write_reg("BANK_CRC", 32'hC0DE_0002);
    jtag_read_reg("BANK_CRC", data);
    expect_value("BANK_CRC over JTAG", data, 32'hC0DE_0002);

    // shadow words, every bridge read checked by the model
    for (int i = 0; i < 12; i++) begin
      address = reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", $urandom_range(NUM_ROWS - 1),
                                                           $urandom_range(7));
      jtag_write(address, $urandom, status);
      jtag_read(address, data, status);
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

    // counters read under traffic
    foreach (model.counter[i]) begin
      jtag_read(16'h0040 + 16'(4 * i), data, status);
      expect_value("counter read status", status, DBG_ST_DONE);
    end
    read_registers();
    dbg_finish(10);
  endtask

  // Fill, CRC, barrier and commit, every step over JTAG, under link faults
  task automatic test_jtag_commit();
    int unsigned order[$];
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    amu_bank image;
    amu_bank shadow;
    int outcome;
    int tries;
    bit [31:0] event_number;
    int commits = 2;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    jtag_after_reset();
    debugger.stop_per_mille = 100;
    fault_per_mille = 10;
    wait_slots(10);
    bank_crc_order(order);
    for (int c = 0; c < commits; c++) begin
      image = next_image(1);
      shadow = model.bank[!model.active];
      do begin
        jtag_read_reg("STATUS", data);
      end while (!data[3] || data[5:4] != 0);
      foreach (order[i]) begin
        if (image.get(order[i]) == shadow.get(order[i])) continue;
        jtag_write(reg_address("BANK_SHADOW") + order[i], image.get(order[i]), status);
        expect_value("shadow write over JTAG", status, DBG_ST_DONE);
      end
      jtag_write_reg("BANK_CRC", image_crc(image));
      jtag_read_reg("ID", data);
      // a scan is several slots long, so the event is set well beyond the check
      event_number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 24));
      jtag_write(reg_address("COMMIT"), event_number, status);
      expect_value("COMMIT over JTAG", status, DBG_ST_DONE);
      tries = 0;
      do begin
        jtag_read_reg("COMMIT_STATUS", data);
        tries++;
      end while (data[2:0] != OUTCOME_SWITCHED && tries < 200);
      expect_value("commit outcome", data[2:0], OUTCOME_SWITCHED);
      wait_slots(2);
      expect_value("configuration ID of the switching event", header0_for(event_number)[58:44],
                   image.get(reg_address("B_CONFIG_ID")) & 32'h7FFF);
    end
    read_registers();
    dbg_finish(20);
  endtask

  // Host and debugger together: apart on different registers, then both
  // writing BANK_CRC at once, where either order is legal
  task automatic test_jtag_host_mix();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] host_words[$];
    bit [15:0] jtag_words[$];
    int first_host = 0;
    int first_jtag = 0;
    watchdog_cycles = 1000000;
    bring_up(random_bank());
    jtag_after_reset();
    for (int r = 0; r < 4; r++)
      for (int s = 0; s < 4; s++) begin
        host_words.push_back(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", r, s));
        jtag_words.push_back(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", r, s + 4));
      end

    fork
      for (int i = 0; i < 60; i++) begin
        bit [1:0] resp;
        bit [15:0] address = host_words[$urandom_range(host_words.size() - 1)];
        case ($urandom_range(3))
          0: axil_write(address, $urandom, resp);
          1: axil_read(address, data, resp);
          2: read_reg("ID", data);
          default: read_reg("BUILD", data);
        endcase
        repeat ($urandom_range(3)) @(posedge clk);
      end
      for (int i = 0; i < 16; i++) begin
        bit [15:0] address = jtag_words[$urandom_range(jtag_words.size() - 1)];
        case ($urandom_range(2))
          0: jtag_write(address, $urandom, status);
          1: jtag_read(address, data, status);
          default: jtag_read(host_words[$urandom_range(host_words.size() - 1)], data, status);
        endcase
      end
    join
    foreach (jtag_words[i]) axil_read(jtag_words[i], data, status);

    // the same register from both masters, the host write placed around the
    // Update-DR edge of the bridge write, which ends the 57th TCK period of its scan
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
          jtag_write(reg_address("BANK_CRC"), jtag_value, status, 0);
          expect_value("bridge write status", status, DBG_ST_DONE);
        end
      join
      jtag_read(reg_address("BANK_CRC"), data, status, 0);
      if (data == host_value) first_jtag++;
      else if (data == jtag_value) first_host++;
      else fail($sformatf("BANK_CRC 0x%08h after writes of 0x%08h and 0x%08h", data, host_value,
                          jtag_value));
      // the order the design took stands from here on
      model.bank_crc = data;
    end
    $display("same register: host last %0d times, bridge last %0d times", first_jtag, first_host);
    read_reg("BANK_CRC", data);
    read_registers();
    dbg_finish(10);
  endtask

  // Core reset alone with a bridge access in flight, then accesses at once
  task automatic test_jtag_core_reset();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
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
          accept_per_mille = 0;
          rst_n <= 0;
          repeat ($urandom_range(1, 6)) @(posedge clk);
          rst_n <= 1;
          reset_release = cycle + 1;
        end
      join
      // the write is never performed after the reset, which the monitor sees here
      read_reg("BANK_CRC", data);
      expect_value("BANK_CRC after the reset", data, 0);

      // accesses raised as the reset ends
      rst_n <= 0;
      repeat (3) @(posedge clk);
      rst_n <= 1;
      reset_release = cycle + 1;
      fork
        begin
          jtag_write(reg_address("BANK_CRC"), {16'hF00D, 16'(round)}, status, 0);
          if (status == DBG_ST_DONE)
            void'(model.host_write(cycle, reg_address("BANK_CRC"), {16'hF00D, 16'(round)}, 4'hF));
          else if (status != DBG_ST_FAILED)
            fail($sformatf("bridge write at the reset release ended %0d", status));
        end
        read_reg("ID", data);
      join
      jtag_read_reg("ID", data);
      read_reg("BANK_CRC", data);
      fill_shadow(identity_bank(15'h0E00 + 15'(round), 1, 0), 0);
      commit(tx_base + 32'(tx_slot) + 2);
      wait_armed();
      start_orbit();
    end
    wait_slots(22);
    read_registers();
    dbg_finish(18);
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
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    jtag_after_reset();
    for (int round = 0; round < 16; round++) begin
      value = {16'hA5C3, 16'(round)} | 32'h1;
      wait_slots(2);
      write_reg("BANK_CRC", value);
      jtag_issue(0, reg_address("BANK_CRC"), 0);
      fork
        jtag_wait(reg_address("BANK_CRC"), status, data);
        begin
          @(posedge dut.u_dbg_access.core_ack);
          repeat (round) @(posedge clk);
          accept_per_mille = 0;
          rst_n <= 0;
          @(posedge clk);
          rst_n <= 1;
          reset_release = cycle + 1;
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
      fill_shadow(identity_bank(15'h0D00 + 15'(round), 1, 0), 0);
      commit(tx_base + 32'(tx_slot) + 2);
      wait_armed();
      start_orbit();
    end
    $display("read across a core reset: %0d own outcomes, %0d FAILED", own, failed);
    wait_slots(22);
    read_registers();
    dbg_finish(18);
  endtask

  // A write raised, TCK stopped, core reset and released: the write is
  // never performed after the reset
  task automatic test_jtag_stopped_reset();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    jtag_after_reset();
    for (int round = 0; round < 8; round++) begin
      bit [31:0] value = {16'h5700, 16'(round)};
      wait_slots(2);
      jtag_issue(1, reg_address("BANK_CRC"), value);
      // TCK stays stopped from here to after the reset
      repeat ($urandom_range(0, 40)) @(posedge clk);
      accept_per_mille = 0;
      rst_n <= 0;
      repeat ($urandom_range(1, 8)) @(posedge clk);
      rst_n <= 1;
      reset_release = cycle + 1;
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
      fill_shadow(identity_bank(15'h0F00 + 15'(round), 1, 0), 0);
      commit(tx_base + 32'(tx_slot) + 2);
      wait_armed();
      start_orbit();
    end
    wait_slots(22);
    read_registers();
    dbg_finish(18);
  endtask

  // TCK reset alone in the middle of a bridge write, then a read whose IR scan
  // leaves Run-Test/Idle as soon as the TAP has entered it after the release
  task automatic test_jtag_tck_reset();
    bit [31:0] data;
    bit [31:0] old_value;
    bit [DBG_STATUS_W-1:0] status;
    int performed = 0;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    jtag_after_reset();
    for (int round = 0; round < 10; round++) begin
      bit [31:0] value = {16'h7C00, 16'(round)};
      old_value = model.bank_crc;
      fork
        begin : access
          jtag_write(reg_address("BANK_CRC"), value, status, 0);
        end
        begin
          #(real'($urandom_range(100, 4000)));
          disable access;
        end
      join
      jtag_abandon();
      jtag_trst_then_select();
      // the first access after the TCK reset waits for the old one and has its own outcome
      jtag_read(reg_address("BANK_CRC"), data, status, 0);
      expect_value("read after TRST status", status, DBG_ST_DONE);
      if (data == value) performed++;
      else if (data != old_value)
        fail($sformatf("BANK_CRC 0x%08h after TRST, expected 0x%08h or 0x%08h", data, old_value,
                       value));
      model.bank_crc = data;
      read_reg("BANK_CRC", data);
      tms_reset_idcode();
    end
    $display("writes cut by TRST and performed: %0d of 10", performed);
    read_registers();
    dbg_finish(18);
  endtask

  task automatic tms_reset_idcode();
    debugger.reset_tms();
    jtag_instruction = DBG_IR_IDCODE;
    expect_idcode("after a TMS reset");
  endtask

  // Debug disable before an access, and rising during one
  task automatic test_jtag_disable();
    bit [31:0] data;
    bit [DBG_STATUS_W-1:0] status;
    int disabled = 0;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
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
    jtag_select(DBG_IR_IDCODE);
    expect_idcode("while disabled");
    dbg_disable <= 0;
    repeat (20) @(posedge clk);
    debugger.idle(4);
    jtag_read_reg("ID", data);

    for (int round = 0; round < 12; round++) begin
      bit [31:0] value = {16'hD150, 16'(round)};
      fork
        begin
          jtag_write(reg_address("BANK_CRC"), value, status, 0);
        end
        begin
          #(real'($urandom_range(0, 3000)));
          dbg_disable <= 1;
        end
      join
      if (status == DBG_ST_DONE) void'(model.host_write(cycle, reg_address("BANK_CRC"), value, 4'hF));
      else if (status == DBG_ST_DISABLED) disabled++;
      else fail($sformatf("write with disable rising ended %0d", status));
      read_reg("BANK_CRC", data);
      dbg_disable <= 0;
      repeat (20) @(posedge clk);
      debugger.idle(4);
    end
    $display("writes refused by a rising disable: %0d of 12", disabled);
    jtag_read_reg("BANK_CRC", data);
    read_registers();
    dbg_finish(18);
  endtask
