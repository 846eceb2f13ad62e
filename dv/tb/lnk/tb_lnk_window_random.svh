  // WINDOW WRITES AT RANDOM

  // Points of one WINDOW write each, at a random cycle while events run,
  // mixed with markers in phase, markers that move the phase and resyncs at
  // random distances from the write. The links are silent in some rounds
  // and locked in others, and a locked link sends every frame at the
  // position of the window that the slot opened, so it follows each new
  // WINDOW with its skew unchanged. The bench keeps the specification's
  // windows itself: their openings, positions, crossing IDs and tag
  // cycles, the run bit of each slot, the event number rules and the link
  // locks, read from the words on the pins. Every link record must be one
  // of its records, in the same cycle and with the same fields.
  //
  // The bench takes a write on the bus in cycle a as in force from a + 1.
  // The unit may apply it one or two cycles later, which the specification
  // leaves open, so a write is never placed where that would change the
  // outcome: not in the two cycles before a phase that opens a window under
  // the old or the new value, and not near a marker that moves the phase.

  localparam int TAG_GAP = NUM_ROWS + 14;  // tag cycles of two started events, at least
  localparam longint NEVER = -(longint'(1) << 40);

  typedef struct {
    longint start;  // slot start
    longint index;  // bench slot index
    int value;  // WINDOW the window opened with
    longint open_at;
    longint latest;
    longint tag;
    bit [BCID_W-1:0] bcid;
    bit after_move;  // slot 0 of a marker that moved the phase
    bit links_done;
    int voters;
    bit [31:0] vote;
  } spec_window_t;

  typedef struct {
    longint at;
    int value;
  } window_change_t;

  typedef struct {
    longint at;
    bit [31:0] num;
    bit [BCID_W-1:0] bcid;
    bit predicted;
    bit restart;
  } spec_record_t;

  typedef struct {
    longint at;
    bit [BCID_W-1:0] bcid;
  } slot_begin_t;

  // windows and run state
  spec_window_t live_windows[$];
  bit window_taken[longint];  // by slot start
  longint last_window_tag = NEVER;
  longint last_record_at = NEVER;
  int window_value = LNK_WINDOW_RESET;
  bit run_high = 1'b0;
  longint run_rise = NEVER;

  // event number
  bit number_loaded = 1'b0;
  bit [31:0] number_count = 0;
  bit [31:0] number_predicted = 0;
  bit number_restart = 1'b1;
  bit number_differ = 1'b0;
  bit [31:0] number_previous = 0;

  // links
  bit held_locked[NUM_LINKS];
  int held_skew[NUM_LINKS];
  bit links_sending = 1'b0;
  bit [31:0] sender_base = 0;

  // plan of the current point
  longint plan_write_at = -1;
  int plan_write_value = 0;
  longint plan_move_at = -1;  // phase 0 of the new phase here
  longint plan_move_index = 0;
  longint plan_move_base = 0;
  longint plan_resync_at = -1;

  // history, for the checks
  window_change_t window_changes[$];
  slot_begin_t slot_begins[$];
  longint move_starts[$];
  longint resync_cycles[$];
  longint run_rises[$];
  spec_record_t spec_records[$];
  longint point_starts[$];
  bit point_failed[int];
  int record_next = 0;
  int port_next = 0;
  int records_matched = 0;
  int windows_opened = 0;
  int windows_refused = 0;
  int events_short = 0;
  int points_kind[string];  // points by what they hold

  function automatic int open_phase(int value);
    return (value + SLOT_CYCLES - LNK_SKEW_MAX) % SLOT_CYCLES;
  endfunction

  function automatic int planned_phase(longint at);
    longint base = plan_move_at >= 0 && at >= plan_move_at ? plan_move_base : phase_base;
    return int'((at - base) % SLOT_CYCLES);
  endfunction

  function automatic longint planned_index(longint at);
    longint base = plan_move_at >= 0 && at >= plan_move_at ? plan_move_base : phase_base;
    return (at - base) / SLOT_CYCLES;
  endfunction

  function automatic longint planned_start(longint index, longint at);
    longint base = plan_move_at >= 0 && at >= plan_move_at ? plan_move_base : phase_base;
    return base + index * SLOT_CYCLES;
  endfunction

  function automatic int point_of(longint at);
    int point = 0;
    foreach (point_starts[index]) if (point_starts[index] <= at) point = index;
    return point;
  endfunction

  function automatic void point_fail(longint at, string text);
    point_failed[point_of(at)] = 1'b1;
    fail($sformatf("point %0d: %s", point_of(at), text));
  endfunction

  function automatic int value_in_force(longint at);
    int value = LNK_WINDOW_RESET;
    foreach (window_changes[index]) if (window_changes[index].at <= at) value = window_changes[index].value;
    return value;
  endfunction

  // FRAMES
  // A frame is written from cycle from on, the earliest cycle not yet on
  // the pins. Later cycles of the link are idle until the next frame, which
  // also cuts the tail of a frame still in progress.
  function automatic void send_frame(int link, longint sof, bit [BCID_W-1:0] bcid,
                                     bit [31:0] number, longint from);
    bit [32:0] words[FRAME_WORDS];
    bit [31:0] crc = 0;
    longint clear_from = sof > from ? sof : from;

    words[0] = {1'b1, LNK_SOF_CODE, 12'd0, bcid};
    words[1] = {1'b0, number};
    for (int eta = 0; eta < NUM_ROWS; eta++) words[2+eta] = {1'b0, $urandom()};
    for (int index = 0; index < FRAME_WORDS - 1; index++) begin
      crc = amu_dpi_crc32_word(crc, 64'(words[index][31:0]), 4);
    end
    words[FRAME_WORDS-1] = {1'b0, crc};

    for (longint at = clear_from; at < sof + FRAME_WORDS + SLOT_CYCLES; at++) ring[link][int'(at % RING)] = IDLE;
    for (int index = 0; index < FRAME_WORDS; index++) begin
      if (sof + index >= from) ring[link][int'((sof + index) % RING)] = words[index];
    end
  endfunction

  // WINDOWS OF THE SPECIFICATION
  function automatic void open_window(longint at, longint index, longint start, int value,
                                      bit [BCID_W-1:0] bcid, bit after_move);
    spec_window_t window;
    window.start = start;
    window.index = index;
    window.value = value;
    window.open_at = at;
    window.latest = start + value;
    window.tag = start + value + LNK_DLY;
    window.bcid = bcid;
    window.after_move = after_move;
    window.links_done = 1'b0;
    window.voters = 0;
    window.vote = 0;
    live_windows.push_back(window);
    window_taken[start] = 1'b1;
    last_window_tag = window.tag;
    windows_opened++;
    if ($test$plusargs("verbose"))
      $display("cycle %0d: window of slot %0d (start %0d) opens under WINDOW %0d, tag %0d%s", at,
               index, start, value, window.tag, after_move ? ", slot 0" : "");
    if (links_sending) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        send_frame(link, window.latest - skew[link], bcid, sender_base + 32'(index), at);
      end
    end
  endfunction

  // Link checks of the live window at position on the words up to cycle
  // upto: locks, losses and voters. A locked link whose position lies
  // before the opening is not seen in the window.
  function automatic void window_links(int position, longint upto);
    spec_window_t window = live_windows[position];
    int ones[32];
    foreach (ones[bit_index]) ones[bit_index] = 0;
    window.voters = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      longint found = -1;
      if (held_locked[link]) begin
        longint at = window.latest - held_skew[link];
        if (at < window.open_at || at > upto) continue;
        if (is_sof(word_at(link, at), window.bcid)) found = at;
        else held_locked[link] = 1'b0;
      end else begin
        for (longint at = window.open_at; at <= upto; at++) begin
          if (is_sof(word_at(link, at), window.bcid)) begin
            found = at;
            held_locked[link] = 1'b1;
            held_skew[link] = int'(window.latest - at);
            break;
          end
        end
      end
      if (found >= 0) begin
        bit [32:0] word1 = word_at(link, found + 1);
        window.voters++;
        for (int bit_index = 0; bit_index < 32; bit_index++) ones[bit_index] += word1[bit_index];
      end
    end
    window.vote = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) window.vote[bit_index] = 2 * ones[bit_index] > window.voters;
    window.links_done = 1'b1;
    live_windows[position] = window;
  endfunction

  function automatic void number_reset();
    number_loaded = 1'b0;
    number_predicted = 0;
    number_restart = 1'b1;
    number_differ = 1'b0;
  endfunction

  // The number of a window that takes one, and the count state after it
  function automatic void take_number(spec_window_t window, output bit [31:0] number,
                                      output bit predicted);
    predicted = 1'b0;
    if (!number_loaded) begin
      if (window.voters > 0) begin
        number_loaded = 1'b1;
        number = window.vote;
        number_differ = 1'b0;
      end else begin
        number = number_predicted;
        number_predicted++;
        predicted = 1'b1;
      end
    end else if (window.voters > 0 && window.vote != number_count + 1) begin
      if (number_differ && window.vote == number_previous + 1) begin
        number = window.vote;
        number_differ = 1'b0;
      end else begin
        number = number_count + 1;
        number_differ = 1'b1;
        number_previous = window.vote;
      end
    end else begin
      number = number_count + 1;
      number_differ = 1'b0;
    end
    if (!predicted) number_count = number;
  endfunction

  function automatic void tag_window(spec_window_t window, longint at);
    bit [31:0] number;
    bit predicted;
    spec_record_t record;
    if (!run_high || run_rise > window.start) return;
    take_number(window, number, predicted);
    if (window.after_move) return;
    if (at - last_record_at < TAG_GAP) begin
      events_short++;
      return;
    end
    record = '{at, number, window.bcid, predicted, number_restart};
    number_restart = 1'b0;
    last_record_at = at;
    spec_records.push_back(record);
  endfunction

  // One cycle of the specification's windows, for the inputs of cycle at
  function automatic void spec_cycle(longint at);
    int phase = int'((at - phase_base) % SLOT_CYCLES);
    longint index = (at - phase_base) / SLOT_CYCLES;
    spec_window_t kept[$];

    if (window_changes.size() > 0 && window_changes[$].at == at) window_value = window_changes[$].value;

    // marker that moved the phase, seen now
    // Every live window but slot 0 is closed. One whose slot has begun
    // keeps the link checks of the words up to the marker.
    if (move_starts.size() > 0 && move_starts[$] == at) begin
      foreach (live_windows[position]) begin
        if (live_windows[position].after_move && live_windows[position].start == at) begin
          kept.push_back(live_windows[position]);
          continue;
        end
        if (!live_windows[position].links_done && live_windows[position].start <= at - 1)
          window_links(position, at - 1);
      end
      live_windows = kept;
      last_window_tag = NEVER;
      foreach (live_windows[position]) last_window_tag = live_windows[position].tag;
    end

    // slot start, run and resync
    if (phase == 0) begin
      slot_begins.push_back('{at, slot_bcid(index)});
      if (index == run_from_slot) begin
        run_high = 1'b1;
        run_rise = at;
        run_rises.push_back(at);
      end
    end
    if (resync_cycles.size() > 0 && resync_cycles[$] == at) begin
      run_high = 1'b0;
      number_reset();
    end

    // openings
    if (phase == open_phase(window_value)) begin
      automatic longint target = window_value < LNK_SKEW_MAX ? index + 1 : index;
      automatic longint start = phase_base + target * SLOT_CYCLES;
      if (!window_taken.exists(start) && at <= last_window_tag) begin
        windows_refused++;
        if ($test$plusargs("verbose"))
          $display("cycle %0d: window of slot %0d refused, tag before %0d", at, target, last_window_tag);
      end else if (!window_taken.exists(start)) begin
        open_window(at, target, start, window_value, slot_bcid(target),
                    move_starts.size() > 0 && move_starts[$] == start);
      end
    end

    // Under a WINDOW below LNK_SKEW_MAX slot 0 of a marker that moves the
    // phase opens in the marker's cycle, whatever the window before it.
    if (plan_move_at == at + 1 && window_value < LNK_SKEW_MAX) begin
      open_window(at, plan_move_index, at + 1, window_value, '0, 1'b1);
    end

    // latest arrivals, then tag cycles
    foreach (live_windows[position]) begin
      if (live_windows[position].latest == at) window_links(position, at);
    end
    kept.delete();
    foreach (live_windows[position]) begin
      if (live_windows[position].tag == at) tag_window(live_windows[position], at);
      else kept.push_back(live_windows[position]);
    end
    live_windows = kept;
  endfunction

  // RECORDS AGAINST THE SPECIFICATION
  function automatic void match_records(longint upto);
    while (1) begin
      automatic bit have_port = port_next < port_records.size() && port_records[port_next].at <= upto;
      automatic bit have_spec = record_next < spec_records.size() && spec_records[record_next].at <= upto;
      if (!have_port && !have_spec) break;
      if (have_port && have_spec && port_records[port_next].at == spec_records[record_next].at) begin
        automatic port_record_t seen = port_records[port_next];
        automatic spec_record_t want = spec_records[record_next];
        checks++;
        if (seen.num !== want.num || seen.bcid !== want.bcid || seen.predicted !== want.predicted
            || seen.restart !== want.restart)
          point_fail(seen.at, $sformatf(
                     "record in cycle %0d: num %0d bcid %0d pred %0d restart %0d, expected num %0d bcid %0d pred %0d restart %0d",
                     seen.at, seen.num, seen.bcid, seen.predicted, seen.restart, want.num,
                     want.bcid, want.predicted, want.restart));
        else records_matched++;
        port_next++;
        record_next++;
      end else if (have_port && (!have_spec || port_records[port_next].at < spec_records[record_next].at)) begin
        automatic port_record_t seen = port_records[port_next];
        checks++;
        point_fail(seen.at, $sformatf("record in cycle %0d (num %0d bcid %0d pred %0d) not expected",
                                      seen.at, seen.num, seen.bcid, seen.predicted));
        port_next++;
      end else begin
        automatic spec_record_t want = spec_records[record_next];
        checks++;
        point_fail(want.at, $sformatf("no record in cycle %0d, expected num %0d bcid %0d pred %0d restart %0d",
                                      want.at, want.num, want.bcid, want.predicted, want.restart));
        record_next++;
      end
    end
  endfunction

  // Facts of every record that hold whatever the history of WINDOW: the
  // slot is the latest slot start at least LNK_DLY cycles before, the
  // record leaves in that slot's tag cycle under the WINDOW in force at
  // the window's opening, with the slot's crossing ID, once per slot, in
  // a slot that began while events ran with no resync since, and records
  // keep the tag gap of two events.
  function automatic void check_record_facts();
    longint previous = NEVER;
    longint previous_start = NEVER;
    foreach (port_records[index]) begin
      automatic port_record_t seen = port_records[index];
      automatic int begin_index = -1;
      automatic longint start;
      automatic int value;
      automatic longint open_at;
      automatic bit moved = 1'b0;
      automatic longint rise = NEVER;
      foreach (slot_begins[position]) if (slot_begins[position].at <= seen.at - LNK_DLY) begin_index = position;
      checks++;
      if (begin_index < 0) begin
        point_fail(seen.at, $sformatf("record in cycle %0d before any slot start", seen.at));
        continue;
      end
      start = slot_begins[begin_index].at;
      value = int'(seen.at - LNK_DLY - start);
      foreach (move_starts[position]) moved |= move_starts[position] == start;
      open_at = moved && value < LNK_SKEW_MAX ? start - 1 : start + value - LNK_SKEW_MAX;
      if (value >= SLOT_CYCLES || value_in_force(open_at) != value)
        point_fail(seen.at, $sformatf(
                   "record in cycle %0d is the tag cycle of WINDOW %0d for the slot from cycle %0d, but WINDOW was %0d at that window's opening in cycle %0d",
                   seen.at, value, start, value_in_force(open_at), open_at));
      if (seen.bcid !== slot_begins[begin_index].bcid)
        point_fail(seen.at, $sformatf("record in cycle %0d: crossing ID %0d, the slot from cycle %0d has %0d",
                                      seen.at, seen.bcid, start, slot_begins[begin_index].bcid));
      if (start == previous_start)
        point_fail(seen.at, $sformatf("second record of the slot from cycle %0d in cycle %0d", start, seen.at));
      foreach (run_rises[position]) if (run_rises[position] <= start) rise = run_rises[position];
      foreach (resync_cycles[position]) begin
        if (resync_cycles[position] >= rise && resync_cycles[position] <= seen.at)
          point_fail(seen.at, $sformatf("record in cycle %0d of the slot from cycle %0d, resync in cycle %0d",
                                        seen.at, start, resync_cycles[position]));
      end
      if (rise == NEVER)
        point_fail(seen.at, $sformatf("record in cycle %0d of a slot that began before events ran", seen.at));
      if (seen.at - previous < TAG_GAP)
        point_fail(seen.at, $sformatf("records in cycles %0d and %0d, fewer than %0d cycles apart", previous,
                                      seen.at, TAG_GAP));
      previous = seen.at;
      previous_start = start;
    end
  endfunction

  // PLAN OF A POINT
  function automatic int random_value(int old_value);
    case ($urandom_range(3, 0))
      0: return $urandom_range(SLOT_CYCLES - 1, 0);
      1: return $urandom_range(old_value, 0);
      2: return old_value < LNK_SKEW_MAX ? $urandom_range(SLOT_CYCLES - 1, LNK_SKEW_MAX)
                                      : $urandom_range(LNK_SKEW_MAX - 1, 0);
      default: begin
        int value = old_value + $urandom_range(8, 0) - 4;
        return value < 0 ? 0 : value > SLOT_CYCLES - 1 ? SLOT_CYCLES - 1 : value;
      end
    endcase
  endfunction

  function automatic bit write_clashes(longint at, int old_value, int new_value);
    for (int lag = 1; lag <= 2; lag++) begin
      int phase = planned_phase(at + lag);
      if (phase == open_phase(old_value) || phase == open_phase(new_value)) return 1'b1;
    end
    return plan_move_at >= 0 && at >= plan_move_at - 4 && at <= plan_move_at + 5;
  endfunction

  // Plans the point that begins at slot start now and returns the slot
  // index at which the next point begins
  function automatic longint plan_point(longint now, int point);
    longint slot = (now - phase_base) / SLOT_CYCLES;
    int old_value = value_in_force(now + 2 * SLOT_CYCLES);
    int marker = $urandom_range(2, 0);  // none, in phase, moving the phase
    longint marker_slot = -1;
    longint last = now;
    int phase;
    string text;

    point_starts.push_back(now);
    plan_move_at = -1;
    plan_resync_at = -1;

    // WINDOW write
    plan_write_value = random_value(old_value);
    case ($urandom_range(3, 0))
      0, 1: phase = $urandom_range(SLOT_CYCLES - 1, 0);
      2: phase = (open_phase(old_value) + $urandom_range(8, 0) + SLOT_CYCLES - 4) % SLOT_CYCLES;
      default: phase = (old_value + LNK_DLY + $urandom_range(8, 0) + SLOT_CYCLES - 4) % SLOT_CYCLES;
    endcase
    plan_write_at = now + SLOT_CYCLES + phase;

    // marker that moves the phase, away from the write
    if (marker == 2) begin
      longint move_at;
      do move_at = plan_write_at + $urandom_range(3 * SLOT_CYCLES, 0) - SLOT_CYCLES;
      while (move_at < now + 4 || (move_at >= plan_write_at - 5 && move_at <= plan_write_at + 4)
             || (move_at - phase_base) % SLOT_CYCLES == 0);
      plan_move_at = move_at;
      plan_move_index = (move_at - phase_base) / SLOT_CYCLES + 1;
      plan_move_base = move_at - plan_move_index * SLOT_CYCLES;
      orbit_marks.push_back(plan_move_index);
      last = move_at;
    end
    while (write_clashes(plan_write_at, old_value, plan_write_value)) plan_write_at++;
    if (plan_write_at > last) last = plan_write_at;

    // marker in phase
    if (marker == 1) begin
      marker_slot = slot + 1 + $urandom_range(2, 0);
      orbit_marks.push_back(marker_slot);
      if (planned_start(marker_slot, now) > last) last = planned_start(marker_slot, now);
    end

    // resync, and the marker that restarts events
    if ($urandom_range(1, 0)) begin
      longint restart = -1;
      do plan_resync_at = plan_write_at + $urandom_range(3 * SLOT_CYCLES, 0) - SLOT_CYCLES;
      while (plan_resync_at < now + 2);
      if (marker == 1 && planned_start(marker_slot, now) > plan_resync_at) restart = marker_slot;
      else if (marker == 2 && plan_move_at > plan_resync_at) restart = plan_move_index;
      else begin
        restart = planned_index(plan_resync_at) + 2;
        orbit_marks.push_back(restart);
      end
      run_from_slot = restart;
      if (plan_resync_at > last) last = plan_resync_at;
      if (planned_start(restart, plan_resync_at + SLOT_CYCLES) > last)
        last = planned_start(restart, plan_resync_at + SLOT_CYCLES);
    end

    points_kind[plan_write_value < old_value ? "lowered" : plan_write_value > old_value ? "raised" : "kept"]++;
    points_kind[links_sending ? "locked" : "silent"]++;
    points_kind[marker == 0 ? "no marker" : marker == 1 ? "marker in phase" : "marker moving the phase"]++;
    if (plan_resync_at >= 0) points_kind["resync"]++;

    text = $sformatf("point %0d from cycle %0d: WINDOW %0d to %0d in cycle %0d (phase %0d), links %s",
                     point, now, old_value, plan_write_value, plan_write_at, planned_phase(plan_write_at),
                     links_sending ? "locked" : "silent");
    if (marker == 1) text = {text, $sformatf(", marker in phase at cycle %0d", planned_start(marker_slot, now))};
    if (marker == 2) text = {text, $sformatf(", marker moving the phase to 0 in cycle %0d", plan_move_at)};
    if (plan_resync_at >= 0) text = {text, $sformatf(", resync in cycle %0d, restart at slot %0d", plan_resync_at, run_from_slot)};
    if ($test$plusargs("verbose")) $display("%s", text);

    return planned_index(last) + 3;
  endfunction

  // STIMULUS OF ONE CYCLE
  // Runs with cycle at - 1 on the pins and sets the inputs of cycle at.
  task automatic drive_cycle(longint at);
    if (at == plan_write_at) begin
      bus_write_now(lnk_tb_offset("LNK_WINDOW"), plan_write_value);
      window_changes.push_back('{at + 1, plan_write_value});
    end
    if (at == plan_resync_at) begin
      resync_request = 1'b1;
      resync_cycles.push_back(at);
    end
    if (at == plan_move_at) begin
      phase_base = plan_move_base;
      move_starts.push_back(at);
    end
  endtask

  // A marker that moves the phase moves the start of the slot to run to.
  task automatic run_to_slot(inout longint at, input longint slot);
    while (at < slot_start(slot)) begin
      drive_cycle(at);
      spec_cycle(at);
      match_records(at - 2);
      @(negedge clk);
      at++;
    end
  endtask

  task automatic window_write_random();
    int points = 300;
    int round_left = 0;
    longint at;
    longint next_point;
    longint start_slot;

    void'($value$plusargs("points=%d", points));
    hand_checked = 1'b1;
    foreach (link_on[index]) link_on[index] = 1'b0;
    foreach (held_locked[index]) held_locked[index] = 1'b0;
    foreach (held_skew[index]) held_skew[index] = 0;
    random_skews();
    sender_base = $urandom();
    links_sending = 1'b1;
    watchdog = cycle + longint'(points + 10) * 16 * SLOT_CYCLES;

    start_slot = (cycle - phase_base) / SLOT_CYCLES + 2;
    orbit_marks.push_back(start_slot);
    run_from_slot = start_slot;
    next_point = start_slot + 2;
    at = cycle + 1;

    for (int point = 0; point < points; point++) begin
      run_to_slot(at, next_point);
      if (round_left == 0) begin
        links_sending = $urandom_range(2, 0) != 0;
        round_left = $urandom_range(5, 2);
      end
      round_left--;
      next_point = plan_point(at, point);
    end

    // stop the events, then let every window end
    run_to_slot(at, next_point);
    plan_write_at = -1;
    plan_move_at = -1;
    plan_resync_at = at;
    run_to_slot(at, next_point + 3);
    match_records(at - 2);
    check_record_facts();

    $display("window_write_random: %0d points, %0d with a failure, %0d windows, %0d refused, %0d events too close, %0d records matched",
             points, point_failed.size(), windows_opened, windows_refused, events_short, records_matched);
    begin
      string kinds = "";
      foreach (points_kind[kind]) kinds = {kinds, $sformatf(", %0d %s", points_kind[kind], kind)};
      $display("points:%s", kinds.substr(1, kinds.len() - 1));
    end
    if (point_failed.size() > 0) begin
      string failing = "";
      foreach (point_failed[point]) failing = {failing, $sformatf(" %0d", point)};
      $display("points with a failure:%s", failing);
    end
  endtask
