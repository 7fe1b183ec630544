// Recompression start and commit, controller and tag pipeline

interface zf_recomp_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Start and its answer
  logic               start_valid;
  logic               start_ready;
  zf_recomp_start_t   start;
  logic               start_resp_valid;
  logic               start_resp_ready;
  zf_recomp_started_t start_resp;

  // Commit and its answer
  logic               commit_valid;
  logic               commit_ready;
  zf_recomp_commit_t  commit;
  logic               commit_resp_valid;
  logic               commit_resp_ready;
  zf_recomp_done_t    commit_resp;

  modport recomp(
      output start_valid,
      input start_ready,
      output start,
      input start_resp_valid,
      output start_resp_ready,
      input start_resp,
      output commit_valid,
      input commit_ready,
      output commit,
      input commit_resp_valid,
      output commit_resp_ready,
      input commit_resp
  );

  modport tag_pipe(
      input start_valid,
      output start_ready,
      input start,
      output start_resp_valid,
      input start_resp_ready,
      output start_resp,
      input commit_valid,
      output commit_ready,
      input commit,
      output commit_resp_valid,
      input commit_resp_ready,
      output commit_resp
  );

  modport monitor(
      input clk,
      input rst_n,
      input start_valid,
      input start_ready,
      input start,
      input start_resp_valid,
      input start_resp_ready,
      input start_resp,
      input commit_valid,
      input commit_ready,
      input commit,
      input commit_resp_valid,
      input commit_resp_ready,
      input commit_resp
  );

endinterface
