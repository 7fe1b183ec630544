// Clock gate probe of the unit testbench

module zf_mem_store_gate_probe (
    input logic clk,
    input logic open
);

  import "DPI-C" function void zf_mem_store_probe_gate(input string name);

  // Report each cycle with the gate open
  always @(posedge clk) begin
    if (open) zf_mem_store_probe_gate($sformatf("%m"));
  end

endmodule

bind zf_clock_gate zf_mem_store_gate_probe u_unit_probe (
    .clk (clk_i),
    .open(enable_i | test_enable_i)
);

module zf_mem_store_macro_probe (
    input logic clk,
    input logic enable
);

  import "DPI-C" function void zf_mem_store_probe_macro();

  // Report each cycle with the macro enabled
  always @(posedge clk) begin
    if (enable) zf_mem_store_probe_macro();
  end

endmodule

bind zf_sim_fakeram zf_mem_store_macro_probe u_unit_probe (
    .clk   (clk),
    .enable(ce_in)
);
