// Block transfers, miss engine to memory side

interface zf_xfer_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Requests and write segments
  logic           req_valid;
  logic           req_ready;
  zf_xfer_req_t   req;
  logic           wdata_valid;
  logic           wdata_ready;
  zf_xfer_wdata_t wdata;

  // Read segments and write responses
  logic           rdata_valid;
  logic           rdata_ready;
  zf_xfer_rdata_t rdata;
  logic           wresp_valid;
  logic           wresp_ready;
  zf_xfer_wresp_t wresp;

  modport miss(
      output req_valid,
      input req_ready,
      output req,
      output wdata_valid,
      input wdata_ready,
      output wdata,
      input rdata_valid,
      output rdata_ready,
      input rdata,
      input wresp_valid,
      output wresp_ready,
      input wresp
  );

  modport memory(
      input req_valid,
      output req_ready,
      input req,
      input wdata_valid,
      output wdata_ready,
      input wdata,
      output rdata_valid,
      input rdata_ready,
      output rdata,
      output wresp_valid,
      input wresp_ready,
      output wresp
  );

  modport monitor(
      input clk,
      input rst_n,
      input req_valid,
      input req_ready,
      input req,
      input wdata_valid,
      input wdata_ready,
      input wdata,
      input rdata_valid,
      input rdata_ready,
      input rdata,
      input wresp_valid,
      input wresp_ready,
      input wresp
  );

endinterface
