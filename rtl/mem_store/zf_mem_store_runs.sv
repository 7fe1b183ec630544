// Heap run allocator: free-run stacks and bump pointer

module zf_mem_store_runs
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Layout
    input  zf_addr_t                             stack_base,
    input  zf_addr_t                             smt_size,
    input  zf_run_t                              limit,
    input  logic                                 clear,
    // Take or release one run
    input  logic                                 op_valid,
    output logic                                 op_ready,
    input  logic                                 op_take,
    input  zf_cap_t                              op_capacity,
    input  zf_run_t                              op_base,
    output logic                                 done_valid,
    output logic                                 done_ok,
    output zf_run_t                              done_base,
    // Runs kept ready for the decision, and the frees of its growths
           zf_mem_store_hq_if.runs               ready,
    // Stack beats in DRAM
    output logic                                 spill_valid,
    input  logic                                 spill_ready,
    output zf_addr_t                             spill_addr,
    output logic                   [SPILL_W-1:0] spill_id,
    output zf_seg_data_t                         spill_data,
    input  logic                                 spill_done,
    input  logic                   [SPILL_W-1:0] spill_done_id,
    input  logic                                 spill_done_error,
    output zf_addr_t                             spill_done_addr,
    output logic                                 refill_valid,
    input  logic                                 refill_ready,
    output zf_addr_t                             refill_addr,
    input  logic                                 refill_done,
    output zf_addr_t                             refill_done_addr,
    input  logic                                 refill_error,
    input  zf_seg_data_t                         refill_data,
    // Heap use
    output zf_run_t                              bump,
    output logic                                 busy
);

  typedef enum logic [3:0] {
    R_IDLE,
    R_SETTLE,
    R_DECIDE,
    R_BUMP,
    R_PUSH,
    R_SPILL_ADDR,
    R_SPILL,
    R_POP,
    R_REFILL_ADDR,
    R_REFILL,
    R_REFILL_WAIT,
    R_SPLIT_REST,
    R_FINISH
  } runs_state_e;

  typedef logic [1:0] stack_idx_t;
  typedef logic [STACK_DEPTH_W-1:0] depth_t;

  localparam int unsigned SMALL_W = PAGE_SEG_W + 1;
  // Stack arrays take a power-of-two index; the fourth row stays empty
  localparam int unsigned STACK_ROWS = 4;
  localparam int unsigned SETTLE_CYCLES = 2;

  runs_state_e                     state_q;
  runs_state_e                     ret_q;
  zf_run_t                         entries_q    [STACK_ROWS] [STACK_CACHE];
  logic        [STACK_COUNT_W-1:0] count_q      [STACK_ROWS];
  depth_t                          depth_q      [STACK_ROWS];
  zf_run_t                         bump_q;
  zf_run_t                         limit_q;
  logic        [              1:0] settle_q;
  zf_run_t                         end_q        [CAP_GROWTH];
  logic        [   CAP_GROWTH-1:0] fits_q;
  zf_run_t                         end_pair_q;
  logic                            fits_pair_q;
  zf_addr_t                        origin_q     [STACK_ROWS];
  zf_addr_t                        stack_base_q;
  zf_addr_t                        stack_half_q;
  zf_addr_t                        next_addr_q  [STACK_ROWS];
  zf_addr_t                        prev_addr_q  [STACK_ROWS];

  // Operation registers: a take for the allocation queue or for the reserve,
  // or a free
  logic                            queue_op_q;
  logic                            refill_q;
  logic                            take_q;
  zf_cap_t                         cap_q;
  stack_idx_t                      stack_q;
  zf_run_t                         push_base_q;
  zf_run_t                         result_q;
  zf_run_t                         second_q;
  logic                            pair_q;
  logic                            ok_q;
  zf_cap_t                         rest_cap_q;
  zf_addr_t                        beat_addr_q;

  // Capacity as an index, and the cached top as a slot
  logic        [              1:0] cap_idx;
  logic        [              2:0] top_slot;

  assign cap_idx  = 2'(cap_q - 1'b1);
  assign top_slot = 3'(count_q[stack_q]);

  // Run ends from the bump pointer, with the skip to the next page
  logic [PAGE_SEG_W-1:0] page_used;
  logic [   SMALL_W-1:0] skip      [CAP_GROWTH];

  assign page_used = bump_q[PAGE_SEG_W-1:0];

  always_comb begin
    for (int unsigned cap = 1; cap <= CAP_GROWTH; cap++) begin
      if (SMALL_W'(page_used) + SMALL_W'(cap) > SMALL_W'(PAGE_SEGS))
        skip[cap-1] = SMALL_W'(PAGE_SEGS) - SMALL_W'(page_used);
      else skip[cap-1] = '0;
    end
  end

  // Fit flags lag the bump pointer and limit by two cycles
  always_ff @(posedge clk) begin
    limit_q <= limit;
    for (int unsigned cap = 1; cap <= CAP_GROWTH; cap++) begin
      end_q[cap-1]  <= bump_q + RUN_W'(skip[cap-1]) + RUN_W'(cap);
      fits_q[cap-1] <= end_q[cap-1] <= limit_q;
    end
    end_pair_q  <= bump_q + RUN_W'(2 * CAP_GROWTH);
    fits_pair_q <= end_pair_q <= limit_q;
  end

  // A refill of an empty capacity-4 reserve bumps two runs at once when
  // both fit in the page, because a bump costs a settle of the fit flags
  // and first write-backs take a run each
  logic pair_in_page;

  assign pair_in_page = SMALL_W'(page_used) + SMALL_W'(2 * CAP_GROWTH) <= SMALL_W'(PAGE_SEGS);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || limit != limit_q || state_q inside {R_BUMP, R_PUSH}) settle_q <= '0;
    else if (settle_q != 2'(SETTLE_CYCLES)) settle_q <= settle_q + 1'b1;
  end

  // Stack regions: stack 2 grows down from the middle
  always_ff @(posedge clk) begin
    stack_base_q <= stack_base;
    stack_half_q <= smt_size >> 3;
    origin_q[0]  <= stack_base_q;
    origin_q[1]  <= stack_base_q + stack_half_q;
    origin_q[2]  <= stack_base_q + stack_half_q;
    origin_q[3]  <= stack_base_q;
  end

  // A failed spill cuts its stack back to the failed beat. The beat still
  // holds an older spill's runs, which live blocks may own again, so it and
  // every beat above it are dropped and their runs are lost to the heap.
  logic                          cut_valid;
  stack_idx_t                    cut_stack;
  depth_t                        cut_depth;
  zf_addr_t                      cut_addr;

  // Spills in flight, each with its own ID
  logic       [STACK_SPILLS-1:0] spill_busy_q;
  logic                          spill_free_found;
  logic                          spill_fire;
  zf_addr_t                      spill_addr_q     [STACK_SPILLS];
  stack_idx_t                    spill_stack_q    [STACK_SPILLS];
  depth_t                        spill_depth_q    [STACK_SPILLS];
  logic                          spill_hold_q;
  zf_addr_t                      refill_addr_q;

  // Beat addresses of each stack: the next spill and the next refill. They
  // move by one beat with every spill and refill, so no address is formed
  // from the depth. Stack 2 grows down, so its next spill lies below its
  // origin.
  localparam zf_addr_t BEAT = ADDR_W'(SEG_W / 8);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stack = 0; stack < STACK_ROWS; stack++) begin
        next_addr_q[stack] <= '0;
        prev_addr_q[stack] <= '0;
      end
    end else if (clear) begin
      for (int unsigned stack = 0; stack < STACK_ROWS; stack++) begin
        next_addr_q[stack] <= stack == 1 ? origin_q[stack] - BEAT : origin_q[stack];
        prev_addr_q[stack] <= stack == 1 ? origin_q[stack] : origin_q[stack] - BEAT;
      end
    end else begin
      if (state_q == R_SPILL && spill_fire) begin
        prev_addr_q[stack_q] <= next_addr_q[stack_q];
        next_addr_q[stack_q] <= stack_q == 2'd1 ? next_addr_q[stack_q] - BEAT : next_addr_q[stack_q] + BEAT;
      end else if (state_q == R_REFILL_WAIT && refill_done) begin
        next_addr_q[stack_q] <= prev_addr_q[stack_q];
        prev_addr_q[stack_q] <= stack_q == 2'd1 ? prev_addr_q[stack_q] + BEAT : prev_addr_q[stack_q] - BEAT;
      end

      // Cut after the step, so a spill in the same cycle is dropped as well
      if (cut_valid) begin
        next_addr_q[cut_stack] <= cut_addr;
        prev_addr_q[cut_stack] <= cut_stack == 2'd1 ? cut_addr + BEAT : cut_addr - BEAT;
      end
    end
  end

  // Smallest larger stack holding a run, for a split
  logic       split_found;
  stack_idx_t split_stack;

  always_comb begin
    split_found = 1'b0;
    split_stack = '0;
    for (int stack = STACKS - 1; stack >= 0; stack--) begin
      if (stack >= int'(cap_q) && count_q[stack] != '0) begin
        split_found = 1'b1;
        split_stack = stack_idx_t'(stack);
      end
    end
  end

  // Reserve: runs taken ahead for the decision, one of each capacity 1 to 3
  // and three of capacity 4. A capacity is armed by a write-back that found
  // none ready, and the allocator refills an armed capacity whenever it has
  // nothing else to do. A take of the allocation queue is served from the
  // reserve first, so the reserve never keeps a run from the queue.
  localparam int unsigned READY_SLOTS = 3;

  logic    [CAP_GROWTH-1:0][1:0] ready_count_q;
  zf_run_t                       ready_q       [CAP_GROWTH][READY_SLOTS];
  logic    [CAP_GROWTH-1:0]      armed_q;
  logic    [CAP_GROWTH-1:0]      ready_room;
  logic                          refill_found;
  logic    [           1:0]      refill_idx;
  logic    [CAP_GROWTH-1:0]      queue_served;
  logic    [           1:0]      op_idx;

  assign op_idx = 2'(op_capacity - 1'b1);

  always_comb begin
    refill_found = 1'b0;
    refill_idx   = '0;
    for (int cap = int'(CAP_GROWTH) - 1; cap >= 0; cap--) begin
      ready_room[cap] = ready_count_q[cap] < (cap == int'(CAP_GROWTH) - 1 ? 2'(READY_SLOTS) : 2'd1);
      if (armed_q[cap] && ready_room[cap]) begin
        refill_found = 1'b1;
        refill_idx   = 2'(cap);
      end
    end
  end

  for (genvar cap = 0; cap < CAP_GROWTH; cap++) begin : g_ready_out
    assign ready.ready_valid[cap] = ready_count_q[cap] != '0;
    assign ready.ready_base[cap]  = ready_q[cap][0];
  end

  // Frees of growths decided in the pipeline, two deep
  logic    [1:0] free_count_q;
  zf_cap_t       free_cap_q   [2];
  zf_run_t       free_base_q  [2];
  logic          free_pop;

  assign ready.free_ready = free_count_q != 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_count_q <= '0;
    end else begin
      free_count_q <= free_count_q + 2'(ready.free_valid) - 2'(free_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (free_pop) begin
      free_cap_q[0]  <= free_cap_q[1];
      free_base_q[0] <= free_base_q[1];
    end
    if (ready.free_valid) begin
      if (free_pop ? free_count_q == 2'd2 : free_count_q == 2'd1) begin
        free_cap_q[1]  <= ready.free_cap;
        free_base_q[1] <= ready.free_base;
      end else begin
        free_cap_q[0]  <= ready.free_cap;
        free_base_q[0] <= ready.free_base;
      end
    end
  end

  // The fit flags have settled when the settle count reaches its end in the
  // next cycle, so a take can then go straight to its decision
  logic settled_next;

  assign settled_next = settle_q != '0 && limit == limit_q;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
      bump_q  <= '0;
      pair_q  <= 1'b0;
      for (int unsigned stack = 0; stack < STACK_ROWS; stack++) begin
        count_q[stack] <= '0;
        depth_q[stack] <= '0;
      end
    end else if (clear) begin
      state_q <= R_IDLE;
      bump_q  <= '0;
      pair_q  <= 1'b0;
      for (int unsigned stack = 0; stack < STACK_ROWS; stack++) begin
        count_q[stack] <= '0;
        depth_q[stack] <= '0;
      end
    end else begin
      unique case (state_q)
        R_IDLE: begin
          pair_q <= 1'b0;
          if (op_valid) begin
            queue_op_q <= 1'b1;
            refill_q <= 1'b0;
            take_q <= op_take;
            cap_q <= op_capacity;
            stack_q <= stack_idx_t'(op_capacity - 1'b1);
            push_base_q <= op_base;
            ok_q <= 1'b1;
            ret_q <= R_FINISH;
            if (op_take && ready_count_q[op_idx] != '0) begin
              result_q <= ready_q[op_idx][0];
              state_q  <= R_FINISH;
            end else if (!op_take) begin
              state_q <= R_PUSH;
            end else begin
              state_q <= settled_next ? R_DECIDE : R_SETTLE;
            end
          end else if (free_count_q != '0) begin
            queue_op_q <= 1'b0;
            refill_q <= 1'b0;
            take_q <= 1'b0;
            cap_q <= free_cap_q[0];
            stack_q <= stack_idx_t'(free_cap_q[0] - 1'b1);
            push_base_q <= free_base_q[0];
            ok_q <= 1'b1;
            ret_q <= R_FINISH;
            state_q <= R_PUSH;
          end else if (refill_found) begin
            queue_op_q <= 1'b0;
            refill_q <= 1'b1;
            take_q <= 1'b1;
            cap_q <= zf_cap_t'(refill_idx) + 1'b1;
            stack_q <= refill_idx;
            ok_q <= 1'b1;
            ret_q <= R_FINISH;
            state_q <= settled_next ? R_DECIDE : R_SETTLE;
          end
        end
        R_SETTLE: if (settle_q == 2'(SETTLE_CYCLES)) state_q <= R_DECIDE;
        R_DECIDE: begin
          if (cap_q != CAP_GROWTH && count_q[stack_q] != '0) begin
            // Own stack
            state_q <= R_POP;
            ret_q   <= R_FINISH;
          end else if (fits_q[cap_idx]) begin
            // Bump pointer, the segments before the page end become a free run
            if (skip[cap_idx] != '0) begin
              stack_q <= stack_idx_t'(skip[cap_idx] - 1'b1);
              push_base_q <= bump_q;
              state_q <= R_PUSH;
              ret_q <= R_BUMP;
            end else begin
              pair_q <= refill_q && cap_q == CAP_GROWTH
                  && ready_count_q[cap_idx] <= 2'(READY_SLOTS - 2) && fits_pair_q && pair_in_page;
              state_q <= R_BUMP;
            end
          end else if (cap_q != CAP_GROWTH && split_found) begin
            stack_q <= split_stack;
            rest_cap_q <= zf_cap_t'(split_stack) + 1'b1 - cap_q;
            state_q <= R_POP;
            ret_q <= R_SPLIT_REST;
          end else begin
            ok_q <= 1'b0;
            state_q <= R_FINISH;
          end
        end
        R_BUMP: begin
          if (skip[cap_idx] != '0) begin
            bump_q  <= bump_q + RUN_W'(skip[cap_idx]);
            stack_q <= stack_idx_t'(cap_q - 1'b1);
            state_q <= R_SETTLE;
          end else begin
            result_q <= bump_q;
            second_q <= bump_q + RUN_W'(cap_q);
            bump_q   <= bump_q + (pair_q ? RUN_W'(2 * CAP_GROWTH) : RUN_W'(cap_q));
            state_q  <= R_FINISH;
          end
        end
        R_PUSH: begin
          if (count_q[stack_q] == STACK_COUNT_W'(STACK_CACHE)) begin
            state_q <= R_SPILL_ADDR;
          end else begin
            entries_q[stack_q][top_slot] <= push_base_q;
            count_q[stack_q] <= count_q[stack_q] + 1'b1;
            state_q <= ret_q;
          end
        end
        R_SPILL_ADDR: begin
          beat_addr_q <= next_addr_q[stack_q];
          state_q <= R_SPILL;
        end
        R_SPILL: begin
          // A cut while the spill waited moves its beat. The beat leaves with
          // its command, so the entries move down at once.
          if (beat_addr_q != next_addr_q[stack_q]) begin
            state_q <= R_SPILL_ADDR;
          end else if (spill_fire) begin
            for (int unsigned slot = 0; slot < STACK_BEAT_ENTRIES; slot++) begin
              entries_q[stack_q][slot] <= entries_q[stack_q][slot+STACK_BEAT_ENTRIES];
            end
            count_q[stack_q] <= count_q[stack_q] - STACK_COUNT_W'(STACK_BEAT_ENTRIES);
            depth_q[stack_q] <= depth_q[stack_q] + 1'b1;
            state_q <= R_PUSH;
          end
        end
        R_POP: begin
          result_q <= entries_q[stack_q][top_slot-1'b1];
          count_q[stack_q] <= count_q[stack_q] - 1'b1;
          if (count_q[stack_q] <= STACK_COUNT_W'(STACK_REFILL_BELOW) && depth_q[stack_q] != '0)
            state_q <= R_REFILL_ADDR;
          else state_q <= ret_q;
        end
        R_REFILL_ADDR: begin
          beat_addr_q <= prev_addr_q[stack_q];
          state_q <= R_REFILL;
        end
        R_REFILL: begin
          // A cut while the refill waited for the spills moves its beat
          if (depth_q[stack_q] == '0) state_q <= ret_q;
          else if (beat_addr_q != prev_addr_q[stack_q]) state_q <= R_REFILL_ADDR;
          else if (refill_valid && refill_ready) state_q <= R_REFILL_WAIT;
        end
        R_REFILL_WAIT: begin
          if (refill_done) begin
            depth_q[stack_q] <= depth_q[stack_q] - 1'b1;
            if (!refill_error) begin
              for (int unsigned slot = 0; slot < STACK_BEAT_ENTRIES; slot++) begin
                entries_q[stack_q][slot] <= refill_data[slot*SMT_ENTRY_W+:RUN_W];
                entries_q[stack_q][slot+STACK_BEAT_ENTRIES] <= entries_q[stack_q][slot];
              end
              count_q[stack_q] <= count_q[stack_q] + STACK_COUNT_W'(STACK_BEAT_ENTRIES);
            end
            state_q <= ret_q;
          end
        end
        R_SPLIT_REST: begin
          // Keep the low segments, free the rest
          stack_q <= stack_idx_t'(rest_cap_q - 1'b1);
          push_base_q <= result_q + RUN_W'(cap_q);
          state_q <= R_PUSH;
          ret_q <= R_FINISH;
        end
        default:  state_q <= R_IDLE;
      endcase

      if (cut_valid) depth_q[cut_stack] <= cut_depth;
    end
  end

  assign free_pop = state_q == R_IDLE && !op_valid && free_count_q != '0 && !clear;

  // Reserve updates: a take by the decision or by the queue, and a refill
  // that ends. A refill that finds no run disarms its capacity.
  logic [CAP_GROWTH-1:0]      take_ready;
  logic [CAP_GROWTH-1:0]      fill_ready;
  logic [CAP_GROWTH-1:0][1:0] fill_at;

  always_comb begin
    for (int unsigned cap = 0; cap < CAP_GROWTH; cap++) begin
      queue_served[cap] = state_q == R_IDLE && op_valid && op_take && op_idx == 2'(cap)
          && ready_count_q[cap] != '0;
      take_ready[cap] = queue_served[cap] || (ready.ready_take && ready.ready_cap == zf_cap_t'(cap + 1));
      fill_ready[cap] = state_q == R_FINISH && refill_q && ok_q && cap_idx == 2'(cap);
      fill_at[cap] = ready_count_q[cap] - 2'(take_ready[cap]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ready_count_q <= '0;
      armed_q <= '0;
    end else begin
      for (int unsigned cap = 0; cap < CAP_GROWTH; cap++) begin
        ready_count_q[cap] <= ready_count_q[cap] - 2'(take_ready[cap]) + 2'(fill_ready[cap])
            + 2'(fill_ready[cap] && pair_q);
        if (ready.arm && ready.arm_cap == zf_cap_t'(cap + 1)) armed_q[cap] <= 1'b1;
        else if (state_q == R_FINISH && refill_q && !ok_q && cap_idx == 2'(cap))
          armed_q[cap] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned cap = 0; cap < CAP_GROWTH; cap++) begin
      for (int unsigned slot = 0; slot < READY_SLOTS; slot++) begin
        if (take_ready[cap] && slot + 1 < READY_SLOTS) ready_q[cap][slot] <= ready_q[cap][slot+1];
        if (fill_ready[cap] && 2'(slot) == fill_at[cap]) ready_q[cap][slot] <= result_q;
        if (fill_ready[cap] && pair_q && 2'(slot) == fill_at[cap] + 1'b1)
          ready_q[cap][slot] <= second_q;
      end
    end
  end

  assign op_ready = state_q == R_IDLE && !clear;
  assign done_valid = state_q == R_FINISH && queue_op_q;
  assign done_ok = ok_q && take_q;
  assign done_base = result_q;

  // Spill the four oldest cached entries, oldest first
  always_comb begin
    spill_data = '0;
    for (int unsigned slot = 0; slot < STACK_BEAT_ENTRIES; slot++) begin
      spill_data[slot*SMT_ENTRY_W+:RUN_W] = entries_q[stack_q][slot];
    end
  end

  // Each spill in flight has its own ID and keeps its address until its
  // response. A refill may read a beat that a spill in flight writes, so it
  // waits until every spill has its response.

  always_comb begin
    spill_free_found = 1'b0;
    spill_id = '0;
    for (int id = STACK_SPILLS - 1; id >= 0; id--) begin
      if (!spill_busy_q[id]) begin
        spill_free_found = 1'b1;
        spill_id = SPILL_W'(id);
      end
    end
  end

  assign spill_fire = spill_valid && spill_ready;

  // Cut a stack that still holds the failed beat
  assign cut_stack  = spill_stack_q[spill_done_id];
  assign cut_depth  = spill_depth_q[spill_done_id];
  assign cut_addr   = spill_addr_q[spill_done_id];
  assign cut_valid  = spill_done && spill_done_error && !clear && cut_depth < depth_q[cut_stack];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_busy_q <= '0;
    end else begin
      if (spill_done) spill_busy_q[spill_done_id] <= 1'b0;
      if (spill_fire) spill_busy_q[spill_id] <= 1'b1;
    end
  end

  // Hold new spills after a failure until the spills in flight have
  // answered. A write still in flight to a beat above the cut could
  // otherwise land after a new spill to the same beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_hold_q <= 1'b0;
    end else if (spill_done && spill_done_error) begin
      spill_hold_q <= 1'b1;
    end else if (spill_busy_q == '0) begin
      spill_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_fire) begin
      spill_addr_q[spill_id]  <= beat_addr_q;
      spill_stack_q[spill_id] <= stack_q;
      spill_depth_q[spill_id] <= depth_q[stack_q];
    end
    if (refill_valid && refill_ready) refill_addr_q <= beat_addr_q;
  end

  assign spill_valid = state_q == R_SPILL && spill_free_found && !spill_hold_q
      && beat_addr_q == next_addr_q[stack_q];
  assign spill_addr = beat_addr_q;
  assign spill_done_addr = spill_addr_q[spill_done_id];
  assign refill_valid = state_q == R_REFILL && spill_busy_q == '0 && depth_q[stack_q] != '0
      && beat_addr_q == prev_addr_q[stack_q];
  assign refill_addr = beat_addr_q;
  assign refill_done_addr = refill_addr_q;
  assign bump = bump_q;
  assign busy = state_q != R_IDLE || spill_busy_q != '0;

endmodule
