// Memory-side store pipeline checks

module zf_mem_store_pipe_checker
  import zf_mem_store_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    // Operation queue pointers and its flags of held slots
    input logic [      OP_W:0] ops_head,
    input logic [      OP_W:0] ops_tail,
    input logic [OP_SLOTS-1:0] ops_live,
    // Lookup and line read stages against the metadata cache results
    input logic                l3_valid,
    input logic                result_valid,
    input logic                read_last_valid,
    input logic                data_valid,
    // Queues
    input logic                line_push,
    input logic                line_tail_busy,
    input logic                line_head_valid,
    input logic                line_head_same,
    input logic                heap_push,
    input logic                heap_tail_busy,
    // SMT line writes
    input logic                line_write,
    input logic                line_busy,
    // Issue stage
    input logic                x_valid,
    input logic                x_fire,
    // Block writes and their slot data
    input logic                block_taken,
    input logic                block_held,
    // Prefetch lookups
    input logic                prefetch_issue,
    input logic                prefetch_inside,

    // Line writer intake
    input logic                drop_take,
    input logic                victim_take
);

  // Held slots from the pointers
  logic [OP_SLOTS-1:0] ops_window;

  always_comb begin
    logic [OP_W-1:0] age;
    for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
      age = OP_W'(slot) - ops_head[OP_W-1:0];
      ops_window[slot] = (OP_W + 1)'(age) < ops_tail - ops_head;
    end
  end

  ops_live_window :
  assert property (@(posedge clk) disable iff (!rst_n) ops_live == ops_window)
  else $error("%m: held slot flags of the operation queue differ from its pointers");

  result_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) l3_valid |-> result_valid)
  else $error("%m: lookup result missing at the end of the lookup");

  line_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) read_last_valid |-> data_valid)
  else $error("%m: line read result missing");

  line_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> !line_tail_busy)
  else $error("%m: line queue overflow");

  line_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) line_head_valid |-> line_head_same)
  else $error("%m: head copy of the line queue differs from its head entry");

  heap_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) heap_push |-> !heap_tail_busy)
  else $error("%m: allocation queue overflow");

  line_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> !line_busy)
  else $error("%m: SMT line written while a block write of it has no response");

  block_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) block_taken |-> block_held)
  else $error("%m: block write issued without its slot data");

  prefetch_in_smt :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_issue |-> prefetch_inside)
  else $error("%m: prefetch of a line past the SMT end");

  drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) drop_take |-> !victim_take)
  else $error("%m: dirty dropped line lost to a victim read in the same cycle");

  issue_moves :
  cover property (@(posedge clk) disable iff (!rst_n) x_valid && x_fire);

endmodule
