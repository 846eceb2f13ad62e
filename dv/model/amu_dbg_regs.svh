  // DEBUG BLOCK REGISTERS
  // The configuration registers are predicted. Status, interrupt and spy
  // registers change with internal timing, so a read of them is checked by
  // the tests that drive them and not here.
  class amu_dbg_regs;
    bit [7:0] route[XTRIG_LANES];
    bit [XTRIG_PORTS-1:0] mode;
    bit [7:0] stretch;
    bit [1:0] irq_enable;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (route[j]) route[j] = '0;
      mode = '0;
      stretch = XTRIG_STRETCH_RESET;
      irq_enable = 0;
    endfunction

    function bit [1:0] host_write(bit [15:0] address, bit [31:0] data);
      if (address >= 'h1000 && address < 'h1020) begin
        route[(address-'h1000)>>2] = data[7:0];
        return RESP_OKAY;
      end
      case (address)
        'h1020: mode = data[XTRIG_PORTS-1:0];
        'h1024: stretch = data[7:0];
        'h1028: ;
        'h102C: irq_enable = data[1:0];
        'h1030: ;
        default: return RESP_SLVERR;
      endcase
      return RESP_OKAY;
    endfunction

    function bit [1:0] host_read(bit [15:0] address, output bit [31:0] data,
                                 output bit [31:0] care);
      data = '0;
      care = '1;
      if (address >= 'h1000 && address < 'h1020) begin
        data = route[(address-'h1000)>>2];
        return RESP_OKAY;
      end
      case (address)
        'h1020: data = mode;
        'h1024: data = stretch;
        'h102C: data = irq_enable;
        'h1030: data = 0;
        'h1028, 'h1034, 'h1038, 'h103C, 'h1040, 'h1044, 'h1048, 'h104C, 'h1050, 'h1054: care = '0;
        default: return RESP_SLVERR;
      endcase
      return RESP_OKAY;
    endfunction
  endclass

