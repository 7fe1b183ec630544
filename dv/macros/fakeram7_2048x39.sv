// Simulation model of fakeram7_2048x39

module fakeram7_2048x39 (
    input  logic [10:0] addr_in,
    input  logic        ce_in,
    input  logic        clk,
    output logic [38:0] rd_out,
    input  logic [38:0] wd_in,
    input  logic        we_in
);

  zf_sim_fakeram #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
