// Macro probe for enables and bit flips

module zf_data_array_tb_probe
  import zf_data_array_tb_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic ce_in
);

  string path;
  int bank;
  bit target;

  initial begin
    path = $sformatf("%m");
    bank = bank_of(path);
  end

  // Count enables per data bank
  always @(posedge clk) begin
    if (ce_in && bank >= 0) macro_enables[bank]++;
  end

  // Flip the requested bit when this macro is the target
  always @(posedge clk) begin
    if (inject_pending) begin
      target = find(path, inject_prefix) == 0;
      if (target && inject_addr < DEPTH && inject_bit < WIDTH) begin
        zf_sim_fakeram.mem[inject_addr][inject_bit] = ~zf_sim_fakeram.mem[inject_addr][inject_bit];
        inject_count++;
      end
      if (target) inject_pending = 1'b0;
    end
  end

endmodule
