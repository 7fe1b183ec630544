// Latch-based clock gate

module zf_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  logic enable_latched;

  // Hold the enable while the clock is high so that clk_o cannot glitch
  always_latch begin
    if (!clk_i) enable_latched = enable_i | test_enable_i;
  end

  assign clk_o = clk_i & enable_latched;

endmodule
