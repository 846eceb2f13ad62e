  // TABLE CODE

  localparam integer ECC_MAX_W = 512;         // widest stored word of any group
  localparam integer ECC_ISO_WORDS = EG_ETA_BINS * EG_ET_BINS;
  localparam longint ECC_NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam integer ECC_READ_SPAN = 16;      // a scrub read in progress when scrubbing stops

  typedef bit [ECC_MAX_W-1:0] ecc_word_t;

  function automatic int ecc_data_bits(int group);
    case (group)
      0: return 320;
      1: return 360;
      default: return 16;
    endcase
  endfunction

  function automatic int ecc_hamming_bits(int data_bits);
    int hamming = 1;
    while ((1 << hamming) < data_bits + hamming + 1) hamming++;
    return hamming;
  endfunction

  function automatic int ecc_granule_bits(int group, int granule);
    int data_w = ecc_data_bits(group);
    return ((granule + 1) * 64 <= data_w) ? 64 : data_w - granule * 64;
  endfunction

  function automatic int ecc_granule_count(int group);
    return (ecc_data_bits(group) + 63) / 64;
  endfunction

  function automatic int ecc_stored_bits(int group);
    int width = ecc_data_bits(group);
    for (int i = 0; i < ecc_granule_count(group); i++)
      width += ecc_hamming_bits(ecc_granule_bits(group, i)) + 1;
    return width;
  endfunction

  // Granule that holds stored bit index of a word of the group
  function automatic int ecc_granule_of(int group, int index);
    int base = ecc_data_bits(group);
    if (index < base) return index / 64;
    for (int i = 0; i < ecc_granule_count(group); i++) begin
      base += ecc_hamming_bits(ecc_granule_bits(group, i)) + 1;
      if (index < base) return i;
    end
    return -1;
  endfunction

  // Stored codeword of the data bits
  function automatic ecc_word_t ecc_encode(int group, ecc_word_t data);
    ecc_word_t word = data;
    int field = ecc_data_bits(group);
    for (int i = 0; i < ecc_granule_count(group); i++) begin
      int k = ecc_granule_bits(group, i);
      int r = ecc_hamming_bits(k);
      bit [7:0] check = '0;
      bit parity = 0;
      int position = 1;
      for (int d = 0; d < k; d++) begin
        position++;
        while ((position & (position - 1)) == 0) position++;
        if (data[64*i+d]) begin
          check ^= 8'(position);
          parity ^= 1'b1;
        end
      end
      for (int j = 0; j < r; j++) begin
        word[field+j] = check[j];
        parity ^= check[j];
      end
      word[field+r] = parity;
      field += r + 1;
    end
    return word;
  endfunction

  // ECC word of a register offset of the banked space, -1 for none
  function automatic int ecc_word_of(int unsigned offset, output int group);
    group = -1;
    if (offset >= 'h800 && offset < 'h800 + 4 * NUM_ROWS * CAL_SEGMENTS) begin
      group = 0;
      return (offset - 'h800) / (4 * CAL_SEGMENTS);
    end
    if (offset >= 'h1000 && offset < 'h1000 + 16 * NUM_ROWS && ((offset >> 2) % 4) < CAL_MASK_WORDS)
    begin
      group = 0;
      return (offset - 'h1000) / 16;
    end
    if (offset >= 'h2000 && offset < 'h2000 + 8 * NUM_ROWS * JCAL_SEGMENTS) begin
      group = 1;
      return (offset - 'h2000) / (8 * JCAL_SEGMENTS);
    end
    if (offset >= EG_ISO_BASE && offset < EG_ISO_BASE + 4 * ECC_ISO_WORDS) begin
      group = 2;
      return (offset - EG_ISO_BASE) / 4;
    end
    if (offset >= TAU_ISO_BASE && offset < TAU_ISO_BASE + 4 * ECC_ISO_WORDS) begin
      group = 3;
      return (offset - TAU_ISO_BASE) / 4;
    end
    return -1;
  endfunction

  // Register offsets held in one ECC word
  function automatic void ecc_offsets(int group, int word, ref int unsigned offsets[$]);
    offsets.delete();
    case (group)
      0: begin
        for (int s = 0; s < CAL_SEGMENTS; s++) offsets.push_back('h800 + 4 * (8 * word + s));
        for (int m = 0; m < CAL_MASK_WORDS; m++) offsets.push_back('h1000 + 4 * (4 * word + m));
      end
      1: for (int i = 0; i < 2 * JCAL_SEGMENTS; i++) offsets.push_back('h2000 + 4 * (16 * word + i));
      2: offsets.push_back(EG_ISO_BASE + 4 * word);
      default: offsets.push_back(TAU_ISO_BASE + 4 * word);
    endcase
  endfunction

  // Words of a group that every event reads
  function automatic int ecc_event_words(int group);
    return (group < 2) ? NUM_ROWS : ECC_ISO_WORDS;
  endfunction

  // Data bits of an ECC word as the bank holds them
  function automatic ecc_word_t ecc_data_of(amu_bank bank, int group, int word);
    ecc_word_t data = '0;
    case (group)
      0: begin
        for (int s = 0; s < CAL_SEGMENTS; s++)
          data[31*s+:31] = bank.get('h800 + 4 * (8 * word + s));
        data[248+:32] = bank.get('h1000 + 4 * (4 * word));
        data[280+:32] = bank.get('h1000 + 4 * (4 * word + 1));
        data[312+:8] = bank.get('h1000 + 4 * (4 * word + 2));
      end
      1:
      for (int s = 0; s < JCAL_SEGMENTS; s++) begin
        data[45*s+:29] = bank.get('h2000 + 4 * (16 * word + 2 * s));
        data[45*s+29+:16] = bank.get('h2004 + 4 * (16 * word + 2 * s));
      end
      2: data[15:0] = bank.get(EG_ISO_BASE + 4 * word);
      default: data[15:0] = bank.get(TAU_ISO_BASE + 4 * word);
    endcase
    return data;
  endfunction

  // READ RECORDS
  // A read of a flipped word that the design performs somewhere in cycles
  // first to last. An uncertain one may not happen at all.
  class amu_ecc_read;
    int group;
    bit bank;
    int word;
    bit uncorrectable;
    bit certain;
    bit scrub;
    longint first;
    longint last;
  endclass
