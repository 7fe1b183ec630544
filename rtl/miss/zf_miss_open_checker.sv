// Miss engine open rule checks

module zf_miss_open_checker
  import zf_pkg::*;
#(
    parameter int unsigned RECORDS = 64
) (
    input logic clk,
    input logic rst_n,

    // Tag pipeline side
    input logic           query_valid,
    input zf_block_addr_t query_block,
    input logic           query_resp_valid,
    input logic           query_resp_hit,
    input logic           open_valid,
    input logic           open_ready,
    input zf_open_e       open_kind,
    input zf_block_addr_t open_block,

    // MSHRs and write-back table
    input logic           [          MSHRS-1:0] mshr_valid,
    input zf_block_addr_t [          MSHRS-1:0] mshr_block,
    input logic           [WB_ADDR_ENTRIES-1:0] table_valid,
    input zf_block_addr_t [WB_ADDR_ENTRIES-1:0] table_block
);

  localparam int unsigned QUERY_DELAY = 3;
  localparam int unsigned RECORD_W = $clog2(RECORDS);

  logic                                     open_new;
  logic           [    QUERY_DELAY-1:0]     asked_q;
  zf_block_addr_t [    QUERY_DELAY-1:0]     asked_block_q;
  logic           [    QUERY_DELAY-1:0]     spoiled_q;
  logic           [        RECORDS-1:0]     record_valid_q;
  zf_block_addr_t [        RECORDS-1:0]     record_block_q;
  logic           [       RECORD_W-1:0]     record_next_q;
  logic                                     record_found;
  logic                                     answer_clear;
  logic           [          MSHRS-1:0]     mshr_dup;
  logic           [WB_ADDR_ENTRIES-1:0]     table_dup;

  assign open_new = open_valid && open_ready &&
      open_kind inside {OPEN_MISS, OPEN_STORE_BACK, OPEN_GROWTH};
  assign answer_clear = query_resp_valid && asked_q[QUERY_DELAY-1] &&
      !spoiled_q[QUERY_DELAY-1] && !query_resp_hit;

  // Follow each query to its answer. An open of the block taken from the
  // query's cycle on spoils the answer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q <= '0;
    end else begin
      asked_q <= {asked_q[QUERY_DELAY-2:0], query_valid};
    end
    asked_block_q <= {asked_block_q[QUERY_DELAY-2:0], query_block};
    for (int unsigned stage = 1; stage < QUERY_DELAY; stage++) begin
      spoiled_q[stage] <= spoiled_q[stage-1] || open_new && open_block == asked_block_q[stage-1];
    end
    spoiled_q[0] <= open_new && open_block == query_block;
  end

  // Keep the clean answers until an open of their block takes them
  always_comb begin
    record_found = 1'b0;
    for (int unsigned record = 0; record < RECORDS; record++) begin
      if (record_valid_q[record] && record_block_q[record] == open_block) record_found = 1'b1;
    end
    if (answer_clear && asked_block_q[QUERY_DELAY-1] == open_block) record_found = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= '0;
      record_next_q  <= '0;
    end else begin
      if (open_new) begin
        for (int unsigned record = 0; record < RECORDS; record++) begin
          if (record_block_q[record] == open_block) record_valid_q[record] <= 1'b0;
        end
      end
      if (answer_clear && !(open_new && asked_block_q[QUERY_DELAY-1] == open_block)) begin
        record_valid_q[record_next_q] <= 1'b1;
        record_block_q[record_next_q] <= asked_block_q[QUERY_DELAY-1];
        record_next_q <= record_next_q + 1'b1;
      end
    end
  end

  // An MSHR open follows a clean answer for its block
  open_after_clean_query :
  assert property (@(posedge clk) disable iff (!rst_n) open_new |-> record_found)
  else $error("%m: open of block %h without a clean query since the last open", open_block);

  // No two MSHRs and no two table entries hold one block
  always_comb begin
    mshr_dup = '0;
    for (int unsigned a = 0; a < MSHRS; a++) begin
      for (int unsigned b = a + 1; b < MSHRS; b++) begin
        if (mshr_valid[a] && mshr_valid[b] && mshr_block[a] == mshr_block[b]) mshr_dup[a] = 1'b1;
      end
    end
    table_dup = '0;
    for (int unsigned a = 0; a < WB_ADDR_ENTRIES; a++) begin
      for (int unsigned b = a + 1; b < WB_ADDR_ENTRIES; b++) begin
        if (table_valid[a] && table_valid[b] && table_block[a] == table_block[b]) table_dup[a] = 1'b1;
      end
    end
  end

  mshr_unique :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_dup == '0)
  else $error("%m: two MSHRs hold one block");

  write_back_unique :
  assert property (@(posedge clk) disable iff (!rst_n) table_dup == '0)
  else $error("%m: two write-back table entries hold one block");

endmodule
