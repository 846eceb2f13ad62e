    // TABLE CODE STATE
    // Flipped stored bits by word, placed by the bench in physical banks
    bit ecc_flipped[longint][int];
    bit ecc_watched[longint];      // words the bench compares with their codeword
    amu_ecc_read ecc_reads[$];
    longint ecc_now;
    bit [31:0] ecc_ctrl;
    bit [7:0] ecc_status;
    bit [7:0] ecc_status_unknown;  // may have been set by a read the model cannot place
    longint ecc_status_clear_at[8];
    bit ecc_addr_valid;
    bit ecc_addr_unknown;
    bit ecc_addr_fields_unknown;
    bit [31:0] ecc_addr;
    longint ecc_addr_clear_at;
    longint ecc_scrub_off_at;
    bit [31:0] ecc_snapshot[NUM_COUNTERS];
    bit ecc_snapshot_known[NUM_COUNTERS];
    longint ecc_snapshot_high[NUM_COUNTERS];  // largest value the copy can hold
    int ecc_slack[4];              // uncorrectable reads that may or may not have counted
    int unsigned ecc_queued_offset[$];     // table writes accepted and not yet taken
    bit [31:0] ecc_queued_previous[$];     // value each of them replaces
    int ecc_takes_ahead;                   // takes reported before their write

    function void ecc_reset();
      ecc_flipped.delete();
      ecc_watched.delete();
      ecc_reads.delete();
      ecc_queued_offset.delete();
      ecc_queued_previous.delete();
      ecc_takes_ahead = 0;
      ecc_ctrl = ECC_CTRL_RESET;
      ecc_status = '0;
      ecc_status_unknown = '0;
      foreach (ecc_status_clear_at[i]) ecc_status_clear_at[i] = -1;
      ecc_addr_valid = 0;
      ecc_addr_unknown = 0;
      ecc_addr_fields_unknown = 0;
      ecc_addr = '0;
      ecc_addr_clear_at = -1;
      ecc_scrub_off_at = -64'd1_000_000_000;
      foreach (ecc_slack[g]) ecc_slack[g] = 0;
      foreach (ecc_snapshot[i]) begin
        ecc_snapshot[i] = '0;
        ecc_snapshot_known[i] = 1;
        ecc_snapshot_high[i] = 0;
      end
    endfunction

    function longint ecc_key(int group, bit bank_index, int word);
      return longint'(group) * 'h20000 + longint'(bank_index) * 'h10000 + word;
    endfunction

    function void ecc_unkey(longint key, output int group, output bit bank_index,
                            output int word);
      group = int'(key / 'h20000);
      bank_index = key[16];
      word = int'(key % 'h10000);
    endfunction

    // 0 clean, 1 corrected, 2 uncorrectable
    function int ecc_state(int group, bit bank_index, int word);
      longint key = ecc_key(group, bank_index, word);
      int flips[8];
      int state = 0;
      bit flipped[int];
      if (!ecc_flipped.exists(key)) return 0;
      flipped = ecc_flipped[key];
      foreach (flips[i]) flips[i] = 0;
      foreach (flipped[index]) flips[ecc_granule_of(group, index)]++;
      foreach (flips[i]) begin
        if (flips[i] >= 2) state = 2;
        else if (flips[i] == 1 && state == 0) state = 1;
      end
      return state;
    endfunction

    function ecc_word_t ecc_flip_mask(int group, bit bank_index, int word);
      longint key = ecc_key(group, bank_index, word);
      ecc_word_t mask = '0;
      bit flipped[int];
      if (!ecc_flipped.exists(key)) return mask;
      flipped = ecc_flipped[key];
      foreach (flipped[index]) mask[index] = 1'b1;
      return mask;
    endfunction

    // Codeword the RAM should hold, flips included
    function ecc_word_t ecc_expected_stored(int group, bit bank_index, int word);
      return ecc_encode(group, ecc_data_of(bank[bank_index], group, word))
          ^ ecc_flip_mask(group, bank_index, word);
    endfunction

    function bit ecc_scrubbing();
      return ecc_ctrl[0] && sweep_done;
    endfunction

    // True while some word of a bank read by the pipeline is uncorrectable
    function bit ecc_bank_error(bit bank_index);
      int group;
      bit b;
      int word;
      foreach (ecc_flipped[key]) begin
        ecc_unkey(key, group, b, word);
        if (b == bank_index && word < ecc_event_words(group) && ecc_state(group, b, word) == 2)
          return 1;
      end
      return 0;
    endfunction

    // Bank as a reader sees it: an uncorrectable word reads as zero, and for
    // the pipeline a CAL word also masks its ring
    function amu_bank ecc_view(bit bank_index, bit pipeline);
      amu_bank view;
      int unsigned offsets[$];
      int group;
      bit b;
      int word;
      if (ecc_flipped.size() == 0) return bank[bank_index];
      view = bank[bank_index].copy();
      foreach (ecc_flipped[key]) begin
        ecc_unkey(key, group, b, word);
        if (b != bank_index || ecc_state(group, b, word) != 2) continue;
        ecc_offsets(group, word, offsets);
        foreach (offsets[i]) view.set(offsets[i], 0);
        if (pipeline && group == 0)
          for (int m = 0; m < CAL_MASK_WORDS; m++) view.set('h1000 + 4 * (4 * word + m), '1);
      end
      return view;
    endfunction

    function void ecc_add_read(int group, bit bank_index, int word, bit uncorrectable,
                               bit certain, longint first, longint last, bit scrub = 0);
      amu_ecc_read read = new();
      read.group = group;
      read.bank = bank_index;
      read.word = word;
      read.uncorrectable = uncorrectable;
      read.certain = certain;
      read.scrub = scrub;
      read.first = first;
      read.last = last;
      ecc_reads.push_back(read);
    endfunction

    function amu_ecc_read ecc_scrub_read(longint key);
      int group;
      bit b;
      int word;
      ecc_unkey(key, group, b, word);
      foreach (ecc_reads[i])
        if (ecc_reads[i].scrub && ecc_reads[i].last == ECC_NEVER && ecc_reads[i].group == group &&
            ecc_reads[i].bank == b && ecc_reads[i].word == word)
          return ecc_reads[i];
      return null;
    endfunction

    // The scrubber reads a flipped word at a time the model does not know
    function void ecc_scrub_follow(longint key);
      int group;
      bit b;
      int word;
      int state;
      amu_ecc_read open;
      ecc_unkey(key, group, b, word);
      state = ecc_state(group, b, word);
      open = ecc_scrub_read(key);
      if (state == 0 || !ecc_scrubbing()) begin
        if (open != null) begin
          open.last = ecc_now + ECC_READ_SPAN;
          open.certain = 0;
        end
        return;
      end
      if (open == null) ecc_add_read(group, b, word, state == 2, 0, ecc_now, ECC_NEVER, 1);
      else open.uncorrectable = (state == 2);
    endfunction

    // Events between tag and frame may read the word before or after the flip
    function void ecc_events_follow(int group, bit bank_index, int word, int old_state,
                                    int state);
      if (word >= ecc_event_words(group) || old_state == state) return;
      foreach (flight[i]) begin
        amu_event ev = flight[i];
        if (ev.bank != bank_index || ev.tag_cycle > ecc_now || ev.crc_cycle <= ecc_now) continue;
        // an isolation word still has up to one read per ring of its bin to come
        repeat ((group >= 2) ? EG_RINGS_PER_BIN : 1)
          ecc_add_read(group, bank_index, word, state == 2, 0, ecc_now, ev.crc_cycle);
        if (state != 2 && old_state != 2) continue;
        if (ev.built) ecc_build_alternative(ev);
        else ev.alt_pending = 1;
      end
    endfunction

    function void ecc_build_alternative(amu_event ev);
      amu_event alt = new ev;
      alt.cfg = new(ecc_view(ev.bank, 1));
      alt.cfgerr = ecc_bank_error(ev.bank);
      alt.jets.delete();
      alt.lrjs.delete();
      alt.alt = null;
      process_event(alt);
      ev.alt = alt;
    endfunction

    // BENCH ACCESS

    function void ecc_flip(int group, bit bank_index, int word, int index);
      longint key = ecc_key(group, bank_index, word);
      int old_state = ecc_state(group, bank_index, word);
      if (ecc_flipped.exists(key) && ecc_flipped[key].exists(index))
        ecc_flipped[key].delete(index);
      else ecc_flipped[key][index] = 1;
      ecc_watched[key] = 1;
      if (verbose)
        $display("model: cycle %0d flip group %0d bank %0d word %0d bit %0d", ecc_now, group,
                 bank_index, word, index);
      ecc_events_follow(group, bank_index, word, old_state, ecc_state(group, bank_index, word));
      ecc_scrub_follow(key);
    endfunction

    // The bench saw the scrubber write the corrected codeword back
    function void ecc_written_back(int group, bit bank_index, int word);
      longint key = ecc_key(group, bank_index, word);
      amu_ecc_read open = ecc_scrub_read(key);
      if (open != null) begin
        open.last = ecc_now;
        open.certain = 1;
      end else begin
        ecc_add_read(group, bank_index, word, 0, 1, ecc_now, ecc_now, 1);
      end
      ecc_flipped.delete(key);
      bump(CNT_ECC_CORRECTED0 + 2 * group);
    endfunction

    // A table write acts on its word only when a unit takes it, so a scrub
    // write-back made in between is still made and counted.
    function void ecc_table_write(int unsigned offset, bit queued);
      if (queued && ecc_takes_ahead == 0) begin
        ecc_queued_offset.push_back(offset);
        ecc_queued_previous.push_back(bank[!active].get(offset));
        return;
      end
      if (queued) ecc_takes_ahead--;
      ecc_host_write(offset);
    endfunction

    function void ecc_table_write_taken();
      if (ecc_queued_offset.size() == 0) begin
        ecc_takes_ahead++;
        return;
      end
      ecc_host_write(ecc_queued_offset.pop_front());
      void'(ecc_queued_previous.pop_front());
    endfunction

    // Offset of the next table write to be taken, -1 for none
    function longint ecc_next_take();
      return (ecc_queued_offset.size() == 0) ? -1 : ecc_queued_offset[0];
    endfunction

    // Data bits of a word as its RAM holds them, with the queued writes not
    // yet made
    function ecc_word_t ecc_ram_data(int group, bit bank_index, int word);
      amu_bank view;
      int g;
      if (bank_index == active || ecc_queued_offset.size() == 0)
        return ecc_data_of(bank[bank_index], group, word);
      view = bank[bank_index].copy();
      for (int i = ecc_queued_offset.size() - 1; i >= 0; i--)
        if (ecc_word_of(ecc_queued_offset[i], g) == word && g == group)
          view.set(ecc_queued_offset[i], ecc_queued_previous[i]);
      return ecc_data_of(view, group, word);
    endfunction

    function bit ecc_word_queued(int unsigned offset);
      foreach (ecc_queued_offset[i]) if (ecc_queued_offset[i] == offset) return 1;
      return 0;
    endfunction

    // A write that replaces the word drops its flips. A field write reads
    // the word first, and one into an uncorrectable word merges into zero,
    // except for the fields that later queued writes still bring.
    function void ecc_host_write(int unsigned offset);
      int group;
      int word;
      int state;
      longint key;
      int unsigned offsets[$];
      word = ecc_word_of(offset, group);
      if (word < 0) return;
      key = ecc_key(group, !active, word);
      state = ecc_state(group, !active, word);
      if (state == 0) return;
      if (group < 2) begin
        ecc_add_read(group, !active, word, state == 2, 0, ecc_now, ecc_now + 200);
        if (state == 2) begin
          ecc_offsets(group, word, offsets);
          foreach (offsets[i])
            if (offsets[i] != offset && !ecc_word_queued(offsets[i]))
              bank[!active].set(offsets[i], 0);
        end
      end
      ecc_flipped.delete(key);
      ecc_scrub_follow(key);
    endfunction

    // A bus read of a table word from cycle first until it is answered
    function void ecc_bus_read(bit [15:0] address, longint first, longint last);
      int group;
      int word;
      int state;
      bit bank_index;
      if (address < 'h8000) return;
      bank_index = (address >= 'hC000) ? active : !active;
      word = ecc_word_of(address & 'h3FFF, group);
      if (word < 0) return;
      state = ecc_state(group, bank_index, word);
      if (state != 0) ecc_add_read(group, bank_index, word, state == 2, 1, first, last);
    endfunction

    function bit ecc_read_fails(bit [15:0] address);
      int group;
      int word;
      bit bank_index = (address >= 'hC000) ? active : !active;
      word = ecc_word_of(address & 'h3FFF, group);
      return word >= 0 && ecc_state(group, bank_index, word) == 2;
    endfunction

    // PIPELINE AND CHECK READS

    function void ecc_tag(amu_event ev);
      int group;
      bit b;
      int word;
      int state;
      ev.cfgerr = 0;
      if (ecc_flipped.size() == 0) return;
      foreach (ecc_flipped[key]) begin
        ecc_unkey(key, group, b, word);
        state = ecc_state(group, b, word);
        if (b != ev.bank || state == 0 || word >= ecc_event_words(group)) continue;
        // An isolation word is read once for each ring of its eta bin
        repeat ((group >= 2) ? EG_RINGS_PER_BIN : 1)
          ecc_add_read(group, b, word, state == 2, 1, ev.tag_cycle, ev.crc_cycle);
        if (state == 2) ev.cfgerr = 1;
      end
      if (ev.cfgerr) ev.cfg = new(ecc_view(ev.bank, 1));
    endfunction

    // The check reads every register word of the shadow once
    function void ecc_check_start(longint cycle);
      int group;
      bit b;
      int word;
      int state;
      int unsigned offsets[$];
      foreach (ecc_flipped[key]) begin
        ecc_unkey(key, group, b, word);
        state = ecc_state(group, b, word);
        if (b == active || state == 0) continue;
        ecc_offsets(group, word, offsets);
        foreach (offsets[i]) ecc_add_read(group, b, word, state == 2, 1, cycle, check_end);
      end
    endfunction

    function bit ecc_shadow_uncorrectable();
      int group;
      bit b;
      int word;
      foreach (ecc_flipped[key]) begin
        ecc_unkey(key, group, b, word);
        if (b != active && ecc_state(group, b, word) == 2) return 1;
      end
      return 0;
    endfunction

    // STATUS AND COUNTS

    function bit ecc_other_candidate(amu_ecc_read read);
      foreach (ecc_reads[i])
        if (ecc_reads[i] != read && ecc_reads[i].uncorrectable && ecc_reads[i].first <= read.last &&
            (ecc_reads[i].group != read.group || ecc_reads[i].bank != read.bank ||
             ecc_reads[i].word != read.word))
          return 1;
      return 0;
    endfunction

    // Reads whose last cycle has passed set what they set
    function void ecc_tick(longint cycle);
      amu_ecc_read keep[$];
      ecc_now = cycle;
      foreach (ecc_reads[i]) begin
        amu_ecc_read read = ecc_reads[i];
        int index = 2 * read.group + read.uncorrectable;
        if (read.last >= cycle) begin
          keep.push_back(read);
          continue;
        end
        if (read.certain && read.first > ecc_status_clear_at[index]) begin
          ecc_status[index] = 1;
          ecc_status_unknown[index] = 0;
        end else if (!ecc_status[index]) begin
          ecc_status_unknown[index] = 1;
        end
        if (!read.uncorrectable) continue;
        if (read.certain) bump(CNT_ECC_UNCORRECTABLE0 + 2 * read.group);
        else ecc_slack[read.group]++;
        if (ecc_addr_valid || ecc_addr_unknown) continue;
        if (read.certain && read.first > ecc_addr_clear_at) begin
          ecc_addr_valid = 1;
          ecc_addr = {1'b1, 4'h0, 3'(read.group), 3'h0, read.bank, 4'h0, 16'(read.word)};
          ecc_addr_fields_unknown = ecc_other_candidate(read);
        end else begin
          ecc_addr_unknown = 1;
        end
      end
      ecc_reads = keep;
    endfunction

    // Live count of uncorrectable reads, exact when low equals high
    function void ecc_uncorrectable_range(int group, output longint low, output longint high);
      low = counter[CNT_ECC_UNCORRECTABLE0+2*group];
      high = low + ecc_slack[group];
      foreach (ecc_reads[i])
        if (ecc_reads[i].group == group && ecc_reads[i].uncorrectable &&
            ecc_reads[i].first <= ecc_now) begin
          if (ecc_reads[i].last == ECC_NEVER) high = ECC_NEVER;
          else if (high != ECC_NEVER) high++;
        end
    endfunction

    function bit ecc_corrected_open(int group);
      if (ecc_now - ecc_scrub_off_at < ECC_WRITEBACK_WAIT && ecc_now >= ecc_scrub_off_at) return 1;
      foreach (ecc_flipped[key]) begin
        int g;
        bit b;
        int word;
        ecc_unkey(key, g, b, word);
        if (g == group && ecc_state(g, b, word) == 1 && ecc_scrubbing()) return 1;
      end
      return 0;
    endfunction

    function bit ecc_counter_exact(int index);
      longint low;
      longint high;
      int group;
      if (index < CNT_ECC_CORRECTED0) return 1;
      group = (index - CNT_ECC_CORRECTED0) / 2;
      if ((index - CNT_ECC_CORRECTED0) % 2 == 0) return !ecc_corrected_open(group);
      ecc_uncorrectable_range(group, low, high);
      return low == high;
    endfunction

    function void ecc_host_read_status(output bit [31:0] data, output bit [31:0] care);
      bit [7:0] open = '0;
      foreach (ecc_reads[i])
        if (ecc_reads[i].first <= ecc_now)
          open[2*ecc_reads[i].group+ecc_reads[i].uncorrectable] = 1;
      data = {24'h0, ecc_status};
      care = ~{24'h0, ecc_status_unknown | (open & ~ecc_status)};
    endfunction

    function void ecc_host_read_addr(output bit [31:0] data, output bit [31:0] care);
      bit open = 0;
      foreach (ecc_reads[i]) if (ecc_reads[i].uncorrectable && ecc_reads[i].first <= ecc_now) open = 1;
      data = ecc_addr_valid ? ecc_addr : 32'h0;
      care = '1;
      if (ecc_addr_unknown || (!ecc_addr_valid && open)) care = '0;
      else if (ecc_addr_valid && ecc_addr_fields_unknown) care = 32'h8000_0000;
    endfunction

    function void ecc_host_write_ctrl(bit [31:0] data);
      bit was = ecc_ctrl[0];
      ecc_ctrl = data & ECC_CTRL_MASK;
      if (was && !ecc_ctrl[0]) ecc_scrub_off_at = ecc_now;
      foreach (ecc_flipped[key]) ecc_scrub_follow(key);
    endfunction

    function void ecc_host_write_status(bit [31:0] data);
      for (int i = 0; i < 8; i++)
        if (data[i]) begin
          ecc_status[i] = 0;
          ecc_status_unknown[i] = 0;
          ecc_status_clear_at[i] = ecc_now;
        end
    endfunction

    function void ecc_host_write_addr(bit [31:0] data);
      if (!data[31]) return;
      ecc_addr_valid = 0;
      ecc_addr_unknown = 0;
      ecc_addr_fields_unknown = 0;
      ecc_addr_clear_at = ecc_now;
    endfunction

    function void ecc_take_snapshot();
      longint low;
      for (int i = CNT_REFUSED_UNCORRECTABLE; i < NUM_COUNTERS; i++) begin
        ecc_snapshot[i] = counter[i];
        ecc_snapshot_known[i] = ecc_counter_exact(i);
        ecc_snapshot_high[i] = counter[i];
      end
      for (int group = 0; group < ECC_GROUPS; group++)
        ecc_uncorrectable_range(group, low, ecc_snapshot_high[CNT_ECC_UNCORRECTABLE0+2*group]);
    endfunction
