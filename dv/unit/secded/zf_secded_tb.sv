// SECDED testbench

module zf_secded_tb;

  // Widths: pointer at 128 sets, pointer, tag entry at both sizes, data, odd sizes
  localparam int unsigned LANES = 9;
  localparam int unsigned DATA_W[LANES] = '{13, 16, 37, 40, 64, 1, 4, 26, 120};
  localparam int unsigned CODE_W[LANES] = '{19, 22, 44, 47, 72, 4, 8, 32, 128};

  logic [LANES-1:0] done;
  logic [LANES-1:0] passed;

  for (genvar index = 0; index < LANES; index++) begin : g_lane
    zf_secded_lane #(
        .DATA_W         (DATA_W[index]),
        .EXPECTED_CODE_W(CODE_W[index]),
        .SEED           (64'h2545_f491_4f6c_dd1d + index)
    ) u_lane (
        .done  (done[index]),
        .passed(passed[index])
    );
  end

  initial begin
    int unsigned pass_count;
    $display("zf_secded_tb: %0d widths", LANES);
    wait (&done);
    pass_count = $countones(passed);
    $display("primitives secded: %0d passed, %0d failed", pass_count, LANES - pass_count);
    $finish;
  end

endmodule
