  // TABLE WRITES TAKEN BY THE UNITS

  // A take counted at the edge that ends cycle t reaches the model at the
  // falling edge in cycle t + 1, before the host writes of that cycle.
  int unsigned table_takes_applied = 0;

  // the monitor marks itself bound at time 0
  initial begin
    #1;
    model.table_writes_tracked = table_mon_bound;
  end

  always @(negedge clk) begin
    if (!rst_n) table_takes_applied = table_writes_taken;
    while (table_takes_applied != table_writes_taken) begin
      ecc_before_take();
      model.table_write_taken();
      table_takes_applied++;
    end
  end

  // HELPERS

  function automatic bit [15:0] active_word(bit [15:0] shadow_address);
    return shadow_address + (reg_address("BANK_ACTIVE") - reg_address("BANK_SHADOW"));
  endfunction

  // A host read of address that waits on a unit, started in cycle at, and a
  // shadow write posted two cycles later, behind it on the bus
  task automatic read_with_write_behind(bit [15:0] read_address, bit [15:0] write_address,
                                        bit [31:0] value, longint at);
    bit [31:0] data;
    bit [1:0] resp;
    while (cycle < at - 1) @(posedge clk);
    fork
      axil_read(read_address, data, resp);
      begin
        repeat (2) @(posedge clk);
        axil_write(write_address, value, resp, 4'hF, 0, 0);
        if (resp != RESP_OKAY) fail($sformatf("shadow write 0x%04h refused", write_address));
        write_reg("COMMIT", tx_base + 32'(tx_slot) + 200);
      end
    join
  endtask

  // TESTS

  // A COMMIT written while a shadow table write waits in the queue. The
  // write sits behind a read of the active view, which waits in amu_cal or
  // amu_pus while an event's rows read that bank. The refusal leaves the
  // image alone, and a commit after a read barrier switches to it.
  task automatic test_commit_write_pending();
    amu_bank image;
    longint start;
    bit [31:0] data;
    bit [31:0] refused;
    bit [31:0] number;
    bit [15:0] read_address;
    bit [15:0] write_address;
    int outcome;
    fixed_grid = 0;
    scenario_start(random_bank());
    scenario_wait(6);
    for (int round = 0; round < 3; round++) begin
      int ring = NUM_ROWS / 2 + round;
      image = next_image(1);
      fill_shadow(image, 0);
      read_counter("REFUSED_WRITE_PENDING", refused);
      case (round)
        0: begin
          read_address = active_word(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", ring, 2));
          write_address = reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", ring, 5);
        end
        1: begin
          read_address = active_word(reg_address("BANK_SHADOW") + reg_address("B_TOWER_MASK", ring, 1));
          write_address = reg_address("BANK_SHADOW") + reg_address("B_JCAL_SEG1", ring, 3);
        end
        default: begin
          read_address = active_word(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", ring, 0));
          write_address = reg_address("BANK_SHADOW") + reg_address("B_EG_ISO", 0, round);
        end
      endcase
      // the read reaches amu_cal as the first rows of the event do
      start = slot_start_ahead(2);
      read_with_write_behind(read_address, write_address, image.get(write_address - 16'h8000),
                             start + tx_window + 2);
      repeat (4) @(posedge clk);
      read_reg("COMMIT_STATUS", data);
      expect_value($sformatf("round %0d: outcome of the commit behind the queued write", round),
                   data[2:0], OUTCOME_WRITE_PENDING);
      read_counter("REFUSED_WRITE_PENDING", data);
      expect_value("REFUSED_WRITE_PENDING", data, refused + 1);
      read_reg("STATUS", data);
      expect_value("commit state after the refusal", data[5:4], COMMIT_IDLE);

      // the barrier read, then a commit that switches to the image
      read_reg("ID", data);
      number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
      commit(number);
      wait_commit_done(outcome);
      expect_value("outcome of the commit after the barrier", outcome, OUTCOME_SWITCHED);
      wait_slots(3);
      expect_value("configuration ID of the switching event", header0_for(number)[58:44],
                   image.get(reg_address("B_CONFIG_ID")));
    end
    read_registers();
    $display("cycles simulated %0d", cycle);
    scenario_end(20);
  endtask

  // Host reads of the calibration and jet calibration words timed into the
  // cycles in which an event's rows read the same ring word of the same
  // bank. The active view is read at six phases of the slot for each table,
  // the shadow view from the tag of a switching event on, while the old
  // bank still has events in flight. Every read is checked against the
  // model, and some active-view read must wait at its ring in each unit.
  task automatic test_bank_read_meet();
    longint start;
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] number;
    int unsigned meets_before[2];
    int unsigned active_meets[2];
    int unsigned shadow_meets[2];
    int outcome;
    string words[4] = '{"B_CAL_SEG", "B_TOWER_MASK", "B_JCAL_SEG0", "B_JCAL_SEG1"};
    fixed_grid = 0;
    scenario_start(random_bank());
    scenario_wait(6);
    if (!table_mon_bound) fail("table bus monitor not bound");
    meets_before = table_read_meets;
    foreach (words[w])
      for (int offset = 0; offset < SLOT_CYCLES; offset += SLOT_CYCLES / 6) begin
        int ring = (offset * NUM_ROWS / SLOT_CYCLES + NUM_ROWS / 3) % NUM_ROWS;
        bit [15:0] address = active_word(reg_address("BANK_SHADOW") +
                                         reg_address(words[w], ring, (w == 1) ? 0 : offset % 8));
        start = slot_start_ahead(2);
        while (cycle < start + tx_window + offset - 1) @(posedge clk);
        axil_read(address, data, resp);
      end
    foreach (active_meets[u]) active_meets[u] = table_read_meets[u] - meets_before[u];

    // shadow view reads from the tag of the switching event on
    meets_before = table_read_meets;
    for (int round = 0; round < 2; round++) begin
      fill_shadow(next_image(2), 0);
      number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4));
      commit(number);
      wait_armed();
      while (number_at(slot_start_ahead(0)) != number) @(posedge clk);
      start = slot_start_ahead(0);
      while (cycle < tag_of(start)) @(posedge clk);
      for (int i = 0; i < 10; i++) begin
        int ring = (NUM_ROWS - 1 - 2 * i + NUM_ROWS) % NUM_ROWS;
        axil_read(reg_address("BANK_SHADOW") + reg_address(words[2 + i % 2], ring, i % 8), data,
                  resp);
        axil_read(reg_address("BANK_SHADOW") + reg_address("B_CAL_SEG", ring, i % 8), data, resp);
      end
      wait_commit_done(outcome);
      expect_value("commit outcome", outcome, OUTCOME_SWITCHED);
    end
    foreach (shadow_meets[u]) shadow_meets[u] = table_read_meets[u] - meets_before[u];
    $display("reads waiting at their ring: active view amu_cal %0d, amu_pus %0d; shadow view amu_cal %0d, amu_pus %0d",
             active_meets[0], active_meets[1], shadow_meets[0], shadow_meets[1]);
    if (active_meets[0] == 0) fail("no active-view read met the rows in amu_cal");
    if (active_meets[1] == 0) fail("no active-view read met the rows in amu_pus");
    read_registers();
    $display("cycles simulated %0d", cycle);
    scenario_end(20);
  endtask

  // Two markers that move the phase, +gap=G cycles apart, the first at tag +
  // 5 of event n. The second comes long before the tag of the first one's
  // slot 0, which starts nothing and uses up no number, and leaves the cut of
  // n as the first marker made it.
  task automatic orbit_close_markers_at(int gap);
    longint start;
    longint first;
    bit [31:0] number;
    bit [31:0] next;
    bit [31:0] rows_cut_before;
    bit [31:0] rows_cut;
    bit [63:0] header;
    int losses[NUM_LINKS];
    int crc_errors[NUM_LINKS];
    striped_grid();
    scenario_start(random_bank());
    tx_finish_frames = 1;
    scenario_wait(20);
    read_link_counters(losses, crc_errors);
    read_rows_cut(rows_cut_before);
    start  = slot_start_ahead(3);
    number = number_at(start);
    first  = tag_of(start) + 5;
    $display("event 0x%08h, markers at slot phase %0d and %0d", number, first - start,
             first + gap - start);

    // The cycle loop moves next_orbit on as it raises the first marker, so
    // the second is set in the first marker's own cycle.
    next_orbit = first;
    do @(negedge clk); while (cycle != first);
    next_orbit = first + gap;
    while (cycle <= first + gap) @(posedge clk);

    next = number_at(first + gap + 1 + SLOT_CYCLES);
    wait_slots(6);
    expect_cut(number - 1, 0);
    expect_cut(number, 1);
    for (bit [31:0] skipped = number + 1; skipped != next; skipped++)
      expect_no_frame(skipped, "slot 0 of either marker");
    header = header0_for(next);
    expect_value("crossing ID after the second marker", header[43:32], SPEC_SLOT_CROSSINGS);
    expect_cut(next, 0);
    expect_clean(number);
    for (int i = 0; i < 3; i++) expect_clean(next + i);
    read_rows_cut(rows_cut);
    expect_value("ROWS_CUT after two markers", rows_cut, rows_cut_before + 1);
    expect_link_counters(losses, crc_errors);
    expect_unmasked();
    fixed_grid = 0;
    tx_finish_frames = 0;
    read_registers();
    $display("cycles simulated %0d", cycle);
    scenario_end(20);
  endtask

  // WINDOW 12 with links 0 to 8 leading by 16 and links 9 to 17 by 14, so
  // that their start-of-frame words of the first slot come before the
  // marker. Links 18 to 35 send nothing in that slot. Two first markers
  // after the sweep, at random phases of the slot counter. No link is seen
  // in slot 0 of such a marker, so its event is predicted, and every link
  // locks in slot 1 and is unmasked from the 17th frame after it. With
  // +restart=in_phase or +restart=moving, one first marker with every link
  // silent, then a resync and a restart marker on the slot boundary of the
  // old phase or moving the phase. Links 0 to 17 are silent from the resync
  // to the marker, and links 18 to 35 in the marker's slot. The model
  // decides which links are seen in the first slot, and the frames show it
  // in the count, the predicted flag and the masks 16 frames later.
  task automatic test_first_marker_lead();
    int window = 12;
    string restart = "";
    bit after_resync;
    longint marker;
    bit [31:0] data;
    bit [63:0] header;
    watchdog_cycles = 1500000;
    all_links(1);
    foreach (link_skew[l]) begin
      if (l < 9) link_skew[l] = LNK_SKEW_MAX;
      else if (l < 18) link_skew[l] = window + 2;
      else link_skew[l] = $urandom_range(window + 1);
    end
    void'($value$plusargs("restart=%s", restart));
    after_resync = (restart != "");
    tx_ahead = LNK_SKEW_MAX - window;
    for (int round = 0; round < (after_resync ? 1 : 2); round++) begin
      traffic_enable = 0;
      tx_anchored = 0;
      next_orbit = -1;
      clear_schedule_after(cycle);
      faults.delete();
      reset_dut();
      wait_sweep();
      write_reg("LNK_WINDOW", window);
      tx_window = window;
      fill_shadow(identity_bank(15'h0B00 + 15'(round), 1, 0), 0);
      for (int l = after_resync ? 0 : 18; l < NUM_LINKS; l++) begin
        fault_t fault;
        fault.slot = tx_slot;
        fault.link = l;
        fault.kind = F_OFF;
        faults.push_back(fault);
      end
      marker = cycle + 30 + $urandom_range(SLOT_CYCLES - 1);
      bc_phase = int'(marker % CYCLES_PER_CROSSING);
      traffic_enable = 1;
      $display("round %0d: first marker %0d cycles after the reset release", round,
               marker - reset_release);
      marker_at(marker);
      wait_slots(20);
      if (first_header0.size() == 0) fail("no frame after the first marker");
      else $display("round %0d: first event 0x%08h, predicted %0d", round, first_header0[0][31:0],
                    first_header0[0][HDR0_PREDICTED_BIT]);
      if (!after_resync && first_header0.size() >= 2) begin
        bit [31:0] loaded = first_header0[1][31:0];
        expect_value("number of the first event", first_header0[0][31:0], 0);
        expect_value("predicted flag of the first event", first_header0[0][HDR0_PREDICTED_BIT], 1);
        expect_value("predicted flag of the second event", first_header0[1][HDR0_PREDICTED_BIT],
                     0);
        void'(header0_for(loaded + 16));
        expect_value("masked links in frame 16 of slot 1", header1_for(loaded + 15)[35:0],
                     {NUM_LINKS{1'b1}});
        expect_value("masked links in frame 17 of slot 1", header1_for(loaded + 16)[35:0], 0);
      end
    end

    if (after_resync) begin
      bit move = (restart == "moving");
      resync_at = cycle + 5;
      for (int l = 0; l < 18; l++) link_on[l] = 0;
      wait_slots(3);
      marker = slot_start_ahead(2) - 1 + (move ? SLOT_CYCLES / 2 + 1 : 0);
      $display("restart marker in cycle %0d, %s", marker, move ? "moving the phase" : "in phase");
      next_orbit = marker;
      // links 0 to 17 come back with the first slot of the marker, which
      // links 18 to 35 leave out
      do @(negedge clk); while (cycle != marker - 1 - tx_ahead);
      for (int l = 0; l < 18; l++) link_on[l] = 1;
      for (int l = 18; l < NUM_LINKS; l++) begin
        fault_t fault;
        fault.slot = tx_slot;
        fault.link = l;
        fault.kind = F_OFF;
        faults.push_back(fault);
      end
      while (cycle <= marker) @(posedge clk);
      wait_slots(20);
      header = header0_for(number_at(marker + 1 + (move ? SLOT_CYCLES : 0)));
      expect_value("restart flag of the restart event", header[HDR0_RESTART_BIT], 1);
    end
    read_registers();
    $display("cycles simulated %0d", cycle);
    finish_test(40);
  endtask

  // A bridge write to BANK_CRC, with debug disable (+meet=disable) or a core
  // reset (+meet=reset) rising from one TCK period before its Update-DR
  // edge to 17.5 ns after it, in steps of 2.5 ns, so that it meets the
  // request on its way into the core or the answer on its way back. TCK
  // stops after the Update-DR edge until the outcome is polled. In four
  // more disable rounds the access waits behind a host write whose AW is
  // held back, and the disable comes 20 to 23 core cycles after the
  // controller enters Update-DR. A disabled access ends DISABLED with
  // nothing performed or with its own outcome. An access cut by the reset
  // ends FAILED or with its own outcome, and is never performed after it.
  // After half of the resets the next write is raised at once, while the
  // core side may still wait for the TCK domain.
  task automatic test_jtag_wait_meet();
    string meet = "disable";
    bit [31:0] data;
    bit [1:0] resp;
    bit [DBG_STATUS_W-1:0] status;
    int own = 0;
    int refused = 0;
    bit host_done;
    watchdog_cycles = 1000000;
    void'($value$plusargs("meet=%s", meet));
    reset_dut();
    wait_sweep();
    jtag_after_reset();
    for (int round = 0; round < ((meet == "disable") ? 20 : 16); round++) begin
      bit [31:0] value = {16'hE700, 16'(round)};
      bit [31:0] old_value = model.bank_crc;
      bit held = (round >= 16);
      int delay = round % 16;
      host_done = 1;
      if (held) begin
        host_done = 0;
        host_aw_hold = 1;
        fork
          begin
            axil_write(shadow_word($urandom_range(NUM_ROWS - 1), 6), $urandom, resp, 4'hF, 0, 0);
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
          if (meet == "disable") begin
            dbg_disable <= 1;
          end else begin
            accept_per_mille = 0;
            rst_n <= 0;
            repeat (2) @(posedge clk);
            rst_n <= 1;
            reset_release = cycle + 1;
          end
        end
      join
      repeat (30) @(posedge clk);
      host_aw_hold = 0;
      while (!host_done) @(posedge clk);

      if (meet == "disable") begin
        jtag_wait(reg_address("BANK_CRC"), status, data);
        if (status == DBG_ST_DONE) begin
          own++;
          void'(model.host_write(cycle, reg_address("BANK_CRC"), value, 4'hF));
        end else if (status == DBG_ST_DISABLED) begin
          refused++;
        end else begin
          fail($sformatf("round %0d: write met by debug disable ended %0d", round, status));
        end
        read_reg("BANK_CRC", data);
        dbg_disable <= 0;
        repeat (8) @(posedge clk);
      end else begin
        wait_sweep();
        if (round % 2 == 0) begin
          jtag_wait(reg_address("BANK_CRC"), status, data);
          if (status == DBG_ST_DONE) own++;
          else if (status == DBG_ST_FAILED) refused++;
          else fail($sformatf("round %0d: write met by a core reset ended %0d", round, status));
        end else begin
          value = ~value;
          jtag_write(reg_address("BANK_CRC"), value, status, 0);
          if (status == DBG_ST_DONE)
            void'(model.host_write(cycle, reg_address("BANK_CRC"), value, 4'hF));
          else if (status != DBG_ST_FAILED)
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
    read_registers();
    $display("cycles simulated %0d", cycle);
    dbg_finish(0);
  endtask

  function automatic bit hole_test(string name);
    case (name)
      "commit_write_pending", "bank_read_meet", "orbit_close_markers", "orbit_close_markers_gap1",
          "orbit_close_markers_gap2", "orbit_close_markers_gap3", "first_marker_lead",
          "jtag_wait_meet":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic test_orbit_close_markers();
    int gap = 1;
    void'($value$plusargs("gap=%d", gap));
    orbit_close_markers_at(gap);
  endtask

  task automatic test_orbit_close_markers_gap1();
    orbit_close_markers_at(1);
  endtask

  task automatic test_orbit_close_markers_gap2();
    orbit_close_markers_at(2);
  endtask

  task automatic test_orbit_close_markers_gap3();
    orbit_close_markers_at(3);
  endtask

  task automatic run_hole_test(string name);
    case (name)
      "commit_write_pending": test_commit_write_pending();
      "bank_read_meet": test_bank_read_meet();
      "orbit_close_markers": test_orbit_close_markers();
      "orbit_close_markers_gap1": test_orbit_close_markers_gap1();
      "orbit_close_markers_gap2": test_orbit_close_markers_gap2();
      "orbit_close_markers_gap3": test_orbit_close_markers_gap3();
      "first_marker_lead": test_first_marker_lead();
      "jtag_wait_meet": test_jtag_wait_meet();
      default: ;
    endcase
  endtask
