// BACKDOOR TO THE PROTECTED TABLES
// Included in tb_top. The wrappers reached here carry the backdoor modules
// of dv/tb/common_tb/amu_ram_backdoor.sv.
localparam int ECC_PEEK_W = 512;  // widest stored word, zero-extended

function automatic int ecc_ram_index(int group, int bank, int word);
  if (group < 2) return bank;
  return EG_ET_BINS * bank + word % EG_ET_BINS;
endfunction

function automatic int ecc_ram_addr(int group, int word);
  if (group < 2) return word;
  return word / EG_ET_BINS;
endfunction

`ifndef AMU_GLS

function automatic logic [ECC_PEEK_W-1:0] ecc_peek(int group, int bank, int word);
  int ram = ecc_ram_index(group, bank, word);
  int addr = ecc_ram_addr(group, word);
  case (group)
    0: return dut.u_cal.u_ecc.u_backdoor.peek(ram, addr);
    1: return dut.u_pus.u_table.u_ecc.u_backdoor.peek(ram, addr);
    2: return dut.u_eg.u_table.u_ecc.u_backdoor.peek(ram, addr);
    3: return dut.u_tau.u_table.u_ecc.u_backdoor.peek(ram, addr);
    default: begin
      $error("ecc_peek: no table group %0d", group);
      return '0;
    end
  endcase
endfunction

// bit_index counts the stored word from bit 0, data bits first.
task automatic ecc_flip(int group, int bank, int word, int bit_index);
  int ram = ecc_ram_index(group, bank, word);
  int addr = ecc_ram_addr(group, word);
  case (group)
    0: dut.u_cal.u_ecc.u_backdoor.flip(ram, addr, bit_index);
    1: dut.u_pus.u_table.u_ecc.u_backdoor.flip(ram, addr, bit_index);
    2: dut.u_eg.u_table.u_ecc.u_backdoor.flip(ram, addr, bit_index);
    3: dut.u_tau.u_table.u_ecc.u_backdoor.flip(ram, addr, bit_index);
    default: $error("ecc_flip: no table group %0d", group);
  endcase
endtask

`else

// The netlist keeps no RAM hierarchy, so a test that places errors cannot
// run on it.
function automatic logic [ECC_PEEK_W-1:0] ecc_peek(int group, int bank, int word);
  $fatal(1, "ecc_peek: no table backdoor in the netlist run");
  return '0;
endfunction

task automatic ecc_flip(int group, int bank, int word, int bit_index);
  $fatal(1, "ecc_flip: no table backdoor in the netlist run");
endtask

`endif
