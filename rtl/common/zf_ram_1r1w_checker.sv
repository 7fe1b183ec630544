// Two-port RAM checks

module zf_ram_1r1w_checker #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned ROWS   = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [  ROWS-1:0] row_wr_en,
    input logic [  ROWS-1:0] row_rd_en
);

  // Addresses inside the array
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("write to address %0d beyond depth %0d", wr_addr, DEPTH);

  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("read of address %0d beyond depth %0d", rd_addr, DEPTH);

  // Exactly the addressed rows of tiles run
  assert property (@(posedge clk) wr_en |-> $onehot(row_wr_en))
  else $error("row write enables %b on a write", row_wr_en);

  assert property (@(posedge clk) rd_en |-> $onehot(row_rd_en))
  else $error("row read enables %b on a read", row_rd_en);

  // No tile runs without an access
  assert property (@(posedge clk) !wr_en |-> row_wr_en == '0)
  else $error("row write enables %b without a write", row_wr_en);

  assert property (@(posedge clk) !rd_en |-> row_rd_en == '0)
  else $error("row read enables %b without a read", row_rd_en);

endmodule
