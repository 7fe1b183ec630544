// Write-backs waiting for a run, served in order

module zf_mem_store_heapq
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  zf_run_t                 limit,
    // Entries from the decision, queries and the head passing again
           zf_mem_store_hq_if.queue hq,
    // Run allocator
    output logic                    run_valid,
    input  logic                    run_ready,
    output logic                    run_take,
    output zf_cap_t                 run_capacity,
    output zf_run_t                 run_base,
    input  logic                    run_done,
    input  logic                    run_ok,
    input  zf_run_t                 run_result,
    // Exhaustion
    output logic                    heap_wait,
    output logic                    exhausted,
    output zf_block_addr_t          exhausted_block,
    output zf_cap_t                 exhausted_cap,
    output logic                    empty
);

  typedef enum logic [1:0] {
    E_REPLAY,
    E_NEED_RUN,
    E_TAKING,
    E_HAVE_RUN
  } entry_state_e;

  typedef logic [HEAP_QUEUE_W-1:0] entry_idx_t;

  logic          [HEAP_QUEUE-1:0] valid_q;
  entry_state_e                   state_q         [HEAP_QUEUE];
  zf_xfer_req_t                   req_q           [HEAP_QUEUE];
  zf_data_slot_t                  slot_q          [HEAP_QUEUE];
  zf_cap_t                        cap_q           [HEAP_QUEUE];
  zf_cap_t                        old_cap_q       [HEAP_QUEUE];
  zf_run_t                        old_base_q      [HEAP_QUEUE];
  zf_run_t                        run_q           [HEAP_QUEUE];
  entry_idx_t                     head_q;
  entry_idx_t                     tail_q;

  // Old run of a finished growth, freed after the new run was taken
  logic                           release_q;
  zf_cap_t                        release_cap_q;
  zf_run_t                        release_base_q;
  logic                           run_busy_q;
  logic                           run_busy_take_q;

  // Exhaustion waits for a new limit. The limit comes through the same
  // register as the allocator's, so a retry never sees the old fit flags.
  logic                           waiting_q;
  zf_run_t                        wait_limit_q;
  logic                           retry;

  assign retry = !waiting_q || limit != wait_limit_q;
  assign empty = valid_q == '0 && !release_q && !run_busy_q;

  // Newest entry of the queried block
  always_comb begin
    entry_idx_t index;
    hq.match = 1'b0;
    hq.match_slot = '0;
    hq.match_size = '0;
    for (int unsigned age = 0; age < HEAP_QUEUE; age++) begin
      index = head_q + entry_idx_t'(age);
      if (valid_q[index] && req_q[index].block == hq.query_block) begin
        hq.match = 1'b1;
        hq.match_slot = slot_q[index];
        hq.match_size = req_q[index].size;
      end
    end
  end

  // Head replay
  assign hq.replay_valid = valid_q[head_q] && state_q[head_q] inside {E_REPLAY, E_HAVE_RUN};
  assign hq.replay_head = '{
          req: req_q[head_q],
          slot: slot_q[head_q],
          have_run: state_q[head_q] == E_HAVE_RUN,
          run: run_q[head_q],
          cap: cap_q[head_q]
      };

  // Allocator: the pending release goes first
  logic take_now;

  assign take_now = valid_q[head_q] && state_q[head_q] == E_NEED_RUN && retry && !release_q;
  assign run_valid = run_ready && !run_busy_q && (release_q || take_now);
  assign run_take = !release_q;
  assign run_capacity = release_q ? release_cap_q : cap_q[head_q];
  assign run_base = release_base_q;

  logic pop;
  logic took;
  logic refused;

  assign pop = (hq.replay_done && !hq.replay_need_run) || hq.replay_error;
  assign took = run_done && run_busy_take_q && run_ok;
  assign refused = run_done && run_busy_take_q && !run_ok;

  assign hq.head_wants_run = valid_q[head_q] && state_q[head_q] == E_NEED_RUN;
  assign exhausted = refused;
  assign exhausted_block = req_q[head_q].block;
  assign exhausted_cap = cap_q[head_q];
  assign heap_wait = waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      release_q <= 1'b0;
      run_busy_q <= 1'b0;
      run_busy_take_q <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      if (hq.push) begin
        valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      if (run_valid) begin
        run_busy_q <= 1'b1;
        run_busy_take_q <= run_take;
        if (release_q) release_q <= 1'b0;
      end else if (run_done) begin
        run_busy_q <= 1'b0;
      end

      if (hq.replay_done && !hq.replay_need_run && state_q[head_q] == E_HAVE_RUN
          && old_cap_q[head_q] != '0) begin
        release_q <= 1'b1;
      end

      if (refused) begin
        waiting_q <= 1'b1;
      end else if (took) begin
        waiting_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hq.push) begin
      req_q[tail_q] <= hq.push_entry.req;
      slot_q[tail_q] <= hq.push_entry.slot;
      state_q[tail_q] <= hq.push_entry.need_run ? E_NEED_RUN : E_REPLAY;
      cap_q[tail_q] <= hq.push_entry.cap;
      old_cap_q[tail_q] <= hq.push_entry.old_cap;
      old_base_q[tail_q] <= hq.push_entry.old_base;
    end
    if (hq.replay_done && hq.replay_need_run) begin
      state_q[head_q] <= E_NEED_RUN;
      cap_q[head_q] <= hq.push_entry.cap;
      old_cap_q[head_q] <= hq.push_entry.old_cap;
      old_base_q[head_q] <= hq.push_entry.old_base;
    end
    if (run_valid && run_take) state_q[head_q] <= E_TAKING;
    if (took) begin
      state_q[head_q] <= E_HAVE_RUN;
      run_q[head_q]   <= run_result;
    end
    if (refused) begin
      state_q[head_q] <= E_NEED_RUN;
      wait_limit_q <= limit;
    end
    if (hq.replay_done && !hq.replay_need_run && state_q[head_q] == E_HAVE_RUN) begin
      release_cap_q  <= old_cap_q[head_q];
      release_base_q <= old_base_q[head_q];
    end
  end

endmodule
