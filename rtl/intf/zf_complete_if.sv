// Lookup completion, tag pipeline to upstream port

interface zf_complete_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // End of a pipeline pass: done, parked in an MSHR or to be retried
  logic          complete_valid;
  logic          complete_ready;
  zf_complete_t  complete;

  // Hit data into the read buffer
  logic          hit_data_valid;
  logic          hit_data_ready;
  zf_rbuf_beat_t hit_data;

  modport tag_pipe(
      output complete_valid,
      input complete_ready,
      output complete,
      output hit_data_valid,
      input hit_data_ready,
      output hit_data
  );

  modport up_port(
      input complete_valid,
      output complete_ready,
      input complete,
      input hit_data_valid,
      output hit_data_ready,
      input hit_data
  );

  modport monitor(
      input clk,
      input rst_n,
      input complete_valid,
      input complete_ready,
      input complete,
      input hit_data_valid,
      input hit_data_ready,
      input hit_data
  );

endinterface
