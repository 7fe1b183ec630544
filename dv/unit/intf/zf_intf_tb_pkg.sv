// Interface testbench helpers

package zf_intf_tb_pkg;

  // Protocol fault injected on the lookup channel or the fence pulses
  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_DROP   = 2'd1,
    FAULT_CHANGE = 2'd2,
    FAULT_FENCE  = 2'd3
  } fault_e;

  // Mix seed, transfer index and word position into one payload word
  function automatic logic [31:0] pattern_word(int unsigned seed, int unsigned index,
                                               int unsigned word);
    logic [31:0] mixed;
    mixed = (seed * 32'h9E37_79B1) ^ (index * 32'h85EB_CA6B) ^ (word * 32'hC2B2_AE35);
    mixed = mixed ^ (mixed >> 16);
    mixed = mixed * 32'h7FEB_352D;
    mixed = mixed ^ (mixed >> 15);
    return mixed;
  endfunction

endpackage
