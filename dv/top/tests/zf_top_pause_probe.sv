// Pause probe for the idle cases

module zf_top_pause_probe (
    input logic clk,
    input logic paused
);

  import "DPI-C" function void zf_top_probe_paused();

  // Count each cycle with background work paused
  always @(posedge clk) begin
    if (paused) zf_top_probe_paused();
  end

endmodule

bind zf_ctrl zf_top_pause_probe u_top_pause_probe (
    .clk   (clk),
    .paused(background_paused)
);
