package ecc_ref_pkg;

  localparam int GRANULE_W = 64;
  localparam int MAX_DATA_W = 512;
  localparam int MAX_WORD_W = 640;

  typedef logic [MAX_DATA_W-1:0] data_t;
  typedef logic [MAX_WORD_W-1:0] word_t;

  typedef struct {
    data_t data;
    word_t word;
    bit    corrected;
    bit    uncorrectable;
  } decoded_t;

  // GRANULE SHAPE
  function automatic int hamming_bits(int data_bits);
    int bits = 1;
    while ((1 << bits) < data_bits + bits + 1) bits++;
    return bits;
  endfunction

  function automatic int granules(int data_w);
    return (data_w + GRANULE_W - 1) / GRANULE_W;
  endfunction

  function automatic int granule_data_w(int data_w, int granule);
    return (granule + 1) * GRANULE_W <= data_w ? GRANULE_W : data_w - granule * GRANULE_W;
  endfunction

  function automatic int field_w(int data_w, int granule);
    return hamming_bits(granule_data_w(data_w, granule)) + 1;
  endfunction

  // first stored bit of the check field of a granule
  function automatic int field_base(int data_w, int granule);
    int base = data_w;
    for (int index = 0; index < granule; index++) base += field_w(data_w, index);
    return base;
  endfunction

  function automatic int word_w(int data_w);
    return field_base(data_w, granules(data_w));
  endfunction

  // Hamming position of data bit i of a granule: the i-th position from 3 up
  // that is not a power of two
  function automatic int data_position(int bit_index);
    int position = 2;
    int found = -1;
    while (found < bit_index) begin
      position++;
      if ((position & (position - 1)) != 0) found++;
    end
    return position;
  endfunction

  // granule of a stored bit
  function automatic int granule_of(int data_w, int stored_bit);
    if (stored_bit < data_w) return stored_bit / GRANULE_W;
    for (int granule = 0; granule < granules(data_w); granule++) begin
      if (stored_bit < field_base(data_w, granule) + field_w(data_w, granule)) return granule;
    end
    return -1;
  endfunction

  // stored bits of a granule: its data bits, then its check field
  function automatic int granule_bit(int data_w, int granule, int index);
    int data_bits = granule_data_w(data_w, granule);
    if (index < data_bits) return granule * GRANULE_W + index;
    return field_base(data_w, granule) + index - data_bits;
  endfunction

  function automatic int granule_bits(int data_w, int granule);
    return granule_data_w(data_w, granule) + field_w(data_w, granule);
  endfunction

  // ENCODE
  function automatic logic [15:0] check_bits(data_t data, int data_w, int granule);
    int data_bits = granule_data_w(data_w, granule);
    logic [15:0] check = '0;
    for (int index = 0; index < data_bits; index++) begin
      if (data[granule*GRANULE_W+index]) check ^= 16'(data_position(index));
    end
    return check;
  endfunction

  function automatic word_t encode(data_t data, int data_w);
    word_t word = '0;
    for (int index = 0; index < data_w; index++) word[index] = data[index];
    for (int granule = 0; granule < granules(data_w); granule++) begin
      int data_bits = granule_data_w(data_w, granule);
      int check_w = hamming_bits(data_bits);
      int base = field_base(data_w, granule);
      logic [15:0] check = check_bits(data, data_w, granule);
      logic parity = ^check;
      for (int index = 0; index < data_bits; index++) parity ^= data[granule*GRANULE_W+index];
      for (int index = 0; index < check_w; index++) word[base+index] = check[index];
      word[base+check_w] = parity;
    end
    return word;
  endfunction

  // DECODE
  function automatic decoded_t decode(word_t word, int data_w);
    decoded_t result;
    data_t data = '0;
    bit any_corrected = 1'b0;
    bit any_uncorrectable = 1'b0;
    for (int index = 0; index < data_w; index++) data[index] = word[index];
    for (int granule = 0; granule < granules(data_w); granule++) begin
      int data_bits = granule_data_w(data_w, granule);
      int check_w = hamming_bits(data_bits);
      int base = field_base(data_w, granule);
      logic [15:0] stored = '0;
      logic [15:0] syndrome;
      logic parity = 1'b0;
      for (int index = 0; index < check_w; index++) stored[index] = word[base+index];
      syndrome = stored ^ check_bits(data, data_w, granule);
      for (int index = 0; index < granule_bits(data_w, granule); index++) begin
        parity ^= word[granule_bit(data_w, granule, index)];
      end
      if (syndrome == 0 && !parity) begin
        continue;
      end else if (!parity || syndrome > data_bits + check_w) begin
        any_uncorrectable = 1'b1;
      end else begin
        any_corrected = 1'b1;
        if ((syndrome & (syndrome - 1)) != 0) begin
          for (int index = 0; index < data_bits; index++) begin
            if (data_position(index) == syndrome) data[granule*GRANULE_W+index] ^= 1'b1;
          end
        end
      end
    end
    result.uncorrectable = any_uncorrectable;
    result.corrected = any_corrected && !any_uncorrectable;
    result.data = any_uncorrectable ? '0 : data;
    result.word = encode(data, data_w);
    return result;
  endfunction

  // stored bits that differ from the codeword of data
  function automatic int distance(word_t word, data_t data, int data_w);
    word_t difference = (word ^ encode(data, data_w));
    int count = 0;
    for (int index = 0; index < word_w(data_w); index++) count += int'(difference[index]);
    return count;
  endfunction

endpackage
