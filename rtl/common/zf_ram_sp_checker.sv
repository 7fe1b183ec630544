// Single-port RAM checks

module zf_ram_sp_checker #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned ROWS   = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr,
    input logic [  ROWS-1:0] row_en
);

  // Address inside the array
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("access to address %0d beyond depth %0d", addr, DEPTH);

  // Exactly the addressed row of tiles runs
  assert property (@(posedge clk) en |-> $onehot(row_en))
  else $error("row enables %b on an access", row_en);

  // No tile runs without an access
  assert property (@(posedge clk) !en |-> row_en == '0)
  else $error("row enables %b without an access", row_en);

endmodule
