module tb_regs;

  import "DPI-C" function int unsigned amu_regs_offset(
    input string name,
    input int index,
    input int sub
  );
  import "DPI-C" function int unsigned amu_regs_cal_seg(
    input int unsigned bp,
    input int unsigned slope,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned amu_regs_jcal_seg0(
    input int unsigned bp,
    input int unsigned slope
  );

  int errors = 0;
  int checked = 0;

  task automatic compare(string what, bit [31:0] seen, bit [31:0] header);
    checked++;
    if (seen !== header) begin
      if (errors < 20) $error("%s: package gives 0x%08h, header 0x%08h", what, seen, header);
      errors++;
    end
  endtask

  task automatic compare_offset(string name, int index, int sub);
    compare($sformatf("%s(%0d, %0d)", name, index, sub),
            amu_regs_pkg::amu_regs_offset(name, index, sub), amu_regs_offset(name, index, sub));
  endtask

  initial begin
    int unsigned bp;
    int unsigned slope;
    int unsigned offset;

    // NAMED REGISTERS
    foreach (amu_regs_pkg::PLAIN_NAME[i]) compare_offset(amu_regs_pkg::PLAIN_NAME[i], 0, 0);
    foreach (amu_regs_pkg::COUNTER_NAME[i])
      for (int copy = 0; copy < 2; copy++) compare_offset(amu_regs_pkg::COUNTER_NAME[i], copy, 0);
    foreach (amu_regs_pkg::LINK_FIELD_NAME[i])
      for (int link = 0; link < 36; link++)
        for (int copy = 0; copy < 2; copy++)
          compare_offset(amu_regs_pkg::LINK_FIELD_NAME[i], link, copy);
    foreach (amu_regs_pkg::TABLE_NAME[i])
      for (int row = 0; row < 64; row++)
        for (int column = 0; column < 16; column++)
          compare_offset(amu_regs_pkg::TABLE_NAME[i], row, column);
    for (int entry = 0; entry < 32; entry++)
      for (int word = 0; word < 64; word++) compare_offset("SPY_FRAME", entry, word);
    compare_offset("NOT_A_REGISTER", 0, 0);

    // SEGMENT WORDS
    // the corners of every field, then random values past the field widths
    for (int i = 0; i < 2000; i++) begin
      bp = (i < 8) ? ((i & 1) ? 32'hFFFF_FFFF : 0) : $urandom;
      slope = (i < 8) ? ((i & 2) ? 32'hFFFF_FFFF : 0) : $urandom;
      offset = (i < 8) ? ((i & 4) ? 32'hFFFF_FFFF : 0) : $urandom;
      compare($sformatf("CAL_SEG(0x%0h, 0x%0h, 0x%0h)", bp, slope, offset),
              amu_regs_pkg::amu_regs_cal_seg(bp, slope, offset), amu_regs_cal_seg(bp, slope, offset));
      compare($sformatf("JCAL_SEG0(0x%0h, 0x%0h)", bp, slope),
              amu_regs_pkg::amu_regs_jcal_seg0(bp, slope), amu_regs_jcal_seg0(bp, slope));
    end

    $display("register map: %0d values compared with sw/amu_regs.h", checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
