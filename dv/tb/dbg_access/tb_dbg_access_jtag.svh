  // DEBUGGER
  amu_jtag_driver debugger = new(jtag);
  bit [DBG_IR_W-1:0] jtag_instruction = DBG_IR_IDCODE;
  int jtag_accesses = 0;
  int jtag_busy_retries = 0;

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
    read_open[BRIDGE] = 0;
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

  // With at_once the scan starts at the next TCK edge, without the random pause
  task automatic jtag_select(bit [DBG_IR_W-1:0] instruction, input bit at_once = 0);
    jtag_bits_t captured;
    if (jtag_instruction == instruction) return;
    if (at_once) debugger.scan(1'b1, jtag_bits_t'(instruction), DBG_IR_W, captured);
    else debugger.scan_ir(jtag_bits_t'(instruction), DBG_IR_W, captured);
    if (captured[DBG_IR_W-1:0] !== DBG_IR_CAPTURE)
      fail($sformatf("IR captured 0x%0h, expected 0x%0h", captured[DBG_IR_W-1:0], DBG_IR_CAPTURE));
    else cover_tap(instruction);
    jtag_instruction = instruction;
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

  task automatic tms_reset_idcode();
    debugger.reset_tms();
    jtag_instruction = DBG_IR_IDCODE;
    expect_idcode("after a TMS reset");
  endtask

  // BRIDGE ACCESS
  // One DBG_ACCESS pass. Its captured fields are those of the access before.
  task automatic jtag_pass(bit [DBG_OP_W-1:0] op, bit [15:0] address, bit [31:0] data,
                           output bit [DBG_STATUS_W-1:0] status,
                           output bit [15:0] last_address, output bit [31:0] last_data);
    jtag_bits_t value = '0;
    jtag_bits_t captured;
    jtag_select(DBG_IR_ACCESS);
    value[DBG_OP_LSB+:DBG_OP_W] = op;
    value[DBG_ADDR_LSB+:DBG_ADDR_W] = address;
    value[DBG_DATA_LSB+:DBG_DATA_W] = data;
    debugger.scan_dr(value, DBG_ACCESS_W, captured);
    status = captured[DBG_STATUS_LSB+:DBG_STATUS_W];
    last_address = captured[DBG_ADDR_LSB+:DBG_ADDR_W];
    last_data = captured[DBG_DATA_LSB+:DBG_DATA_W];
    if (captured[DBG_OP_LSB+:DBG_OP_W] !== '0) fail("DBG_ACCESS captured a nonzero operation");
  endtask

  // Issues one access, repeating the pass while the bridge is busy
  task automatic jtag_issue(bit write, bit [15:0] address, bit [31:0] data);
    bit [DBG_STATUS_W-1:0] status;
    bit [15:0] last_address;
    bit [31:0] last_data;
    int tries = 0;
    if (write) issue_write(1, address, data);
    do begin
      jtag_pass(write ? DBG_OP_WRITE : DBG_OP_READ, address, data, status, last_address,
                last_data);
      tries++;
      if (status == DBG_ST_BUSY) jtag_busy_retries++;
    end while (status == DBG_ST_BUSY && tries < 200);
    if (status == DBG_ST_BUSY) fail("bridge busy for 200 passes");
    cover_bridge(1);
    jtag_accesses++;
  endtask

  // Polls with empty passes until the access has ended
  task automatic jtag_wait(bit [15:0] address, output bit [DBG_STATUS_W-1:0] status,
                           output bit [31:0] data, input int max_passes = 400);
    bit [15:0] last_address;
    int passes = 0;
    do begin
      jtag_pass('0, '0, '0, status, last_address, data);
      passes++;
    end while (status == DBG_ST_BUSY && passes < max_passes);
    cover_bridge(0);
    if (status == DBG_ST_BUSY)
      fail($sformatf("bridge access to 0x%04h busy for %0d passes", address, max_passes));
    if (last_address !== address)
      fail($sformatf("bridge reports address 0x%04h, expected 0x%04h", last_address, address));
  endtask

  function automatic bit [1:0] jtag_expected_status(bit [1:0] resp);
    return (resp == RESP_OKAY) ? DBG_ST_DONE : DBG_ST_FAILED;
  endfunction

  // Write through the bridge. With check set its status is that of the window.
  task automatic jtag_write(bit [15:0] address, bit [31:0] data,
                            output bit [DBG_STATUS_W-1:0] status, input bit check = 1);
    bit [31:0] ignored;
    jtag_issue(1, address, data);
    jtag_wait(address, status, ignored);
    if (check)
      expect_value($sformatf("bridge write 0x%04h status", address), status,
                   jtag_expected_status(window_write_resp(address)));
    if (status == DBG_ST_DONE) expect_performed("bridge write", address, data);
    else if (status == DBG_ST_DISABLED) expect_dropped("bridge write", address, data);
  endtask

  // Read through the bridge, checked against every window state from the
  // issuing pass to the pass that reports it
  task automatic jtag_read(bit [15:0] address, output bit [31:0] data,
                           output bit [DBG_STATUS_W-1:0] status, input bit check = 1);
    open_read(BRIDGE, address);
    jtag_issue(0, address, 0);
    jtag_wait(address, status, data);
    read_open[BRIDGE] = 0;
    if (!check) return;
    if (status != jtag_expected_status(read_resp[BRIDGE])) begin
      fail($sformatf("bridge read 0x%04h status %0d, expected %0d", address, status,
                     jtag_expected_status(read_resp[BRIDGE])));
      return;
    end
    if (status != DBG_ST_DONE) begin
      if (data !== '0) fail("bridge read data not zero after a failed read");
      return;
    end
    if (!seen_data(BRIDGE, data))
      fail($sformatf("bridge read 0x%04h gave 0x%08h, window 0x%08h", address, data,
                     read_seen[BRIDGE][0]));
  endtask

  task automatic jtag_read_reg(string name, output bit [31:0] data, input int index = 0,
                               input int sub = 0);
    bit [DBG_STATUS_W-1:0] status;
    jtag_read(reg_address(name, index, sub), data, status);
  endtask

  task automatic jtag_write_reg(string name, bit [31:0] data, input int index = 0,
                                input int sub = 0);
    bit [DBG_STATUS_W-1:0] status;
    jtag_write(reg_address(name, index, sub), data, status);
  endtask

  function automatic jtag_bits_t access_value(bit [DBG_OP_W-1:0] op, bit [15:0] address,
                                              bit [31:0] data);
    jtag_bits_t value = '0;
    value[DBG_OP_LSB+:DBG_OP_W] = op;
    value[DBG_ADDR_LSB+:DBG_ADDR_W] = address;
    value[DBG_DATA_LSB+:DBG_DATA_W] = data;
    return value;
  endfunction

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

  task automatic expect_captured(string what, jtag_bits_t captured, bit [DBG_STATUS_W-1:0] status,
                                 bit [15:0] address, bit [31:0] data);
    expect_value($sformatf("%s, captured status", what), captured[DBG_STATUS_LSB+:DBG_STATUS_W],
                 status);
    expect_value($sformatf("%s, captured address", what), captured[DBG_ADDR_LSB+:DBG_ADDR_W],
                 address);
    expect_value($sformatf("%s, captured data", what), captured[DBG_DATA_LSB+:DBG_DATA_W], data);
    expect_value($sformatf("%s, captured operation", what), captured[DBG_OP_LSB+:DBG_OP_W], 0);
  endtask

  // A scan from Run-Test/Idle that leaves Shift after bit pause_at, waits in
  // Pause for a few clocks and comes back through Exit2. The last bit also
  // passes Pause before Update. A length of zero goes from Capture straight
  // to Exit1.
  task automatic jtag_paused_scan(bit ir, jtag_bits_t value, int length, int pause_at,
                                  output jtag_bits_t captured);
    bit tdo;
    debugger.start_phase();
    if (debugger.state != TAP_IDLE)
      fail($sformatf("jtag: scan from state %s", debugger.state.name()));
    captured = '0;
    debugger.move(1'b1);
    if (ir) debugger.move(1'b1);
    debugger.move(1'b0);
    if (length == 0) begin
      debugger.move(1'b1);
    end else begin
      debugger.move(1'b0);
      for (int i = 0; i < length; i++) begin
        debugger.clock(i == length - 1 || i == pause_at, value[i], tdo);
        captured[i] = tdo;
        if (i == pause_at && i != length - 1) begin
          debugger.idle($urandom_range(1, 4));
          debugger.move(1'b1);
          debugger.move(1'b0);
        end
      end
    end

    // Exit1, Pause, Exit2, Update, Run-Test/Idle
    debugger.idle($urandom_range(1, 3));
    debugger.move(1'b1);
    debugger.move(1'b1);
    debugger.move(1'b0);
  endtask

  // SCANS CUT BY TIME
  // A scan is cut by clocking its steps one at a time up to a deadline,
  // because Verilator fails on a disable of a forked block in this bench.
  bit [1:0] cut_steps[$];       // TMS and TDI of each TCK period

  function automatic void add_scan(bit ir, jtag_bits_t value, int length);
    cut_steps.push_back(2'b10);
    if (ir) cut_steps.push_back(2'b10);
    cut_steps.push_back(2'b00);
    cut_steps.push_back(2'b00);
    for (int i = 0; i < length; i++) cut_steps.push_back({i == length - 1, value[i]});
    cut_steps.push_back(2'b10);
    cut_steps.push_back(2'b00);
  endfunction

  // Runs the steps until the deadline, then stops with TCK low. The bridge
  // counts as open once the step at open_at has been clocked.
  task automatic run_steps_until(realtime deadline, int open_at = -1);
    bit tdo;
    for (int i = 0; i < cut_steps.size(); i++) begin
      if ($realtime >= deadline) break;
      debugger.clock(cut_steps[i][1], cut_steps[i][0], tdo);
      if (i == open_at) cover_bridge(1);
    end
    cut_steps.delete();
    jtag_abandon();
  endtask

  // A bridge write from Run-Test/Idle, followed by one polling pass, cut after cut_ns
  task automatic jtag_write_cut(bit [15:0] address, bit [31:0] data, real cut_ns);
    realtime deadline = $realtime + cut_ns;
    if (jtag_instruction != DBG_IR_ACCESS) add_scan(1'b1, jtag_bits_t'(DBG_IR_ACCESS), DBG_IR_W);
    jtag_instruction = DBG_IR_ACCESS;
    issue_write(1, address, data);
    add_scan(1'b0, access_value(DBG_OP_WRITE, address, data), DBG_ACCESS_W);
    begin
      int update_step = cut_steps.size() - 2;
      add_scan(1'b0, '0, DBG_ACCESS_W);
      run_steps_until(deadline, update_step);
    end
  endtask
