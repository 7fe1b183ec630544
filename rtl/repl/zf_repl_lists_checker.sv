// Replacement pool list checks

module zf_repl_lists_checker
  import zf_pkg::*;
  import zf_repl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input zf_repl_change_t [CHANGES-1:0] change,
    input zf_repl_head_t   [  POOLS-1:0] heads,
    input zf_repl_list_t   [  POOLS-1:0] lists,
    input logic                          slow_apply,
    input logic                          ref_valid,
    input logic                          ref_applying,
    input logic                          sweeping,
    input logic                          sweep_reading,
    input zf_repl_generation_t [POOLS-1:0] floor
);

  // Generations a pool can run ahead of its floor: eight before the sweep
  // is asked for, one more from a double step, two in the asking cycle and
  // two from the refills in flight
  localparam zf_repl_generation_t AHEAD_MAX = GENERATION_W'(13);

  // Hold every list change, slow operation and new reference during a sweep
  no_work_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !slow_apply && !ref_valid)
  else $error("%m: slow operation or reference taken during a sweep");

  no_reference_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_reading |-> !ref_applying)
  else $error("%m: reference applied while the sweep reads");

  // Keep references off the slow operation's cycle, whose outcome leaves
  // them out
  no_reference_in_slow :
  assert property (@(posedge clk) disable iff (!rst_n) slow_apply |-> !ref_valid && !ref_applying)
  else $error("%m: reference taken or applied beside a slow operation");

  // Unlink only a known head, one per pool and cycle
  for (genvar slot = 0; slot < CHANGES; slot++) begin : g_slot
    unlink_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        change[slot].valid && change[slot].unlink |-> heads[change[slot].source].ready)
    else $error("%m: unlink of a head that is not ready");

    no_change_in_slow :
    assert property (@(posedge clk) disable iff (!rst_n) change[slot].valid |-> !slow_apply)
    else $error("%m: list change beside a slow operation");

    no_change_in_sweep :
    assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !change[slot].valid)
    else $error("%m: list change during a sweep");

    for (genvar other = slot + 1; other < CHANGES; other++) begin : g_other
      one_unlink_per_pool :
      assert property (@(posedge clk) disable iff (!rst_n)
          change[slot].valid && change[slot].unlink && change[other].valid &&
          change[other].unlink |-> change[slot].source != change[other].source)
      else $error("%m: two unlinks of one pool in a cycle");
    end
  end

  // Keep the lookahead inside the list
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    // Keep the generation short of its floor, so no lost member can carry
    // the current one, and steady while the sweep reads
    generation_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        zf_repl_generation_t'(lists[pool].generation - floor[pool]) <= AHEAD_MAX)
    else $error("%m: generation %0d runs too far ahead of floor %0d", lists[pool].generation,
                floor[pool]);

    generation_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_reading |=> $stable(lists[pool].generation))
    else $error("%m: pool cut while the sweep reads");

    filled_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        POOL_COUNT_W'(lists[pool].filled) <= lists[pool].count)
    else $error("%m: lookahead longer than its pool");

    // A pool with members can always refill its head
    refill_anchor :
    assert property (@(posedge clk) disable iff (!rst_n)
        lists[pool].count != '0 |-> lists[pool].filled != '0 || lists[pool].next_busy)
    else $error("%m: pool with members has neither a lookahead entry nor a refill in flight");

    last_is_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        lists[pool].count != '0 && POOL_COUNT_W'(lists[pool].filled) == lists[pool].count
        |-> lists[pool].ahead[lists[pool].filled-1] == lists[pool].tail)
    else $error("%m: whole pool in the lookahead but its last entry is not the tail");

    second_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        lists[pool].filled >= AHEAD_W'(2) |-> lists[pool].ahead[0] != lists[pool].ahead[1])
    else $error("%m: head repeated behind itself");

    third_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        lists[pool].filled == AHEAD_W'(3)
        |-> lists[pool].ahead[2] != lists[pool].ahead[0] && lists[pool].ahead[2] != lists[pool].ahead[1])
    else $error("%m: third entry repeats the head or second");
  end

endmodule
