// Behavioural single-port macro

module zf_sim_fakeram #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Flag an access with unknown controls, which would corrupt a real macro
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("%m: we_in or addr_in unknown on an access");

  // One access per cycle; a write leaves the read data as it was
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
