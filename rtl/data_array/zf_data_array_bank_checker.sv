// Data-array bank checks

module zf_data_array_bank_checker
  import zf_pkg::*;
#(
    parameter  int unsigned ROWS    = BANK_ROWS,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned WDATA_W = SEG_W + ECC_WORDS_PER_SEG,
    localparam int unsigned PORT_W  = $clog2(DATA_PORTS)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               granted,
    input logic               write_back,
    input logic               locked_q,
    input logic [ PORT_W-1:0] lock_port_q,
    input logic [ PORT_W-1:0] priority_q,
    input logic               write_q,
    input logic [  ROW_W-1:0] row_q,
    input logic [WDATA_W-1:0] wdata_q
);

  // Leave every register alone in a cycle without an access
  idle_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !granted && !write_back |=> $stable(
      {locked_q, lock_port_q, priority_q, write_q, row_q, wdata_q}
  ))
  else $error("%m: bank register changed without an access");

  // Keep the row of a masked write for its write-back
  locked_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n) locked_q |=> $stable(row_q))
  else $error("%m: row changed while locked");

  write_back_seen :
  cover property (@(posedge clk) disable iff (!rst_n) write_back);

endmodule
