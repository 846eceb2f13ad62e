package amu_dbg_tb_pkg;

  int errors = 0;
  int printed = 0;

  function automatic void dbg_fail(string message);
    errors++;
    printed++;
    if (printed <= 30) $display("ERROR: %0t: %s", $realtime, message);
  endfunction

`include "amu_jtag_driver.svh"
`include "amu_axi_master.svh"
`include "amu_xtrig_pad.svh"

endpackage
