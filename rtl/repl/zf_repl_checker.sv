// Replacement engine checks

module zf_repl_checker
  import zf_pkg::*;
#(
    parameter int unsigned OWED_W   = 6,
    parameter int unsigned ERRORS_W = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           reclaim_valid,
    input logic                                           reclaim_ready,
    input logic                                           victim_valid,
    input zf_tag_id_t                                     victim_id,
    input zf_pending_idx_t                                victim_index,
    input zf_pending_t                                    pending,
    input zf_tag_id_t                                     lookup_id,
    input logic                                           lookup_hit,
    input logic                                           op_valid,
    input logic                                           op_ready,
    input zf_repl_op_e                                    op_kind,
    input logic            [       7:0]                   trailing,
    input logic            [       7:0]                   front_ticks,
    input logic                                           front_waiting,
    input logic            [ POOLS-1:0][POOL_COUNT_W-1:0] pool_count,
    input logic            [OWED_W-1:0]                   corrected_owed,
    input logic            [OWED_W-1:0]                   uncorrectable_owed
);

  localparam int unsigned TOTAL_W = POOL_COUNT_W + 2;

  logic [TOTAL_W-1:0] members;
  logic               lookup_found;

  // Keep the pending table's early compare equal to a compare of this cycle
  always_comb begin
    lookup_found = 1'b0;
    for (int unsigned index = 0; index < PENDING_VICTIMS; index++) begin
      if (pending.valid[index] && pending.tag_id[index] == lookup_id) lookup_found = 1'b1;
    end
  end

  lookup_hit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hit == lookup_found)
  else $error("%m: pending-table hit differs from a compare of the front operation's tag");

  // Keep the flag of waiting ticks equal to their count
  front_waiting_exact :
  assert property (@(posedge clk) disable iff (!rst_n) front_waiting == (front_ticks != '0))
  else $error("%m: waiting-tick flag differs from the count ahead of the front operation");

  // Answer only a waiting request
  reclaim_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_ready |-> reclaim_valid)
  else $error("%m: reclaim ready without a request");

  // Count the members of every place
  always_comb begin
    members = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) members += TOTAL_W'(pool_count[pool]);
    for (int unsigned index = 0; index < PENDING_VICTIMS; index++) begin
      members += TOTAL_W'(pending.valid[index]);
    end
  end

  members_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) members <= TOTAL_W'(NUM_TAG_IDS))
  else $error("%m: more pool members than tag IDs");

  // Keep the pending entries distinct
  for (genvar first = 0; first < PENDING_VICTIMS; first++) begin : g_first
    for (genvar other = first + 1; other < PENDING_VICTIMS; other++) begin : g_other
      pending_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending.valid[first] && pending.valid[other]
          |-> pending.tag_id[first] != pending.tag_id[other])
      else $error("%m: tag ID pending twice");
    end
  end

  // Offer only a victim that is pending
  victim_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_valid |-> pending.valid[victim_index] && pending.tag_id[victim_index] == victim_id)
  else $error("%m: offered victim is not in the pending table");

  // Never wrap the tick counter
  backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      trailing == 8'hff && op_valid && op_kind == REPL_TICK |-> !op_ready)
  else $error("%m: tick accepted with a full counter");

  // Keep room for one more cycle of damaged words in the carried counts
  owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      corrected_owed <= OWED_W'(2 ** OWED_W - 2 ** ERRORS_W) &&
      uncorrectable_owed <= OWED_W'(2 ** OWED_W - 2 ** ERRORS_W))
  else $error("%m: carried damaged-word count about to wrap");

  victim_seen :
  cover property (@(posedge clk) disable iff (!rst_n) victim_valid);

endmodule
