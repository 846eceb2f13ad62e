  // FRAME SATURATION STATE

  // CRC word of event number on output link k
  function automatic bit [63:0] crc_word_of(bit [31:0] number, int k);
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return '0;
    end
    return frame_of[number][k][OFM_FRAME_WORDS-1];
  endfunction

  function automatic void expect_overflow_frame(bit [31:0] number);
    bit [31:0] crc;
    if (!frame_of.exists(number)) begin
      fail($sformatf("no frame seen for event 0x%08h", number));
      return;
    end
    expect_value($sformatf("event 0x%08h ET overflow", number), sum_word_of(number, 0)[24], 1);
    for (int k = 0; k < OFM_LINKS; k++) begin
      expect_value($sformatf("event 0x%08h link %0d header bit 61", number, k),
                   frame_of[number][k][0][HDR0_SAT_BIT], 0);
      expect_value($sformatf("event 0x%08h link %0d CRC-word bits 63:32", number, k),
                   crc_word_of(number, k)[63:32], 1);
      crc = 32'h0;
      for (int w = 0; w < 2 + OFM_PAYLOAD_WORDS; w++) crc = crc32_word(crc, frame_of[number][k][w], 8);
      expect_value($sformatf("event 0x%08h link %0d CRC", number, k),
                   crc_word_of(number, k)[31:0], crc);
    end
  endfunction

  // Counters of one snapshot, read after a write to SNAPSHOT
  task automatic snapshot_counts(output bit [31:0] frames, output bit [31:0] saturations);
    write_reg("SNAPSHOT", 1);
    read_reg("FRAMES", frames, 1);
    read_reg("SATURATIONS", saturations, 1);
  endtask

  // INFLIGHT and SATURATIONS read at every few cycles, each read against the model
  task automatic sample_inflight();
    bit [31:0] data;
    repeat (SLOT_CYCLES / 6) begin
      read_reg("INFLIGHT", data);
      repeat ($urandom_range(1, 5)) @(posedge clk);
      read_reg("SATURATIONS", data);
    end
  endtask

  // ET overflow without a saturated tower in every event, across a bank switch
  task automatic test_sum_overflow_crc_flag();
    bit [31:0] number;
    bit [31:0] frames_before;
    bit [31:0] saturations_before;
    bit [31:0] frames_after;
    bit [31:0] saturations_after;
    bit [31:0] data;
    int outcome;
    int frames_base;
    longint start;
    amu_bank image;
    bit bank_before;
    watchdog_cycles = 600000;

    // towers at 510 under a unit slope stay below the tower limit, and an empty HT range
    // keeps the missing HT at zero
    clear_grid();
    foreach (grid[r, p]) grid[r][p][8:0] = TWR_ET_SAT - 1;
    scenario_start(sum_bank(15'h2100, 0, 63, 5, 4, 0));
    start_pads('0);
    accept_per_mille = 0;
    for (int p = 0; p < XTRIG_PORTS; p++)
      write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_SATURATION, XTRIG_PORT_LANE0 + p);
    write_reg_at("XTRIG_STRETCH", 3);

    // the links are unmasked after their first 16 frames, and every frame from then on
    // carries the overflow
    wait_slots(LNK_RECOVER_FRAMES + 4);

    // the port check starts between two pulses, so that none is seen half
    do @(posedge clk); while (xtrig.req_o !== '0);
    repeat (2 * (model.dbg.stretch + 1) + 1) @(posedge clk);
    foreach (pads[p]) pads[p].clear_counts();
    saturated_frames = 0;
    frames_base = frames_checked;
    port_check = 1;
    snapshot_counts(frames_before, saturations_before);

    // commit far enough ahead, INFLIGHT sampled through the drain of the old bank
    bank_before = model.active;
    image = sum_bank(15'h2101, 0, 63, 5, 4, 0);
    fill_shadow(image, 0);
    start = slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 4);
    number = number_at(start);
    commit(number);
    wait_armed();
    while (cycle < tag_of(start) - SLOT_CYCLES) @(posedge clk);
    repeat (4) sample_inflight();
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    wait_slots(4);

    expect_value("bank before the switch", header0_for(number - 1)[HDR0_BANK_BIT], bank_before);
    expect_value("bank of the named event", header0_for(number)[HDR0_BANK_BIT], !bank_before);
    expect_value("config after the switch", header0_for(number + 1)[58:44], 15'h2101);
    for (int d = -1; d <= 1; d++) expect_overflow_frame(number + d);

    snapshot_counts(frames_after, saturations_after);
    expect_value("SATURATIONS against FRAMES across the switch",
                 saturations_after - saturations_before, frames_after - frames_before);
    if (frames_after - frames_before < 3)
      fail($sformatf("%0d frames between the snapshots", frames_after - frames_before));
    read_reg("INFLIGHT", data);
    wait_quiet();
    read_reg("STATUS", data);
    expect_value("shadow writable after the drain", data[3], 1);

    // every CRC word raised lane 2, seen at the ports to the cycle
    port_check = 0;
    foreach (pads[p])
      expect_value($sformatf("port %0d triggers", p), pads[p].received, port_sent[p]);
    expect_value("frames with CRC-word bit 32", saturated_frames, frames_checked - frames_base);
    read_registers();
    if (in_suite) begin
      clear_routes();
      write_reg_at("XTRIG_STRETCH", 7);
    end
    scenario_end(24);
  endtask

  // DISPATCH

  function automatic bit frame_test(string name);
    return name == "sum_overflow_crc_flag";
  endfunction

  task automatic run_frame_test(string name);
    case (name)
      "sum_overflow_crc_flag": test_sum_overflow_crc_flag();
      default: ;
    endcase
  endtask
