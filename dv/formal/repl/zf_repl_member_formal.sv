// Replacement pool membership proof top

module zf_repl_member_formal
  import zf_pkg::*;
  import zf_repl_pkg::*;
#(
    parameter int unsigned RESET_CYCLES = 1
) (
    input logic clk,

    // Tag pipeline side
    input logic        op_valid,
    input zf_repl_op_t op,
    input logic        evicted,
    input logic        victim_ready,
    input logic        busy,

    // Allocator, recompression and control
    input logic        reclaim_valid,
    input zf_reclaim_t reclaim,
    input logic        offer_ready,
    input logic        pause,
    input logic        errlog_ready,

    // Watched tag ID, held for the whole trace
    input zf_tag_id_t watch_id
);

  localparam int unsigned STATE_CODE_W = STATE_W + secded_chk_w(STATE_W);
  localparam int unsigned PREV_CODE_W = PREV_W + secded_chk_w(PREV_W);
  localparam int unsigned TOTAL_W = TAG_ID_W + 2;

  // The proof needs a known first cycle to place the reset
  /* verilator lint_off PROCASSINIT */
  logic [1:0] cycle_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    if (cycle_q != 2'd3) cycle_q <= cycle_q + 2'd1;
  end

  assign rst_n = cycle_q >= 2'(RESET_CYCLES);

  // Hold the watched tag ID
  zf_tag_id_t watch_id_q;

  always_ff @(posedge clk) watch_id_q <= watch_id;

  always_comb begin
    if (cycle_q != '0) assume (watch_id == watch_id_q);
  end

  // Design under proof
  zf_repl_if repl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_reclaim_if reclaim_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_offer_if offer_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if ctrl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign repl_if.op_valid = op_valid;
  assign repl_if.op = op;
  assign repl_if.victim_ready = victim_ready;
  assign repl_if.busy = busy;
  assign reclaim_if.reclaim_valid = reclaim_valid;
  assign reclaim_if.reclaim = reclaim;
  assign offer_if.offer_ready = offer_ready;
  assign ctrl_if.cfg = '0;
  assign ctrl_if.cmd.pause = pause;
  assign ctrl_if.cmd.drain = 1'b0;
  assign ctrl_if.cmd.reinit = 1'b0;
  assign ctrl_if.errlog_ready = errlog_ready;

  zf_repl u_repl (
      .clk    (clk),
      .rst_n  (rst_n),
      .repl   (repl_if.repl),
      .reclaim(reclaim_if.repl),
      .offer  (offer_if.repl),
      .ctrl   (ctrl_if.unit)
  );

  // Tag store model. A tag ID is valid while it holds a block. A victim is
  // out from its handover until the eviction's outcome comes back, and
  // changed when its block left or was replaced meanwhile.
  logic [NUM_TAG_IDS-1:0] valid_q;
  logic [NUM_TAG_IDS-1:0] out_q;
  logic [NUM_TAG_IDS-1:0] changed_q;
  logic                   op_taken;
  logic                   handover;
  zf_tag_id_t             id;

  assign op_taken = op_valid && repl_if.op_ready;
  assign handover = repl_if.victim_valid && victim_ready;
  assign id = op.tag_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      out_q <= '0;
      changed_q <= '0;
    end else begin
      if (op_taken) begin
        unique case (op.kind)
          REPL_INSERT: begin
            valid_q[id] <= 1'b1;
            changed_q[id] <= 1'b1;
          end
          REPL_REMOVE: begin
            valid_q[id] <= 1'b0;
            if (evicted) out_q[id] <= 1'b0;
            else changed_q[id] <= 1'b1;
          end
          REPL_REPLACE: changed_q[id] <= 1'b1;
          REPL_VICTIM_REFUSED, REPL_VICTIM_DROPPED: out_q[id] <= 1'b0;
          default: ;
        endcase
      end
      if (handover) begin
        out_q[repl_if.victim.tag_id] <= 1'b1;
        changed_q[repl_if.victim.tag_id] <= 1'b0;
      end
    end
  end

  // Tag-side rules: an insert names a free tag ID, a removal, replacement or
  // reference a valid one. An eviction's outcome names an outstanding victim:
  // removed or refused while it still holds its block, dropped once it has
  // left or been replaced. Another victim of a tag ID waits for the outcome.
  always_comb begin
    if (rst_n && op_valid) begin
      unique case (op.kind)
        REPL_INSERT: assume (!valid_q[id]);
        REPL_REMOVE: begin
          assume (valid_q[id]);
          if (evicted) assume (out_q[id] && !changed_q[id]);
        end
        REPL_REPLACE, REPL_REFERENCE: assume (valid_q[id]);
        REPL_VICTIM_REFUSED: assume (out_q[id] && !changed_q[id] && valid_q[id]);
        REPL_VICTIM_DROPPED: assume (out_q[id] && changed_q[id]);
        REPL_TICK: ;
        default: assume (1'b0);
      endcase
    end
    if (rst_n && repl_if.victim_valid && out_q[repl_if.victim.tag_id]) assume (!victim_ready);
  end

  // The allocator holds its request until the engine ends it
  logic reclaim_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reclaim_wait_q <= 1'b0;
    else reclaim_wait_q <= reclaim_valid && !reclaim_if.reclaim_ready;
  end

  always_comb begin
    if (rst_n && reclaim_wait_q) assume (reclaim_valid);
  end

  // Watched tag's state and previous link words, once every write has drained
  logic [STATE_CODE_W-1:0] state_code;
  logic [ PREV_CODE_W-1:0] prev_code;
  logic                    member;
  zf_pool_t                pool;
  zf_repl_prev_t           prev;
  zf_repl_list_t           list;
  logic                    in_ahead;
  logic                    listed;
  logic                    pending;
  logic                    idle;

  logic [TAG_BANKS-1:0][STATE_CODE_W-1:0] bank_state;
  logic [TAG_BANKS-1:0][ PREV_CODE_W-1:0] bank_prev;

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    assign bank_state[bank] = u_repl.u_state.g_bank[bank].u_ram.g_flops.mem[
        watch_id[TAG_ID_W-1:TAG_BANK_W]];
    assign bank_prev[bank] = u_repl.u_prev.g_bank[bank].u_ram.g_flops.mem[
        watch_id[TAG_ID_W-1:TAG_BANK_W]];
  end

  assign state_code = bank_state[watch_id[TAG_BANK_W-1:0]];
  assign prev_code = bank_prev[watch_id[TAG_BANK_W-1:0]];
  assign member = state_code[STATE_MEMBER];
  assign pool = state_code[STATE_MEMBER-1:1];
  assign prev = prev_code[PREV_W-1:0];
  assign list = u_repl.u_lists.list_q[pool];
  assign idle = u_repl.engine_idle && !op_valid;

  always_comb begin
    in_ahead = 1'b0;
    for (int unsigned position = 0; position < AHEAD; position++) begin
      if (AHEAD_W'(position) < list.filled && list.ahead[position] == watch_id) in_ahead = 1'b1;
    end
    pending = 1'b0;
    for (int unsigned entry = 0; entry < PENDING_VICTIMS; entry++) begin
      if (repl_if.pending.valid[entry] && repl_if.pending.tag_id[entry] == watch_id) begin
        pending = 1'b1;
      end
    end
  end

  // Listed as the engine judges it for a removal
  assign listed = member && list.count != '0 &&
      (in_ahead || list.tail == watch_id || prev.generation == list.generation);

  // Every valid tag is listed in its pool or pending, exactly one of the two,
  // and an invalid one is not pending. The state word of a tag ID that was
  // never inserted is left free, as the RAM holds it after power-up. The pools and the pending table together
  // hold as many tags as are valid.
  logic [TOTAL_W-1:0] valid_total;
  logic [TOTAL_W-1:0] held_total;

  always_comb begin
    valid_total = '0;
    for (int unsigned tag = 0; tag < NUM_TAG_IDS; tag++) valid_total = valid_total + valid_q[tag];
    held_total = '0;
    for (int unsigned index = 0; index < POOLS; index++) begin
      held_total = held_total + TOTAL_W'(u_repl.u_lists.list_q[index].count);
    end
    for (int unsigned entry = 0; entry < PENDING_VICTIMS; entry++) begin
      held_total = held_total + repl_if.pending.valid[entry];
    end
  end

  always_comb begin
    if (rst_n && idle) begin
      if (valid_q[watch_id]) assert (listed != pending);
      else assert (!pending);
      assert (held_total == valid_total);
    end
  end

  // Reach the watched tag listed and pending, and two valid tags held at once
  always_comb begin
    if (rst_n && idle) begin
      cover (listed && valid_q[watch_id]);
      cover (pending && valid_q[watch_id]);
      cover (valid_total == TOTAL_W'(2) && held_total == TOTAL_W'(2));
    end
  end

endmodule
