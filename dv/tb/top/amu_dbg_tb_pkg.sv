package amu_dbg_tb_pkg;

  int dbg_error_count = 0;
  int dbg_printed = 0;

  function automatic void dbg_fail(string message);
    dbg_error_count++;
    dbg_printed++;
    if (dbg_printed <= 30) $display("ERROR: %0t: %s", $realtime, message);
  endfunction

`include "amu_jtag_driver.svh"
`include "amu_axi_master.svh"
`include "amu_xtrig_pad.svh"

endpackage
