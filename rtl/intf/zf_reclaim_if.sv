// Victim requests, allocator to replacement engine

interface zf_reclaim_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // One global victim per transfer
  logic        reclaim_valid;
  logic        reclaim_ready;
  zf_reclaim_t reclaim;

  modport alloc(output reclaim_valid, input reclaim_ready, output reclaim);

  modport repl(input reclaim_valid, output reclaim_ready, input reclaim);

  modport monitor(input clk, input rst_n, input reclaim_valid, input reclaim_ready, input reclaim);

endinterface
