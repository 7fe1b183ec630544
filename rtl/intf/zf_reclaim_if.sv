// Victim requests, allocator to replacement engine

interface zf_reclaim_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // One victim search per transfer. Valid stays high for the whole search, and
  // ready ends it, with or without a victim. A victim is delivered on the
  // victim channel of zf_repl_if.
  logic        reclaim_valid;
  logic        reclaim_ready;
  zf_reclaim_t reclaim;

  modport alloc(output reclaim_valid, input reclaim_ready, output reclaim);

  modport repl(input reclaim_valid, output reclaim_ready, input reclaim);

  modport monitor(input clk, input rst_n, input reclaim_valid, input reclaim_ready, input reclaim);

endinterface
