// Segment allocation, client and allocator

interface zf_alloc_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Reservation and grant
  logic         reserve_valid;
  logic         reserve_ready;
  zf_reserve_t  reserve;
  logic         grant_valid;
  logic         grant_ready;
  zf_grant_t    grant;

  // Release through the fence
  logic         free_valid;
  logic         free_ready;
  zf_seg_free_t free;

  modport client(
      output reserve_valid,
      input reserve_ready,
      output reserve,
      input grant_valid,
      output grant_ready,
      input grant,
      output free_valid,
      input free_ready,
      output free
  );

  modport alloc(
      input reserve_valid,
      output reserve_ready,
      input reserve,
      output grant_valid,
      input grant_ready,
      output grant,
      input free_valid,
      output free_ready,
      input free
  );

  modport monitor(
      input clk,
      input rst_n,
      input reserve_valid,
      input reserve_ready,
      input reserve,
      input grant_valid,
      input grant_ready,
      input grant,
      input free_valid,
      input free_ready,
      input free
  );

endinterface
