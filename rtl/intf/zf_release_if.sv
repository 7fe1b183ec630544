// Segment release, release-only client and allocator

interface zf_release_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Release through the fence
  logic         free_valid;
  logic         free_ready;
  zf_seg_free_t free;

  modport client(output free_valid, input free_ready, output free);

  modport alloc(input free_valid, output free_ready, input free);

  modport monitor(input clk, input rst_n, input free_valid, input free_ready, input free);

endinterface
