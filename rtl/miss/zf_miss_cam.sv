// Miss engine block-address match

module zf_miss_cam
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Query from the tag pipeline
    input  logic           query_valid,
    input  zf_mshr_query_t query,
    output logic           query_resp_valid,
    output zf_mshr_match_t query_resp,

    // Blocks held by the MSHRs and the write-back address table
    input logic           [          MSHRS-1:0] mshr_valid,
    input zf_block_addr_t [          MSHRS-1:0] mshr_block,
    input logic           [WB_ADDR_ENTRIES-1:0] table_valid,
    input zf_block_addr_t [WB_ADDR_ENTRIES-1:0] table_block
);

  logic                                 query_valid_q;
  zf_mshr_query_t                       query_q;
  logic                                 compare_valid_q;
  logic           [          MSHRS-1:0] compare_mshr_q;
  logic           [WB_ADDR_ENTRIES-1:0] compare_table_q;
  zf_mshr_idx_t                         match_index;

  // Answer exactly three cycles after the query, with no stall, because the
  // tag pipeline reads it in its compare cycle. The registered query also lets
  // the compare see MSHRs opened in the meantime.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
      query_resp_valid <= 1'b0;
    end else begin
      query_valid_q <= query_valid;
      compare_valid_q <= query_valid_q;
      query_resp_valid <= compare_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (query_valid) query_q <= query;
  end

  // Compare against every MSHR and table entry in parallel
  always_ff @(posedge clk) begin
    if (query_valid_q) begin
      for (int unsigned m = 0; m < MSHRS; m++) begin
        compare_mshr_q[m] <= mshr_valid[m] && (mshr_block[m] == query_q.block);
      end
      for (int unsigned e = 0; e < WB_ADDR_ENTRIES; e++) begin
        compare_table_q[e] <= table_valid[e] && (table_block[e] == query_q.block);
      end
    end
  end

  // Encode the matching MSHR, at most one holds a block
  always_comb begin
    match_index = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (compare_mshr_q[m]) match_index = match_index | zf_mshr_idx_t'(m);
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      query_resp.hit <= |compare_mshr_q;
      query_resp.mshr <= match_index;
      query_resp.write_back_pending <= |compare_table_q;
    end
  end

endmodule
