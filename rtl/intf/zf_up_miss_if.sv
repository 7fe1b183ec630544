// Miss targets, miss engine and upstream port

interface zf_up_miss_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Write-buffer fetch for merged writes
  logic            wbuf_req_valid;
  logic            wbuf_req_ready;
  zf_wbuf_req_t    wbuf_req;
  logic            wbuf_data_valid;
  logic            wbuf_data_ready;
  zf_wbuf_data_t   wbuf_data;

  // Fill data for read targets
  logic            fill_valid;
  logic            fill_ready;
  zf_rbuf_beat_t   fill;

  // Target answers
  logic            target_done_valid;
  logic            target_done_ready;
  zf_target_done_t target_done;

  // Wake-up pulses, one per retry reason
  zf_wake_t        wake;

  modport miss(
      output wbuf_req_valid,
      input wbuf_req_ready,
      output wbuf_req,
      input wbuf_data_valid,
      output wbuf_data_ready,
      input wbuf_data,
      output fill_valid,
      input fill_ready,
      output fill,
      output target_done_valid,
      input target_done_ready,
      output target_done,
      output wake
  );

  modport up_port(
      input wbuf_req_valid,
      output wbuf_req_ready,
      input wbuf_req,
      output wbuf_data_valid,
      input wbuf_data_ready,
      output wbuf_data,
      input fill_valid,
      output fill_ready,
      input fill,
      input target_done_valid,
      output target_done_ready,
      input target_done,
      input wake
  );

  modport monitor(
      input clk,
      input rst_n,
      input wbuf_req_valid,
      input wbuf_req_ready,
      input wbuf_req,
      input wbuf_data_valid,
      input wbuf_data_ready,
      input wbuf_data,
      input fill_valid,
      input fill_ready,
      input fill,
      input target_done_valid,
      input target_done_ready,
      input target_done,
      input wake
  );

endinterface
