// Replacement operation sequencer

module zf_repl_seq
  import zf_pkg::*;
  import zf_repl_pkg::*;
#(
    localparam int unsigned QUEUE   = 2,
    localparam int unsigned QUEUE_W = $clog2(QUEUE + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          enable,
    input  logic                          pause,
    // Operations from the tag pipeline
    input  logic                          op_valid,
    output logic                          op_ready,
    input  zf_repl_op_t                   op,
    // Pool heads
    input  zf_repl_head_t   [  POOLS-1:0] heads,
    input  logic                          write_space,
    // Changes of this cycle
    output zf_repl_change_t [CHANGES-1:0] change,
    // Slow operations, fetched at the front of the queue
    output logic            [FETCHES-1:0] fetch_valid,
    output zf_tag_id_t      [FETCHES-1:0] fetch_id,
    output logic                          fetch_turn,
    output logic                          front_pop,
    input  logic                          slow_ready,
    output logic                          slow_valid,
    output zf_repl_slow_e                 slow_kind,
    // References that only set the referenced bit
    output logic                          ref_valid,
    input  logic                          ref_space,
    input  logic                          ref_applying,
    // Pending table lookup of the waiting operation
    output zf_tag_id_t                    lookup_id,
    output zf_tag_id_t                    lookup_next_id,
    input  logic                          pending_hit,
    input  zf_pool_t                      pending_pool,
    output logic                          pending_release,
    // Victim search
    input  logic                          search_request,
    input  logic                          search_decline,
    input  logic                          search_active,
    input  zf_repl_change_t               search_change,
    output logic                          search_start,
    output logic                          search_run,
    // Two oldest recompression offers, before their tag bits are read
    output logic            [        1:0] offer_valid,
    input  logic            [        1:0] offer_pop,
    output zf_repl_move_t   [        1:0] offer,
    // Tag bits of inserted and replaced blocks
    output logic                          tag_write_valid,
    output zf_tag_id_t                    tag_write_id,
    output zf_tag_t                       tag_write_tag,
    // Counter steps and state
    output logic                          backlog_step,
    output logic                          ticking,
    output logic                          idle
);

  typedef struct packed {
    logic [BACKLOG_W-1:0] ticks;
    zf_repl_op_t          op;
  } entry_t;

  localparam int unsigned OFFERS = 8;
  localparam int unsigned OFFER_FILL_W = $clog2(OFFERS + 1);
  localparam int unsigned OWED_W = BACKLOG_W + $clog2(QUEUE + 1);

  // Operation queue, each entry behind the ticks that arrived before it
  entry_t        [       QUEUE-1:0] queue_q;
  logic          [     QUEUE_W-1:0] fill_q;
  logic          [   BACKLOG_W-1:0] trailing_q;
  logic          [   BACKLOG_W-1:0] front_ticks;
  logic                             front_waiting_q;
  logic                             ticks_waiting;
  logic          [      OWED_W-1:0] ticks_total;

  // Ticks still owed to the oldest victim request
  logic                             request_seen_q;
  logic          [      OWED_W-1:0] owed_q;
  logic          [      OWED_W-1:0] owed;
  logic                             owed_none;

  // Tick in progress
  logic                             tick_active_q;
  logic          [       POOLS-1:0] remaining_q;
  logic          [       POOLS-1:0] remaining;
  logic          [       POOLS-1:0] remaining_next;
  logic                             start_tick;
  logic                             tick_finish;

  // Decisions of this cycle
  logic                             run;
  int unsigned                      slots;
  logic                             accept_tick;
  logic                             accept_op;
  logic                             pop;
  logic                             op_turn;
  logic                             side_kind;
  zf_repl_op_e                      front_kind;
  zf_tag_id_t                       front_id;

  // Offer queue
  zf_repl_move_t [      OFFERS-1:0] offers_q;
  logic          [OFFER_FILL_W-1:0] offer_fill_q;
  logic                             offer_room_q;
  logic          [       CHANGES:0] offer_room;
  logic          [     CHANGES-1:0] offer_new;
  logic                             offer_clk;

  // Look at the oldest operation and the ticks ahead of it
  assign front_kind = queue_q[0].op.kind;
  assign front_id = queue_q[0].op.tag_id;
  assign front_ticks = fill_q != '0 ? queue_q[0].ticks : trailing_q;

  // Count every waiting tick
  always_comb begin
    ticks_total = OWED_W'(trailing_q);
    for (int unsigned entry = 0; entry < QUEUE; entry++) begin
      if (QUEUE_W'(entry) < fill_q) ticks_total += OWED_W'(queue_q[entry].ticks);
    end
  end

  // Test the counts for zero one by one rather than their sum, which is late
  always_comb begin
    ticks_waiting = trailing_q != '0;
    for (int unsigned entry = 0; entry < QUEUE; entry++) begin
      if (QUEUE_W'(entry) < fill_q && queue_q[entry].ticks != '0) ticks_waiting = 1'b1;
    end
  end

  // Take ticks into the counter and other operations into the queue
  assign accept_tick = enable && op_valid && op.kind == REPL_TICK && trailing_q != '1;
  assign accept_op = enable && op_valid && op.kind != REPL_TICK && (fill_q != QUEUE_W'(QUEUE) || pop);
  assign op_ready = accept_tick || accept_op;
  assign backlog_step = accept_tick && (ticks_waiting || tick_active_q);

  // Hold the changes while the offer queue cannot take a full cycle of them
  assign run = enable && write_space && offer_room_q;

  // Leave the last state write port to a reference that ends in this cycle
  assign slots = ref_applying ? CHANGES - 1 : CHANGES;

  // Start a search only after the ticks that waited when it was asked for
  assign owed = request_seen_q ? owed_q : ticks_total;
  assign owed_none = request_seen_q ? owed_q == '0 : !ticks_waiting;
  assign search_start = run && search_request && !search_active && !tick_active_q &&
      owed_none && !pause;
  // Take the first head step in the start cycle
  assign search_run = search_start || (run && search_active);

  // Move the heads of the tick in pool order, two per cycle. Whether ticks wait ahead of
  // the front operation is kept in a flag, because the counts' compare would lead the
  // tick's changes.
  assign start_tick = run && !search_active && !search_start && !tick_active_q &&
      front_waiting_q && !pause;

  always_comb begin
    logic blocked;
    int unsigned slot;
    zf_pool_t dest;

    change = '0;
    dest = '0;
    tick_finish = 1'b0;
    op_turn = 1'b0;
    remaining = tick_active_q ? remaining_q : '0;
    if (start_tick) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) remaining[pool] = heads[pool].count != '0;
    end
    remaining_next = remaining;
    blocked = !run || search_active;
    slot = 0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (remaining[pool] && !blocked) begin
        if (!heads[pool].ready) begin
          blocked = 1'b1;
        end else if (!heads[pool].referenced && pool == 0) begin
          remaining_next[pool] = 1'b0;
        end else if (slot < slots) begin
          if (heads[pool].referenced)
            dest = pool == POOLS - 1 ? zf_pool_t'(pool) : zf_pool_t'(pool + 1);
          else dest = zf_pool_t'(pool - 1);
          change[slot].valid = 1'b1;
          change[slot].unlink = 1'b1;
          change[slot].append = 1'b1;
          change[slot].source = zf_pool_t'(pool);
          change[slot].dest = dest;
          change[slot].tag_id = heads[pool].id;
          change[slot].referenced = 1'b0;
          remaining_next[pool] = 1'b0;
          slot++;
        end else begin
          blocked = 1'b1;
        end
      end
    end
    tick_finish = (tick_active_q || start_tick) && remaining_next == '0;

    // Carry out the waiting operation behind the tick
    op_turn = run && !search_active && !search_start && fill_q != '0 &&
        (queue_q[0].ticks == '0 || (queue_q[0].ticks == BACKLOG_W'(1) && start_tick)) &&
        (tick_finish || !(tick_active_q || start_tick));
    pop = 1'b0;
    pending_release = 1'b0;
    slow_valid = 1'b0;
    slow_kind = SLOW_REMOVE;
    if (op_turn) begin
      unique case (front_kind)
        REPL_INSERT: begin
          if (slot < slots) begin
            change[slot].valid = 1'b1;
            change[slot].append = 1'b1;
            change[slot].tag_id = front_id;
            pop = 1'b1;
          end
        end
        REPL_REFERENCE: begin
          if (pending_hit) pop = 1'b1;
          else if (ref_space) pop = 1'b1;
        end
        REPL_REMOVE: begin
          slow_kind = SLOW_REMOVE;
          if (pending_hit) begin
            pending_release = 1'b1;
            pop = 1'b1;
          end else if (slot == 0 && slow_ready && !ref_applying) begin
            slow_valid = 1'b1;
            pop = 1'b1;
          end
        end
        REPL_REPLACE: begin
          slow_kind = SLOW_REPLACE;
          if (pending_hit && slot < slots) begin
            change[slot].valid = 1'b1;
            change[slot].append = 1'b1;
            change[slot].tag_id = front_id;
            pending_release = 1'b1;
            pop = 1'b1;
          end else if (!pending_hit && slot == 0 && slow_ready && !ref_applying) begin
            slow_valid = 1'b1;
            pop = 1'b1;
          end
        end
        REPL_VICTIM_REFUSED: begin
          if (!pending_hit) begin
            pop = 1'b1;
          end else if (slot < slots) begin
            change[slot].valid = 1'b1;
            change[slot].append = 1'b1;
            change[slot].dest = pending_pool;
            change[slot].tag_id = front_id;
            pending_release = 1'b1;
            pop = 1'b1;
          end
        end
        default: begin
          pending_release = pending_hit;
          pop = 1'b1;
        end
      endcase
    end
    // Release a pending victim beside a tick or a search step, because that
    // changes no list
    if (!op_turn && run && side_kind) begin
      pending_release = pending_hit && front_kind != REPL_REFERENCE;
      pop = 1'b1;
    end
    ref_valid = op_turn && front_kind == REPL_REFERENCE && !pending_hit && pop;
    if (search_run) change[0] = search_change;
  end

  assign side_kind = fill_q != '0 && queue_q[0].ticks == '0 &&
      (front_kind == REPL_VICTIM_DROPPED ||
       (pending_hit && (front_kind == REPL_REMOVE || front_kind == REPL_REFERENCE)));

  // Fetch the words of the removals and replacements among the two oldest
  // operations, and let the oldest hold the refills once no tick or search
  // can come before it. The second one's pending-table entry is not looked
  // up, so the words of a pending victim's eviction can be read in vain.
  assign fetch_valid[0] = fill_q != '0 && !pending_hit &&
      (front_kind == REPL_REMOVE || front_kind == REPL_REPLACE);
  assign fetch_valid[1] = fill_q == QUEUE_W'(2) &&
      (queue_q[1].op.kind == REPL_REMOVE || queue_q[1].op.kind == REPL_REPLACE);
  assign fetch_id[0] = front_id;
  assign fetch_id[1] = queue_q[1].op.tag_id;
  assign fetch_turn = fetch_valid[0] && queue_q[0].ticks == '0 && !tick_active_q && !search_active;
  assign front_pop = pop;
  assign lookup_id = front_id;

  // Name the next cycle's front operation, so the pending table can compare
  // its tag a cycle early
  always_comb begin
    lookup_next_id = front_id;
    if (pop) lookup_next_id = queue_q[1].op.tag_id;
    if (accept_op && (pop ? fill_q == QUEUE_W'(1) : fill_q == '0)) lookup_next_id = op.tag_id;
  end

  // Store the tag bits once the insert or replace is carried out
  assign tag_write_valid = pop && (front_kind == REPL_INSERT || front_kind == REPL_REPLACE);
  assign tag_write_id = front_id;
  assign tag_write_tag = queue_q[0].op.tag;

  // Queue and tick counters
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_q <= '0;
      trailing_q <= '0;
      front_waiting_q <= 1'b0;
      tick_active_q <= 1'b0;
      remaining_q <= '0;
      request_seen_q <= 1'b0;
      owed_q <= '0;
    end else begin
      logic [  QUEUE_W-1:0] fill;
      logic [BACKLOG_W-1:0] trailing;
      logic [BACKLOG_W-1:0] front;
      fill = fill_q;
      trailing = trailing_q + BACKLOG_W'(accept_tick);
      if (start_tick && fill_q == '0) trailing = trailing - 1'b1;
      front = queue_q[0].ticks - BACKLOG_W'(start_tick && fill_q != '0);
      if (start_tick && fill_q != '0) queue_q[0].ticks <= queue_q[0].ticks - 1'b1;
      if (pop) begin
        for (int unsigned entry = 0; entry + 1 < QUEUE; entry++) queue_q[entry] <= queue_q[entry+1];
        fill  = fill - 1'b1;
        front = queue_q[1].ticks;
      end
      if (accept_op) begin
        if (fill == '0) front = trailing;
        queue_q[fill].ticks <= trailing;
        queue_q[fill].op <= op;
        fill = fill + 1'b1;
        trailing = '0;
      end
      fill_q <= fill;
      trailing_q <= trailing;
      // Note the ticks ahead of the next cycle's front operation, or the
      // trailing ones with an empty queue
      front_waiting_q <= (fill != '0 ? front : trailing) != '0;
      if (start_tick || tick_active_q) begin
        tick_active_q <= !tick_finish;
        remaining_q   <= remaining_next;
      end
      if (search_start || search_decline) begin
        request_seen_q <= 1'b0;
      end else if (request_seen_q || search_request) begin
        request_seen_q <= 1'b1;
        owed_q <= owed - OWED_W'(start_tick && !owed_none);
      end
    end
  end

  // Offer every block that lands in another pool
  always_comb begin
    for (int unsigned slot = 0; slot < CHANGES; slot++) begin
      offer_new[slot] = change[slot].valid && change[slot].unlink && change[slot].append &&
          change[slot].dest != change[slot].source;
    end
  end

  // Judge the next cycle's room for every number of new offers, so the late
  // changes only pick one
  always_comb begin
    logic [OFFER_FILL_W-1:0] kept;
    kept = offer_fill_q;
    if (offer_pop[1]) kept = kept - OFFER_FILL_W'(2);
    else if (offer_pop[0]) kept = kept - 1'b1;
    for (int unsigned count = 0; count <= CHANGES; count++) begin
      offer_room[count] = kept + OFFER_FILL_W'(count) <= OFFER_FILL_W'(OFFERS - CHANGES);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offer_fill_q <= '0;
      offer_room_q <= 1'b1;
    end else begin
      logic        [OFFER_FILL_W-1:0] fill;
      int unsigned                    count;
      fill  = offer_fill_q;
      count = 0;
      if (offer_pop[1]) fill = fill - OFFER_FILL_W'(2);
      else if (offer_pop[0]) fill = fill - 1'b1;
      for (int unsigned slot = 0; slot < CHANGES; slot++) begin
        fill  = fill + OFFER_FILL_W'(offer_new[slot]);
        count = count + 32'(offer_new[slot]);
      end
      offer_fill_q <= fill;
      offer_room_q <= offer_room[count];
    end
  end

  // Clock the offer queue only while offers enter or leave
  zf_clock_gate u_offer_gate (
      .clk_i        (clk),
      .enable_i     (offer_pop[0] || offer_new != '0),
      .test_enable_i(1'b0),
      .clk_o        (offer_clk)
  );

  always_ff @(posedge offer_clk) begin
    logic [OFFER_FILL_W-1:0] fill;
    fill = offer_fill_q;
    if (offer_pop[1]) begin
      for (int unsigned entry = 0; entry + 2 < OFFERS; entry++)
      offers_q[entry] <= offers_q[entry+2];
      fill = fill - OFFER_FILL_W'(2);
    end else if (offer_pop[0]) begin
      for (int unsigned entry = 0; entry + 1 < OFFERS; entry++)
      offers_q[entry] <= offers_q[entry+1];
      fill = fill - 1'b1;
    end
    for (int unsigned slot = 0; slot < CHANGES; slot++) begin
      if (offer_new[slot]) begin
        offers_q[fill].tag_id <= change[slot].tag_id;
        offers_q[fill].pool   <= change[slot].dest;
        fill = fill + 1'b1;
      end
    end
  end

  assign offer_valid[0] = offer_fill_q != '0;
  assign offer_valid[1] = offer_fill_q >= OFFER_FILL_W'(2);
  assign offer = offers_q[1:0];

  assign ticking = tick_active_q;

  assign idle = fill_q == '0 && !ticks_waiting && !tick_active_q && offer_fill_q == '0;

endmodule
