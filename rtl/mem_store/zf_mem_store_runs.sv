// Heap run allocator: free-run stacks and bump pointer

module zf_mem_store_runs
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // Layout
    input  zf_addr_t     stack_base,
    input  zf_addr_t     smt_size,
    input  zf_run_t      limit,
    input  logic         clear,
    // Take or release one run
    input  logic         op_valid,
    output logic         op_ready,
    input  logic         op_take,
    input  zf_cap_t      op_capacity,
    input  zf_run_t      op_base,
    output logic         done_valid,
    output logic         done_ok,
    output zf_run_t      done_base,
    // Stack beats in DRAM
    output logic         spill_valid,
    input  logic         spill_ready,
    output zf_addr_t     spill_addr,
    output zf_seg_data_t spill_data,
    input  logic         spill_done,
    output logic         refill_valid,
    input  logic         refill_ready,
    output zf_addr_t     refill_addr,
    input  logic         refill_done,
    input  logic         refill_error,
    input  zf_seg_data_t refill_data,
    // Heap use
    output zf_run_t      bump,
    output logic         busy
);

  typedef enum logic [3:0] {
    R_IDLE,
    R_SETTLE,
    R_DECIDE,
    R_BUMP,
    R_PUSH,
    R_SPILL_ADDR,
    R_SPILL,
    R_SPILL_WAIT,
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
  zf_run_t                         entries_q   [STACK_ROWS] [STACK_CACHE];
  logic        [STACK_COUNT_W-1:0] count_q     [STACK_ROWS];
  depth_t                          depth_q     [STACK_ROWS];
  zf_run_t                         bump_q;
  zf_run_t                         limit_q;
  logic        [              1:0] settle_q;
  zf_run_t                         end_q       [CAP_GROWTH];
  logic        [   CAP_GROWTH-1:0] fits_q;
  zf_addr_t                        origin_q    [STACK_ROWS];

  // Operation registers
  logic                            take_q;
  zf_cap_t                         cap_q;
  stack_idx_t                      stack_q;
  zf_run_t                         push_base_q;
  zf_run_t                         result_q;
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
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || limit != limit_q || state_q inside {R_BUMP, R_PUSH}) settle_q <= '0;
    else if (settle_q != 2'(SETTLE_CYCLES)) settle_q <= settle_q + 1'b1;
  end

  // Stack regions: stack 2 grows down from the middle
  always_ff @(posedge clk) begin
    origin_q[0] <= stack_base;
    origin_q[1] <= stack_base + (smt_size >> 3);
    origin_q[2] <= stack_base + (smt_size >> 3);
    origin_q[3] <= stack_base;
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

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
      bump_q  <= '0;
      for (int unsigned stack = 0; stack < STACK_ROWS; stack++) begin
        count_q[stack] <= '0;
        depth_q[stack] <= '0;
      end
    end else if (clear) begin
      state_q <= R_IDLE;
      bump_q  <= '0;
      for (int unsigned stack = 0; stack < STACK_ROWS; stack++) begin
        count_q[stack] <= '0;
        depth_q[stack] <= '0;
      end
    end else begin
      unique case (state_q)
        R_IDLE: begin
          if (op_valid) begin
            take_q <= op_take;
            cap_q <= op_capacity;
            stack_q <= stack_idx_t'(op_capacity - 1'b1);
            push_base_q <= op_base;
            ok_q <= 1'b1;
            state_q <= op_take ? R_SETTLE : R_PUSH;
            ret_q <= R_FINISH;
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
            bump_q   <= bump_q + RUN_W'(cap_q);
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
          if (stack_q == 2'd1) beat_addr_q <= origin_q[1] - ADDR_W'({depth_q[1] + 1'b1, 5'b0});
          else beat_addr_q <= origin_q[stack_q] + ADDR_W'({depth_q[stack_q], 5'b0});
          state_q <= R_SPILL;
        end
        R_SPILL:  if (spill_ready) state_q <= R_SPILL_WAIT;
        R_SPILL_WAIT: begin
          if (spill_done) begin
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
          if (stack_q == 2'd1) beat_addr_q <= origin_q[1] - ADDR_W'({depth_q[1], 5'b0});
          else beat_addr_q <= origin_q[stack_q] + ADDR_W'({depth_q[stack_q] - 1'b1, 5'b0});
          state_q <= R_REFILL;
        end
        R_REFILL: if (refill_ready) state_q <= R_REFILL_WAIT;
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
    end
  end

  assign op_ready = state_q == R_IDLE && !clear;
  assign done_valid = state_q == R_FINISH;
  assign done_ok = ok_q && take_q;
  assign done_base = result_q;

  // Spill the four oldest cached entries, oldest first
  always_comb begin
    spill_data = '0;
    for (int unsigned slot = 0; slot < STACK_BEAT_ENTRIES; slot++) begin
      spill_data[slot*SMT_ENTRY_W+:RUN_W] = entries_q[stack_q][slot];
    end
  end

  assign spill_valid = state_q == R_SPILL;
  assign spill_addr = beat_addr_q;
  assign refill_valid = state_q == R_REFILL;
  assign refill_addr = beat_addr_q;
  assign bump = bump_q;
  assign busy = state_q != R_IDLE;

endmodule
