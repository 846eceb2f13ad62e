  import amu_dbg_tb_pkg::*;

  // DEBUG PLANE PINS
  amu_jtag_if jtag ();
  amu_spy_if spy (
      .clk(clk),
      .rst_n(rst_n)
  );
  amu_xtrig_if xtrig ();
  logic dbg_disable = 1'b0;
