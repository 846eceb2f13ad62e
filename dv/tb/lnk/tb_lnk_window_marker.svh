  // WINDOW WRITES AT A MARKER THAT MOVES THE PHASE
  localparam int MARKER_PHASE = SLOT_CYCLES / 2 + 3;  // old phase in which slot 0 begins
  localparam int OUTCOME_OLD = 0;
  localparam int OUTCOME_NEW = 1;
  localparam int OUTCOME_LOST = 2;

  // The window value in force is taken as either value within this many
  // cycles of the first cycle in which the register holds the new one. The
  // specification names no cycle in which a write made at the unit's bus
  // comes in force for a window.
  localparam int WINDOW_SETTLE = 2;

  longint window_handshakes[$];  // cycles of WINDOW write handshakes

  always @(posedge clk) begin
    if (rst_n && bus_valid === 1'b1 && bus_write === 1'b1 && bus_ready === 1'b1
        && bus_addr == CFGBUS_ADDR_W'(unit_address(lnk_tb_offset("LNK_WINDOW"))))
      window_handshakes.push_back(cycle);
  end

  task automatic reset_under(int window);
    rst_n = 1'b0;
    tmg_run = 1'b0;
    run_since = -1;
    run_from_slot = -1;
    read_pending.delete();
    bus_now.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
  endtask

  // Opening of the window of the slot that begins in cycle start after a
  // marker in cycle start - 1
  function automatic longint slot0_opening(longint start, int window);
    return window < LNK_SKEW_MAX ? start - 1 : start + window - LNK_SKEW_MAX;
  endfunction

  // Outcomes of slot 0 that the specification allows, one bit per outcome,
  // for a write whose new value is in the register from cycle change on. The
  // window opens at the first of its two openings at which the value in
  // force gives that opening, and never again. A raise never opens later
  // than the old value would, so the old opening comes first and the slot
  // is never lost.
  function automatic bit [2:0] slot0_outcomes(int old_window, int new_window, longint start,
                                              longint change);
    longint open_old = slot0_opening(start, old_window);
    longint open_new = slot0_opening(start, new_window);
    bit can_old_at_old = open_old <= change + WINDOW_SETTLE;
    bit can_new_at_old = open_old >= change - WINDOW_SETTLE;
    bit can_old_at_new = open_new <= change + WINDOW_SETTLE;
    bit can_new_at_new = open_new >= change - WINDOW_SETTLE;
    bit [2:0] outcomes = '0;
    if (open_old <= open_new) begin
      outcomes[OUTCOME_OLD] = can_old_at_old;
      outcomes[OUTCOME_NEW] = can_new_at_old;
    end else begin
      outcomes[OUTCOME_NEW] = can_new_at_new;
      if (can_old_at_new) begin
        outcomes[OUTCOME_OLD] = can_old_at_old;
        outcomes[OUTCOME_LOST] = can_new_at_old;
      end
    end
    return outcomes;
  endfunction

  // Records of slots 0 to 2 after the marker for one outcome of slot 0. A
  // window that opens at or before the tag cycle of the window before it is
  // not opened and takes no number. A window whose tag comes fewer than
  // NUM_ROWS + 14 cycles after that of the event before takes its number
  // and starts no event, and so does slot 0 of a marker other than the first
  // after the sweep.
  function automatic void marker_records(bit first, int old_window, int new_window, int outcome,
                                         longint start, longint previous_tag, bit [31:0] number,
                                         ref port_record_t want[$]);
    longint window_tag = -1;
    longint event_tag = previous_tag;
    bit restart = first;
    for (int index = 0; index < 3; index++) begin
      automatic longint begins = start + index * SLOT_CYCLES;
      automatic int window = index == 0 && outcome == OUTCOME_OLD ? old_window : new_window;
      automatic longint opening = index == 0 ? slot0_opening(start, window)
                                             : begins + window - LNK_SKEW_MAX;
      automatic longint tag = begins + window + LNK_DLY;
      if (index == 0 && outcome == OUTCOME_LOST) continue;
      if (opening <= window_tag) continue;
      window_tag = tag;
      if ((index > 0 || first) && (event_tag < 0 || tag - event_tag >= NUM_ROWS + 14)) begin
        want.push_back('{tag, number, BCID_W'(index * SLOT_CROSSINGS), '1, 1'b1, restart});
        restart = 1'b0;
        event_tag = tag;
      end
      number++;
    end
  endfunction

  function automatic bit same_records(const ref port_record_t seen[$], const ref port_record_t want[$]);
    if (seen.size() != want.size()) return 1'b0;
    foreach (seen[index]) begin
      if (seen[index].at != want[index].at || seen[index].num !== want[index].num
          || seen[index].bcid !== want[index].bcid || seen[index].masked !== want[index].masked
          || seen[index].predicted !== want[index].predicted
          || seen[index].restart !== want[index].restart)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string record_list(const ref port_record_t records[$], longint origin);
    string text = "";
    foreach (records[index])
      text = {text, $sformatf(" [%0d: num %0d bcid %0d pred %0d restart %0d]", records[index].at - origin,
                              records[index].num, records[index].bcid, records[index].predicted,
                              records[index].restart)};
    return text == "" ? " none" : text;
  endfunction

  // One point from reset. With first set, slot 0 begins at the first marker
  // after the sweep. Otherwise events run from a marker in phase three slots
  // before, and slot 0 begins at a later marker. The write is taken in cycle
  // marker + lead, where marker is the cycle before slot 0 begins.
  task automatic marker_point(bit first, int old_window, int new_window, int lead,
                              ref int counts[3], output bit failed);
    automatic int errors_before = errors;
    automatic longint from;
    automatic longint slot;
    automatic longint target;
    automatic longint start;
    automatic longint write_at;
    automatic longint last;
    automatic longint change = -1;
    automatic longint previous_tag = -1;
    automatic bit [31:0] number = 0;
    automatic bit [2:0] outcomes;
    automatic bit matched = 1'b0;
    port_record_t earlier[$];
    port_record_t seen[$];
    automatic string name = $sformatf("WINDOW %0d to %0d taken in marker %s%0d%s", old_window,
                                      new_window, lead < 0 ? "- " : "+ ", lead < 0 ? -lead : lead,
                                      first ? " at the first marker" : "");

    reset_under(old_window);
    from = cycle;
    slot = (cycle - phase_base) / SLOT_CYCLES + 2;
    target = first ? slot + 2 : slot + 3;

    // events from slot under the old value
    if (!first) begin
      wait_slot(slot - 1);
      orbit_marks.push_back(slot);
      run_from_slot = slot;
    end

    // the marker and the write, in cycle order
    start = slot_start(target - 1) + MARKER_PHASE;
    write_at = start - 1 + lead;
    last = write_at > start - 1 ? write_at : start - 1;
    for (longint at = (write_at < start ? write_at : start) - 1; at <= last; at++) begin
      wait_cycle(at);
      if (at == write_at - 1) bus_write_now(lnk_tb_offset("LNK_WINDOW"), new_window);
      if (at == start - 1) begin
        if (!first) begin
          for (longint old = slot; old < target; old++) begin
            automatic longint tag = slot_start(old) + old_window + LNK_DLY;
            if (tag > start - 1) continue;
            earlier.push_back('{tag, number, slot_bcid(old), '1, 1'b1, old == slot});
            previous_tag = tag;
            number++;
          end
        end
        phase_base = start - target * SLOT_CYCLES;
        orbit_marks.push_back(target);
        if (first) run_from_slot = target;
      end
    end
    wait_cycle(start + 3 * SLOT_CYCLES + LNK_REC_LEAD);

    // handshake of the write, measured at the unit's bus pins
    checks++;
    foreach (window_handshakes[index]) if (window_handshakes[index] >= write_at - 4) change = window_handshakes[index] + 1;
    if (change != write_at + 1) begin
      if (change < 0) fail($sformatf("%s: write planned for cycle %0d not taken", name, write_at));
      else fail($sformatf("%s: write planned for cycle %0d taken in cycle %0d", name, write_at, change - 1));
      change = write_at + 1;
    end
    if (start + SLOT_CYCLES + new_window - LNK_SKEW_MAX <= change + WINDOW_SETTLE)
      fail($sformatf("%s: the window of slot 1 opens too close to the write", name));

    foreach (port_records[index]) begin
      if (port_records[index].at >= from && port_records[index].at < start + 3 * SLOT_CYCLES)
        seen.push_back(port_records[index]);
    end
    outcomes = slot0_outcomes(old_window, new_window, start, change);
    checks++;
    for (int outcome = 0; outcome < 3; outcome++) begin
      port_record_t want[$] = earlier;
      if (!outcomes[outcome]) continue;
      marker_records(first, old_window, new_window, outcome, start, previous_tag, number, want);
      if (!matched && same_records(seen, want)) begin
        matched = 1'b1;
        counts[outcome]++;
        if ($test$plusargs("verbose")) $display("%s: slot 0 outcome %0d", name, outcome);
      end
    end
    if (!matched) begin
      fail($sformatf("%s: records (cycle from slot 0) %s", name, record_list(seen, start)));
      for (int outcome = 0; outcome < 3; outcome++) begin
        port_record_t want[$] = earlier;
        if (!outcomes[outcome]) continue;
        marker_records(first, old_window, new_window, outcome, start, previous_tag, number, want);
        $display("  allowed with slot 0 %s:%s",
                 outcome == OUTCOME_OLD ? "old" : outcome == OUTCOME_NEW ? "new" : "lost",
                 record_list(want, start));
      end
    end
    check_record_rows(from, start + 3 * SLOT_CYCLES, name);
    failed = errors != errors_before;
  endtask

  // Links silent, so every event is predicted and every link masked. Each
  // point starts from reset. The specification fixes, for the slot at the
  // marker: a window under the old or the new value as slot0_outcomes gives,
  // a lost slot only for a lower, and at the first marker its event with
  // crossing ID 0, number 0 and the restart flag. At a later marker it starts
  // no event but takes a number. Slots 1 and 2 follow under the new value
  // with the rules of marker_records, and every row 0 has its record. Of the
  // two lowers across 16, the first has its old window open at the marker
  // and the second not yet. With +near only the first three pairs are
  // written, in the cycle of the marker and one cycle either side.
  task automatic window_write_at_marker_test();
    automatic bit near = $test$plusargs("near");
    automatic int pairs[$] = SLOT_CYCLES == 40
        ? '{1, 23, 23, 1, 3, 12, 39, 1, 12, 3, 15, 16, 16, 15}
        : '{1, 79, 60, 1, 3, 12, 79, 1, 12, 3, 15, 16, 16, 15};
    automatic int leads[$] = near ? '{-1, 0, 1} : '{-4, -2, -1, 0, 1, 2, 3};
    automatic int counts[3] = '{0, 0, 0};
    automatic string failing = "";
    hand_checked = 1'b1;
    foreach (link_on[index]) link_on[index] = 1'b0;
    watchdog = cycle + longint'(pairs.size() * leads.size() + 2) * 12 * SLOT_CYCLES;
    for (int kind = 0; kind < 2; kind++) begin
      for (int pair = 0; pair + 1 < pairs.size(); pair += 2) begin
        if (near && pair >= 6) break;
        foreach (leads[index]) begin
          automatic bit failed;
          marker_point(kind == 0, pairs[pair], pairs[pair+1], leads[index], counts, failed);
          if (failed)
            failing = {failing, $sformatf(" %0d/%0d/%0d/%0d", kind == 0, pairs[pair], pairs[pair+1],
                                          leads[index])};
        end
      end
    end
    $display("slot 0 under the old value %0d, the new value %0d, lost %0d", counts[OUTCOME_OLD],
             counts[OUTCOME_NEW], counts[OUTCOME_LOST]);
    $display("WINDOW written at a marker, points with a failure (first/old/new/lead):%s",
             failing == "" ? " none" : failing);
  endtask

  // RESERVED WINDOW VALUES
  // From reset under WINDOW 50 (small build) or 100 (large build), or the
  // value of +window, the links send their start-of-frame words at several
  // positions with the crossing IDs of their slots. No link may lock, so
  // every read of LOCKED is 0 and every LINK_STATUS shows the link unlocked
  // and masked with no good frame, and no counter moves. WINDOW then takes
  // the legal value of the last position, and every link must lock there.
  task automatic window_reserved_lock_test();
    automatic int window = SLOT_CYCLES == 40 ? 50 : 100;
    automatic int phases[$];
    automatic bit spread[$];
    automatic bit [31:0] locked_bit = lnk_tb_status(1, 0, 0, 0);
    automatic bit [31:0] skew_bits = lnk_tb_status(0, 0, 0, 31);
    automatic string failing = "";
    void'($value$plusargs("window=%d", window));
    if (window < SLOT_CYCLES || window > 127) fail($sformatf("WINDOW %0d is not reserved", window));
    phases = '{SLOT_CYCLES - 1, SLOT_CYCLES - 1, window % SLOT_CYCLES, window % SLOT_CYCLES + LNK_SKEW_MAX,
               LNK_SKEW_MAX};
    spread = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b1};
    hand_checked = 1'b1;
    watchdog = cycle + longint'(phases.size() + 2) * 24 * SLOT_CYCLES;

    foreach (phases[position]) begin
      automatic int errors_before = errors;
      automatic longint slot;
      automatic longint reads_to;
      automatic longint reads_start;
      automatic int reads_from = reads_seen.size();
      automatic int locked_reads = 0;
      automatic longint locked_first = -1;
      automatic bit [63:0] locked_links = 0;
      automatic bit [NUM_LINKS-1:0] status_links = '0;
      automatic bit [NUM_LINKS-1:0] counter_links = '0;
      automatic bit [31:0] status_first = 0;
      automatic string point = $sformatf("WINDOW %0d, start-of-frame words at phase %0d%s", window,
                                         phases[position], spread[position] ? " less the skew" : "");
      reset_under(window);
      gen_window = phases[position];
      foreach (skew[link]) skew[link] = spread[position] ? link % (LNK_SKEW_MAX + 1) : 0;
      slot = (cycle - phase_base) / SLOT_CYCLES + 2;
      traffic_from = slot;
      traffic_to = slot + 8;

      // LOCKED in every cycle while the links send, LINK_STATUS halfway
      reads_start = cycle;
      reads_to = slot_start(traffic_to + 1);
      while (cycle < reads_to) begin
        bus_read_now(lnk_tb_offset(cycle % 2 ? "LNK_LOCKED_HI" : "LNK_LOCKED_LO"));
        if (cycle == slot_start(slot + 4))
          foreach (skew[link]) bus_read_now(lnk_tb_link_offset(0, link, 3));
        @(negedge clk);
      end
      bus_read_now(lnk_tb_offset("LNK_WINDOW"));
      foreach (skew[link]) begin
        for (int field = 0; field < 4; field++) begin
          if (field != 2) bus_read_now(lnk_tb_link_offset(0, link, field));
        end
      end
      while (bus_now.size() > 0 || read_pending.size() > 0) @(negedge clk);

      // one failure per kind of read, with the links it names
      for (int index = reads_from; index < reads_seen.size(); index++) begin
        automatic read_seen_t seen = reads_seen[index];
        automatic int unsigned host = seen.address * 4 + LINK_BLOCK;
        checks++;
        if (host == lnk_tb_offset("LNK_LOCKED_LO") || host == lnk_tb_offset("LNK_LOCKED_HI")) begin
          automatic bit [63:0] locked = 0;
          if (host == lnk_tb_offset("LNK_LOCKED_LO")) locked[31:0] = seen.value;
          else locked[63:32] = seen.value;
          if (locked != 0 && locked_reads == 0) locked_first = seen.at;
          if (locked != 0) locked_reads++;
          locked_links |= locked;
          continue;
        end
        if (host == lnk_tb_offset("LNK_WINDOW")) begin
          if (seen.value !== window) fail($sformatf("%s: WINDOW reads %0d", point, seen.value));
          continue;
        end
        foreach (skew[link]) begin
          for (int field = 0; field < 4; field++) begin
            automatic bit [31:0] want = field == 3 ? lnk_tb_status(0, 1, 0, 0) : 0;
            automatic bit [31:0] care = field == 3 ? ~skew_bits : '1;
            if (host != lnk_tb_link_offset(0, link, field)) continue;
            if ((seen.value & care) === (want & care)) continue;
            if (field == 3) begin
              if (status_links == 0) status_first = seen.value;
              status_links[link] = 1'b1;
            end else begin
              counter_links[link] = 1'b1;
            end
          end
        end
      end
      if (locked_reads != 0)
        fail($sformatf("%s: %0d of %0d LOCKED reads show a lock, the first in cycle %0d of the reads, links %h",
                       point, locked_reads, reads_to - reads_start, locked_first - reads_start,
                       locked_links));
      if (status_links != 0)
        fail($sformatf("%s: LINK_STATUS not unlocked and masked with no good frame on links %h (first %h, expected %h)",
                       point, status_links, status_first, lnk_tb_status(0, 1, 0, 0)));
      if (counter_links != 0)
        fail($sformatf("%s: CRC or alignment-loss counter not 0 on links %h", point, counter_links));
      if (errors != errors_before) failing = {failing, $sformatf(" %0d", phases[position])};
    end

    // the last position under its own legal value, so the links do lock
    begin
      automatic longint slot = (cycle - phase_base) / SLOT_CYCLES + 2;
      automatic int reads_from = reads_seen.size();
      bus_write_now(lnk_tb_offset("LNK_WINDOW"), gen_window);
      traffic_from = slot;
      traffic_to = 1 << 30;
      run_from_slot = slot;
      wait_slot(slot + 14);
      foreach (skew[link]) bus_read_now(lnk_tb_link_offset(0, link, 3));
      while (bus_now.size() > 0 || read_pending.size() > 0) @(negedge clk);
      for (int index = reads_from; index < reads_seen.size(); index++) begin
        automatic read_seen_t seen = reads_seen[index];
        foreach (skew[link]) begin
          automatic bit [31:0] want = lnk_tb_status(1, 0, 0, skew[link]);
          if (seen.address * 4 + LINK_BLOCK != lnk_tb_link_offset(0, link, 3)) continue;
          checks++;
          if ((seen.value & (locked_bit | skew_bits)) !== (want & (locked_bit | skew_bits)))
            fail($sformatf("WINDOW %0d: link %0d status %h, expected locked at skew %0d", gen_window,
                           link, seen.value, skew[link]));
        end
      end
    end
    $display("WINDOW %0d, start-of-frame phases with a failure:%s", window,
             failing == "" ? " none" : failing);
  endtask
