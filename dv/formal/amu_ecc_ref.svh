// Reference encoder of one granule of the table code

function automatic int hamming_bits(int data_bits);
  int bits = 1;
  while ((1 << bits) < data_bits + bits + 1) bits++;
  return bits;
endfunction

// Hamming position of data bit i: the i-th position from 3 up that is not a
// power of two
function automatic int data_position(int bit_index);
  int position = 2;
  int found = -1;
  while (found < bit_index) begin
    position++;
    if ((position & (position - 1)) != 0) found++;
  end
  return position;
endfunction

function automatic logic [REF_WORD_W-1:0] reference_encode(logic [REF_DATA_W-1:0] data);
  logic [REF_CHECK_W-1:0] check;
  check = '0;
  for (int index = 0; index < REF_DATA_W; index++) begin
    if (data[index]) check = check ^ REF_CHECK_W'(data_position(index));
  end
  return {(^check) ^ (^data), check, data};
endfunction
