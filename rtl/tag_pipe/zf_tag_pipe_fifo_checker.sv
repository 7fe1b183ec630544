// Tag pipeline queue checks

module zf_tag_pipe_fifo_checker #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned PUSHES  = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic [ PUSHES-1:0] push,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [COUNT_W-1:0] space
);

  logic [COUNT_W:0] pushed;

  always_comb begin
    pushed = '0;
    for (int unsigned p = 0; p < PUSHES; p++) pushed += (COUNT_W + 1)'(push[p]);
  end

  // No push beyond the room the queue reported
  assert property (@(posedge clk) disable iff (!rst_n || flush) pushed <= (COUNT_W + 1)'(space))
  else $error("%0d pushes into a queue with room for %0d", pushed, space);

  // A queue that holds entries shows its head within two cycles
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      space != COUNT_W'(DEPTH) |-> ##[0:2] pop_valid)
  else $error("queue holds entries but shows no head");

  // A shown entry stays until it is taken
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pop_valid && !pop_ready |=> pop_valid)
  else $error("queue head withdrawn before it was taken");

endmodule
