// Replacement engine checks

module zf_repl_checker
  import zf_pkg::*;
#(
    parameter int unsigned NEXT_SLOTS = 3
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  op_valid,
    input logic                                                  op_ready,
    input zf_repl_op_t                                           op,
    input logic                                                  victim_valid,
    input logic                                                  victim_ready,
    input zf_victim_t                                            victim,
    input logic                                                  reclaim_valid,
    input logic                                                  reclaim_ready,
    input logic                                                  offer_valid,
    input logic                                                  offer_ready,
    input zf_offer_t                                             offer,
    input logic                                                  errlog_valid,
    input logic                                                  errlog_ready,
    input zf_err_event_t                                         errlog,
    input logic                                                  idle,
    input logic                                                  fill_pending,
    input zf_pool_t                                              fill_pool,
    input logic          [PENDING_VICTIMS-1:0]                   pending_valid,
    input zf_tag_id_t    [PENDING_VICTIMS-1:0]                   pending_id,
    input zf_tag_id_t    [          POOLS-1:0]                   head,
    input zf_tag_id_t    [          POOLS-1:0]                   second,
    input zf_tag_id_t    [          POOLS-1:0]                   third,
    input zf_tag_id_t    [          POOLS-1:0]                   tail,
    input logic          [          POOLS-1:0][POOL_COUNT_W-1:0] pool_count,
    input logic          [                7:0]                   backlog,
    input logic          [     NEXT_SLOTS-1:0]                   next_grant,
    input zf_tag_id_t    [     NEXT_SLOTS-1:0]                   next_id
);

  localparam int unsigned TOTAL_W = POOL_COUNT_W + 2;

  logic [TOTAL_W-1:0] members;
  logic [TOTAL_W-1:0] pending_members;

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_repl_op_t))
  ) u_op (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (op_valid),
      .ready  (op_ready),
      .payload(op)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_victim_t))
  ) u_victim (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (victim_valid),
      .ready  (victim_ready),
      .payload(victim)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_offer_t))
  ) u_offer (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (offer_valid),
      .ready  (offer_ready),
      .payload(offer)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_err_event_t))
  ) u_errlog (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (errlog_valid),
      .ready  (errlog_ready),
      .payload(errlog)
  );

  zf_handshake_checker #(
      .PAYLOAD_W(1)
  ) u_reclaim (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (reclaim_valid),
      .ready  (reclaim_ready),
      .payload(1'b0)
  );

  // Answer only a waiting request
  reclaim_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_ready |-> reclaim_valid)
  else $error("%m: reclaim ready without a request");

  // Count the members of every place
  always_comb begin
    members = '0;
    pending_members = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) members += TOTAL_W'(pool_count[pool]);
    for (int unsigned index = 0; index < PENDING_VICTIMS; index++) begin
      pending_members += TOTAL_W'(pending_valid[index]);
    end
  end

  members_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      members + pending_members <= TOTAL_W'(NUM_TAG_IDS))
  else $error("%m: more pool members than tag IDs");

  // Keep the flop part of every list consistent
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    single_head_is_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle && pool_count[pool] == 1 |-> head[pool] == tail[pool])
    else $error("%m: one-member pool whose head is not its tail");

    second_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle && pool_count[pool] >= 2 |-> head[pool] != second[pool])
    else $error("%m: head repeated behind itself");

    second_is_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle && pool_count[pool] == 2 |-> second[pool] == tail[pool])
    else $error("%m: two-member pool whose second is not its tail");

    third_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle && !(fill_pending && fill_pool == zf_pool_t'(pool)) && pool_count[pool] >= 3
        |-> third[pool] != head[pool] && third[pool] != second[pool])
    else $error("%m: third entry repeats the head or second");

    third_is_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle && !(fill_pending && fill_pool == zf_pool_t'(pool)) && pool_count[pool] == 3
        |-> third[pool] == tail[pool])
    else $error("%m: three-member pool whose third is not its tail");

    // A pending victim is in no pool
    for (genvar index = 0; index < PENDING_VICTIMS; index++) begin : g_pending
      pending_not_listed :
      assert property (@(posedge clk) disable iff (!rst_n)
          idle && pending_valid[index] && pool_count[pool] != 0
          |-> pending_id[index] != head[pool] && pending_id[index] != tail[pool])
      else $error("%m: pending victim still at a pool end");
    end
  end

  // Keep the pending entries distinct
  for (genvar first = 0; first < PENDING_VICTIMS; first++) begin : g_first
    for (genvar other = first + 1; other < PENDING_VICTIMS; other++) begin : g_other
      pending_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending_valid[first] && pending_valid[other] |-> pending_id[first] != pending_id[other])
      else $error("%m: tag ID pending twice");
    end
  end

  // Offer only a victim that is pending
  victim_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_valid |-> pending_valid[victim.pending] && pending_id[victim.pending] == victim.tag_id)
  else $error("%m: offered victim is not in the pending table");

  // Never wrap the tick backlog
  backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      backlog == 8'hff && op_valid && op.kind == REPL_TICK |-> !op_ready)
  else $error("%m: tick accepted with a full backlog");

  // Grant one link access per bank
  for (genvar first = 0; first < NEXT_SLOTS; first++) begin : g_grant
    for (genvar other = first + 1; other < NEXT_SLOTS; other++) begin : g_other
      grant_one_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          next_grant[first] && next_grant[other]
          |-> next_id[first][TAG_BANK_W-1:0] != next_id[other][TAG_BANK_W-1:0])
      else $error("%m: two next-link accesses to one bank");
    end
  end

  victim_seen :
  cover property (@(posedge clk) disable iff (!rst_n) victim_valid && victim_ready);

  offer_seen :
  cover property (@(posedge clk) disable iff (!rst_n) offer_valid && offer_ready);

endmodule
