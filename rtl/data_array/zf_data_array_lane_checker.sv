// Data-array lane checks

module zf_data_array_lane_checker #(
    parameter  int unsigned RSP_DEPTH = 5,
    parameter  int unsigned STAGE_W   = 1,
    parameter  int unsigned MERGE_W   = 1,
    parameter  int unsigned RAW_W     = 1,
    parameter  int unsigned WB_W      = 1,
    parameter  int unsigned SUM_W     = 1,
    localparam int unsigned COUNT_W   = $clog2(RSP_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic accepted,
    input logic acc_valid_q,
    input logic rd_valid_q,
    input logic chk_valid_q,
    input logic chk_merge,
    input logic chk_corrected,

    input logic [STAGE_W-1:0] acc_q,
    input logic [MERGE_W-1:0] acc_merge_q,
    input logic [STAGE_W-1:0] rd_q,
    input logic [MERGE_W-1:0] rd_merge_q,
    input logic [STAGE_W-1:0] chk_q,
    input logic [MERGE_W-1:0] chk_merge_q,
    input logic [  RAW_W-1:0] chk_raw_q,
    input logic [   WB_W-1:0] wb_q,
    input logic [  SUM_W-1:0] corrected_count_q,

    input logic [COUNT_W-1:0] credit_q,
    input logic               has_credit_q,
    input logic [COUNT_W-1:0] fifo_count
);

  // Every accepted command owns one response entry until it is answered
  credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credit_q) + 32'(acc_valid_q) + 32'(rd_valid_q) + 32'(chk_valid_q) + 32'(fifo_count)
      == RSP_DEPTH)
  else $error("%m: credits %0d do not match the commands in flight", credit_q);

  // Keep the credit flag equal to a nonzero count
  credit_flag :
  assert property (@(posedge clk) disable iff (!rst_n) has_credit_q == (credit_q != '0))
  else $error("%m: credit flag %0d with %0d credits", has_credit_q, credit_q);

  // Load each register group only for a command that uses it
  access_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !accepted |=> $stable({acc_q, acc_merge_q}))
  else $error("%m: access stage loaded without a command");

  read_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !acc_valid_q |=> $stable({rd_q, rd_merge_q}))
  else $error("%m: read stage loaded without a command");

  check_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_valid_q |=> $stable(
      {chk_q, chk_merge_q, chk_raw_q}
  ))
  else $error("%m: check stage loaded without a command");

  write_back_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_valid_q && chk_merge) |=> $stable(
      wb_q
  ))
  else $error("%m: write-back stage loaded without a masked write");

  corrected_count_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_valid_q && chk_corrected) |=> $stable(
      corrected_count_q
  ))
  else $error("%m: corrected count loaded without a corrected word");

endmodule
