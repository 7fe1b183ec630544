// Free stack checks

module zf_alloc_stack_checker #(
    parameter int unsigned SLOTS   = 6,
    parameter int unsigned CACHE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [CACHE_W-1:0] count,
    input logic               avail,
    input logic               pop,
    input logic               refill,
    input logic               fetch
);

  // Keep the cached and returning rows within the slots, which also keeps
  // the top read in range
  cache_bound :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      32'(count) + 32'(refill) + 32'(fetch) <= SLOTS)
  else $error("%m: %0d cached and %0d returning rows in %0d slots", count, refill + fetch, SLOTS);

  // Pop only a filled cache
  pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pop |-> avail)
  else $error("%m: pop of an empty cache");

endmodule
