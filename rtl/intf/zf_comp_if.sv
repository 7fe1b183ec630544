// Compressor jobs, client and compressor

interface zf_comp_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Input beats, eight per block
  logic         beat_valid;
  logic         beat_ready;
  zf_comp_in_t  beat;

  // Result per block
  logic         result_valid;
  logic         result_ready;
  zf_comp_out_t result;

  modport client(
      output beat_valid,
      input beat_ready,
      output beat,
      input result_valid,
      output result_ready,
      input result
  );

  modport compressor(
      input beat_valid,
      output beat_ready,
      input beat,
      output result_valid,
      input result_ready,
      output result
  );

  modport monitor(
      input clk,
      input rst_n,
      input beat_valid,
      input beat_ready,
      input beat,
      input result_valid,
      input result_ready,
      input result
  );

endinterface
