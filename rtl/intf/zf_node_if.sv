// Link nodes, tag pipeline and allocator

interface zf_node_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Node pop from one link bank
  logic                           node_req_valid;
  logic                           node_req_ready;
  zf_node_req_t                   node_req;
  logic                           node_grant_valid;
  logic                           node_grant_ready;
  zf_node_grant_t                 node_grant;

  // Node push
  logic                           node_free_valid;
  logic                           node_free_ready;
  zf_node_free_t                  node_free;

  // Node stacks that are not empty
  logic           [TAG_BANKS-1:0] node_avail;

  modport tag_pipe(
      output node_req_valid,
      input node_req_ready,
      output node_req,
      input node_grant_valid,
      output node_grant_ready,
      input node_grant,
      output node_free_valid,
      input node_free_ready,
      output node_free,
      input node_avail
  );

  modport alloc(
      input node_req_valid,
      output node_req_ready,
      input node_req,
      output node_grant_valid,
      input node_grant_ready,
      output node_grant,
      input node_free_valid,
      output node_free_ready,
      input node_free,
      output node_avail
  );

  modport monitor(
      input clk,
      input rst_n,
      input node_req_valid,
      input node_req_ready,
      input node_req,
      input node_grant_valid,
      input node_grant_ready,
      input node_grant,
      input node_free_valid,
      input node_free_ready,
      input node_free,
      input node_avail
  );

endinterface
