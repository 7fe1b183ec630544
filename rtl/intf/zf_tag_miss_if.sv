// MSHR opens and installs, tag pipeline and miss engine

interface zf_tag_miss_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // MSHR file and write-back table match. Both directions are strobes with no
  // ready, because the answer follows each query by exactly three cycles.
  logic               query_valid;
  zf_mshr_query_t     query;
  logic               query_resp_valid;
  zf_mshr_match_t     query_resp;

  // Miss, merge, store-back, growth and write-back opens
  logic               open_valid;
  logic               open_ready;
  zf_mshr_open_t      open;
  logic               open_resp_valid;
  logic               open_resp_ready;
  zf_mshr_open_resp_t open_resp;

  // Decompressed block into the fill buffer
  logic               block_data_valid;
  logic               block_data_ready;
  zf_fill_beat_t      block_data;

  // Tag installs
  logic               install_valid;
  logic               install_ready;
  zf_install_t        install;
  logic               install_resp_valid;
  logic               install_resp_ready;
  zf_install_resp_t   install_resp;

  // Pulse when something that a replayed install waits for has freed
  logic               install_wake;

  // Pulse one cycle after an MSHR frees, which ends the hold of a store-back
  // or growth MSHR that freed without an install. No ready.
  logic               mshr_free_valid;
  zf_mshr_idx_t       mshr_free;

  modport tag_pipe(
      output query_valid,
      output query,
      input query_resp_valid,
      input query_resp,
      output open_valid,
      input open_ready,
      output open,
      input open_resp_valid,
      output open_resp_ready,
      input open_resp,
      output block_data_valid,
      input block_data_ready,
      output block_data,
      input install_valid,
      output install_ready,
      input install,
      output install_resp_valid,
      input install_resp_ready,
      output install_resp,
      output install_wake,
      input mshr_free_valid,
      input mshr_free
  );

  modport miss(
      input query_valid,
      input query,
      output query_resp_valid,
      output query_resp,
      input open_valid,
      output open_ready,
      input open,
      output open_resp_valid,
      input open_resp_ready,
      output open_resp,
      input block_data_valid,
      output block_data_ready,
      input block_data,
      output install_valid,
      input install_ready,
      output install,
      input install_resp_valid,
      output install_resp_ready,
      input install_resp,
      input install_wake,
      output mshr_free_valid,
      output mshr_free
  );

  modport monitor(
      input clk,
      input rst_n,
      input query_valid,
      input query,
      input query_resp_valid,
      input query_resp,
      input open_valid,
      input open_ready,
      input open,
      input open_resp_valid,
      input open_resp_ready,
      input open_resp,
      input block_data_valid,
      input block_data_ready,
      input block_data,
      input install_valid,
      input install_ready,
      input install,
      input install_resp_valid,
      input install_resp_ready,
      input install_resp,
      input install_wake,
      input mshr_free_valid,
      input mshr_free
  );

endinterface
