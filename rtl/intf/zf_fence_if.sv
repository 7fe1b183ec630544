// Read tracking for the release fence, data array to allocator

interface zf_fence_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // One pulse per segment read accepted and per read answered, by port
  logic [DATA_PORTS-1:0] read_issued;
  logic [DATA_PORTS-1:0] read_done;

  modport data_array(output read_issued, output read_done);

  modport alloc(input read_issued, input read_done);

  modport monitor(input clk, input rst_n, input read_issued, input read_done);

endinterface
