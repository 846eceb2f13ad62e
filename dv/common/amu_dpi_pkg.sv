package amu_dpi_pkg;

  import "DPI-C" function int unsigned amu_dpi_crc32_word(
    input int unsigned crc,
    input longint unsigned data,
    input int nbytes
  );

  import "DPI-C" function int unsigned amu_dpi_crc32_state(
    input int unsigned state,
    input longint unsigned data,
    input int nbytes
  );

  import "DPI-C" function void amu_dpi_buffer_clear(input int id);

  import "DPI-C" function int amu_dpi_buffer_push(
    input int id,
    input byte unsigned value
  );

  import "DPI-C" function int amu_dpi_buffer_push_word(
    input int id,
    input longint unsigned data,
    input int nbytes
  );

  import "DPI-C" function int amu_dpi_buffer_length(input int id);

  import "DPI-C" function int unsigned amu_dpi_buffer_crc32(input int id);

endpackage
