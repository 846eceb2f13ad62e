  // CROSS-TRIGGER AND SPY REFERENCE

  amu_xtrig_pad pads[XTRIG_PORTS];
  bit pads_started = 0;

  // Events as the links sent them, by event number
  typedef struct {
    bit [31:0] rows[NUM_ROWS][NUM_LINKS];
    bit [NUM_LINKS-1:0] ctrl[NUM_ROWS];
    bit [63:0] record[SPY_REC_WORDS];
    longint opened;               // tagged record
    longint closed;               // error record
    int entry;
  } spy_input_t;
  spy_input_t spy_inputs[bit [31:0]];

  typedef struct {
    bit [63:0] words[OFM_LINKS][OFM_FRAME_WORDS];
    longint opened;
    longint closed;
    int entry;
  } spy_frame_t;
  spy_frame_t spy_frames[bit [31:0]];

  // Entry pointers of the two spies, as the tests freeze and re-arm them
  bit ispy_recording = 1;
  int ispy_next = 0;
  bit [31:0] ispy_stop_number;
  bit ispy_stop_set = 0;
  longint ispy_arm_at = 0;
  bit fspy_recording = 1;
  int fspy_next = 0;
  bit [31:0] fspy_stop_number;
  bit fspy_stop_set = 0;
  longint fspy_arm_at = 0;

  // Sink copy for the frame spy
  int dbg_frame_index = -1;
  bit [63:0] dbg_frame[OFM_LINKS][OFM_FRAME_WORDS];
  longint dbg_frame_start;

  // Lane inputs seen at the pins
  bit lane_in[XTRIG_LANES];
  bit lane_in_last[XTRIG_LANES];
  bit lane_out[XTRIG_LANES];
  int saturated_frames = 0;

  // Wire-OR port reference: request level, busy end and held trigger
  bit port_check = 0;
  longint port_high_from[XTRIG_PORTS];
  longint port_high_to[XTRIG_PORTS];
  longint port_busy_to[XTRIG_PORTS];
  bit port_held[XTRIG_PORTS];
  int port_lost[XTRIG_PORTS];
  int port_sent[XTRIG_PORTS];

  function automatic void spy_reset();
    spy_inputs.delete();
    spy_frames.delete();
    ispy_recording = 1;
    ispy_next = 0;
    ispy_stop_set = 0;
    ispy_arm_at = 0;
    fspy_recording = 1;
    fspy_next = 0;
    fspy_stop_set = 0;
    fspy_arm_at = 0;
    dbg_frame_index = -1;
    foreach (port_held[p]) begin
      port_high_from[p] = -1;
      port_high_to[p] = -1;
      port_busy_to[p] = -1;
      port_held[p] = 0;
      port_lost[p] = 0;
      port_sent[p] = 0;
    end
    foreach (lane_in_last[i]) lane_in_last[i] = 0;
  endfunction

  function automatic bit [63:0] record_word0(amu_event ev);
    bit [63:0] word = '0;
    word[31:0] = ev.number;
    word[43:32] = ev.bcid;
    word[58:44] = ev.cfg.config_id;
    word[59] = ev.bank;
    word[60] = ev.predicted;
    word[62] = |ev.errored;
    word[63] = ev.restart;
    return word;
  endfunction

  // Rows of an event, deskewed by the skew each link locked with
  function automatic void capture_input(amu_event ev);
    spy_input_t entry;
    bit [31:0] data;
    longint first;
    for (int l = 0; l < NUM_LINKS; l++) begin
      first = ev.slot_start + ev.window - model.skew[l] + 2;
      for (int r = 0; r < NUM_ROWS; r++) begin
        entry.ctrl[r][l] = model.word_at(first + r, l, data);
        entry.rows[r][l] = data;
      end
    end
    entry.record[0] = record_word0(ev);
    entry.record[1] = {28'h0, ev.mask};
    entry.record[2] = {27'h0, ev.cut, ev.errored};
    entry.opened = ev.tag_cycle + 1;
    entry.closed = ev.slot_start + ev.window + 2 + LNK_DLY + NUM_ROWS - 1 + LNK_ERR_LAG;
    entry.entry = -1;
    if (ispy_recording && entry.opened >= ispy_arm_at) begin
      entry.entry = ispy_next;
      ispy_next = (ispy_next + 1) % SPY_ENTRIES;
      if (ispy_stop_set && ev.number == ispy_stop_number) ispy_recording = 0;
    end
    spy_inputs[ev.number] = entry;
  endfunction

  function automatic void capture_frame(longint c);
    spy_frame_t entry;
    bit [31:0] number = dbg_frame[0][0][31:0];
    entry.words = dbg_frame;
    entry.opened = dbg_frame_start;
    entry.closed = c;
    entry.entry = -1;
    if (fspy_recording && entry.opened >= fspy_arm_at) begin
      entry.entry = fspy_next;
      fspy_next = (fspy_next + 1) % SPY_ENTRIES;
      if (fspy_stop_set && number == fspy_stop_number) fspy_recording = 0;
    end
    spy_frames[number] = entry;
  endfunction

  // Called from dbg_cycle in every cycle out of reset
  function automatic void xtrig_cycle(longint c);
    bit all_valid = (ofm_valid === {OFM_LINKS{1'b1}});
    bit crc_word = 0;

    foreach (model.flight[i])
      if (c == model.flight[i].trailer_cycle + 2) capture_input(model.flight[i]);

    if (all_valid && ofm_sof[0] === 1'b1) begin
      dbg_frame_index = 0;
      dbg_frame_start = c;
    end
    if (all_valid && dbg_frame_index >= 0) begin
      for (int k = 0; k < OFM_LINKS; k++)
        dbg_frame[k][dbg_frame_index] = ofm_data[k*OFM_W+:OFM_W];
      dbg_frame_index++;
      if (dbg_frame_index == OFM_FRAME_WORDS) begin
        crc_word = 1;
        capture_frame(c);
        dbg_frame_index = -1;
      end
    end

    // lanes 2 and 3, the two inputs a pin shows to the cycle
    foreach (lane_in[i]) lane_in[i] = 0;
    lane_in[XTRIG_IN_SATURATION] = crc_word && dbg_frame[0][OFM_FRAME_WORDS-1][32];
    lane_in[XTRIG_IN_ACCEPT] = tmg_accept;
    if (lane_in[XTRIG_IN_SATURATION]) saturated_frames++;
    foreach (lane_out[j]) begin
      lane_out[j] = 0;
      foreach (lane_in_last[i]) if (lane_in_last[i] && model.dbg.route[j][i]) lane_out[j] = 1;
    end
    lane_in_last = lane_in;
    if (port_check) port_cycle(c);
  endfunction

  // Wire-OR ports against the pins, from lanes 2 and 3 only. The routes act
  // here from the host's acceptance and in the debug block from the cycle
  // after it takes the write, so routes are written before port_check is set.
  function automatic void port_cycle(longint c);
    int length = model.dbg.stretch + 1;
    for (int p = 0; p < XTRIG_PORTS; p++) begin
      bit expected;
      if (model.dbg.mode[p]) continue;
      if (port_held[p] && c == port_busy_to[p] + 1) begin
        port_held[p] = 0;
        port_high_from[p] = c;
        port_high_to[p] = c + length - 1;
        port_busy_to[p] = c + 2 * length - 1;
        port_sent[p]++;
      end
      if (lane_out[XTRIG_PORT_LANE0+p]) begin
        if (c > port_busy_to[p]) begin
          port_high_from[p] = c + 1;
          port_high_to[p] = c + length;
          port_busy_to[p] = c + 2 * length;
          port_sent[p]++;
        end else if (!port_held[p]) port_held[p] = 1;
        else port_lost[p]++;
      end
      expected = (c >= port_high_from[p] && c <= port_high_to[p]);
      if (xtrig.req_o[p] !== expected)
        fail($sformatf("xtrig_req_o[%0d] %b, expected %b", p, xtrig.req_o[p], expected));
    end
  endfunction

  task automatic start_pads(bit [XTRIG_PORTS-1:0] mode);
    for (int p = 0; p < XTRIG_PORTS; p++) begin
      if (!pads_started) begin
        pads[p] = new(xtrig, p);
        fork
          automatic amu_xtrig_pad pad = pads[p];
          pad.watch();
        join_none
      end
      pads[p].set_mode(mode[p] ? PAD_FOUR_PHASE : PAD_WIRE_OR);
      pads[p].clear_counts();
    end
    pads_started = 1;
    write_reg_at("XTRIG_MODE", mode);
  endtask

  // DEBUG REGISTERS BY NAME
  function automatic bit [15:0] dbg_address(string name, int index = 0);
    case (name)
      "XTRIG_ROUTE": return 16'h1000 + 16'(4 * index);
      "XTRIG_MODE": return 16'h1020;
      "XTRIG_STRETCH": return 16'h1024;
      "IRQ_STATUS": return 16'h1028;
      "IRQ_ENABLE": return 16'h102C;
      "SPY_CTRL": return 16'h1030;
      "XTRIG_STATUS": return 16'h1034;
      "ISPY_STATUS": return 16'h1038;
      "ISPY_EVENT": return 16'h103C;
      "FSPY_STATUS": return 16'h1040;
      "FSPY_EVENT": return 16'h1044;
      "XTRIG_LOST": return 16'h1048 + 16'(4 * index);
      default: fail($sformatf("no debug register %s", name));
    endcase
    return 16'hFFFF;
  endfunction

  task automatic write_reg_at(string name, bit [31:0] data, int index = 0);
    bit [1:0] resp;
    axil_write(dbg_address(name, index), data, resp);
    if (resp != RESP_OKAY) fail($sformatf("write to %s refused", name));
  endtask

  task automatic read_dbg(string name, output bit [31:0] data, input int index = 0);
    bit [1:0] resp;
    axil_read(dbg_address(name, index), data, resp);
    if (resp != RESP_OKAY) fail($sformatf("read of %s refused", name));
  endtask

  // Every route cleared, and the debug registers written at their reset values
  task automatic clear_routes();
    for (int j = 0; j < XTRIG_LANES; j++) write_reg_at("XTRIG_ROUTE", 0, j);
  endtask

  // One accept strobe, on the next crossing strobe
  task automatic pulse_accept();
    @(negedge clk);
    accept_per_mille = 1000;
    @(posedge clk iff tmg_accept === 1'b1);
    @(negedge clk);
    accept_per_mille = 0;
  endtask

  task automatic wait_spy_frozen(string name, output bit [31:0] status, input int tries = 200);
    int n = 0;
    do begin
      repeat (SLOT_CYCLES / 2) @(posedge clk);
      read_dbg(name, status);
      n++;
    end while (status[1:0] != SPY_FROZEN && n < tries);
    if (status[1:0] != SPY_FROZEN) fail($sformatf("%s not frozen: 0x%08h", name, status));
  endtask

  // SPY READS

  task automatic spy_read(bit [19:0] address, int beats, output amu_axi_burst burst);
    spy_master.read(4'($urandom), address, beats, burst);
    if (burst.data.size() != beats)
      fail($sformatf("spy read at 0x%05h: %0d beats of %0d", address, burst.data.size(), beats));
  endtask

  // Entry k of the input spy against the rows the links sent for the event
  task automatic check_input_entry(int k, bit [31:0] number);
    amu_axi_burst burst;
    spy_input_t expected;
    bit [19:0] base = 20'(SPY_IN_ENTRY_BYTES * k);
    int mismatches = 0;
    if (!spy_inputs.exists(number)) begin
      fail($sformatf("no link record of event 0x%08h", number));
      return;
    end
    expected = spy_inputs[number];
    spy_entries_checked++;
    for (int r = 0; r < NUM_ROWS; r++) begin
      spy_read(base + 20'(SPY_IN_ROW_BYTES * r), SPY_IN_ROW_WORDS, burst);
      for (int w = 0; w < SPY_IN_ROW_WORDS && w < burst.data.size(); w++) begin
        bit [63:0] word = (w < NUM_LINKS / 2) ?
            {expected.rows[r][2*w+1], expected.rows[r][2*w]} : {28'h0, expected.ctrl[r]};
        if (burst.resp[w] !== AXI_OKAY || burst.data[w] !== word) begin
          mismatches++;
          if (mismatches <= 4)
            fail($sformatf("input spy entry %0d event 0x%08h row %0d word %0d: 0x%016h resp %0d, sent 0x%016h",
                           k, number, r, w, burst.data[w], burst.resp[w], word));
        end
      end
    end
    spy_read(base + 20'(SPY_IN_RECORD_OFFSET), SPY_REC_WORDS, burst);
    for (int w = 0; w < SPY_REC_WORDS && w < burst.data.size(); w++)
      if (burst.resp[w] !== AXI_OKAY || burst.data[w] !== expected.record[w])
        fail($sformatf("input spy entry %0d event 0x%08h record word %0d: 0x%016h, expected 0x%016h",
                       k, number, w, burst.data[w], expected.record[w]));
  endtask

  task automatic check_frame_entry(int k, bit [31:0] number);
    amu_axi_burst burst;
    spy_frame_t expected;
    if (!spy_frames.exists(number)) begin
      fail($sformatf("no frame of event 0x%08h at the sink", number));
      return;
    end
    expected = spy_frames[number];
    spy_entries_checked++;
    spy_read(20'(frame_spy_address(k, 0, 0)), OFM_FRAME_WORDS * 4, burst);
    for (int w = 0; w < OFM_FRAME_WORDS; w++)
      for (int l = 0; l < OFM_LINKS; l++) begin
        int beat = (frame_spy_address(k, w, l) - frame_spy_address(k, 0, 0)) / 8;
        if (beat < burst.data.size() &&
            (burst.resp[beat] !== AXI_OKAY || burst.data[beat] !== expected.words[l][w]))
          fail($sformatf("frame spy entry %0d event 0x%08h link %0d word %0d: 0x%016h resp %0d, sent 0x%016h",
                         k, number, l, w, burst.data[beat], burst.resp[beat],
                         expected.words[l][w]));
      end
  endtask

  // Entries before the named one, recorded events in order
  task automatic check_older_inputs(int k, bit [31:0] number, int count);
    for (int i = 1; i <= count; i++)
      if (spy_inputs.exists(number - i) && spy_inputs[number-i].entry >= 0)
        check_input_entry((k - i + SPY_ENTRIES) % SPY_ENTRIES, number - i);
  endtask

  // The event a SPY_CTRL freeze or a timing-only lane names in cycle t: the
  // input spy event open then, or else the next one tagged
  function automatic bit [31:0] event_named_at(longint t);
    longint best = -1;
    bit [31:0] number = 0;
    foreach (spy_inputs[n])
      if (spy_inputs[n].closed >= t && (best < 0 || spy_inputs[n].opened < best)) begin
        best = spy_inputs[n].opened;
        number = n;
      end
    return number;
  endfunction

  // CROSS-TRIGGER AND SPY TESTS

  // A link error freezes the input spy on its own event
  task automatic test_spy_link_error();
    bit [31:0] status;
    bit [31:0] data;
    longint start;
    bit [31:0] number;
    int link;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_LINK_ERROR, XTRIG_OUT_FREEZE_INPUT);
    for (int round = 0; round < 3; round++) begin
      wait_slots(36);
      start = slot_start_ahead(3);
      number = number_at(start);
      link = $urandom_range(NUM_LINKS - 1);
      add_fault(start, link, (round == 1) ? F_ROW_CTRL : F_CRC, (round == 1) ? 7 : 0);
      ispy_stop_number = number;
      ispy_stop_set = 1;
      wait_spy_frozen("ISPY_STATUS", status);
      expect_value("input spy named by lane 0", status[SPY_STATUS_LANE_BIT], 1);
      read_dbg("ISPY_EVENT", data);
      expect_value("input spy event", data, number);
      if (spy_inputs.exists(number)) begin
        expect_value("input spy entry", status[12:8], spy_inputs[number].entry);
        expect_value("errored link in the record", spy_inputs[number].record[2][link], 1);
      end
      expect_value("input spy entries held", status[21:16], SPY_ENTRIES);
      check_input_entry(status[12:8], number);
      check_older_inputs(status[12:8], number, 3);
      // re-arm, and wait out the link's recovery before the next round
      write_reg_at("SPY_CTRL", 1 << SPY_CTRL_REARM_INPUT);
      ispy_arm_at = last_write_accept + 6;
      ispy_recording = 1;
      ispy_stop_set = 0;
    end
    read_registers();
    dbg_finish(40);
  endtask

  // A commit freezes the frame spy, and the frame read back is the one the sink received
  task automatic test_spy_commit();
    bit [31:0] status;
    bit [31:0] data;
    bit [31:0] event_number;
    int outcome;
    amu_bank image;
    longint accepted;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    // after the switch of the first bank
    wait_slots(4);
    write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_COMMIT, XTRIG_OUT_FREEZE_FRAME);
    for (int round = 0; round < 2; round++) begin
      wait_slots(36);
      image = next_image(2);
      fill_shadow(image, 0);
      event_number = number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 6));
      fspy_stop_set = 0;
      axil_write_at(reg_address("COMMIT"), event_number, cycle + 1, accepted);
      wait_commit_done(outcome);
      expect_value("commit outcome", outcome, OUTCOME_SWITCHED);
      wait_spy_frozen("FSPY_STATUS", status);
      expect_value("frame spy named by lane 1", status[SPY_STATUS_LANE_BIT], 1);
      read_dbg("FSPY_EVENT", data);
      expect_value("frame spy stopped on the switching event", data, event_number);
      check_frame_entry(status[12:8], data);
      for (int i = 1; i <= 3; i++)
        check_frame_entry((status[12:8] - i + SPY_ENTRIES) % SPY_ENTRIES, data - i);
      write_reg_at("SPY_CTRL", 1 << SPY_CTRL_REARM_FRAME);
    end
    read_registers();
    dbg_finish(40);
  endtask

  // SPY_CTRL freezes taken between events name the next event
  task automatic test_spy_freeze_between();
    bit [31:0] status;
    bit [31:0] data;
    longint start;
    longint closed;
    longint accepted;
    longint taken;
    bit [31:0] number;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    for (int round = 0; round < 4; round++) begin
      wait_slots(36);
      wait_quiet();
      start = slot_start_ahead(2);
      // error record of the event before, then a write taken halfway to the next tagged record
      closed = start - SLOT_CYCLES + tx_window + 2 + LNK_DLY + NUM_ROWS - 1 + LNK_ERR_LAG;
      taken = (closed + start + tx_window + LNK_DLY + 1) / 2;
      number = number_at(start);
      ispy_stop_number = number;
      ispy_stop_set = 1;
      fspy_stop_set = 0;
      axil_write_at(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_FREEZE_INPUT, taken - 4, accepted);
      wait_spy_frozen("ISPY_STATUS", status);
      expect_value("input spy named by SPY_CTRL", status[SPY_STATUS_LANE_BIT], 0);
      read_dbg("ISPY_EVENT", data);
      expect_value("input spy event after a freeze between events", data, number);
      check_input_entry(status[12:8], data);

      // the frame spy, between two frames
      wait_quiet();
      axil_write_at(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_FREEZE_FRAME, cycle + 2, accepted);
      wait_spy_frozen("FSPY_STATUS", status);
      read_dbg("FSPY_EVENT", data);
      expect_value("frame spy event", data, event_named_at(accepted + 4));
      check_frame_entry(status[12:8], data);
      write_reg_at("SPY_CTRL", (1 << SPY_CTRL_REARM_INPUT) | (1 << SPY_CTRL_REARM_FRAME));
      ispy_arm_at = last_write_accept + 6;
      fspy_arm_at = last_write_accept + 6;
      ispy_recording = 1;
      fspy_recording = 1;
      ispy_stop_set = 0;
    end
    dbg_finish(40);
  endtask

  // SLVERR beats, burst lengths, IDs and write bursts on the spy port
  task automatic test_spy_slverr();
    amu_axi_burst bursts[$];
    amu_axi_burst burst;
    bit [31:0] status;
    bit [63:0] data[$];
    bit [19:0] address;
    watchdog_cycles = 1500000;
    for (int k = 0; k < SPY_ENTRIES; k++)
      for (int w = 0; w < 16; w++)
        for (int l = 0; l < OFM_LINKS; l++)
          if (amu_regs_offset("SPY_FRAME", k, 4 * w + l) != frame_spy_address(k, w, l))
            fail($sformatf("header frame spy address of entry %0d word %0d link %0d: 0x%05h",
                           k, w, l, amu_regs_offset("SPY_FRAME", k, 4 * w + l)));
    bring_up(random_bank());
    spy_master.rready_per_mille = 500;

    // nothing frozen: every beat SLVERR with zero data
    for (int i = 0; i < 12; i++) begin
      address = 20'($urandom);
      bursts.push_back(spy_master.read_start(4'(i), address, $urandom_range(1, 64)));
    end
    foreach (bursts[i]) begin
      spy_master.wait_done(bursts[i]);
      foreach (bursts[i].resp[b])
        if (bursts[i].resp[b] !== AXI_SLVERR || bursts[i].data[b] !== '0)
          fail($sformatf("read of a spy not frozen at 0x%05h beat %0d: resp %0d data 0x%016h",
                         bursts[i].address, b, bursts[i].resp[b], bursts[i].data[b]));
    end

    // every write burst SLVERR after all its data
    for (int i = 0; i < 8; i++) begin
      data.delete();
      repeat ($urandom_range(1, 20)) data.push_back({$urandom, $urandom});
      spy_master.write(4'($urandom), 20'($urandom), data, burst);
      if (burst.resp.size() > 0) expect_value("write burst response", burst.resp[0], AXI_SLVERR);
    end

    // frozen spies: beats in the map answer OKAY, gaps and the rest SLVERR
    write_reg_at("SPY_CTRL", (1 << SPY_CTRL_FREEZE_INPUT) | (1 << SPY_CTRL_FREEZE_FRAME));
    wait_spy_frozen("ISPY_STATUS", status);
    wait_spy_frozen("FSPY_STATUS", status);
    // a row, its flag word and the gap after it
    spy_read(20'(SPY_IN_ROW_BYTES), SPY_IN_ROW_BYTES / 8, burst);
    foreach (burst.resp[b])
      expect_value($sformatf("row beat %0d", b), burst.resp[b],
                   (b < SPY_IN_ROW_WORDS) ? AXI_OKAY : AXI_SLVERR);
    // past the last row to the record
    spy_read(20'(SPY_IN_ROW_BYTES * NUM_ROWS), 4, burst);
    foreach (burst.resp[b]) expect_value("beat beyond the rows", burst.resp[b], AXI_SLVERR);
    spy_read(20'(SPY_IN_RECORD_OFFSET), SPY_REC_WORDS + 2, burst);
    foreach (burst.resp[b])
      expect_value($sformatf("record beat %0d", b), burst.resp[b],
                   (b < SPY_REC_WORDS) ? AXI_OKAY : AXI_SLVERR);
    // a frame entry and the gap words past the frame, up to the next entry
    spy_read(20'(frame_spy_address(0, 0, 0)),
             (frame_spy_address(1, 0, 0) - frame_spy_address(0, 0, 0)) / 8, burst);
    foreach (burst.resp[b]) begin
      int entry;
      int word;
      int link;
      bit in_map = frame_spy_decode(frame_spy_address(0, 0, 0) + 8 * b, entry, word, link);
      expect_value($sformatf("frame beat %0d", b), burst.resp[b], in_map ? AXI_OKAY : AXI_SLVERR);
    end
    // past the last entry
    spy_read(20'(frame_spy_address(SPY_ENTRIES, 0, 0)), 2, burst);
    foreach (burst.resp[b]) expect_value("beat past the frame spy", burst.resp[b], AXI_SLVERR);
    // between the spies, and a burst that wraps at the top of the space
    spy_read(20'h7FFF8, 2, burst);
    expect_value("beat at the end of the input spy space", burst.resp[0], AXI_SLVERR);
    spy_read(20'hFFFF8, 3, burst);
    foreach (burst.resp[b]) expect_value("wrapped beat", burst.resp[b], (b == 0) ? AXI_SLVERR : AXI_OKAY);
    // a long burst with a write beside it
    fork
      spy_read(20'(SPY_FRAME_BASE), 256, burst);
      begin
        amu_axi_burst write_burst;
        data.delete();
        repeat (16) data.push_back('0);
        spy_master.write(4'hA, 20'h0, data, write_burst);
      end
    join
    dbg_finish(10);
  endtask

  // Core reset in the middle of a spy burst, and a read whose AR is valid
  // from the first cycle after the release
  task automatic test_spy_reset();
    amu_axi_burst long_burst;
    amu_axi_burst burst;
    bit [31:0] status;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    for (int round = 0; round < 4; round++) begin
      write_reg_at("SPY_CTRL", (1 << SPY_CTRL_FREEZE_INPUT) | (1 << SPY_CTRL_FREEZE_FRAME));
      wait_spy_frozen("ISPY_STATUS", status);
      spy_master.rready_per_mille = 200;
      long_burst = spy_master.read_start(4'h3, 20'(SPY_FRAME_BASE), 256);
      repeat ($urandom_range(10, 300)) @(posedge clk);
      accept_per_mille = 0;
      rst_n <= 0;
      repeat ($urandom_range(1, 5)) @(posedge clk);
      rst_n <= 1;
      reset_release = cycle + 1;
      spy_master.rready_per_mille = 700;
      spy_read_at_release(4'h5, 4, burst);
      read_reg("STATUS", status);
      fill_shadow(identity_bank(15'h0A00 + 15'(round), 1, 0), 0);
      commit(tx_base + 32'(tx_slot) + 2);
      wait_armed();
      start_orbit();
      wait_slots(4);
    end
    wait_slots(20);
    read_registers();
    dbg_finish(18);
  endtask

  // A read of spy entry 0, called at the edge after which rst_n rises. The
  // core is released at the second edge after the rise, so AR is raised there
  // and first seen at the third edge, the first at which the port may raise
  // arready. The spies are armed after a reset, so every beat answers SLVERR.
  task automatic spy_read_at_release(bit [3:0] id, int length, output amu_axi_burst burst);
    longint rise;

    // Queued after the master's step of this edge, which still sees rst_n
    // low and would drop the burst
    #1;
    rise = spy_master.cycle;
    burst = spy_master.read_start_at(id, 20'h0, length, rise + 2);
    spy_master.wait_done(burst);
    expect_value("edge of the first AR valid after the reset", burst.ar_seen_cycle - rise, 3);
    expect_value("beats of the read after the reset", burst.resp.size(), length);
    foreach (burst.resp[b]) expect_value("read after the reset", burst.resp[b], AXI_SLVERR);
  endtask

  // A new pulse length while the ports are idle. The port model takes the
  // stretch as the host's write was accepted, and both lengths of a trigger
  // at the start of its pulse. The port takes each length from the stretch
  // of the cycle before the pulse or the gap begins, so the bench writes the
  // stretch only while no port is busy.
  task automatic set_stretch_idle(int stretch);
    accept_per_mille = 0;
    grid[5][9][8:0] = 0;
    wait_slots(4);
    write_reg_at("XTRIG_STRETCH", stretch);
    repeat (8) @(posedge clk);
    grid[5][9][8:0] = 511;
  endtask

  // Saturation and accept routed to each port in wire-OR mode, checked to the cycle
  task automatic test_xtrig_wire_or();
    bit [31:0] data;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    start_pads('0);
    accept_per_mille = 0;
    clear_grid();
    for (int p = 0; p < XTRIG_PORTS; p++)
      write_reg_at("XTRIG_ROUTE", (p % 2 == 0) ? (1 << XTRIG_IN_ACCEPT)
                                               : ((1 << XTRIG_IN_ACCEPT) | (1 << XTRIG_IN_SATURATION)),
                   XTRIG_PORT_LANE0 + p);
    set_stretch_idle(3);
    port_check = 1;
    // single accepts, then bursts that fill the held slot and drop the rest
    repeat (6) begin
      pulse_accept();
      repeat ($urandom_range(20, 60)) @(posedge clk);
    end
    accept_per_mille = 900;
    wait_slots(6);
    // pulses longer than the strobe spacing, so that triggers are held and dropped
    set_stretch_idle(7);
    accept_per_mille = 900;
    wait_slots(6);
    set_stretch_idle(20);
    accept_per_mille = 500;
    wait_slots(6);
    set_stretch_idle(0);
    accept_per_mille = 300;
    wait_slots(6);
    accept_per_mille = 0;
    grid[5][9][8:0] = 0;
    wait_slots(4);
    for (int p = 0; p < XTRIG_PORTS; p++) begin
      $display("port %0d: %0d triggers sent, %0d dropped", p, port_sent[p], port_lost[p]);
      read_dbg("XTRIG_LOST", data, p);
      expect_value($sformatf("XTRIG_LOST(%0d)", p), data, port_lost[p]);
      expect_value($sformatf("port %0d triggers at the remote", p), pads[p].received, port_sent[p]);
      if (port_sent[p] > 0 && pads[p].received == port_sent[p]) cover_port(0, 0);
    end
    port_check = 0;
    read_registers();
    dbg_finish(18);
  endtask

  // Point-to-point: each port once, then a slow remote that holds one and drops the rest
  task automatic test_xtrig_p2p();
    bit [31:0] data;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    start_pads('1);
    accept_per_mille = 0;
    for (int p = 0; p < XTRIG_PORTS; p++)
      write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_ACCEPT, XTRIG_PORT_LANE0 + p);
    pads[2].ack_min_ns = 2000;
    pads[2].ack_max_ns = 3000;
    // triggers far apart: every one arrives
    repeat (4) begin
      pulse_accept();
      repeat (2000) @(posedge clk);
    end
    foreach (pads[p]) begin
      expect_value($sformatf("port %0d requests", p), pads[p].received, 4);
      if (pads[p].received == 4) cover_port(1, 0);
    end
    // five triggers while port 2 waits for its acknowledge
    pads[2].clear_counts();
    repeat (5) pulse_accept();
    repeat (4000) @(posedge clk);
    expect_value("slow port requests", pads[2].received, 2);
    read_dbg("XTRIG_LOST", data, 2);
    expect_value("slow port XTRIG_LOST", data, 3);

    // saturation to every port, one saturated frame a slot
    clear_routes();
    pads[2].ack_min_ns = 5;
    pads[2].ack_max_ns = 60;
    clear_grid();
    repeat (SLOT_CYCLES * 4) @(posedge clk);
    foreach (pads[p]) pads[p].clear_counts();
    for (int p = 0; p < XTRIG_PORTS; p++)
      write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_SATURATION, XTRIG_PORT_LANE0 + p);
    repeat (8) @(posedge clk);
    saturated_frames = 0;
    grid[7][40][8:0] = 511;
    wait_slots(5);
    grid[7][40][8:0] = 0;
    wait_slots(4);
    if (saturated_frames == 0) fail("no saturated frame");
    foreach (pads[p])
      expect_value($sformatf("port %0d requests from saturated frames", p), pads[p].received,
                   saturated_frames);

    // remote requests on every port, routed to the next port
    clear_routes();
    fixed_grid = 0;
    for (int p = 0; p < XTRIG_PORTS; p++)
      write_reg_at("XTRIG_ROUTE", 1 << (XTRIG_PORT_LANE0 + p), XTRIG_PORT_LANE0 + (p + 1) % XTRIG_PORTS);
    foreach (pads[p]) pads[p].clear_counts();
    for (int p = 0; p < XTRIG_PORTS; p++) begin
      pads[p].send();
      repeat (4000) @(posedge clk);
      expect_value($sformatf("port %0d requests from port %0d", (p + 1) % XTRIG_PORTS, p),
                   pads[(p+1)%XTRIG_PORTS].received, 1);
      if (pads[(p+1)%XTRIG_PORTS].received == 1) cover_port(1, 1);
      pads[(p+1)%XTRIG_PORTS].clear_counts();
    end
    read_registers();
    dbg_finish(18);
  endtask

  // Interrupt set by accepts, masked, enabled and cleared
  task automatic test_xtrig_irq();
    bit [31:0] data;
    watchdog_cycles = 1500000;
    bring_up(random_bank());
    accept_per_mille = 0;
    repeat (20) @(posedge clk);
    read_dbg("IRQ_STATUS", data);
    expect_value("IRQ_STATUS at start", data, 0);
    write_reg_at("XTRIG_ROUTE", 1 << XTRIG_IN_ACCEPT, XTRIG_OUT_IRQ);
    pulse_accept();
    repeat (4) @(posedge clk);
    read_dbg("IRQ_STATUS", data);
    expect_value("IRQ_STATUS after an accept", data, 1);
    expect_value("irq_o masked", irq, 0);
    write_reg_at("IRQ_ENABLE", 1);
    repeat (8) @(posedge clk);
    expect_value("irq_o enabled", irq, 1);
    write_reg_at("IRQ_ENABLE", 0);
    repeat (8) @(posedge clk);
    expect_value("irq_o masked again", irq, 0);
    write_reg_at("IRQ_ENABLE", 1);
    write_reg_at("IRQ_STATUS", 1);
    repeat (8) @(posedge clk);
    expect_value("irq_o after clearing", irq, 0);
    read_dbg("IRQ_STATUS", data);
    expect_value("IRQ_STATUS cleared", data, 0);
    // an unrouted accept leaves it clear
    write_reg_at("XTRIG_ROUTE", 0, XTRIG_OUT_IRQ);
    pulse_accept();
    repeat (4) @(posedge clk);
    read_dbg("IRQ_STATUS", data);
    expect_value("IRQ_STATUS with the route cleared", data, 0);
    expect_value("irq_o with the route cleared", irq, 0);
    wait_slots(12);
    dbg_finish(10);
  endtask

  // Each input lane routed to all eight outputs at once, one input at a time
  task automatic test_xtrig_lanes();
    bit [31:0] data;
    bit [31:0] status;
    bit [31:0] snapshot;
    amu_bank image;
    int outcome;
    longint start;
    watchdog_cycles = 2500000;
    bring_up(random_bank());
    start_pads(4'b1010);
    accept_per_mille = 0;
    // no saturation but the one of lane 2
    clear_grid();
    for (int i = 0; i < XTRIG_LANES; i++) begin
      bit [31:0] snapshot_before;
      wait_slots(20);
      read_reg("EVENTS", snapshot_before, 1);
      accept_per_mille = 0;
      write_reg_at("SPY_CTRL", (1 << SPY_CTRL_REARM_INPUT) | (1 << SPY_CTRL_REARM_FRAME));
      write_reg_at("IRQ_STATUS", 1);
      foreach (pads[p]) pads[p].clear_counts();
      wait_slots(2);
      for (int j = 0; j < XTRIG_LANES; j++) write_reg_at("XTRIG_ROUTE", 1 << i, j);
      repeat (8) @(posedge clk);
      saturated_frames = 0;
      case (i)
        XTRIG_IN_LINK_ERROR: begin
          start = slot_start_ahead(3);
          add_fault(start, $urandom_range(NUM_LINKS - 1), F_CRC);
          wait_slots(8);
        end
        XTRIG_IN_COMMIT: begin
          image = next_image(1);
          fill_shadow(image, 0);
          commit(number_at(slot_start_ahead(CFG_CHECK_CYCLES / SLOT_CYCLES + 6)));
          wait_commit_done(outcome);
          expect_value("commit outcome", outcome, OUTCOME_SWITCHED);
          wait_slots(4);
        end
        XTRIG_IN_SATURATION: begin
          // one tower at 511 saturates the frames of one slot or two
          grid[3][5][8:0] = 511;
          wait_slots(1);
          grid[3][5][8:0] = 0;
          wait_slots(8);
        end
        XTRIG_IN_ACCEPT: begin
          pulse_accept();
          wait_slots(2);
        end
        default: begin
          pads[i-XTRIG_PORT_LANE0].send();
          wait_slots(8);
        end
      endcase
      clear_routes();
      if (i == XTRIG_IN_SATURATION && saturated_frames == 0) fail("no saturated frame");
      wait_slots(12);
      // lane 0 and 1 outputs: spy freezes
      read_dbg("ISPY_STATUS", status);
      if (status[1:0] == SPY_ARMED) fail($sformatf("lane %0d to input spy freeze: spy armed", i));
      expect_value($sformatf("lane %0d to input spy freeze by lane", i), status[SPY_STATUS_LANE_BIT], 1);
      if (status[1:0] != SPY_ARMED && status[SPY_STATUS_LANE_BIT])
        cover_route(i, XTRIG_OUT_FREEZE_INPUT);
      read_dbg("FSPY_STATUS", status);
      if (status[1:0] == SPY_ARMED) fail($sformatf("lane %0d to frame spy freeze: spy armed", i));
      expect_value($sformatf("lane %0d to frame spy freeze by lane", i), status[SPY_STATUS_LANE_BIT], 1);
      if (status[1:0] != SPY_ARMED && status[SPY_STATUS_LANE_BIT])
        cover_route(i, XTRIG_OUT_FREEZE_FRAME);
      // lane 2 output: a snapshot was taken
      read_reg("EVENTS", snapshot, 1);
      if (snapshot == snapshot_before)
        fail($sformatf("lane %0d to snapshot: EVENTS snapshot unchanged", i));
      else cover_route(i, XTRIG_OUT_SNAPSHOT);
      // lane 3 output: interrupt
      read_dbg("IRQ_STATUS", data);
      expect_value($sformatf("lane %0d to interrupt", i), data, 1);
      if (data == 1) cover_route(i, XTRIG_OUT_IRQ);
      // lanes 4 to 7: one trigger on each port
      foreach (pads[p]) begin
        int expected = (i == XTRIG_IN_SATURATION) ? saturated_frames : 1;
        expect_value($sformatf("lane %0d to port %0d", i, p), pads[p].received, expected);
        if (expected > 0 && pads[p].received == expected) begin
          cover_route(i, XTRIG_PORT_LANE0 + p);
          cover_port(model.dbg.mode[p], 0);
          if (i >= XTRIG_PORT_LANE0)
            cover_port(model.dbg.mode[i-XTRIG_PORT_LANE0], 1);
        end
      end
    end
    dbg_finish(40);
  endtask

  // RECONFIGURATION WITH THE DEBUG PLANE ACTIVE
  // The debugger and the spy master work beside the host of test_reconfig:
  // lanes routed to every output, spies checked and re-armed when frozen,
  // and remote triggers on two ports.
  task automatic dbg_background();
    bit [31:0] data;
    bit [31:0] status;
    bit [DBG_STATUS_W-1:0] jtag_status;
    string names[5] = '{"ID", "BUILD", "LNK_WINDOW", "ACCEPTS", "LNK_LOCKED_LO"};
    // from the end of the bench reset, so that routes are written while the host fills the bank
    wait (reset_release > 0);
    repeat (20) @(posedge clk);
    jtag_after_reset();
    debugger.stop_per_mille = 50;
    for (int p = 0; p < XTRIG_PORTS; p++) begin
      pads[p] = new(xtrig, p);
      pads[p].set_mode(p % 2 ? PAD_FOUR_PHASE : PAD_WIRE_OR);
      fork
        automatic amu_xtrig_pad pad = pads[p];
        pad.watch();
      join_none
    end
    pads_started = 1;
    jtag_write(dbg_address("XTRIG_MODE"), 4'b1010, jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_OUT_FREEZE_INPUT), 1 << XTRIG_IN_LINK_ERROR,
               jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_OUT_FREEZE_FRAME), 1 << XTRIG_IN_COMMIT,
               jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_OUT_SNAPSHOT), 1 << XTRIG_IN_SATURATION,
               jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_OUT_IRQ), 1 << XTRIG_IN_ACCEPT, jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_PORT_LANE0),
               (1 << XTRIG_IN_SATURATION) | (1 << XTRIG_IN_ACCEPT), jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_PORT_LANE0 + 1), 1 << XTRIG_IN_ACCEPT,
               jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_PORT_LANE0 + 2), 1 << (XTRIG_PORT_LANE0 + 3),
               jtag_status);
    jtag_write(dbg_address("XTRIG_ROUTE", XTRIG_PORT_LANE0 + 3), 1 << (XTRIG_PORT_LANE0 + 2),
               jtag_status);
    jtag_write(dbg_address("IRQ_ENABLE"), 1, jtag_status);
    forever begin
      case ($urandom_range(5))
        0: jtag_read_reg(names[$urandom_range(4)], data);
        1: begin
          jtag_read(dbg_address("ISPY_STATUS"), status, jtag_status);
          if (status[1:0] == SPY_FROZEN) begin
            jtag_read(dbg_address("ISPY_EVENT"), data, jtag_status);
            check_input_entry(status[12:8], data);
            jtag_write(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_REARM_INPUT, jtag_status);
          end
        end
        2: begin
          jtag_read(dbg_address("FSPY_STATUS"), status, jtag_status);
          if (status[1:0] == SPY_FROZEN) begin
            jtag_read(dbg_address("FSPY_EVENT"), data, jtag_status);
            check_frame_entry(status[12:8], data);
            jtag_write(dbg_address("SPY_CTRL"), 1 << SPY_CTRL_REARM_FRAME, jtag_status);
          end
        end
        3: pads[2 + $urandom_range(1)].send();
        4: jtag_write(dbg_address("IRQ_STATUS"), 1, jtag_status);
        default: begin
          amu_axi_burst burst;
          spy_master.read(4'($urandom), 20'($urandom), $urandom_range(1, 16), burst);
        end
      endcase
    end
  endtask

  task automatic test_reconfig_dbg();
    fork
      dbg_background();
    join_none
    test_reconfig();
  endtask
