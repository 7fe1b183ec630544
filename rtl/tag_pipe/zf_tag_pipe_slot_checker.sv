// Tag pipeline hit slot checks

module zf_tag_pipe_slot_checker
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
#(
    parameter int unsigned COUNT_W = 5,
    localparam int unsigned JOB_PUSHES = 3,
    localparam int unsigned GROWTH_PUSHES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [HIT_SLOTS-1:0] slot_valid,

    // Pointer stage
    input logic                  t_hit,
    input logic [HIT_SLOT_W-1:0] t_slot,
    input logic                  s4_hit,
    input logic [HIT_SLOT_W-1:0] s4_slot,

    // Job queue
    input logic [JOB_PUSHES-1:0]                 job_push,
    input logic [JOB_PUSHES-1:0][HIT_SLOT_W-1:0] job_push_slot,
    input logic                                  job_pop,
    input logic [HIT_SLOT_W-1:0]                 job_pop_slot,

    // Growth jobs waiting for their open answers
    input logic [GROWTH_PUSHES-1:0]                 growth_push,
    input logic [GROWTH_PUSHES-1:0][HIT_SLOT_W-1:0] growth_push_slot,
    input logic                                     growth_pop,
    input logic [   HIT_SLOT_W-1:0]                 growth_pop_slot,

    // Data unit: the job being issued, port A reads and decompressor jobs
    input logic                  data_busy,
    input logic [HIT_SLOT_W-1:0] data_slot,
    input logic                  track_push,
    input logic [HIT_SLOT_W-1:0] track_push_slot,
    input logic                  track_pop,
    input logic [HIT_SLOT_W-1:0] track_pop_slot,
    input logic                  djob_push,
    input logic [HIT_SLOT_W-1:0] djob_push_slot,
    input logic                  djob_pop,
    input logic [HIT_SLOT_W-1:0] djob_pop_slot
);

  localparam int unsigned SLOT_FREE_BOUND = 4;
  localparam int unsigned STALE_W = $clog2(SLOT_FREE_BOUND + 1);

  // Count the entries of each queue that name each slot
  logic [HIT_SLOTS-1:0][COUNT_W-1:0] job_count_q;
  logic [HIT_SLOTS-1:0][COUNT_W-1:0] growth_count_q;
  logic [HIT_SLOTS-1:0][COUNT_W-1:0] track_count_q;
  logic [HIT_SLOTS-1:0][COUNT_W-1:0] djob_count_q;
  logic [HIT_SLOTS-1:0]              present;
  logic [HIT_SLOTS-1:0][STALE_W-1:0] stale_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_count_q <= '0;
      growth_count_q <= '0;
      track_count_q <= '0;
      djob_count_q <= '0;
    end else begin
      for (int unsigned s = 0; s < HIT_SLOTS; s++) begin
        logic [COUNT_W-1:0] job_next;
        logic [COUNT_W-1:0] growth_next;
        job_next = job_count_q[s];
        for (int unsigned p = 0; p < JOB_PUSHES; p++) begin
          if (job_push[p] && job_push_slot[p] == HIT_SLOT_W'(s)) job_next += 1'b1;
        end
        if (job_pop && job_pop_slot == HIT_SLOT_W'(s)) job_next -= 1'b1;
        job_count_q[s] <= job_next;

        growth_next = growth_count_q[s];
        for (int unsigned p = 0; p < GROWTH_PUSHES; p++) begin
          if (growth_push[p] && growth_push_slot[p] == HIT_SLOT_W'(s)) growth_next += 1'b1;
        end
        if (growth_pop && growth_pop_slot == HIT_SLOT_W'(s)) growth_next -= 1'b1;
        growth_count_q[s] <= growth_next;

        track_count_q[s] <= track_count_q[s] +
            COUNT_W'(track_push && track_push_slot == HIT_SLOT_W'(s)) -
            COUNT_W'(track_pop && track_pop_slot == HIT_SLOT_W'(s));
        djob_count_q[s] <= djob_count_q[s] +
            COUNT_W'(djob_push && djob_push_slot == HIT_SLOT_W'(s)) -
            COUNT_W'(djob_pop && djob_pop_slot == HIT_SLOT_W'(s));
      end
    end
  end

  // A slot's job is in the pointer stage, a queue or the data unit
  always_comb begin
    for (int unsigned s = 0; s < HIT_SLOTS; s++) begin
      present[s] = (t_hit && t_slot == HIT_SLOT_W'(s)) || (s4_hit && s4_slot == HIT_SLOT_W'(s)) ||
          job_count_q[s] != '0 || growth_count_q[s] != '0 || track_count_q[s] != '0 ||
          djob_count_q[s] != '0 || (data_busy && data_slot == HIT_SLOT_W'(s));
    end
  end

  // Free every hit slot within a few cycles of the last trace of its job
  for (genvar s = 0; s < HIT_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n || !slot_valid[s] || present[s]) stale_q[s] <= '0;
      else if (stale_q[s] != STALE_W'(SLOT_FREE_BOUND)) stale_q[s] <= stale_q[s] + 1'b1;
    end

    slot_freed :
    assert property (@(posedge clk) disable iff (!rst_n) stale_q[s] < STALE_W'(SLOT_FREE_BOUND))
    else $error("%m: hit slot %0d still busy with no job of its own in flight", s);
  end

endmodule
