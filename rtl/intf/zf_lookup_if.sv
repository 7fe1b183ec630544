// Lookup issue, upstream port to tag pipeline

interface zf_lookup_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Lookup from the request table
  logic          lookup_valid;
  logic          lookup_ready;
  zf_lookup_t    lookup;
  logic          lookup_whole;
  logic          lookup_critical;

  // Write-buffer fetch for write hits
  logic          wbuf_req_valid;
  logic          wbuf_req_ready;
  zf_wbuf_req_t  wbuf_req;
  logic          wbuf_data_valid;
  logic          wbuf_data_ready;
  zf_wbuf_data_t wbuf_data;

  modport up_port(
      output lookup_valid,
      input lookup_ready,
      output lookup,
      output lookup_whole,
      output lookup_critical,
      input wbuf_req_valid,
      output wbuf_req_ready,
      input wbuf_req,
      output wbuf_data_valid,
      input wbuf_data_ready,
      output wbuf_data
  );

  modport tag_pipe(
      input lookup_valid,
      output lookup_ready,
      input lookup,
      input lookup_whole,
      input lookup_critical,
      output wbuf_req_valid,
      input wbuf_req_ready,
      output wbuf_req,
      input wbuf_data_valid,
      output wbuf_data_ready,
      input wbuf_data
  );

  modport monitor(
      input clk,
      input rst_n,
      input lookup_valid,
      input lookup_ready,
      input lookup,
      input lookup_whole,
      input lookup_critical,
      input wbuf_req_valid,
      input wbuf_req_ready,
      input wbuf_req,
      input wbuf_data_valid,
      input wbuf_data_ready,
      input wbuf_data
  );

endinterface
