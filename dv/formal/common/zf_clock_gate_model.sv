// Clock gate model for the proofs

module zf_clock_gate (
    input  logic clk_i,
    // The enables are not modelled
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic enable_i,
    input  logic test_enable_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic clk_o
);

  // Pass the clock through, because the proofs take every edge of the one
  // clock as a step and cannot follow a derived clock. Every gated register
  // group keeps its own load condition, so its registers hold the same values
  // as behind a closed gate. The unit testbenches run the real gate.
  assign clk_o = clk_i;

endmodule
