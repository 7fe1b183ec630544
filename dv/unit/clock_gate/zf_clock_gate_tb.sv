// Clock gate testbench

module zf_clock_gate_tb;

  localparam int unsigned CYCLES = 4000;
  localparam int unsigned HALF_PERIOD = 10;

  logic clk;
  logic enable;
  logic test_enable;
  logic clk_gated;

  zf_clock_gate u_dut (
      .clk_i        (clk),
      .enable_i     (enable),
      .test_enable_i(test_enable),
      .clk_o        (clk_gated)
  );

  logic [63:0] rng;
  logic model_latched;
  logic model_enable_latched;
  realtime clk_rise_time;
  realtime clk_fall_time;
  realtime gated_rise_time;
  bit gated_rise_seen;
  int unsigned samples;
  int unsigned mismatches;
  int unsigned glitches;
  int unsigned pulses;
  int unsigned gated_cycles;
  int unsigned high_phase_changes;
  int unsigned test_pulses;
  bit finished;

  // Step a xorshift64 generator
  function automatic logic [63:0] next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  // Clock with edges on multiples of HALF_PERIOD
  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD);
      clk = ~clk;
    end
  end

  always @(posedge clk) clk_rise_time = $realtime;
  always @(negedge clk) clk_fall_time = $realtime;

  // Change the enables at whole ns away from the clock edges
  initial begin
    rng = 64'h6a09_e667_f3bc_c908;
    enable = 1'b0;
    test_enable = 1'b0;
    high_phase_changes = 0;
    finished = 1'b0;
    for (int unsigned step = 0; step < CYCLES * 2; step++) begin
      int unsigned offset;
      offset = 1 + 32'(next_random() % 64'(HALF_PERIOD - 1));
      #(offset);
      enable = next_random() % 2 == 0;
      test_enable = next_random() % 8 == 0;
      if (clk) high_phase_changes++;
      #(HALF_PERIOD - offset);
    end
    finished = 1'b1;
  end

  // Compare the output against a model between the steps
  initial begin
    samples = 0;
    mismatches = 0;
    model_latched = 1'b0;
    model_enable_latched = 1'b0;
    #0.5;
    while (!finished) begin
      if (!clk) begin
        model_latched = enable | test_enable;
        model_enable_latched = enable;
      end
      samples++;
      if (clk_gated !== (clk & model_latched)) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display("  %0t: clk_o %b, expected %b", $realtime, clk_gated, clk & model_latched);
        end
      end
      #1;
    end
  end

  // Every output pulse starts and ends with a clock edge
  initial begin
    glitches = 0;
    pulses = 0;
    gated_cycles = 0;
    test_pulses = 0;
  end

  always @(posedge clk_gated) begin
    gated_rise_time = $realtime;
    gated_rise_seen = 1'b1;
    #0;
    if ($realtime == 0 || $realtime != clk_rise_time || clk !== 1'b1 || clk_gated !== 1'b1) begin
      glitches++;
    end
  end

  // Skip the settle from unknown to low at time zero, which is power-up and no pulse
  always @(negedge clk_gated) begin
    #0;
    if ($realtime != 0 || gated_rise_seen || clk_gated !== 1'b0) begin
      if ($realtime != clk_fall_time || $realtime - gated_rise_time != HALF_PERIOD
          || clk_gated !== 1'b0) begin
        glitches++;
      end
      pulses++;
    end
  end

  always @(negedge clk) begin
    if (!model_latched) gated_cycles++;
    if (model_latched && !model_enable_latched) test_pulses++;
  end

  initial begin
    int unsigned failed;
    bit stimulus_ok;
    $display("zf_clock_gate_tb: %0d cycles", CYCLES);
    wait (finished);

    // The stimulus must have gated, forced and changed the enable while high
    stimulus_ok = gated_cycles >= CYCLES / 4 && test_pulses >= CYCLES / 32 &&
        high_phase_changes >= CYCLES / 4;
    failed = 0;
    if (mismatches != 0 || samples < CYCLES * 2 * HALF_PERIOD - 1) failed++;
    if (glitches != 0 || pulses < CYCLES / 4) failed++;
    if (!stimulus_ok) failed++;
    $display("%s: clock_gate_model: %0d samples, %0d mismatches",
             mismatches == 0 ? "PASS" : "FAIL", samples, mismatches);
    $display("%s: clock_gate_pulses: %0d pulses, %0d glitches",
             (glitches == 0 && pulses >= CYCLES / 4) ? "PASS" : "FAIL", pulses, glitches);
    $display("%s: clock_gate_stimulus: %0d gated, %0d test-enable, %0d changes while high",
             stimulus_ok ? "PASS" : "FAIL", gated_cycles, test_pulses, high_phase_changes);
    $display("primitives clock_gate: %0d passed, %0d failed", 3 - failed, failed);
    $finish;
  end

endmodule
