// Macro enable probe

module zf_ram_probe (
    input logic clk,
    input logic enable
);

  // Count every cycle the macro runs
  always @(posedge clk) begin
    if (enable) zf_ram_tb_pkg::macro_enables++;
  end

endmodule
