// Downstream commands of the memory-side store pipeline

interface zf_mem_store_down_if;
  import zf_pkg::*;
  import zf_mem_store_pkg::*;

  // Read and write commands, SMT lines ahead of block transfers
  logic           rd_valid;
  logic           rd_ready;
  zf_down_cmd_t   rd_cmd;
  logic           wr_valid;
  logic           wr_ready;
  zf_down_cmd_t   wr_cmd;
  logic           wr_line;
  zf_smt_line_t   wr_line_data;

  // Run of the block transfer at the issue stage, checked against those in
  // flight
  zf_run_t        check_base;
  zf_run_t        check_end;
  logic           check_write;
  zf_block_addr_t track_block;
  logic           hazard;

  // Block writes in flight to a line that the line writer holds
  zf_line_num_t   query_line;
  logic           line_busy;

  // Write fence: the block writes issued before it have their response
  logic           fence_start;
  logic           fence_clear;

  modport pipe(
      output rd_valid,
      input rd_ready,
      output rd_cmd,
      output wr_valid,
      input wr_ready,
      output wr_cmd,
      output wr_line,
      output wr_line_data,
      output check_base,
      output check_end,
      output check_write,
      output track_block,
      input hazard,
      output query_line,
      input line_busy,
      output fence_start,
      input fence_clear
  );

  modport port(
      input rd_valid,
      output rd_ready,
      input rd_cmd,
      input wr_valid,
      output wr_ready,
      input wr_cmd,
      input wr_line,
      input wr_line_data,
      input check_base,
      input check_end,
      input check_write,
      input track_block,
      output hazard,
      input query_line,
      output line_busy,
      input fence_start,
      output fence_clear
  );

endinterface
