// Lookup issue and lookup stages

module zf_mem_store_lookup
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Candidates
    input  logic                        replay_valid,
    input  zf_line_num_t                replay_line,
    input  logic                        prefetch_valid,
    input  zf_line_num_t                prefetch_line,
    input  logic                        ops_valid,
    input  logic         [    OP_W-1:0] ops_pos,
    input  zf_line_num_t                ops_line,
    input  logic                        flush_valid,
    // Lookup stops
    input  logic                        hold,
    input  logic                        squash_all,
    input  logic                        squash_lookup,
    // Lookup started, with the line it reads
    output logic                        issue,
    output logic                        issue_replay,
    output logic                        issue_prefetch,
    output zf_line_num_t                issue_line,
    // Older ops of the same line, found one stage ahead
    output logic         [    OP_W-1:0] order_pos,
    output zf_line_num_t                order_line,
    output logic                        order_valid,
    input  logic         [OP_SLOTS-1:0] order_older,
    output logic         [OP_SLOTS-1:0] older,
    // End of the lookup
    output logic                        end_valid,
    output zf_op_ref_t                  end_ref,
    output zf_line_num_t                end_line,
    output logic                        prefetch_in_lookup,
    output logic                        empty
);

  localparam int unsigned LOOKUP_STAGES = 3;

  logic         [LOOKUP_STAGES:1] lk_valid_q;
  zf_op_ref_t                     lk_ref_q   [LOOKUP_STAGES+1];
  zf_line_num_t                   lk_line_q  [LOOKUP_STAGES+1];

  // Candidate: the allocation queue head first, then a prefetch, then the
  // oldest waiting op. Only one prefetch is looked up at a time, so ops keep
  // at least three lookups in four.
  logic                           cand_valid;
  zf_op_ref_t                     cand;

  always_comb begin
    cand_valid = 1'b0;
    cand = '{prefetch: 1'b0, replay: 1'b0, pos: (OP_W + 1)'(ops_pos)};
    issue_line = ops_line;
    if (replay_valid && !flush_valid) begin
      cand_valid  = 1'b1;
      cand.replay = 1'b1;
      issue_line  = replay_line;
    end else if (prefetch_valid && !flush_valid) begin
      cand_valid = 1'b1;
      cand.prefetch = 1'b1;
      issue_line = prefetch_line;
    end else if (ops_valid) begin
      cand_valid = 1'b1;
    end
  end

  // The tag RAM is written by an install, so no lookup starts in that cycle.
  // Ops of a line that a write ahead of them updates need not wait, because
  // the update reaches their copies of the line in the line queue.
  assign issue = cand_valid && !hold && !squash_all && !squash_lookup;
  assign issue_replay = cand.replay;
  assign issue_prefetch = cand.prefetch;

  // Stages
  always_ff @(posedge clk) begin
    if (!rst_n) lk_valid_q <= '0;
    else if (squash_all || squash_lookup) lk_valid_q <= '0;
    else lk_valid_q <= {lk_valid_q[LOOKUP_STAGES-1:1], issue};
  end

  // Gate the stage registers while no lookup is in flight
  logic data_clk;

  zf_clock_gate u_data_gate (
      .clk_i        (clk),
      .enable_i     (issue || lk_valid_q[LOOKUP_STAGES-1:1] != '0),
      .test_enable_i(1'b0),
      .clk_o        (data_clk)
  );

  always_ff @(posedge data_clk) begin
    if (issue) begin
      lk_ref_q[1]  <= cand;
      lk_line_q[1] <= issue_line;
    end
    for (int unsigned stage = 2; stage <= LOOKUP_STAGES; stage++) begin
      if (lk_valid_q[stage-1]) begin
        lk_ref_q[stage]  <= lk_ref_q[stage-1];
        lk_line_q[stage] <= lk_line_q[stage-1];
      end
    end
  end

  // Older ops of the same line are found one stage ahead, and their states
  // are checked at the end of the lookup
  assign order_pos  = lk_ref_q[LOOKUP_STAGES-1].pos[OP_W-1:0];
  assign order_line = lk_line_q[LOOKUP_STAGES-1];
  assign order_valid = lk_valid_q[LOOKUP_STAGES-1];

  always_ff @(posedge data_clk) begin
    if (lk_valid_q[LOOKUP_STAGES-1]) begin
      older <= lk_ref_q[LOOKUP_STAGES-1].replay || lk_ref_q[LOOKUP_STAGES-1].prefetch ?
          '0 : order_older;
    end
  end

  assign end_valid = lk_valid_q[LOOKUP_STAGES];
  assign end_ref   = lk_ref_q[LOOKUP_STAGES];
  assign end_line  = lk_line_q[LOOKUP_STAGES];

  always_comb begin
    prefetch_in_lookup = 1'b0;
    for (int unsigned stage = 1; stage <= LOOKUP_STAGES; stage++) begin
      if (lk_valid_q[stage] && lk_ref_q[stage].prefetch) prefetch_in_lookup = 1'b1;
    end
  end

  assign empty = lk_valid_q == '0;

endmodule
