// Activity probes for the idle measurement

module zf_top_enable_probe (
    input logic clk,
    input logic enable
);

  import "DPI-C" function void zf_top_probe_macro();

  // Count each cycle with the macro enabled
  always @(posedge clk) begin
    if (enable) zf_top_probe_macro();
  end

endmodule

module zf_top_gate_probe (
    input logic clk,
    input logic open
);

  import "DPI-C" function int zf_top_probe_gate_id(input string path);
  import "DPI-C" function void zf_top_probe_gate(input int id);

  int id;

  // Name the gate once, then count each cycle with it open
  initial id = zf_top_probe_gate_id($sformatf("%m"));

  always @(posedge clk) begin
    if (open) zf_top_probe_gate(id);
  end

endmodule

bind zf_sim_fakeram zf_top_enable_probe u_top_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind zf_sim_fakeregfile zf_top_enable_probe u_top_write_probe (
    .clk   (wclk),
    .enable(wen_in)
);

bind zf_sim_fakeregfile zf_top_enable_probe u_top_read_probe (
    .clk   (rclk),
    .enable(ren_in)
);

bind zf_clock_gate zf_top_gate_probe u_top_probe (
    .clk (clk_i),
    .open(enable_i | test_enable_i)
);
