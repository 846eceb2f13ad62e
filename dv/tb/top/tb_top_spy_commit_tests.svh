  // SPY FREEZES THAT NAME AN OLDER EVENT, COMMIT AFTER A RELOAD

  localparam integer FRAME_SPY_STEP = 40;     // transmitters number this much lower at each reload
  localparam integer COMMIT_RELOAD_STEP = 50;
  localparam integer COMMIT_RELOAD_AHEAD = 26;

  function automatic bit spy_commit_test(string name);
    case (name)
      "spy_freeze_older_abandoned", "frame_spy_freeze_older_abandoned", "commit_after_reload":
      return 1;
      default: return 0;
    endcase
  endfunction

  // Spy events of the slot that starts in cycle start
  function automatic longint input_opens(longint start);
    return tag_of(start) + 1;
  endfunction

  function automatic longint input_closes(longint start);
    return start + tx_window + 2 + LNK_DLY + NUM_ROWS - 1 + LNK_ERR_LAG;
  endfunction

  function automatic longint frame_closes(longint start);
    return start + tx_window + NUM_ROWS + 2 + LATENCY_FIXED;
  endfunction

  function automatic longint frame_opens(longint start);
    return frame_closes(start) - (OFM_FRAME_WORDS - 1);
  endfunction

  // An event open in cycle t + 1, when the spy takes a request of cycle t,
  // is abandoned by a spy that stops at once
  function automatic bit open_at_request(longint opens, longint closes, longint t);
    return opens <= t + 1 && t + 1 <= closes;
  endfunction

  function automatic int inputs_recorded();
    int count = 0;
    foreach (spy_inputs[n]) if (spy_inputs[n].entry >= 0) count++;
    return count;
  endfunction

  function automatic int frames_recorded();
    int count = 0;
    foreach (spy_frames[n]) if (spy_frames[n].entry >= 0) count++;
    return count;
  endfunction

  // Transmitters change their numbering from the slot that starts in cycle start
  task automatic renumber_from(longint start, int step);
    if (cycle >= start - 2 - tx_ahead) fail("numbering changed too late for its slot");
    while (cycle < start - SLOT_CYCLES / 2) @(posedge clk);
    tx_base += 32'(step);
  endtask

  task automatic write_taken_at(bit [15:0] address, bit [31:0] data, longint taken);
    longint accepted;
    axil_write_at(address, data, taken - 4, accepted);
    if (accepted != taken - 4)
      fail($sformatf("write to 0x%04h accepted in cycle %0d, planned %0d", address, accepted,
                     taken - 4));
  endtask

  // Saturation routed to the input spy freeze for the CRC word of one frame alone
  task automatic route_saturation_once(longint crc_word);
    write_taken_at(dbg_address("XTRIG_ROUTE", XTRIG_OUT_FREEZE_INPUT), 1 << XTRIG_IN_SATURATION,
                   crc_word - 16);
    write_taken_at(dbg_address("XTRIG_ROUTE", XTRIG_OUT_FREEZE_INPUT), 0, crc_word + 4);
  endtask

  // Number of the frame whose CRC word is sent in cycle crc_word
  task automatic wait_frame_number(longint crc_word, bit [31:0] number);
    if (cycle > crc_word) fail($sformatf("frame of cycle %0d already passed", crc_word));
    while (cycle <= crc_word + 1) @(posedge clk);
    expect_value($sformatf("number of the frame sent in cycle %0d", crc_word), last_number, number);
  endtask

  task automatic expect_spy_stop(string name, string event_name, bit lane, int entry,
                                 bit [31:0] number, int held);
    bit [31:0] status;
    bit [31:0] data;
    wait_spy_frozen(name, status);
    expect_value({name, " named by a lane"}, status[SPY_STATUS_LANE_BIT], lane);
    expect_value({name, " entry"}, status[SPY_STATUS_ENTRY_LSB+:SPY_ENTRY_W], entry);
    expect_value({name, " entries held"}, status[SPY_STATUS_HELD_LSB+:6], held);
    read_dbg(event_name, data);
    expect_value(event_name, data, number);
  endtask

  task automatic expect_input_entry_empty(int k);
    amu_axi_burst burst;
    bit [19:0] base = 20'(SPY_IN_ENTRY_BYTES * k);
    spy_read(base, SPY_IN_ROW_WORDS, burst);
    foreach (burst.resp[b])
      expect_value($sformatf("input spy entry %0d row 0 beat %0d response", k, b), burst.resp[b],
                   AXI_SLVERR);
    spy_read(base + 20'(SPY_IN_RECORD_OFFSET), SPY_REC_WORDS, burst);
    foreach (burst.resp[b])
      expect_value($sformatf("input spy entry %0d record beat %0d response", k, b), burst.resp[b],
                   AXI_SLVERR);
  endtask

  task automatic expect_frame_entry_empty(int k);
    amu_axi_burst burst;
    spy_read(20'(frame_spy_address(k, 0, 0)), OFM_FRAME_WORDS * OFM_LINKS, burst);
    foreach (burst.resp[b])
      expect_value($sformatf("frame spy entry %0d beat %0d response", k, b), burst.resp[b],
                   AXI_SLVERR);
  endtask

  // INPUT SPY STOPPED BY A REQUEST FOR AN EVENT IT NEVER RECORDED

  // Every event carries a saturated tower, and saturation is routed to the
  // input spy freeze for the CRC word of one frame at a time. The first
  // freeze names event n, which stops the spy at once. In the large build
  // n + 1 is open then and its entry is abandoned. The re-arm is taken one
  // cycle before the tagged record of event m, so m is never recorded, and
  // the second freeze names m. The spy must stop on the latest complete
  // event: n in the large build, where m + 1 is open, and m + 1 in the small
  // build, where it has closed.
  task automatic test_spy_freeze_older_abandoned();
    bit [31:0] status;
    longint first;
    longint later;
    longint request;
    bit [31:0] named;
    bit [31:0] number;
    int k;
    int entry;
    int held;
    bit abandoned_first;
    bit abandoned_later;

    scenario_start(identity_bank(15'h0D00, 1, 0));
    clear_grid();
    grid[3][5][8:0] = 511;
    scenario_wait(4);
    while (inputs_recorded() < SPY_ENTRIES + 2) wait_slots(1);
    read_dbg("ISPY_STATUS", status);
    expect_value("input spy state at the start", status[1:0], SPY_ARMED);

    // first freeze, at the CRC word of event n
    first = slot_start_ahead(3);
    named = number_at(first);
    request = frame_closes(first);
    abandoned_first = open_at_request(input_opens(first + SLOT_CYCLES),
                                      input_closes(first + SLOT_CYCLES), request);
    if (input_opens(first + 2 * SLOT_CYCLES) <= request + 1)
      fail("event n + 2 opens before the first freeze is taken");
    ispy_stop_number = named;
    ispy_stop_set = 1;
    $display("first freeze: saturation of event 0x%08h in cycle %0d, event after it %s", named,
             request, abandoned_first ? "open" : "closed");
    route_saturation_once(request);
    while (!spy_inputs.exists(named)) wait_slots(1);
    k = spy_inputs[named].entry;
    held = SPY_ENTRIES - int'(abandoned_first);
    expect_spy_stop("ISPY_STATUS", "ISPY_EVENT", 1, k, named, held);
    check_input_entry(k, named);
    if (abandoned_first) expect_input_entry_empty((k + 1) % SPY_ENTRIES);
    else begin
      while (!spy_inputs.exists(named + 1)) wait_slots(1);
      check_input_entry((k + 1) % SPY_ENTRIES, named + 1);
    end

    // re-arm one cycle before the tagged record of event m
    later = slot_start_ahead(2);
    number = number_at(later);
    write_taken_at(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_REARM_INPUT, input_opens(later) - 1);
    ispy_arm_at = input_opens(later) + 1;
    ispy_next = (k + 2) % SPY_ENTRIES;
    ispy_recording = 1;
    ispy_stop_number = number + 1;
    ispy_stop_set = 1;

    // second freeze, at the CRC word of event m
    request = frame_closes(later);
    abandoned_later = open_at_request(input_opens(later + SLOT_CYCLES),
                                      input_closes(later + SLOT_CYCLES), request);
    if (input_opens(later + 2 * SLOT_CYCLES) <= request + 1)
      fail("event m + 2 opens before the second freeze is taken");
    $display("re-arm before event 0x%08h, second freeze in cycle %0d, event after it %s",
             number, request, abandoned_later ? "open" : "closed");
    route_saturation_once(request);
    held = SPY_ENTRIES - int'(abandoned_first) - int'(abandoned_later);
    if (!abandoned_later) begin
      entry = (k + 2) % SPY_ENTRIES;
      while (!spy_inputs.exists(number + 1)) wait_slots(1);
      expect_spy_stop("ISPY_STATUS", "ISPY_EVENT", 1, entry, number + 1, held);
      check_input_entry(entry, number + 1);
      if (abandoned_first) expect_input_entry_empty((k + 1) % SPY_ENTRIES);
      else check_input_entry((k + 1) % SPY_ENTRIES, named + 1);
      check_input_entry(k, named);
    end else if (!abandoned_first) begin
      entry = (k + 1) % SPY_ENTRIES;
      expect_spy_stop("ISPY_STATUS", "ISPY_EVENT", 1, entry, named + 1, held);
      check_input_entry(entry, named + 1);
      expect_input_entry_empty((k + 2) % SPY_ENTRIES);
    end else begin
      expect_spy_stop("ISPY_STATUS", "ISPY_EVENT", 1, k, named, held);
      check_input_entry(k, named);
      expect_input_entry_empty((k + 1) % SPY_ENTRIES);
      expect_input_entry_empty((k + 2) % SPY_ENTRIES);
    end
    check_older_inputs(k, named, 2);

    // both freezes came from saturated frames
    wait_slots(2);
    expect_value("saturation bit of the frame of n", frame_of[named][0][OFM_FRAME_WORDS-1][32], 1);
    expect_value("saturation bit of the frame of m", frame_of[number][0][OFM_FRAME_WORDS-1][32], 1);

    write_reg_at("SPY_CTRL", 1 << SPY_CTRL_REARM_INPUT);
    ispy_arm_at = last_write_accept + 6;
    ispy_next = (k + 3) % SPY_ENTRIES;
    ispy_recording = 1;
    ispy_stop_set = 0;
    scenario_end(40);
  endtask

  // FRAME SPY STOPPED BY A REQUEST FOR AN OLDER EVENT

  // The transmitters number FRAME_SPY_STEP lower from event p, so the count
  // is reloaded at p + 1 and p + 1 takes a lower number than the frames
  // before it. A SPY_CTRL freeze of the frame spy taken while the frame of p
  // is open and p + 1 is the open input event names that lower number. The
  // spy stops at once on the frame of p - 1 and abandons the frame of p.
  // After a re-arm that misses the frame of m, the same is done with the
  // frame of m + 1 open, and the spy must stop again on the frame of p - 1.
  task automatic test_frame_spy_freeze_older_abandoned();
    bit [31:0] status;
    bit [31:0] data;
    longint first;
    longint later;
    longint low;
    longint high;
    longint request;
    bit [31:0] kept;
    bit [31:0] named;
    longint kept_closed;
    int k;

    scenario_start(identity_bank(15'h0D10, 1, 0));
    scenario_wait(4);
    while (frames_recorded() < SPY_ENTRIES + 2) wait_slots(1);
    read_dbg("FSPY_STATUS", status);
    expect_value("frame spy state at the start", status[1:0], SPY_ARMED);

    // first freeze, with the frame of p open
    first = slot_start_ahead(3);
    kept = number_at(first) - 1;
    named = number_at(first) - FRAME_SPY_STEP + 1;
    renumber_from(first, -FRAME_SPY_STEP);
    low = (frame_opens(first) > input_opens(first + SLOT_CYCLES)) ? frame_opens(first)
                                                                   : input_opens(first + SLOT_CYCLES);
    high = (frame_closes(first) < input_closes(first + SLOT_CYCLES)) ? frame_closes(first)
                                                                      : input_closes(first + SLOT_CYCLES);
    if (high - low < 4) fail("no cycle with the frame of p and the input event of p + 1 open");
    request = (low + high) / 2;
    while (!spy_frames.exists(kept) || spy_frames[kept].entry < 0) @(posedge clk);
    k = spy_frames[kept].entry;
    kept_closed = spy_frames[kept].closed;
    fspy_recording = 0;
    $display("first freeze: cycle %0d names 0x%08h, frame of 0x%08h open, 0x%08h in entry %0d",
             request, named, kept + 1, kept, k);
    write_taken_at(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_FREEZE_FRAME, request);
    wait_frame_number(frame_closes(first + SLOT_CYCLES), named);
    expect_spy_stop("FSPY_STATUS", "FSPY_EVENT", 0, k, kept, SPY_ENTRIES - 1);
    check_frame_entry(k, kept);
    check_frame_entry((k + SPY_ENTRIES - 1) % SPY_ENTRIES, kept - 1);
    expect_frame_entry_empty((k + 1) % SPY_ENTRIES);

    // numbering lower again from m + 1, then a re-arm that misses the frame of m
    later = slot_start_ahead(2);
    named = number_at(later) + 2 - FRAME_SPY_STEP;
    if (named == kept || !serial_ge(kept, named)) fail("second freeze names no older event");
    renumber_from(later + SLOT_CYCLES, -FRAME_SPY_STEP);
    write_taken_at(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_REARM_FRAME, frame_opens(later) - 1);
    fspy_arm_at = frame_opens(later) + 1;
    fspy_next = (k + 2) % SPY_ENTRIES;

    // second freeze, with the frame of m + 1 open in the entry after the abandoned one
    low = (frame_opens(later + SLOT_CYCLES) > input_opens(later + 2 * SLOT_CYCLES)) ?
        frame_opens(later + SLOT_CYCLES) : input_opens(later + 2 * SLOT_CYCLES);
    high = (frame_closes(later + SLOT_CYCLES) < input_closes(later + 2 * SLOT_CYCLES)) ?
        frame_closes(later + SLOT_CYCLES) : input_closes(later + 2 * SLOT_CYCLES);
    if (high - low < 4) fail("no cycle with the frame of m + 1 and the input event of m + 2 open");
    request = (low + high) / 2;
    $display("second freeze: cycle %0d names 0x%08h, frame of 0x%08h open", request, named,
             number_at(later) + 1 + FRAME_SPY_STEP);
    write_taken_at(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_FREEZE_FRAME, request);
    wait_frame_number(frame_closes(later + 2 * SLOT_CYCLES), named);
    expect_spy_stop("FSPY_STATUS", "FSPY_EVENT", 0, k, kept, SPY_ENTRIES - 2);
    if (spy_frames[kept].closed != kept_closed) fail("frame reference of p - 1 overwritten");
    check_frame_entry(k, kept);
    check_frame_entry((k + SPY_ENTRIES - 1) % SPY_ENTRIES, kept - 1);
    expect_frame_entry_empty((k + 1) % SPY_ENTRIES);
    expect_frame_entry_empty((k + 2) % SPY_ENTRIES);

    // numbering back above every number used so far
    renumber_from(slot_start_ahead(2), 2 * FRAME_SPY_STEP);
    write_reg_at("SPY_CTRL", 1 << SPY_CTRL_REARM_FRAME);
    fspy_arm_at = last_write_accept + 6;
    fspy_next = (k + 3) % SPY_ENTRIES;
    fspy_recording = 1;
    wait_slots(4);
    read_dbg("FSPY_STATUS", data);
    expect_value("frame spy state after the re-arm", data[1:0], SPY_ARMED);
    scenario_end(40);
  endtask

  // COMMIT AFTER THE COUNT IS RELOADED TO LOWER NUMBERS

  // The most recent entered event decides TOO_LATE, so a commit for a number
  // above it but below the events entered before the reload must be checked,
  // armed and switched at its event.
  task automatic test_commit_after_reload();
    int outcome;
    longint start;
    bit [31:0] highest;
    bit [31:0] number;
    bit [31:0] data;
    bit [31:0] refused;
    bit bank_before;

    scenario_start(identity_bank(15'h0E00, 1, 0));
    scenario_wait(20);
    fill_shadow(identity_bank(15'h0E01, 3, 1), 0);

    // transmitters number lower, and two votes one apart reload the count
    start = slot_start_ahead(2);
    highest = number_at(start);
    renumber_from(start, -COMMIT_RELOAD_STEP);
    wait_frame_number(frame_closes(start + SLOT_CYCLES), number_at(start + SLOT_CYCLES));
    expect_value("predicted flag after the reload", last_header0[HDR0_PREDICTED_BIT], 0);
    wait_slots(2);

    bank_before = model.active;
    read_reg("REFUSED_TOO_LATE", refused);
    start = slot_start_ahead(COMMIT_RELOAD_AHEAD);
    number = number_at(start);
    if (!serial_ge(highest, number)) fail("E is not below the numbers entered before the reload");
    $display("commit for 0x%08h, the count reloaded below 0x%08h", number, highest);
    commit(number);
    read_reg("COMMIT_STATUS", data);
    expect_value("outcome after the commit", data[3:0], OUTCOME_CHECKING);
    read_reg("STATUS", data);
    expect_value("commit state after the commit", data[5:4], COMMIT_CHECKING);
    wait_armed();
    read_reg("STATUS", data);
    expect_value("commit state after the check", data[5:4], COMMIT_ARMED);
    wait_commit_done(outcome);
    expect_value("outcome", outcome, OUTCOME_SWITCHED);
    read_reg("REFUSED_TOO_LATE", data);
    expect_value("REFUSED_TOO_LATE", data, refused);
    while (cycle <= frame_closes(start) + 1) @(posedge clk);
    expect_value("bank of the named event", header0_for(number)[59], !bank_before);
    expect_value("config of the named event", header0_for(number)[58:44], 15'h0E01);
    expect_value("bank of the event before", header0_for(number - 1)[59], bank_before);

    // numbering back above every number used so far
    renumber_from(slot_start_ahead(2), COMMIT_RELOAD_STEP);
    wait_slots(4);
    scenario_end(20);
  endtask

  task automatic run_spy_commit_test(string name);
    case (name)
      "spy_freeze_older_abandoned": test_spy_freeze_older_abandoned();
      "frame_spy_freeze_older_abandoned": test_frame_spy_freeze_older_abandoned();
      "commit_after_reload": test_commit_after_reload();
      default: ;
    endcase
  endtask
