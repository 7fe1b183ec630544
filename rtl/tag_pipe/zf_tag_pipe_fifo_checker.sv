// Tag pipeline queue checks

module zf_tag_pipe_fifo_checker #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned PUSHES  = 1,
    parameter  int unsigned WIDTH   = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic [      PUSHES-1:0] push,
    input logic [PUSHES*WIDTH-1:0] push_data,
    input logic                    pop_valid,
    input logic                    pop_ready,
    input logic [       WIDTH-1:0] pop_data,
    input logic [     COUNT_W-1:0] space
);

  logic [COUNT_W:0] pushed;
  logic [WIDTH-1:0] shadow_q       [DEPTH];
  logic [COUNT_W:0] shadow_count_q;
  logic [PTR_W-1:0] shadow_head_q;
  logic [WIDTH-1:0] expected;

  always_comb begin
    pushed = '0;
    for (int unsigned p = 0; p < PUSHES; p++) pushed += (COUNT_W + 1)'(push[p]);
  end

  function automatic logic [PTR_W-1:0] wrap(int unsigned slot);
    return PTR_W'((slot >= DEPTH) ? slot - DEPTH : slot);
  endfunction

  // Keep a copy of the entries in push order
  always_comb begin
    expected = shadow_q[shadow_head_q];
    if (shadow_count_q == '0) begin
      for (int p = PUSHES - 1; p >= 0; p--) begin
        if (push[p]) expected = push_data[p*WIDTH+:WIDTH];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_count_q <= '0;
      shadow_head_q  <= '0;
    end else begin
      logic [PTR_W-1:0] slot;
      slot = wrap(32'(shadow_head_q) + 32'(shadow_count_q));
      for (int unsigned p = 0; p < PUSHES; p++) begin
        if (push[p]) begin
          shadow_q[slot] <= push_data[p*WIDTH+:WIDTH];
          slot = wrap(32'(slot) + 1);
        end
      end
      if (pop_valid && pop_ready) shadow_head_q <= wrap(32'(shadow_head_q) + 1);
      shadow_count_q <= shadow_count_q + pushed - (COUNT_W + 1)'(pop_valid && pop_ready);
    end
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

  // The head shown is the oldest entry not yet taken
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop_valid |-> pop_data == expected)
  else $error("queue shows an entry out of push order");

endmodule
