  // TWO MARKERS LESS THAN A SLOT APART
  typedef struct {
    int window;
    bit locked;
    int after;  // first marker of a pair this many cycles after the tag cycle of the last old event
    int spacings[$];  // cycles from the first marker of a pair to the second, a pair each
  } two_point_t;

  function automatic string two_point_name(two_point_t point, int spacing);
    return $sformatf("WINDOW %0d, markers %0d cycles apart, the first %0d after a tag, links %s",
                     point.window, spacing, point.after, point.locked ? "locked" : "silent");
  endfunction

  // Links seen in the slot that begins at a marker, whose window opens at
  // the marker under a WINDOW below LNK_SKEW_MAX
  function automatic int slot0_voters(int window);
    int voters = 0;
    foreach (skew[link]) voters += skew[link] <= window + 1;
    return voters;
  endfunction

  // Events run from a marker in phase at slot first, the first after reset.
  // Each pair of markers moves the phase after the tag cycle of slot last
  // and again spacing cycles later. Slot 0 of the first marker has index
  // last + 1, slot 0 of the second last + 2, and the event of last + 3 is
  // the last one before the next pair. The senders send only the frames of
  // slots that use a number, numbered one after another.
  task automatic two_markers_point(two_point_t point, output bit failed);
    automatic int errors_before = errors;
    automatic bit [31:0] base = num_base;
    automatic string name;
    automatic int window = point.window;
    automatic bit locked = point.locked;
    automatic longint from;
    automatic longint first;
    automatic longint last;
    automatic longint check_to;
    automatic int all_voters = locked ? NUM_LINKS : 0;
    automatic int edge_voters;
    automatic bit [31:0] sent;  // sender number of the next slot that uses one
    automatic vote_count_t state = '{default: 0};
    port_record_t want[$];
    port_record_t seen[$];
    string names[$];  // of the pair each record belongs to

    // reset, WINDOW written only away from its reset value
    hand_reset();
    if (window != LNK_WINDOW_RESET) bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
    gen_window = window;
    from = cycle;

    // senders
    first = (cycle - phase_base) / SLOT_CYCLES + (locked ? LNK_RECOVER_FRAMES + 4 : 2);
    last = first + 1;
    if (locked) begin
      foreach (skew[link]) skew[link] = $urandom_range(LNK_SKEW_MAX, 0);
      foreach (link_on[index]) link_on[index] = 1'b1;
      traffic_from = first - LNK_RECOVER_FRAMES - 2;
      num_slot0 = first;
      hand_links = '1;
    end
    traffic_to = last + 1;
    edge_voters = locked ? slot0_voters(window) : 0;
    orbit_marks.push_back(first);
    run_from_slot = first;

    // Slot first begins at the first marker after the sweep, so its window
    // opens at that marker, as that of a slot 0.
    for (longint slot = first; slot <= last; slot++) begin
      automatic bit [31:0] number;
      automatic bit predicted;
      vote_number(state, slot == first ? edge_voters : all_voters, num_base + 32'(slot - first), number, predicted);
      want.push_back('{slot_start(slot) + window + LNK_DLY, number, BCID_W'((slot - first) * SLOT_CROSSINGS),
                       {NUM_LINKS{!locked}}, predicted, slot == first});
      names.push_back($sformatf("WINDOW %0d, events before the markers, links %s", window,
                                locked ? "locked" : "silent"));
    end
    sent = num_base + 32'(last - first + 1);

    foreach (point.spacings[pair]) begin
      automatic longint marker1 = slot_start(last) + window + LNK_DLY + point.after;
      automatic longint marker2 = marker1 + point.spacings[pair];
      automatic longint start1 = marker1 + 1;
      automatic longint start2 = marker2 + 1;
      automatic bit first_tagged = start1 + window + LNK_DLY <= marker2;
      automatic bit [31:0] frame1 = sent;
      automatic bit [31:0] number;
      automatic bit predicted;
      name = two_point_name(point, point.spacings[pair]);
      if (marker1 >= slot_start(last + 1) || point.spacings[pair] >= SLOT_CYCLES || point.spacings[pair] < 1)
        fail($sformatf("%s: markers outside the slot of the last old event", name));
      if ($test$plusargs("verbose"))
        $display("%s: markers in cycles %0d and %0d, slot 0 of the first %s", name, marker1, marker2,
                 first_tagged ? "tagged" : "not tagged");

      // EXPECTED RECORD
      if (first_tagged) begin
        vote_number(state, edge_voters, sent, number, predicted);
        sent++;
      end
      vote_number(state, edge_voters, sent, number, predicted);
      sent++;
      vote_number(state, all_voters, sent, number, predicted);
      want.push_back('{start2 + SLOT_CYCLES + window + LNK_DLY, number, BCID_W'(SLOT_CROSSINGS), {NUM_LINKS{!locked}},
                       predicted, 1'b0});
      names.push_back(name);

      // Both slot 0 frames go in early, because a link at a large skew
      // sends ahead of the marker. The second overwrites the tail of the
      // first, as a sender that follows the second marker would.
      if (locked) begin
        wait_cycle(slot_start(last) - SLOT_CYCLES / 2);
        foreach (skew[link]) begin
          vote_frame(link, start1 + window - skew[link], '0, frame1);
          vote_frame(link, start2 + window - skew[link], '0, sent - 1);
        end
      end

      // markers that move the phase
      wait_cycle(marker1);
      phase_base = start1 - (last + 1) * SLOT_CYCLES;
      orbit_marks.push_back(last + 1);
      wait_cycle(marker2);
      phase_base = start2 - (last + 2) * SLOT_CYCLES;
      orbit_marks.push_back(last + 2);
      last += 3;
      traffic_from = last;
      traffic_to = pair == point.spacings.size() - 1 ? 1 << 30 : last + 1;
      num_slot0 = last;
      num_base = sent;
      sent++;
      check_to = start2 + 2 * SLOT_CYCLES;
    end
    wait_cycle(check_to + LNK_REC_LEAD);

    // RECORDS AGAINST THE SPECIFICATION
    foreach (port_records[index]) begin
      if (port_records[index].at >= from && port_records[index].at < check_to) seen.push_back(port_records[index]);
    end
    for (int index = 0; index < (seen.size() > want.size() ? seen.size() : want.size()); index++) begin
      checks++;
      if (index >= seen.size()) begin
        fail($sformatf("%s: no record in cycle %0d, expected num %0d bcid %0d pred %0d restart %0d", names[index],
                       want[index].at, want[index].num, want[index].bcid, want[index].predicted,
                       want[index].restart));
      end else if (index >= want.size()) begin
        fail($sformatf("%s: record in cycle %0d num %0d bcid %0d not expected", name, seen[index].at,
                       seen[index].num, seen[index].bcid));
      end else if (seen[index].at != want[index].at || seen[index].num !== want[index].num
                   || seen[index].bcid !== want[index].bcid || seen[index].masked !== want[index].masked
                   || seen[index].predicted !== want[index].predicted
                   || seen[index].restart !== want[index].restart) begin
        fail($sformatf(
             "%s: record %0d in cycle %0d num %0d bcid %0d mask %h pred %0d restart %0d, expected cycle %0d num %0d bcid %0d mask %h pred %0d restart %0d",
             names[index], index, seen[index].at, seen[index].num, seen[index].bcid, seen[index].masked,
             seen[index].predicted, seen[index].restart, want[index].at, want[index].num, want[index].bcid,
             want[index].masked, want[index].predicted, want[index].restart));
      end
    end
    check_record_rows(from, check_to, name);

    // Frames stop with the next reset, so no check may see them end.
    hand_links = '0;
    num_base = base;
    failed = errors != errors_before;
  endtask

  // Silent links under WINDOW 16, 30 and 4, with pairs of markers 5, 10, 20
  // and SLOT_CYCLES - 5 cycles apart, and with the second marker one cycle
  // before and in the tag cycle of slot 0 of the first. Then locked links under WINDOW 30 with the
  // count loaded. The pairs of a point run on one count, so a number lost
  // at one pair shows in the records of every later pair as well.
  task automatic two_markers_slot0_test();
    automatic two_point_t points[$];
    automatic int windows[3] = '{LNK_WINDOW_RESET, 30, 4};
    automatic longint slots = 0;
    automatic string failing = "";
    own_draws();
    hand_checked = 1'b1;
    foreach (windows[index]) begin
      automatic int spacings[$] = '{5, 10, 20, SLOT_CYCLES - 5, windows[index] + LNK_DLY, windows[index] + LNK_DLY + 1};
      automatic int kept[$];
      spacings = spacings.unique();
      foreach (spacings[spacing]) if (spacings[spacing] < SLOT_CYCLES) kept.push_back(spacings[spacing]);
      points.push_back('{windows[index], 1'b0, 1, kept});
    end
    points.push_back('{30, 1'b1, 1, '{5, 30 + LNK_DLY + 1, SLOT_CYCLES - 5}});
    foreach (points[index]) slots += LNK_RECOVER_FRAMES + 8 + 3 * points[index].spacings.size();
    watchdog = cycle + slots * SLOT_CYCLES;

    foreach (points[index]) begin
      automatic bit failed;
      two_markers_point(points[index], failed);
      if (failed) failing = {failing, $sformatf(" %0d/%0d", points[index].window, points[index].locked)};
    end
    $display("two markers less than a slot apart, points with a failure (window/locked):%s",
             failing == "" ? " none" : failing);
  endtask
