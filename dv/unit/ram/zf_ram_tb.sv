// RAM wrapper testbench

module zf_ram_tb;

  // Single-port shapes: flops, tiled by depth, by width and both
  localparam int unsigned SP_SHAPES = 22;
  localparam int unsigned SP_DEPTH[SP_SHAPES] = '{
      16,
      64,
      1,
      4096,
      4096,
      512,
      256,
      32,
      2048,
      256,
      32768,
      4096,
      8192,
      1024,
      4096,
      512,
      2048,
      100,
      5000,
      8192,
      128,
      3
  };
  localparam int unsigned SP_WIDTH[SP_SHAPES] = '{
      64,
      21,
      100,
      1,
      288,
      288,
      900,
      900,
      117,
      117,
      88,
      76,
      21,
      19,
      18,
      14,
      16,
      50,
      3,
      1,
      256,
      2000
  };

  // Two-port shapes
  localparam int unsigned TP_SHAPES = 9;
  localparam int unsigned TP_DEPTH[TP_SHAPES] = '{16, 64, 1, 128, 128, 32, 100, 256, 200};
  localparam int unsigned TP_WIDTH[TP_SHAPES] = '{64, 64, 8, 256, 288, 256, 50, 64, 100};

  localparam int unsigned LANES = SP_SHAPES + TP_SHAPES;

  logic clk;
  logic first_start;
  logic [LANES-1:0] start;
  logic [LANES-1:0] done;
  logic [LANES-1:0] passed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar index = 0; index < SP_SHAPES; index++) begin : g_sp
    zf_ram_sp_lane #(
        .DEPTH(SP_DEPTH[index]),
        .WIDTH(SP_WIDTH[index]),
        .SEED (64'h9e37_79b9_7f4a_7c15 + index)
    ) u_lane (
        .clk   (clk),
        .start (start[index]),
        .done  (done[index]),
        .passed(passed[index])
    );
  end

  for (genvar index = 0; index < TP_SHAPES; index++) begin : g_tp
    zf_ram_1r1w_lane #(
        .DEPTH(TP_DEPTH[index]),
        .WIDTH(TP_WIDTH[index]),
        .SEED (64'hc2b2_ae3d_27d4_eb4f + index)
    ) u_lane (
        .clk   (clk),
        .start (start[SP_SHAPES+index]),
        .done  (done[SP_SHAPES+index]),
        .passed(passed[SP_SHAPES+index])
    );
  end

  // Run the lanes one after the other
  assign start = {done[LANES-2:0], first_start};

  initial begin
    int unsigned pass_count;
    first_start = 1'b0;
    $display("zf_ram_tb: %0d shapes", LANES);
    repeat (2) @(negedge clk);
    first_start = 1'b1;
    wait (done[LANES-1]);
    pass_count = $countones(passed);
    $display("primitives ram: %0d passed, %0d failed", pass_count, LANES - pass_count);
    $finish;
  end

endmodule
