// RAM testbench shared state

package zf_ram_tb_pkg;

  // Macro enables seen on the macro pins, counted by the probes
  longint unsigned macro_enables = 0;

  // Step a xorshift64 generator
  function automatic logic [63:0] next_random(ref logic [63:0] state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

endpackage
