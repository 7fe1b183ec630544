// Latch-based clock gating cell

module zf_clock_gate_cell (
    input  logic clk,
    input  logic gate,
    input  logic test_enable,
    output logic gclk
);

  logic enable_latched;

  // Hold the enable while the clock is high so that gclk cannot glitch
  always_latch begin
    if (!clk) enable_latched = gate | test_enable;
  end

  assign gclk = clk & enable_latched;

endmodule
