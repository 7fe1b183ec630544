// Recompression queue

module zf_recomp_queue
  import zf_pkg::*;
#(
    localparam int unsigned DEPTH   = RECOMP_QUEUE,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic flush,

    input  logic       push,
    input  zf_tag_id_t push_tag_id,
    input  zf_tag_t    push_tag,
    output logic       full,

    input  logic       pop,
    output logic       empty,
    output zf_tag_id_t head_tag_id,
    output zf_tag_t    head_tag,

    output logic [COUNT_W-1:0] level
);

  zf_tag_id_t [  DEPTH-1:0] entry_q;
  zf_tag_t    [  DEPTH-1:0] tag_q;
  logic       [INDEX_W-1:0] write_q;
  logic       [INDEX_W-1:0] read_q;
  logic       [COUNT_W-1:0] count_q;
  logic                     push_fire;
  logic                     pop_fire;
  logic                     push_clk;

  assign full = count_q == COUNT_W'(DEPTH);
  assign empty = count_q == '0;
  assign push_fire = push && !full;
  assign pop_fire = pop && !empty;

  // Move the pointers, or empty the queue on a flush
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_fire) write_q <= write_q + 1'b1;
      if (pop_fire) read_q <= read_q + 1'b1;
      count_q <= count_q + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    end
  end

  // Gate the entries, which load only on a push
  zf_clock_gate u_push_gate (
      .clk_i        (clk),
      .enable_i     (push_fire),
      .test_enable_i(1'b0),
      .clk_o        (push_clk)
  );

  // Store entries
  always_ff @(posedge push_clk) begin
    if (push_fire) begin
      entry_q[write_q] <= push_tag_id;
      tag_q[write_q]   <= push_tag;
    end
  end

  assign head_tag_id = entry_q[read_q];
  assign head_tag = tag_q[read_q];
  assign level = count_q;

endmodule
