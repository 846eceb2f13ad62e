package amu_dbg_tb_pkg;

  int dbg_error_count = 0;
  int dbg_printed = 0;

  // banked table bus of amu_cal, amu_pus, amu_eg and amu_tau, counted by amu_table_mon
  // where it is bound (not on the netlist)
  bit table_mon_bound = 0;
  int unsigned table_writes_taken = 0;
  int unsigned table_read_meets[2] = '{0, 0};  // amu_cal, amu_pus

  function automatic void dbg_fail(string message);
    dbg_error_count++;
    dbg_printed++;
    if (dbg_printed <= 30) $display("ERROR: %0t: %s", $realtime, message);
  endfunction

`include "amu_jtag_driver.svh"
`include "amu_axi_master.svh"
`include "amu_xtrig_pad.svh"

endpackage
