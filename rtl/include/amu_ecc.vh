// Check-field widths of the table code, shared by the encoder, decoder and wrappers

  // Every module of a wrapper hierarchy holds its own copy of these
  // functions, which Verilator reports as hiding the enclosing module's copy.
  /* verilator lint_off VARHIDDEN */

  function integer ecc_granule_check_w(input integer data_bits);
    integer hamming_bits;
    begin
      hamming_bits = 1;
      while ((1 << hamming_bits) < data_bits + hamming_bits + 1) begin
        hamming_bits = hamming_bits + 1;
      end
      ecc_granule_check_w = hamming_bits + 1;
    end
  endfunction

  function integer ecc_granules(input integer data_w);
    begin
      ecc_granules = (data_w + ECC_GRANULE_W - 1) / ECC_GRANULE_W;
    end
  endfunction

  function integer ecc_granule_data_w(input integer data_w, input integer granule_index);
    begin
      if ((granule_index + 1) * ECC_GRANULE_W <= data_w) begin
        ecc_granule_data_w = ECC_GRANULE_W;
      end else begin
        ecc_granule_data_w = data_w - granule_index * ECC_GRANULE_W;
      end
    end
  endfunction

  function integer ecc_check_w(input integer data_w);
    integer granule_index;
    begin
      ecc_check_w = 0;
      for (granule_index = 0; granule_index < ecc_granules(data_w); granule_index = granule_index + 1) begin
        ecc_check_w = ecc_check_w + ecc_granule_check_w(ecc_granule_data_w(data_w, granule_index));
      end
    end
  endfunction

  function integer ecc_word_w(input integer data_w);
    begin
      ecc_word_w = data_w + ecc_check_w(data_w);
    end
  endfunction
  /* verilator lint_on VARHIDDEN */
