  // COVERAGE TESTS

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

  // Every arc of the TAP through Pause and Exit2, and the zero-length passes
  task automatic test_jtag_pause();
    jtag_bits_t captured;
    jtag_bits_t pattern;
    scenario_start(identity_bank(15'h0D21, 1, 0));
    jtag_after_reset();

    // IDCODE read with a pause inside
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

    // A zero-length DR pass leaves the instruction as it was
    jtag_paused_scan(1'b0, '0, 0, 0, captured);
    expect_bypass(DBG_IR_BYPASS);

    // A zero-length IR pass updates the IR with its capture value
    jtag_paused_scan(1'b1, '0, 0, 0, captured);
    jtag_instruction = DBG_IR_CAPTURE;
    jtag_select(DBG_IR_IDCODE);
    expect_idcode("after the zero-length passes");

    wait_slots(4);
    scenario_end(10);
  endtask

  // Jet calibration at the steepest slope and the largest offset, so that
  // every calibrated jet passes the ET limit and is clipped to it
  task automatic test_jet_cal_limit();
    amu_bank image = identity_bank(15'h0C11, 1, 0);
    for (int r = 0; r < NUM_ROWS; r++) begin
      image.set(reg_address("B_JCAL_SEG0", r, 7), amu_regs_jcal_seg0(0, 4095));
      image.set(reg_address("B_JCAL_SEG1", r, 7), 16'hFFFF);
    end
    scenario_start(image);
    scenario_wait(24);
    read_registers();
    scenario_end(20);
  endtask

  function automatic bit cov_test(string name);
    case (name)
      "jtag_pause", "jet_cal_limit": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_cov_test(string name);
    case (name)
      "jtag_pause": test_jtag_pause();
      "jet_cal_limit": test_jet_cal_limit();
      default: ;
    endcase
  endtask
