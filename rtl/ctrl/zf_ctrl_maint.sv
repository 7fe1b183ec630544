// Maintenance sequencer

module zf_ctrl_maint
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  logic           start_whole,
    input  zf_maint_op_e   op,
    input  zf_block_addr_t block,
    input  logic           all_drained,
    input  logic           all_init_done,
    // Steps to the tag pipeline side
    output logic           step_valid,
    input  logic           step_ready,
    output zf_maint_cmd_t  step,
    input  logic           step_done,
    // Metadata-cache write-back in the store
    output logic           flush_valid,
    input  logic           flush_ready,
    output zf_maint_cmd_t  flush,
    input  logic           flush_done,
    output logic           busy,
    output logic           whole,
    output logic           walking,
    output logic           reinit,
    output logic           complete
);

  typedef enum logic [3:0] {
    M_IDLE,
    M_ADDR_STEP,
    M_ADDR_WAIT,
    M_DRAIN,
    M_WALK,
    M_WRITE_BACK,
    M_REINIT,
    M_REINIT_WAIT,
    M_FLUSH_STEP,
    M_FLUSH_WAIT,
    M_COMPLETE
  } maint_state_e;

  localparam int unsigned SET_COUNT_W = SET_W + 1;

  maint_state_e                   state_q;
  logic                           busy_q;
  logic                           whole_q;
  logic                           walking_q;
  logic         [      SET_W-1:0] set_q;
  logic                           issuing_q;
  logic         [SET_COUNT_W-1:0] done_count_q;
  logic         [     HOLD_W-1:0] hold_q;
  logic                           held;
  logic                           invalidating;
  logic                           cleaning;
  logic                           step_fire;
  logic                           walk_done;
  logic                           step_valid_q;
  logic                           step_valid_next;

  assign invalidating = op inside {MAINT_INVALIDATE, MAINT_CLEAN_INVALIDATE};
  assign cleaning = op inside {MAINT_CLEAN, MAINT_CLEAN_INVALIDATE};
  assign step_fire = step_valid && step_ready;
  assign walk_done = !issuing_q && done_count_q == SET_COUNT_W'(NUM_SETS);

  // Count the drain levels held, since work handed between units can leave them all
  // high for a cycle or two; after a reinit pulse, count out the guard instead
  always_ff @(posedge clk) begin
    if (!rst_n || !(state_q inside {M_DRAIN, M_WRITE_BACK, M_REINIT_WAIT})) hold_q <= '0;
    else if (state_q == M_REINIT_WAIT && hold_q != HOLD_W'(REINIT_GUARD)) hold_q <= hold_q + 1'b1;
    else if (state_q != M_REINIT_WAIT && !all_drained) hold_q <= '0;
    else if (state_q != M_REINIT_WAIT && hold_q != HOLD_W'(DRAIN_HOLD)) hold_q <= hold_q + 1'b1;
  end

  assign held = hold_q == HOLD_W'(DRAIN_HOLD);

  // Operation steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= M_IDLE;
      busy_q <= 1'b0;
      whole_q <= 1'b0;
      walking_q <= 1'b0;
      set_q <= '0;
      issuing_q <= 1'b0;
      done_count_q <= '0;
    end else begin
      unique case (state_q)
        M_IDLE: begin
          if (start) begin
            busy_q  <= 1'b1;
            whole_q <= start_whole;
            state_q <= start_whole ? M_DRAIN : M_ADDR_STEP;
          end
        end
        M_ADDR_STEP: if (step_ready) state_q <= M_ADDR_WAIT;
        M_ADDR_WAIT: begin
          // In variant U a clean ends with the store's write fence
          if (step_done) state_q <= (VARIANT == VARIANT_U && cleaning) ? M_FLUSH_STEP : M_COMPLETE;
        end
        M_DRAIN: begin
          if (held) begin
            state_q <= M_WALK;
            walking_q <= 1'b1;
            set_q <= '0;
            issuing_q <= 1'b1;
            done_count_q <= '0;
          end
        end
        M_WALK: begin
          if (step_fire) begin
            set_q <= set_q + 1'b1;
            if (set_q == SET_W'(NUM_SETS - 1)) issuing_q <= 1'b0;
          end
          if (step_done) done_count_q <= done_count_q + 1'b1;
          if (walk_done) state_q <= M_WRITE_BACK;
        end
        M_WRITE_BACK: begin
          if (held) begin
            if (invalidating) state_q <= M_REINIT;
            else if (VARIANT == VARIANT_U) state_q <= M_FLUSH_STEP;
            else state_q <= M_COMPLETE;
          end
        end
        M_REINIT: state_q <= M_REINIT_WAIT;
        M_REINIT_WAIT: begin
          if (hold_q == HOLD_W'(REINIT_GUARD) && all_init_done) begin
            state_q <= (VARIANT == VARIANT_U && cleaning) ? M_FLUSH_STEP : M_COMPLETE;
          end
        end
        M_FLUSH_STEP: if (flush_ready) state_q <= M_FLUSH_WAIT;
        M_FLUSH_WAIT: if (flush_done) state_q <= M_COMPLETE;
        default: begin
          state_q <= M_IDLE;
          busy_q <= 1'b0;
          whole_q <= 1'b0;
          walking_q <= 1'b0;
        end
      endcase
    end
  end

  // Step to the ordering logic: one block, or one set of the walk
  always_comb begin
    step = '0;
    step.op = op;
    if (state_q == M_WALK) begin
      step.whole = 1'b1;
      step.set   = set_q;
    end else begin
      step.set   = block_set(block);
      step.block = block;
    end
  end

  // Show the step from a flop, because the upstream port closes AR on it. The flop holds
  // exactly state M_ADDR_STEP, or M_WALK while sets are issued.
  assign step_valid_next = (state_q == M_IDLE && start && !start_whole) ||
      (state_q == M_ADDR_STEP && !step_ready) || (state_q == M_DRAIN && held) ||
      (state_q == M_WALK && issuing_q && !(step_fire && set_q == SET_W'(NUM_SETS - 1)));

  always_ff @(posedge clk) begin
    if (!rst_n) step_valid_q <= 1'b0;
    else step_valid_q <= step_valid_next;
  end

  assign step_valid = step_valid_q;

  // Store step: the metadata-cache write-back of a whole-slice operation, or
  // the write fence after a clean by address
  always_comb begin
    flush = '0;
    flush.op = op;
    flush.whole = whole_q;
    if (!whole_q) begin
      flush.set   = block_set(block);
      flush.block = block;
    end
  end

  assign flush_valid = state_q == M_FLUSH_STEP;

  assign busy = busy_q;
  assign whole = whole_q;
  assign walking = walking_q;
  assign reinit = state_q == M_REINIT;
  assign complete = state_q == M_COMPLETE;

endmodule
