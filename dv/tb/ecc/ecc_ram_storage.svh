// STORAGE BACKDOOR
function automatic word_t store_peek(int ram, int word);
  return word_t'(u_dut.u_backdoor.peek(ram, word));
endfunction

task automatic store_flip(int ram, int word, int position);
  u_dut.u_backdoor.flip(ram, word, position);
endtask
