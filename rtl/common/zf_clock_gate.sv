// Clock gate wrapper

module zf_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  // Keep the pin names of a clock gating cell on the latch. The synthesis
  // lint keeps this cell as a black box and knows its enable as latched only
  // by these names; under any other names it takes the enable as a
  // combinational path into the gated clock and reports a race.
  zf_clock_gate_cell u_cell (
      .clk        (clk_i),
      .gate       (enable_i),
      .test_enable(test_enable_i),
      .gclk       (clk_o)
  );

endmodule
