  // MARKER THAT CLOSES AN OLD-PHASE WINDOW
  localparam int VOTE_SILENT = 0;  // every event predicted
  localparam int VOTE_LOCKED_FAR = 1;  // every skew 2 or more, so no link votes in slot 0
  localparam int VOTE_LOCKED_NEAR = 2;  // some skews 0 and 1, so slot 0 takes a vote

  typedef struct {
    int window;
    int phase;  // old phase of the marker cycle
    bit resync;
    int links;
    bit sweep;  // the marker is the first after the sweep
  } vote_point_t;

  typedef struct {
    bit loaded;
    bit [31:0] count;
    bit [31:0] predicted_next;
    bit differ;
    bit [31:0] previous_vote;
  } vote_count_t;

  function automatic void vote_number(ref vote_count_t state, input int voters, input bit [31:0] vote,
                                      output bit [31:0] number, output bit predicted);
    predicted = 1'b0;
    if (!state.loaded) begin
      if (voters > 0) begin
        state.loaded = 1'b1;
        number = vote;
        state.differ = 1'b0;
      end else begin
        number = state.predicted_next;
        state.predicted_next++;
        predicted = 1'b1;
      end
    end else if (voters > 0 && vote != state.count + 1) begin
      if (state.differ && vote == state.previous_vote + 1) begin
        number = vote;
        state.differ = 1'b0;
      end else begin
        number = state.count + 1;
        state.differ = 1'b1;
        state.previous_vote = vote;
      end
    end else begin
      number = state.count + 1;
      state.differ = 1'b0;
    end
    if (!predicted) state.count = number;
  endfunction

  function automatic void vote_frame(int link, longint sof, bit [BCID_W-1:0] bcid, bit [31:0] number);
    bit [32:0] words[FRAME_WORDS];
    bit [31:0] crc = 0;
    words[0] = {1'b1, LNK_SOF_CODE, 12'd0, bcid};
    words[1] = {1'b0, number};
    for (int eta = 0; eta < NUM_ROWS; eta++) words[2+eta] = {1'b0, $urandom()};
    for (int index = 0; index < FRAME_WORDS - 1; index++) begin
      crc = amu_dpi_crc32_word(crc, 64'(words[index][31:0]), 4);
    end
    words[FRAME_WORDS-1] = {1'b0, crc};
    for (int index = 0; index < FRAME_WORDS; index++) ring[link][int'((sof + index) % RING)] = words[index];
  endfunction

  // Reset with every link silent and the reference off
  task automatic hand_reset();
    hand_links = '0;
    rst_n = 1'b0;
    tmg_run = 1'b0;
    run_since = -1;
    run_from_slot = -1;
    read_pending.delete();
    bus_now.delete();
    foreach (link_on[index]) link_on[index] = 1'b0;
    traffic_from = 1 << 30;
    traffic_to = 1 << 30;
    foreach (ring[link_index, at]) ring[link_index][at] = IDLE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic string vote_point_name(vote_point_t point);
    return $sformatf("WINDOW %0d, %smarker at old phase %0d%s, links %s", point.window,
                     point.sweep ? "first " : "", point.phase,
                     point.resync ? " restarting after a resync" : "",
                     point.links == VOTE_SILENT ? "silent"
                     : point.links == VOTE_LOCKED_FAR ? "locked at skews 2 to 16" : "locked at skews 0 to 16");
  endfunction

  // Events run from a marker in phase at slot first, the first after
  // reset. The old slot closed begins in cycle s and the marker that moves
  // the phase comes in s + phase, before the tag cycle of closed. With
  // resync set, a resync after the tag of first stops events and the
  // marker restarts them. A locked sender gives slot 0 the number it would
  // have given closed and counts on from there. With sweep set no event
  // runs before the marker, which is the first after the sweep, and closed
  // is the slot whose window is open on the phase kept from reset.
  task automatic vote_point(vote_point_t point, output bit failed);
    automatic int errors_before = errors;
    automatic string name = vote_point_name(point);
    automatic bit locked = point.links != VOTE_SILENT;
    automatic int window = point.window;
    automatic longint from;
    automatic longint first;
    automatic longint closed;
    automatic longint target;
    automatic longint marker;
    automatic longint start;  // slot 0 of the new phase
    automatic longint resync_at = -1;
    automatic longint check_to;
    automatic int near_links = 0;
    automatic vote_count_t state = '{default: 0};
    automatic bit restart = 1'b1;
    port_record_t want[$];
    port_record_t seen[$];

    // reset and WINDOW
    hand_reset();
    bus_write_now(lnk_tb_offset("LNK_WINDOW"), window);
    gen_window = window;
    from = cycle;

    // senders and the plan
    if (point.sweep && (locked || point.resync))
      fail($sformatf("%s: a first marker runs with silent links and no resync only", name));
    first = (cycle - phase_base) / SLOT_CYCLES + (locked ? LNK_RECOVER_FRAMES + 4 : 2);
    closed = point.sweep ? first : first + 2;
    target = closed + 1;
    marker = slot_start(closed) + point.phase;
    start = marker + 1;
    if (locked) begin
      foreach (skew[link]) skew[link] = $urandom_range(LNK_SKEW_MAX, point.links == VOTE_LOCKED_FAR ? 2 : 0);
      if (point.links == VOTE_LOCKED_NEAR) begin
        skew[$urandom_range(NUM_LINKS / 2 - 1, 0)] = 0;
        skew[$urandom_range(NUM_LINKS - 1, NUM_LINKS / 2)] = 1;
      end
      foreach (skew[link]) near_links += skew[link] <= 1;
      foreach (link_on[index]) link_on[index] = 1'b1;
      traffic_from = first - LNK_RECOVER_FRAMES - 2;
      traffic_to = closed + 1;
      num_slot0 = first;
      hand_links = '1;
    end
    if (!point.sweep) begin
      orbit_marks.push_back(first);
      run_from_slot = first;
    end
    if ($test$plusargs("verbose"))
      $display("%s: events from cycle %0d, marker in cycle %0d, %0d links at skew 0 or 1", name,
               slot_start(first), marker, near_links);

    // EXPECTED RECORDS
    // The first slot after reset opens its window at its marker, so a link
    // at skew 2 or more is not seen there, as in slot 0 of the new phase.
    if (point.resync) resync_at = slot_start(closed - 2) + window + LNK_DLY + 8;
    for (longint slot = first; slot < closed; slot++) begin
      automatic longint tag = slot_start(slot) + window + LNK_DLY;
      automatic int voters = !locked ? 0 : slot == first ? near_links : NUM_LINKS;
      automatic bit [31:0] number;
      automatic bit predicted;
      if (resync_at >= 0 && tag > resync_at) continue;
      vote_number(state, voters, num_base + 32'(slot - first), number, predicted);
      want.push_back('{tag, number, BCID_W'((slot - first) * SLOT_CROSSINGS), {NUM_LINKS{!locked}}, predicted,
                       restart});
      restart = 1'b0;
    end
    if (resync_at >= 0) begin
      state = '{default: 0};
      restart = 1'b1;
    end
    for (int index = 0; index < 3; index++) begin
      automatic longint tag = start + index * SLOT_CYCLES + window + LNK_DLY;
      automatic int voters = !locked ? 0 : index == 0 ? near_links : NUM_LINKS;
      automatic bit [31:0] number;
      automatic bit predicted;
      vote_number(state, voters, num_base + 32'(closed - first + index), number, predicted);
      if (index == 0 && !point.sweep) continue;
      want.push_back('{tag, number, BCID_W'(index * SLOT_CROSSINGS), {NUM_LINKS{!locked}}, predicted, restart});
      restart = 1'b0;
    end
    check_to = start + 3 * SLOT_CYCLES;

    // resync
    if (resync_at >= 0) begin
      wait_cycle(resync_at - 1);
      resync_request = 1'b1;
      wait_cycle(resync_at + 1);
      run_from_slot = target;
    end

    // Slot 0 frames go in before the marker, because a link at a large
    // skew sends its start-of-frame word ahead of it. They cut the frame
    // of the closed slot short.
    if (locked) begin
      wait_cycle(slot_start(closed) - SLOT_CYCLES / 2);
      foreach (skew[link]) vote_frame(link, start - skew[link], '0, num_base + 32'(closed - first));
    end

    // marker that moves the phase
    wait_cycle(marker);
    phase_base = start - target * SLOT_CYCLES;
    orbit_marks.push_back(target);
    if (point.sweep) run_from_slot = target;
    if (locked) begin
      traffic_to = 1 << 30;
      num_slot0 = first + 1;
    end
    wait_cycle(check_to + LNK_REC_LEAD);

    // RECORDS AGAINST THE SPECIFICATION
    foreach (port_records[index]) begin
      if (port_records[index].at >= from && port_records[index].at < check_to) seen.push_back(port_records[index]);
    end
    for (int index = 0; index < (seen.size() > want.size() ? seen.size() : want.size()); index++) begin
      checks++;
      if (index >= seen.size()) begin
        fail($sformatf("%s: no record in cycle %0d (marker + %0d), expected num %0d bcid %0d pred %0d restart %0d",
                       name, want[index].at, want[index].at - marker, want[index].num, want[index].bcid,
                       want[index].predicted, want[index].restart));
      end else if (index >= want.size()) begin
        fail($sformatf("%s: record in cycle %0d (marker + %0d) num %0d bcid %0d not expected", name,
                       seen[index].at, seen[index].at - marker, seen[index].num, seen[index].bcid));
      end else if (seen[index].at != want[index].at || seen[index].num !== want[index].num
                   || seen[index].bcid !== want[index].bcid || seen[index].masked !== want[index].masked
                   || seen[index].predicted !== want[index].predicted
                   || seen[index].restart !== want[index].restart) begin
        fail($sformatf(
             "%s: record %0d in cycle %0d (marker + %0d) num %0d bcid %0d mask %h pred %0d restart %0d, expected cycle %0d (marker + %0d) num %0d bcid %0d mask %h pred %0d restart %0d",
             name, index, seen[index].at, seen[index].at - marker, seen[index].num, seen[index].bcid,
             seen[index].masked, seen[index].predicted, seen[index].restart, want[index].at,
             want[index].at - marker, want[index].num, want[index].bcid, want[index].masked,
             want[index].predicted, want[index].restart));
      end
    end
    check_record_rows(from, check_to, name);

    // Frames stop with the next reset, so no check may see them end.
    hand_links = '0;
    failed = errors != errors_before;
  endtask

  // Links silent under WINDOW 0 to 2, and locked under WINDOW 0, with the
  // marker one cycle after an old slot start. Under WINDOW 0 the marker
  // also comes at old phases 0, 2 and 3. The last point has silent links
  // under WINDOW 0 and a first marker after the sweep at old phase 1, whose
  // slot 0 is exempt and takes number 0. Every point starts from reset.
  task automatic marker_closed_vote_test();
    automatic vote_point_t points[$];
    automatic string failing = "";
    own_draws();
    hand_checked = 1'b1;
    points.push_back('{0, 1, 1'b0, VOTE_SILENT, 1'b0});
    points.push_back('{1, 1, 1'b0, VOTE_SILENT, 1'b0});
    points.push_back('{2, 1, 1'b0, VOTE_SILENT, 1'b0});
    points.push_back('{0, 0, 1'b0, VOTE_SILENT, 1'b0});
    points.push_back('{0, 2, 1'b0, VOTE_SILENT, 1'b0});
    points.push_back('{0, 3, 1'b0, VOTE_SILENT, 1'b0});
    points.push_back('{0, 1, 1'b1, VOTE_SILENT, 1'b0});
    points.push_back('{0, 1, 1'b0, VOTE_LOCKED_FAR, 1'b0});
    points.push_back('{0, 1, 1'b0, VOTE_LOCKED_NEAR, 1'b0});
    points.push_back('{0, 1, 1'b0, VOTE_SILENT, 1'b1});
    watchdog = cycle + longint'(points.size()) * (LNK_RECOVER_FRAMES + 14) * SLOT_CYCLES;

    foreach (points[index]) begin
      automatic bit failed;
      vote_point(points[index], failed);
      if (failed)
        failing = {failing, $sformatf(" %0d/%0d/%0d/%0d/%0d", points[index].window, points[index].phase,
                                      points[index].resync, points[index].links, points[index].sweep)};
    end
    $display("marker closing an old-phase window, points with a failure (window/phase/resync/links/sweep):%s",
             failing == "" ? " none" : failing);
  endtask
