  // DIRECTED TESTS OF THE TEST PLAN
  // The towers stay at zero in these tests, so every frame is predicted
  // without jets, clusters or sums.

  // Every output port at its reset value, with X taken as a failure
  function automatic void expect_ports_idle(string when);
    if (ofm_valid !== '0) fail($sformatf("ofm_valid_o %b %s", ofm_valid, when));
    if (ofm_sof !== '0) fail($sformatf("ofm_sof_o %b %s", ofm_sof, when));
    if (ofm_data !== '0) fail($sformatf("ofm_data_o not zero %s", when));
    if ({axil_awready, axil_wready, axil_arready, axil_bvalid, axil_rvalid} !== '0)
      fail($sformatf("host port ready or valid %s", when));
    if ({spy.awready, spy.wready, spy.arready, spy.bvalid, spy.rvalid} !== '0)
      fail($sformatf("spy port ready or valid %s", when));
    if (irq !== 1'b0) fail($sformatf("irq_o %b %s", irq, when));
    if (xtrig.req_o !== '0 || xtrig.ack_o !== '0)
      fail($sformatf("xtrig_req_o %b xtrig_ack_o %b %s", xtrig.req_o, xtrig.ack_o, when));
  endfunction

  // Core reset asserted while the clock is stopped, with a frame on the
  // links, the interrupt and a trigger port high, and requests on both ports
  task automatic test_reset_noclk();
    bit [31:0] data;
    bit [1:0] resp;
    int edges;
    longint stopped_at;
    clear_grid();
    bring_up(identity_bank(15'h0E10, 1, 0));
    accept_per_mille = 0;
    wait_slots(4);
    write_reg_at("XTRIG_STRETCH", 255);
    write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_ACCEPT, XTRIG_OUT_IRQ);
    write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_ACCEPT, XTRIG_PORT_LANE0);
    write_reg_at("IRQ_ENABLE", 1);
    pulse_accept();
    repeat (8) @(posedge clk);
    expect_value("irq_o before the reset", irq, 1);
    expect_value("xtrig_req_o[0] before the reset", xtrig.req_o[0], 1);

    // stop the clock low in the first word of a frame
    do @(posedge clk); while (ofm_sof[0] !== 1'b1);
    @(negedge clk);
    clk_run = 1'b0;
    stopped_at = cycle;
    #10;
    if (ofm_valid !== 4'hF) fail("no frame on the links when the clock stopped");
    axil_awaddr = reg_address("BANK_CRC");
    axil_awvalid = 1'b1;
    axil_wdata = 32'h0BAD_0001;
    axil_wstrb = 4'hF;
    axil_wvalid = 1'b1;
    axil_araddr = reg_address("ID");
    axil_arvalid = 1'b1;
    spy.araddr = '0;
    spy.arlen = 8'd3;
    spy.arvalid = 1'b1;
    spy.awaddr = '0;
    spy.awlen = 8'd0;
    spy.awvalid = 1'b1;
    spy.wlast = 1'b1;
    spy.wvalid = 1'b1;
    #3;
    rst_n = 1'b0;
    #1;
    expect_ports_idle("once the reset is asserted with the clock stopped");
    #40;
    expect_ports_idle("in reset with the clock stopped");
    if (clk !== 1'b0 || cycle != stopped_at) fail("the clock ran while stopped");

    // the clock runs in reset, where the requests are never taken
    clk_run = 1'b1;
    repeat (6) begin
      @(posedge clk);
      #1;
      expect_ports_idle("in reset with the clock running");
    end
    @(negedge clk);
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    axil_arvalid = 1'b0;
    spy.arvalid = 1'b0;
    spy.awvalid = 1'b0;
    spy.wvalid = 1'b0;
    spy.wlast = 1'b0;

    // requests raised with the release
    @(posedge clk);
    rst_n <= 1'b1;
    reset_release = cycle + 1;
    fork
      begin
        amu_axi_burst burst;
        spy_read_at_release(4'h6, 2, burst);
      end
      begin
        edges = 0;
        do begin
          @(posedge clk);
          edges++;
        end while (spy.arready !== 1'b1 && edges < 100);
        // seen at edge n, so raised at edge n - 1
        if (edges <= 3)
          fail($sformatf("spy arready raised at rising edge %0d after the release", edges - 1));
      end
      axil_read(reg_address("ID"), data, resp);
      begin
        bit [1:0] write_resp;
        axil_write(reg_address("BANK_CRC"), 32'h0BAD_0002, write_resp);
        expect_value("first write after the reset", write_resp, RESP_OKAY);
      end
    join
    expect_value("ID after the reset", data, amu_regs_offset("ID_VALUE", 0, 0));
    expect_value("ID read response", resp, RESP_OKAY);
    read_reg("STATUS", data);
    expect_value("sweep done", data[0], 1);
    read_reg("BANK_CRC", data);
    read_dbg("IRQ_STATUS", data);
    expect_value("IRQ_STATUS after the reset", data, 0);
    expect_value("irq_o after the reset", irq, 0);
    expect_value("xtrig_req_o after the reset", xtrig.req_o, 0);

    fill_shadow(identity_bank(15'h0E11, 1, 0), 0);
    commit(tx_base + 32'(tx_slot) + 2);
    wait_armed();
    start_orbit();
    accept_per_mille = 0;
    wait_slots(22);
    read_registers();
    finish_test(18);
  endtask

  // COMMIT accepted in the tag cycle of the named event and three cycles after
  task automatic test_commit_in_flight();
    longint start;
    longint accepted;
    bit [31:0] number;
    bit [31:0] data;
    int outcome;
    clear_grid();
    scenario_start(identity_bank(15'h0E20, 1, 0));
    scenario_wait(20);
    fill_shadow(identity_bank(15'h0E21, 1, 0), 0);
    for (int d = 0; d <= 3; d += 3) begin
      wait_quiet();
      start  = slot_start_ahead(2);
      number = number_at(start);
      axil_write_at(reg_address("COMMIT"), number, tag_of(start) + d, accepted);
      read_reg("COMMIT_STATUS", data);
      expect_value($sformatf(
                   "outcome of a commit %0d cycles after the tag", accepted - tag_of(start)),
                   data[2:0], OUTCOME_TOO_LATE);
    end
    number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
    commit(number);
    wait_commit_done(outcome);
    expect_value("outcome ahead", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    expect_value("config of the named event", header0_for(number) [58:44], 15'h0E21);
    read_registers();
    scenario_end(20);
  endtask

  // The first commit names the second event, so the first event runs on the cleared bank
  task automatic test_bank_switch_second();
    clear_grid();
    all_links(1);
    reset_dut();
    wait_sweep();
    fill_shadow(identity_bank(15'h0E30, 1, 0));
    commit(tx_base + 1);
    wait_armed();
    start_orbit();
    wait_slots(22);
    if (first_header0.size() < 2) fail("fewer than two frames");
    else begin
      expect_value("first event", first_header0[0][31:0], tx_base);
      expect_value("bank of the first event", first_header0[0][59], 0);
      expect_value("config of the first event", first_header0[0][58:44], 0);
      expect_value("bank of the second event", first_header0[1][59], 1);
      expect_value("config of the second event", first_header0[1][58:44], 15'h0E30);
    end
    read_registers();
    finish_test(20);
  endtask

  // Every SLVERR case of the host port, each response checked by the monitor
  task automatic test_host_slverr();
    bit [31:0] data;
    bit [1:0] resp;
    bit [15:0] shadow;
    longint start;
    longint accepted;
    bit [31:0] number;
    int outcome;
    clear_grid();
    scenario_start(identity_bank(15'h0E40, 1, 0));
    scenario_wait(4);
    shadow = reg_address("BANK_SHADOW");

    // outside the map
    axil_read(16'h0030, data, resp);
    expect_value("read of a configuration block gap", resp, RESP_SLVERR);
    axil_read(16'h2000, data, resp);
    expect_value("read between the debug block and the banked space", resp, RESP_SLVERR);
    axil_read(16'h1058, data, resp);
    expect_value("read of a debug block gap", resp, RESP_SLVERR);
    axil_read(shadow + 16'h0038, data, resp);
    expect_value("read of a banked gap", resp, RESP_SLVERR);
    axil_write(16'h0030, 32'h1, resp);
    expect_value("write to a configuration block gap", resp, RESP_SLVERR);
    axil_write(16'h7FFC, 32'h1, resp);
    expect_value("write below the banked space", resp, RESP_SLVERR);
    axil_write(16'h1058, 32'h1, resp);
    expect_value("write to a debug block gap", resp, RESP_SLVERR);
    axil_write(shadow + 16'h0038, 32'h1, resp);
    expect_value("write to a banked gap", resp, RESP_SLVERR);

    // strobes, read-only registers and the active view
    axil_write(reg_address("BANK_CRC"), 32'h1, resp, 4'h7);
    expect_value("write with a strobe clear", resp, RESP_SLVERR);
    axil_write(reg_address("ID"), 32'h1, resp);
    expect_value("write to ID", resp, RESP_SLVERR);
    axil_write(reg_address("LNK_LOCKED_LO"), 32'h1, resp);
    expect_value("write to LOCKED_LO", resp, RESP_SLVERR);
    axil_write(dbg_address("XTRIG_STATUS"), 32'h1, resp);
    expect_value("write to XTRIG_STATUS", resp, RESP_SLVERR);
    axil_write(dbg_address("XTRIG_LOST", 3), 32'h1, resp);
    expect_value("write to XTRIG_LOST(3)", resp, RESP_SLVERR);
    axil_write(reg_address("BANK_ACTIVE") + reg_address("B_CONFIG_ID"), 32'h1, resp);
    expect_value("write to the active view", resp, RESP_SLVERR);

    // shadow locked by a check, then by the drain after the switch
    fill_shadow(identity_bank(15'h0E41, 1, 0), 0);
    start  = slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4);
    number = number_at(start);
    commit(number);
    axil_write(shadow + reg_address("B_CONFIG_ID"), 32'h1, resp);
    expect_value("shadow write during the check", resp, RESP_SLVERR);
    axil_write(reg_address("BANK_CRC"), 32'h1, resp);
    expect_value("BANK_CRC write during the check", resp, RESP_SLVERR);
    wait_armed();
    axil_write_at(shadow + reg_address("B_CONFIG_ID"), 32'h2, tag_of(start) + 2, accepted);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(3);
    read_reg("STATUS", data);
    read_registers();
    scenario_end(20);
  endtask

  // Spy beats of an entry that held no event, and a re-arm in the middle of a burst
  task automatic test_spy_burst_meet();
    bit [31:0] status;
    bit [31:0] number;
    amu_axi_burst burst;
    int entry;
    int held;
    bit rearmed;
    clear_grid();
    bring_up(identity_bank(15'h0E50, 1, 0));
    wait_slots(4);
    write_reg_at("SPY_CTRL", (1 << SPY_CTRL_FREEZE_INPUT) | (1 << SPY_CTRL_FREEZE_FRAME));
    wait_spy_frozen("ISPY_STATUS", status);
    wait_spy_frozen("FSPY_STATUS", status);
    entry = status[12:8];
    held  = status[21:16];
    read_dbg("FSPY_EVENT", number);
    if (held >= SPY_ENTRIES) fail("frame spy full, no empty entry");
    else begin
      spy_read(20'(frame_spy_address((entry + 1) % SPY_ENTRIES, 0, 0)), 4, burst);
      foreach (burst.resp[b]) expect_value("beat of an empty entry", burst.resp[b], AXI_SLVERR);
    end
    check_frame_entry(entry, number);

    // a slow burst over the entry stopped on, re-armed after a few beats
    spy_master.rready_per_mille = 150;
    burst = spy_master.read_start(4'h9, 20'(frame_spy_address(entry, 0, 0)), 4 * OFM_FRAME_WORDS);
    while (burst.data.size() < 3 && !burst.done) @(posedge clk);
    write_reg_at("SPY_CTRL", 1 << SPY_CTRL_REARM_FRAME);
    spy_master.wait_done(burst);
    spy_master.rready_per_mille = 600;
    rearmed = 0;
    foreach (burst.resp[b]) begin
      if (burst.resp[b] === AXI_SLVERR) rearmed = 1;
      else if (rearmed) fail($sformatf("beat %0d OKAY after a SLVERR beat of the re-armed spy", b));
      else if (burst.data[b] !== spy_frames[number].words[b%4][b/4])
        fail($sformatf("beat %0d before the re-arm: 0x%016h", b, burst.data[b]));
    end
    if (!rearmed) fail("no beat answered SLVERR after the re-arm");
    if (burst.resp[0] !== AXI_OKAY) fail("first beat, read before the re-arm, not OKAY");
    wait_slots(4);
    read_dbg("FSPY_STATUS", status);
    expect_value("frame spy armed", status[1:0], SPY_ARMED);
    finish_test(8);
  endtask

  // Half the ring at 510 in every row: missing ET beyond 0xFFFF. The HT range
  // is empty, so the missing vector alone lies on an axis.
  task automatic test_sum_met_overflow();
    bit [31:0] word;
    clear_grid();
    foreach (grid[r, p]) if (p < NUM_PHI / 2) grid[r][p][8:0] = 510;
    scenario_start(sum_bank(15'h0E60, 0, 63, 1, 0, 0));
    scenario_wait(22);
    word = sum_word_of(latest(), 2);
    expect_value("missing ET value", word[15:0], 16'hFFFF);
    expect_value("missing ET overflow", word[SUM_OVF_BIT], 1);
    scenario_end(20);
  endtask

  // After a switch, BANK_CRC written in the cycle of the CRC word of the old
  // bank's last frame and one cycle later, then COMMIT in that cycle
  task automatic test_shadow_unlock_meet();
    longint last_crc;
    longint accepted;
    bit [31:0] data;
    bit [31:0] number;
    bit [15:0] address;
    bit old_bank;
    int outcome;
    clear_grid();
    scenario_start(identity_bank(15'h0E70, 1, 0));
    scenario_wait(20);
    for (int round = 0; round < 3; round++) begin
      fill_shadow(identity_bank(15'h0E71 + 15'(round), 1, 0), 0);
      number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
      commit(number);
      wait_armed();
      old_bank = model.active;
      while (model.active == old_bank) @(posedge clk);
      last_crc = -1;
      foreach (model.flight[i])
        if (model.flight[i].bank == old_bank && model.flight[i].crc_cycle > last_crc)
          last_crc = model.flight[i].crc_cycle;
      if (last_crc < cycle + 3) begin
        fail($sformatf("round %0d: last frame of the old bank too close", round));
        continue;
      end
      address = reg_address(round == 2 ? "COMMIT" : "BANK_CRC");
      axil_write_at(address, round == 2 ? number + 1000 : 32'hC0DE_0000 + round,
                    last_crc + (round == 1), accepted);
      expect_value("write accepted in the planned cycle", accepted, last_crc + (round == 1));
      if (round < 2) begin
        read_reg("BANK_CRC", data);
        if (round == 0) expect_value("BANK_CRC kept", data == 32'hC0DE_0000, 0);
        else expect_value("BANK_CRC written", data, 32'hC0DE_0001);
      end else begin
        read_reg("COMMIT_STATUS", data);
        expect_value("COMMIT in the cycle of the last CRC word", data[2:0], OUTCOME_BUSY);
      end
      wait_slots(2);
    end
    read_registers();
    scenario_end(20);
  endtask

  function automatic bit plan_test(string name);
    return name inside {"reset_noclk", "commit_in_flight", "bank_switch_second", "host_slverr",
                        "spy_burst_meet", "sum_met_overflow", "shadow_unlock_meet"};
  endfunction

  task automatic run_plan_test(string name);
    case (name)
      "reset_noclk": test_reset_noclk();
      "commit_in_flight": test_commit_in_flight();
      "bank_switch_second": test_bank_switch_second();
      "host_slverr": test_host_slverr();
      "spy_burst_meet": test_spy_burst_meet();
      "sum_met_overflow": test_sum_met_overflow();
      "shadow_unlock_meet": test_shadow_unlock_meet();
      default: ;
    endcase
  endtask
