// Data-array response FIFO

module zf_data_array_rsp_fifo
  import zf_pkg::*;
#(
    parameter  int unsigned DEPTH   = 5,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic         push,
    input zf_data_rsp_t push_rsp,

    output logic         rsp_valid,
    input  logic         rsp_ready,
    output zf_data_rsp_t rsp,

    output logic [COUNT_W-1:0] count
);

  zf_data_rsp_t entry_q[DEPTH];
  zf_data_rsp_t head_rsp_q;
  zf_data_rsp_t next_rsp;
  logic [INDEX_W-1:0] head_q;
  logic [INDEX_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic pop;
  logic push_clk;
  logic head_clk;

  assign rsp_valid = count_q != '0;
  assign pop = rsp_valid && rsp_ready;
  assign count = count_q;

  // Step an index around the ring
  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (32'(index) == DEPTH - 1) ? '0 : index + INDEX_W'(1);
  endfunction

  // Move the pointers and the fill level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= next_index(tail_q);
      if (pop) head_q <= next_index(head_q);
      if (push && !pop) count_q <= count_q + COUNT_W'(1);
      else if (pop && !push) count_q <= count_q - COUNT_W'(1);
    end
  end

  // Gate the entries, which load only on a push
  zf_clock_gate u_push_gate (
      .clk_i        (clk),
      .enable_i     (push),
      .test_enable_i(1'b0),
      .clk_o        (push_clk)
  );

  // Write only the entry being filled
  always_ff @(posedge push_clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (push && 32'(tail_q) == index) entry_q[index] <= push_rsp;
    end
  end

  // Select the entry behind the head
  always_comb begin
    next_rsp = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (32'(next_index(head_q)) == index) next_rsp = entry_q[index];
    end
  end

  // Gate the head copy
  zf_clock_gate u_head_gate (
      .clk_i        (clk),
      .enable_i     (push || pop),
      .test_enable_i(1'b0),
      .clk_o        (head_clk)
  );

  // Keep a copy of the head entry, so that the response leaves from a register
  // and not through the head multiplexer. A pop loads the next entry, and a
  // push loads itself when it becomes the head.
  always_ff @(posedge head_clk) begin
    if (pop && count_q > COUNT_W'(1)) head_rsp_q <= next_rsp;
    else if (push && (count_q == '0 || pop)) head_rsp_q <= push_rsp;
  end

  assign rsp = head_rsp_q;

endmodule
