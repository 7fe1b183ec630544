// Initialization, enable and background pause

module zf_ctrl_seq
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic all_init_done,
    input  logic store_init_done,
    input  logic store_cleared,
    input  logic idle_levels,
    input  logic request_seen,
    input  logic enable_next,
    input  logic maint_busy,
    input  logic maint_start,
    input  logic whole_active,
    input  logic whole_start,
    output logic init_done,
    output logic ready,
    output logic store_enable,
    output logic quiet,
    output logic paused
);

  logic               init_done_q;
  logic               ready_q;
  logic               smt_cleared;
  logic [  AGE_W-1:0] age_q;
  logic [QUIET_W-1:0] quiet_q;
  logic               paused_q;
  logic               store_enable_q;

  // INIT_DONE stays set once every unit has initialized
  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else if (all_init_done) init_done_q <= 1'b1;
  end

  // Cycles since reset, up to the SMT clear delay
  always_ff @(posedge clk) begin
    if (!rst_n) age_q <= '0;
    else if (age_q != AGE_W'(SMT_CLEAR_DELAY)) age_q <= age_q + 1'b1;
  end

  // Enable of the memory-side store, which clears the SMT on its first rise
  always_ff @(posedge clk) begin
    if (!rst_n) store_enable_q <= 1'b0;
    else store_enable_q <= enable_next && init_done_q && age_q == AGE_W'(SMT_CLEAR_DELAY);
  end

  if (VARIANT == VARIANT_U) begin : g_smt_clear
    typedef enum logic [1:0] {
      SMT_IDLE,
      SMT_STARTED,
      SMT_RUNNING,
      SMT_DONE
    } smt_state_e;

    smt_state_e smt_state_q;

    // The store lowers its init_done while it clears and raises it after the last
    // response. A store that raises smt_cleared ends the clear at once instead.
    always_ff @(posedge clk) begin
      if (!rst_n) smt_state_q <= SMT_IDLE;
      else begin
        unique case (smt_state_q)
          SMT_IDLE: if (store_enable_q) smt_state_q <= SMT_STARTED;
          SMT_STARTED:
          if (store_cleared) smt_state_q <= SMT_DONE;
          else if (!store_init_done) smt_state_q <= SMT_RUNNING;
          SMT_RUNNING: if (store_init_done || store_cleared) smt_state_q <= SMT_DONE;
          default: smt_state_q <= SMT_DONE;
        endcase
      end
    end

    assign smt_cleared = smt_state_q == SMT_DONE;
  end else begin : g_no_smt_clear
    assign smt_cleared = 1'b1;

    // Variant C has no store
    logic unused;
    assign unused = store_init_done || store_cleared;
  end

  // Upstream acceptance closes in the cycle after the write that ends it
  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= init_done_q && enable_next && smt_cleared && !whole_active && !whole_start;
  end

  // Pause background work after a quiet period with the slice idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q  <= '0;
      paused_q <= 1'b0;
    end else begin
      if (request_seen) quiet_q <= '0;
      else if (quiet_q != QUIET_W'(QUIET_CYCLES)) quiet_q <= quiet_q + 1'b1;
      paused_q <= quiet_q == QUIET_W'(QUIET_CYCLES) && !request_seen && idle_levels
          && !maint_busy && !maint_start;
    end
  end

  assign init_done = init_done_q;
  assign ready = ready_q;
  assign store_enable = store_enable_q;
  assign quiet = quiet_q == QUIET_W'(QUIET_CYCLES) && !request_seen;
  assign paused = paused_q;

endmodule
