// Replacement pool membership checks

module zf_repl_member_checker
  import zf_pkg::*;
#(
    parameter  int unsigned ERRORS_W = 4,
    localparam int unsigned TOTAL_W  = TAG_ID_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Operations as the engine takes them, and victims handed on
    input logic        op_valid,
    input logic        op_ready,
    input zf_repl_op_t op,
    input logic        victim_valid,
    input logic        victim_ready,
    input zf_tag_id_t  victim_id,

    // Pools, pending table and the removals carried out
    input zf_pool_counts_t                pool_count,
    input zf_pending_t                    pending,
    input logic                           idle,
    input logic                           slow_valid,
    input zf_tag_id_t                     slow_id,
    input logic                           slow_listed,
    input logic                           pending_hit,
    input logic            [ERRORS_W-1:0] uncorrectable
);

  logic               valid_q       [NUM_TAG_IDS];
  logic               out_q         [NUM_TAG_IDS];
  logic               changed_q     [NUM_TAG_IDS];
  logic [TOTAL_W-1:0] valid_total_q;
  logic               orphan;
  logic [TOTAL_W-1:0] held_total;
  logic               damaged_q;
  logic               op_taken;

  assign op_taken = op_valid && op_ready;

  // A victim dropped while it still names its block has left the tag store
  // without a removal. That is an orphan behind a damaged link, or a victim
  // with damaged tag bits, which stops the count checks below anyway.
  assign orphan = op_taken && op.kind == REPL_VICTIM_DROPPED && valid_q[op.tag_id] &&
      out_q[op.tag_id] && !changed_q[op.tag_id];

  // Follow the valid tag IDs from the operations
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned id = 0; id < NUM_TAG_IDS; id++) begin
        valid_q[id]   <= 1'b0;
        out_q[id]     <= 1'b0;
        changed_q[id] <= 1'b0;
      end
      valid_total_q <= '0;
    end else begin
      if (op_taken) begin
        if (op.kind == REPL_INSERT && !valid_q[op.tag_id]) begin
          valid_q[op.tag_id] <= 1'b1;
          valid_total_q <= valid_total_q + 1'b1;
        end
        if ((op.kind == REPL_REMOVE && valid_q[op.tag_id]) || orphan) begin
          valid_q[op.tag_id] <= 1'b0;
          valid_total_q <= valid_total_q - 1'b1;
        end
        if (op.kind inside {REPL_INSERT, REPL_REMOVE, REPL_REPLACE}) changed_q[op.tag_id] <= 1'b1;
        if (op.kind inside {REPL_VICTIM_REFUSED, REPL_VICTIM_DROPPED}) out_q[op.tag_id] <= 1'b0;
      end
      if (victim_valid && victim_ready) begin
        out_q[victim_id] <= 1'b1;
        changed_q[victim_id] <= 1'b0;
      end
    end
  end

  // Stop the count checks after a damaged word, because a cut or a dropped
  // victim then leaves resident tags in no pool as specified
  always_ff @(posedge clk) begin
    if (!rst_n || clear) damaged_q <= 1'b0;
    else if (uncorrectable != '0) damaged_q <= 1'b1;
  end

  // Check the tag-side half: an insert names a free tag ID, the rest a valid one
  insert_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      op_taken && op.kind == REPL_INSERT |-> !valid_q[op.tag_id])
  else $error("%m: insert of tag ID %0d that is valid", op.tag_id);

  change_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      op_taken && op.kind inside {REPL_REMOVE, REPL_REPLACE, REPL_REFERENCE} |->
      valid_q[op.tag_id])
  else $error("%m: operation %0d on tag ID %0d that is not valid", op.kind, op.tag_id);

  // Add up the pools and the pending table
  always_comb begin
    held_total = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      held_total = held_total + TOTAL_W'(pool_count[pool]);
    end
    for (int unsigned entry = 0; entry < PENDING_VICTIMS; entry++) begin
      held_total = held_total + TOTAL_W'(pending.valid[entry]);
    end
  end

  // Every valid tag is in exactly one pool or pending once the engine is idle
  held_all :
  assert property (@(posedge clk) disable iff (!rst_n || clear || damaged_q)
      idle && !op_valid |-> held_total == valid_total_q)
  else
    $error("%m: pools and pending table hold %0d tags, %0d are valid", held_total, valid_total_q);

  // A removal of a valid tag that is not pending finds it listed
  removal_listed :
  assert property (@(posedge clk) disable iff (!rst_n || clear || damaged_q)
      slow_valid && !pending_hit && valid_q[slow_id] |-> slow_listed)
  else $error("%m: removal of valid tag ID %0d that is not listed", slow_id);

  // Fields the checks do not read
  logic unused;
  assign unused = ^{op, pending};

endmodule
