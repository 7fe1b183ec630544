// Recompression offers, replacement engine to recompression controller

interface zf_offer_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Block that changed pool. A full queue accepts the offer and drops it.
  logic      offer_valid;
  logic      offer_ready;
  zf_offer_t offer;

  modport repl(output offer_valid, input offer_ready, output offer);

  modport recomp(input offer_valid, output offer_ready, input offer);

  modport monitor(input clk, input rst_n, input offer_valid, input offer_ready, input offer);

endinterface
