// Replacement pool lists

module zf_repl_lists
  import zf_pkg::*;
  import zf_repl_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          clear,
    // List changes of this cycle, in order
    input  zf_repl_change_t [   CHANGES-1:0]              change,
    // Operations that read the links of their tag first. The words are
    // fetched while the operation waits at the front of the queue.
    input  logic            [   FETCHES-1:0]              fetch_valid,
    input  zf_tag_id_t      [   FETCHES-1:0]              fetch_id,
    input  logic                                          fetch_turn,
    input  logic                                          front_pop,
    output logic                                          slow_ready,
    input  logic                                          slow_valid,
    input  zf_repl_slow_e                                 slow_kind,
    // References that only set the referenced bit, one per cycle
    input  logic                                          ref_valid,
    input  zf_tag_id_t                                    ref_id,
    output logic                                          ref_space,
    output logic                                          ref_applying,
    // Heads and occupancy
    output zf_repl_head_t   [     POOLS-1:0]              heads,
    output logic                                          quiet,
    output logic                                          sweeping,
    // Damaged words
    output logic            [  ERRORS_W-1:0]              corrected,
    output logic            [  ERRORS_W-1:0]              uncorrectable,
    output logic            [LIST_WORDS-1:0]              damaged_words,
    output zf_tag_id_t      [  LIST_IDS-1:0]              damaged_ids,
    // Next links
    output logic            [   CHANGES-1:0]              next_wr_valid,
    output zf_tag_id_t      [   CHANGES-1:0]              next_wr_id,
    output zf_tag_id_t      [   CHANGES-1:0]              next_wr_data,
    output logic            [LIST_READS-1:0]              next_rd_valid,
    output zf_tag_id_t      [LIST_READS-1:0]              next_rd_id,
    input  logic            [LIST_READS-1:0]              next_rd_grant,
    input  logic            [LIST_READS-1:0]              next_rsp_valid,
    input  zf_tag_id_t      [LIST_READS-1:0]              next_rsp_data,
    input  logic            [LIST_READS-1:0]              next_rsp_single,
    input  logic            [LIST_READS-1:0]              next_rsp_double,
    // Previous links
    output logic            [   CHANGES-1:0]              prev_wr_valid,
    output zf_tag_id_t      [   CHANGES-1:0]              prev_wr_id,
    output zf_repl_prev_t   [   CHANGES-1:0]              prev_wr_data,
    output logic                                          prev_rd_valid,
    output zf_tag_id_t                                    prev_rd_id,
    input  logic                                          prev_rd_grant,
    input  logic                                          prev_rsp_valid,
    input  zf_repl_prev_t                                 prev_rsp_data,
    input  logic                                          prev_rsp_single,
    input  logic                                          prev_rsp_double,
    // Pool and reference state
    output logic            [   CHANGES-1:0]              state_wr_valid,
    output zf_tag_id_t      [   CHANGES-1:0]              state_wr_id,
    output logic            [   CHANGES-1:0][STATE_W-1:0] state_wr_data,
    output logic            [LIST_READS-1:0]              state_rd_valid,
    output zf_tag_id_t      [LIST_READS-1:0]              state_rd_id,
    input  logic            [LIST_READS-1:0]              state_rd_grant,
    input  logic            [LIST_READS-1:0]              state_rsp_valid,
    input  logic            [LIST_READS-1:0][STATE_W-1:0] state_rsp_data,
    input  logic            [LIST_READS-1:0]              state_rsp_single,
    input  logic            [LIST_READS-1:0]              state_rsp_double
);

  // Words of the slow operation
  localparam int unsigned WORD_NEXT = 0;
  localparam int unsigned WORD_PREV = 1;
  localparam int unsigned WORD_STATE = 2;
  localparam int unsigned WORDS = 3;

  // Outcomes of a cycle, without and with a slow operation
  localparam int unsigned OUTCOME_PLAIN = 0;
  localparam int unsigned OUTCOME_SLOW = 1;
  localparam int unsigned OUTCOMES = 2;

  typedef zf_tag_id_t [AHEAD-1:0] ahead_ids_t;

  // Pool lists
  zf_repl_list_t [POOLS-1:0] list_q;
  logic                      refills_busy;
  logic                      refs_busy;
  logic                      words_clk;
  logic                      ref_clk;

  // Words of the two oldest operations: asked, in flight for two cycles,
  // then held
  typedef struct packed {
    zf_tag_id_t    next;
    logic          next_single;
    logic          next_double;
    zf_repl_prev_t prev;
    logic          prev_single;
    logic          prev_double;
    zf_pool_t      pool;
    logic          member;
    logic          state_single;
    logic          state_double;
  } words_t;

  logic            [ FETCHES-1:0][WORDS-1:0] slow_asked_q;
  logic            [ FETCHES-1:0][WORDS-1:0] slow_flight_q;
  logic            [ FETCHES-1:0][WORDS-1:0] slow_arrive_q;
  logic            [ FETCHES-1:0][WORDS-1:0] slow_got_q;
  words_t          [ FETCHES-1:0]            words_q;
  logic            [ FETCHES-1:0][WORDS-1:0] slow_grant;
  logic            [ FETCHES-1:0][WORDS-1:0] slow_arrived;
  logic            [ FETCHES-1:0][WORDS-1:0] slow_written;
  logic            [   WORDS-1:0]            read_second;
  logic                                      fetch_state_read;
  logic                                      slow_fetched;
  logic                                      slow_damaged;
  logic                                      slow_conflict;
  zf_tag_id_t                                slow_last;
  logic                                      next_conflict;
  zf_tag_id_t                                slow_id;

  // Tag IDs of the refill reads in flight
  zf_tag_id_t      [   POOLS-1:0]            refill_next_id_q;
  zf_tag_id_t      [   POOLS-1:0]            refill_state_id_q;

  // Reference pipe: two waiting for their state read, then the read in flight
  logic            [REF_WAIT-1:0]            ref_wait_q;
  zf_tag_id_t      [REF_WAIT-1:0]            ref_wait_id_q;
  logic                                      ref_read;
  logic            [         1:0]            ref_flight_q;
  zf_tag_id_t      [         1:0]            ref_flight_id_q;
  logic            [REF_WAIT-1:0]            ref_wait_stale_q;
  logic            [         1:0]            ref_flight_stale_q;
  logic            [REF_WAIT-1:0]            ref_wait_written;
  logic                                      ref_flight_written;
  logic                                      ref_apply;
  zf_tag_id_t                                ref_apply_id;
  zf_pool_t                                  ref_pool;
  logic            [   POOLS-1:0]            ref_listed;
  zf_tag_id_t                                link_next;
  zf_repl_prev_t                             link_prev;
  zf_pool_t                                  link_pool;
  logic                                      link_member;
  logic                                      next_single;
  logic                                      next_double;
  logic                                      prev_single;
  logic                                      prev_double;
  logic                                      state_single;
  logic                                      state_double;
  logic            [   POOLS-1:0]            slow_found;
  zf_repl_ahead_t  [   POOLS-1:0]            slow_position;
  logic                                      slow_at_head;
  logic                                      slow_at_tail;
  logic                                      slow_listed;
  logic                                      slow_kept;
  logic                                      next_used;
  logic                                      prev_used;
  logic            [   POOLS-1:0]            slow_cut;
  logic                                      slow_hold;
  logic                                      slow_apply;

  // Lists after the read results, then after the changes
  zf_repl_list_t   [   POOLS-1:0]            a_list;
  zf_repl_list_t   [   POOLS-1:0]            n_list;
  zf_repl_list_t   [   POOLS-1:0]            b_list;
  zf_repl_ahead_t  [   POOLS-1:0]            state_issue_pos;

  // Removal and changes of the cycle, read by the pool movement probes
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      slow_unlink;
  zf_repl_change_t [ CHANGES-1:0]            work;
  /* verilator lint_on UNUSEDSIGNAL */

  logic            [   POOLS-1:0]            pool_full;
  logic            [   POOLS-1:0]            cut;

  // Sweep of the members lost behind cuts
  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_DRAIN,
    SWEEP_READ,
    SWEEP_FINISH
  } sweep_e;

  sweep_e                                    sweep_q;
  zf_repl_generation_t [POOLS-1:0]           floor_q;
  zf_tag_id_t                                sweep_id_q;
  logic                [      1:0]           sweep_flight_q;
  zf_tag_id_t          [      1:0]           sweep_flight_id_q;
  logic                                      sweep_due;
  logic                                      sweep_hold;
  logic                                      sweep_reading;
  logic                                      sweep_granted;
  zf_tag_id_t                                sweep_word_id;
  zf_pool_t                                  sweep_word_pool;
  logic                                      sweep_held;
  logic                                      sweep_current;
  logic                                      sweep_judged;
  logic                                      sweep_clear;
  logic                                      sweep_refresh;

  // Last of the first known entries, or entry 0 when none is known
  function automatic zf_tag_id_t last_known(ahead_ids_t ids, zf_repl_ahead_t known);
    unique case (known)
      2'd2: return ids[1];
      2'd3: return ids[2];
      default: return ids[0];
    endcase
  endfunction

  // Entry of the lookahead at a position, which is below three wherever it is used
  function automatic zf_tag_id_t entry_at(ahead_ids_t ids, zf_repl_ahead_t position);
    unique case (position)
      2'd0: return ids[0];
      2'd1: return ids[1];
      default: return ids[2];
    endcase
  endfunction

  // Short copy of a pool's count. A count from two below zero (wrapped) to
  // five is held exactly in four bits, and any other count is only marked as
  // far. A pool takes at most two unlinks and two appends in a cycle, so a
  // far count never reaches the counts of zero to three that the edits test,
  // and a near one stays within the four bits.
  localparam int unsigned LOW_W = 4;
  localparam int unsigned DELTA_W = 3;
  localparam int unsigned NEAR_BELOW = 2;
  localparam int unsigned NEAR_ABOVE = 5;

  function automatic logic count_far(zf_repl_count_t full);
    return full > POOL_COUNT_W'(NEAR_ABOVE) && ~full >= POOL_COUNT_W'(NEAR_BELOW);
  endfunction

  // Apply the read results of the lookahead
  always_comb begin
    a_list = list_q;
    cut = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (next_rsp_valid[pool] && list_q[pool].next_busy) begin
        a_list[pool].next_busy = 1'b0;
        // End the pool at its last good member on a damaged link
        if (next_rsp_double[pool]) begin
          cut[pool] = 1'b1;
          a_list[pool].count = POOL_COUNT_W'(a_list[pool].filled);
          a_list[pool].tail = a_list[pool].filled != '0 ?
              last_known(a_list[pool].ahead, a_list[pool].filled) : '0;
        end else if (POOL_COUNT_W'(a_list[pool].filled) < a_list[pool].count) begin
          a_list[pool].ahead[a_list[pool].filled] = next_rsp_data[pool];
          a_list[pool].referenced[a_list[pool].filled] = 1'b0;
          a_list[pool].known[a_list[pool].filled] = 1'b0;
          a_list[pool].filled = a_list[pool].filled + 1'b1;
        end
      end
      if (state_rsp_valid[pool] && list_q[pool].state_busy) begin
        a_list[pool].state_busy = 1'b0;
        if (list_q[pool].state_pos < a_list[pool].filled) begin
          if (state_rsp_double[pool]) begin
            cut[pool] = 1'b1;
            a_list[pool].count = POOL_COUNT_W'(list_q[pool].state_pos);
            a_list[pool].filled = list_q[pool].state_pos;
            a_list[pool].tail = list_q[pool].state_pos != '0 ?
                last_known(a_list[pool].ahead, list_q[pool].state_pos) : '0;
          end else begin
            a_list[pool].referenced[list_q[pool].state_pos] = state_rsp_data[pool][0] ||
                (list_q[pool].referenced & (AHEAD'(1) << list_q[pool].state_pos)) != '0 ||
                ref_listed[pool];
            a_list[pool].known[list_q[pool].state_pos] = 1'b1;
          end
        end
      end
      if (cut[pool]) a_list[pool].generation = a_list[pool].generation + 1'b1;
    end
  end

  // Ask for the next ID behind the last known one, and for unknown states
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      next_rd_valid[pool] = !slow_hold && !sweep_hold && !a_list[pool].next_busy && a_list[pool].filled != '0 &&
          a_list[pool].filled < AHEAD_W'(AHEAD) && POOL_COUNT_W'(a_list[pool].filled) < a_list[pool].count;
      next_rd_id[pool] = last_known(a_list[pool].ahead, a_list[pool].filled);
      state_rd_valid[pool] = 1'b0;
      state_rd_id[pool] = a_list[pool].ahead[0];
      state_issue_pos[pool] = '0;
      for (int position = AHEAD - 1; position >= 0; position--) begin
        if (AHEAD_W'(position) < a_list[pool].filled && !a_list[pool].known[position]) begin
          state_rd_valid[pool] = !slow_hold && !sweep_hold && !a_list[pool].state_busy;
          state_rd_id[pool] = a_list[pool].ahead[position];
          state_issue_pos[pool] = AHEAD_W'(position);
        end
      end
    end
    // Read the oldest operation's words first
    for (int unsigned word = 0; word < WORDS; word++) begin
      read_second[word] = !(fetch_valid[0] && !slow_asked_q[0][word]);
    end
    next_rd_valid[SLOW_PORT] = fetch_valid[read_second[WORD_NEXT]] &&
        !slow_asked_q[read_second[WORD_NEXT]][WORD_NEXT];
    next_rd_id[SLOW_PORT] = fetch_id[read_second[WORD_NEXT]];
    prev_rd_valid = fetch_valid[read_second[WORD_PREV]] &&
        !slow_asked_q[read_second[WORD_PREV]][WORD_PREV];
    prev_rd_id = fetch_id[read_second[WORD_PREV]];
    // A waiting reference reads its state word on the slow port ahead of the
    // slow operations
    fetch_state_read = !ref_wait_q[0];
    state_rd_valid[SLOW_PORT] = fetch_state_read ? fetch_valid[read_second[WORD_STATE]] &&
        !slow_asked_q[read_second[WORD_STATE]][WORD_STATE] : 1'b1;
    state_rd_id[SLOW_PORT] = fetch_state_read ? fetch_id[read_second[WORD_STATE]] :
        ref_wait_id_q[0];
    // Give the previous and state words of the slow port to the sweep
    if (sweep_reading) begin
      prev_rd_valid = 1'b1;
      prev_rd_id = sweep_id_q;
      state_rd_valid[SLOW_PORT] = 1'b1;
      state_rd_id[SLOW_PORT] = sweep_id_q;
    end
  end

  // Hold the refills once the fetched operation is next, so no refill can
  // return a link that the operation rewrites. The operation waits for a
  // refill in flight that reads the link to its tag from outside the
  // lookahead, and for every refill when a word is damaged. It takes its
  // last word as it arrives. A removal from the lookahead goes ahead of the
  // refills in flight, which land behind the shifted entries.
  assign slow_fetched = (slow_got_q[0] | slow_arrived[0]) == '1;
  assign slow_hold = fetch_turn && slow_fetched;
  assign slow_damaged = state_double || prev_used && prev_double || next_used && next_double;
  assign slow_last = last_known(list_q[link_pool].ahead, list_q[link_pool].filled);
  assign next_conflict = list_q[link_pool].next_busy && !slow_found[link_pool] &&
      link_prev.id == slow_last;
  assign slow_conflict = slow_listed && next_conflict;
  assign slow_ready = fetch_turn && slow_fetched && (slow_damaged ? !refills_busy : !slow_conflict);

  // Judge only the words the operation uses. A tail's next link can be a word
  // that was never written.
  assign slow_id = fetch_id[0];
  assign link_next = slow_arrived[0][WORD_NEXT] ? next_rsp_data[SLOW_PORT] : words_q[0].next;
  assign next_single = slow_arrived[0][WORD_NEXT] ? next_rsp_single[SLOW_PORT] :
      words_q[0].next_single;
  assign next_double = slow_arrived[0][WORD_NEXT] ? next_rsp_double[SLOW_PORT] :
      words_q[0].next_double;
  assign link_prev = slow_arrived[0][WORD_PREV] ? prev_rsp_data : words_q[0].prev;
  assign prev_single = slow_arrived[0][WORD_PREV] ? prev_rsp_single : words_q[0].prev_single;
  assign prev_double = slow_arrived[0][WORD_PREV] ? prev_rsp_double : words_q[0].prev_double;
  assign link_pool = slow_arrived[0][WORD_STATE] ? state_rsp_data[SLOW_PORT][STATE_MEMBER-1:1] :
      words_q[0].pool;
  assign link_member = slow_arrived[0][WORD_STATE] ? state_rsp_data[SLOW_PORT][STATE_MEMBER] :
      words_q[0].member;
  assign state_single = slow_arrived[0][WORD_STATE] ? state_rsp_single[SLOW_PORT] :
      words_q[0].state_single;
  assign state_double = slow_arrived[0][WORD_STATE] ? state_rsp_double[SLOW_PORT] :
      words_q[0].state_double;

  // Find the slow operation's tag in the lookaheads
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      slow_found[pool] = 1'b0;
      slow_position[pool] = '0;
      for (int position = AHEAD - 1; position >= 0; position--) begin
        if (AHEAD_W'(position) < list_q[pool].filled && list_q[pool].ahead[position] == slow_id) begin
          slow_found[pool] = 1'b1;
          slow_position[pool] = AHEAD_W'(position);
        end
      end
    end
  end

  // A member is listed when it sits in the lookahead or at the tail, or when
  // its previous link carries the pool's generation. A member lost behind a
  // cut carries an older one.
  assign slow_at_head = slow_found[link_pool] && slow_position[link_pool] == '0;
  assign slow_at_tail = list_q[link_pool].count != '0 && list_q[link_pool].tail == slow_id;
  assign slow_listed = !state_double && link_member && list_q[link_pool].count != '0 &&
      (slow_found[link_pool] || slow_at_tail ||
       (!prev_double && link_prev.generation == list_q[link_pool].generation));
  assign prev_used = !state_double && link_member && !slow_at_head;
  assign next_used = slow_listed && !slow_at_tail;

  // Cut the pool before the tag when a word that the removal needs is
  // damaged, and every pool when its state word is, because its pool is then
  // unknown. The cut drops the tag and the members behind it from the pool.
  always_comb begin
    slow_cut = '0;
    if (state_double) begin
      slow_cut = '1;
    end else if (link_member && (prev_used && prev_double || next_used && next_double)) begin
      slow_cut[link_pool] = 1'b1;
    end
  end

  // A refill can cut the pool in the cycle of the slow operation. The tag is
  // then listed only when the lookahead keeps it.
  assign slow_kept = !cut[link_pool] ||
      slow_found[link_pool] && slow_position[link_pool] < a_list[link_pool].filled;

  assign slow_apply  = slow_valid;
  assign slow_unlink = slow_apply && slow_listed && slow_kept && slow_cut == '0;

  // Changes common to both outcomes: the refill grants
  always_comb begin
    b_list = a_list;
    for (int unsigned pool_index = 0; pool_index < POOLS; pool_index++) begin
      b_list[pool_index].state_pos = state_rd_grant[pool_index] ? state_issue_pos[pool_index] :
          list_q[pool_index].state_pos;
      b_list[pool_index].next_busy = a_list[pool_index].next_busy | next_rd_grant[pool_index];
      b_list[pool_index].state_busy = a_list[pool_index].state_busy | state_rd_grant[pool_index];
    end
  end

  // Build the cycle's outcome with and without the slow operation, and pick
  // one at the end. The sequencer never gives a change slot, a search step or
  // a reference beside a slow operation, so the slow operation's late go
  // only selects the result and never passes through the list edits.
  for (genvar outcome = 0; outcome < OUTCOMES; outcome++) begin : g_outcome
    zf_repl_list_t   [  POOLS-1:0]              list;
    zf_repl_change_t [CHANGES-1:0]              edits;
    logic            [CHANGES-1:0]              next_valid;
    zf_tag_id_t      [CHANGES-1:0]              next_id;
    zf_tag_id_t      [CHANGES-1:0]              next_data;
    logic            [CHANGES-1:0]              prev_valid;
    zf_tag_id_t      [CHANGES-1:0]              prev_id;
    zf_repl_prev_t   [CHANGES-1:0]              prev_data;
    logic            [CHANGES-1:0]              state_valid;
    zf_tag_id_t      [CHANGES-1:0]              state_id;
    logic            [CHANGES-1:0][STATE_W-1:0] state_data;
    logic                                       ref_write;

    // Take the changes, or the replace's append behind the removal
    always_comb begin
      edits = '0;
      if (outcome == OUTCOME_PLAIN) begin
        edits = change;
      end else if (slow_kind == SLOW_REPLACE) begin
        edits[CHANGES-1].valid = 1'b1;
        edits[CHANGES-1].unlink = 1'b0;
        edits[CHANGES-1].append = 1'b1;
        edits[CHANGES-1].source = '0;
        edits[CHANGES-1].dest = '0;
        edits[CHANGES-1].tag_id = slow_id;
        edits[CHANGES-1].referenced = 1'b0;
      end
    end

    // Apply the slow operation or the changes in order. Every step names its
    // pool by a constant and tests a short copy of the count, so the late
    // change fields only steer selects and the full counts take one add.
    always_comb begin
      logic                                    hit;
      logic                                    hit_last;
      logic                                    tail_hit;
      zf_repl_ahead_t                          hit_position;
      zf_repl_ahead_t                          keep;
      logic           [POOLS-1:0][  LOW_W-1:0] low;
      logic           [POOLS-1:0]              far;
      logic           [POOLS-1:0][DELTA_W-1:0] delta;
      zf_repl_count_t [POOLS-1:0]              base;

      hit = 1'b0;
      hit_last = 1'b0;
      tail_hit = 1'b0;
      hit_position = '0;
      keep = '0;
      list = b_list;
      next_valid = '0;
      next_id = '0;
      next_data = '0;
      prev_valid = '0;
      prev_id = '0;
      prev_data = '0;
      state_valid = '0;
      state_id = '0;
      state_data = '0;
      ref_write = 1'b0;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        base[pool]  = b_list[pool].count;
        low[pool]   = LOW_W'(b_list[pool].count);
        far[pool]   = count_far(b_list[pool].count);
        delta[pool] = '0;
      end

      if (outcome == OUTCOME_SLOW) begin
        // Cut the pools before the slow operation's tag
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          if (slow_cut[pool]) begin
            keep = slow_found[pool] && slow_position[pool] < list[pool].filled ?
                slow_position[pool] : list[pool].filled;
            base[pool] = POOL_COUNT_W'(keep);
            low[pool] = LOW_W'(keep);
            far[pool] = 1'b0;
            list[pool].filled = keep;
            list[pool].tail = keep != '0 ? last_known(list[pool].ahead, keep) : '0;
            list[pool].generation = list[pool].generation + 1'b1;
          end
        end

        // Remove the slow operation's tag. A tag in no pool, such as a victim
        // that the write stage dropped or a member lost behind a cut, keeps its
        // stale links, so they are never followed.
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          if (slow_listed && slow_kept && slow_cut == '0 && link_pool == zf_pool_t'(pool)) begin
            // Judge the tail after the refill's cut, which can end the pool at the tag
            tail_hit = list[pool].tail == slow_id;
            hit = 1'b0;
            hit_last = 1'b0;
            hit_position = '0;
            for (int unsigned position = 0; position < AHEAD; position++) begin
              if (!hit && AHEAD_W'(position) < list[pool].filled &&
                  list[pool].ahead[position] == slow_id) begin
                hit = 1'b1;
                hit_last = AHEAD_W'(position + 1) == list[pool].filled;
                hit_position = AHEAD_W'(position);
              end
              if (hit && position + 1 < AHEAD) begin
                list[pool].ahead[position] = list[pool].ahead[position+1];
                list[pool].referenced[position] = list[pool].referenced[position+1];
                list[pool].known[position] = list[pool].known[position+1];
              end
            end
            if (hit) list[pool].filled = list[pool].filled - 1'b1;
            // Move the state read in flight with its entry, and drop it when it
            // is the removed entry's. A position of three is never filled.
            if (hit && list[pool].state_busy) begin
              if (hit_position == list[pool].state_pos) list[pool].state_pos = '1;
              else if (hit_position < list[pool].state_pos)
                list[pool].state_pos = list[pool].state_pos - 1'b1;
            end
            if (tail_hit) list[pool].tail = link_prev.id;
            // Relink the neighbours. A head's previous link and a tail's next
            // link are never read, so they are left stale.
            if (!slow_at_head && !tail_hit) begin
              next_valid[0] = 1'b1;
              next_id[0] = link_prev.id;
              next_data[0] = link_next;
              prev_valid[0] = 1'b1;
              prev_id[0] = link_next;
              prev_data[0].generation = list[pool].generation;
              prev_data[0].id = link_prev.id;
            end
            delta[pool] = delta[pool] - 1'b1;
            low[pool]   = low[pool] - 1'b1;
            // Put the removed tag's successor behind the remaining lookahead,
            // unless the refill in flight reads it. Refills read behind the last
            // entry, so a pool whose only entry was removed could never refill.
            if (hit_last && !tail_hit && !list[pool].next_busy) begin
              list[pool].ahead[list[pool].filled] = link_next;
              list[pool].referenced[list[pool].filled] = 1'b0;
              list[pool].known[list[pool].filled] = 1'b0;
              list[pool].filled = list[pool].filled + 1'b1;
            end
          end
        end

        // Mark a removed tag as in no pool
        if (slow_kind == SLOW_REMOVE) begin
          state_valid[0] = 1'b1;
          state_id[0] = slow_id;
          state_data[0] = '0;
        end
      end

      for (int unsigned slot = 0; slot < CHANGES; slot++) begin
        // Unlink the head, which is known
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          if (edits[slot].valid && edits[slot].unlink && edits[slot].source == zf_pool_t'(pool)) begin
            for (int unsigned position = 0; position + 1 < AHEAD; position++) begin
              list[pool].ahead[position] = list[pool].ahead[position+1];
              list[pool].referenced[position] = list[pool].referenced[position+1];
              list[pool].known[position] = list[pool].known[position+1];
            end
            list[pool].filled = list[pool].filled - 1'b1;
            list[pool].state_pos = list[pool].state_pos - 1'b1;
            delta[pool] = delta[pool] - 1'b1;
            low[pool] = low[pool] - 1'b1;
            if (!far[pool] && low[pool] == '0) list[pool].tail = '0;
          end
        end

        // Mark a picked victim as in no pool
        if (edits[slot].valid && edits[slot].unlink && !edits[slot].append) begin
          state_valid[slot] = 1'b1;
          state_id[slot] = edits[slot].tag_id;
          state_data[slot] = '0;
        end

        // Append at the tail
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          if (edits[slot].valid && edits[slot].append && edits[slot].dest == zf_pool_t'(pool)) begin
            if (far[pool] || low[pool] != '0) begin
              next_valid[slot] = 1'b1;
              next_id[slot] = list[pool].tail;
              next_data[slot] = edits[slot].tag_id;
            end
            // Write the previous link even into an empty pool, for its generation
            prev_valid[slot] = 1'b1;
            prev_id[slot] = edits[slot].tag_id;
            prev_data[slot].generation = list[pool].generation;
            prev_data[slot].id = list[pool].tail;
            state_valid[slot] = 1'b1;
            state_id[slot] = edits[slot].tag_id;
            state_data[slot] = {1'b1, zf_pool_t'(pool), edits[slot].referenced};
            if (!far[pool] && low[pool] == LOW_W'(list[pool].filled) &&
                list[pool].filled < AHEAD_W'(AHEAD)) begin
              list[pool].ahead[list[pool].filled] = edits[slot].tag_id;
              list[pool].referenced[list[pool].filled] = edits[slot].referenced;
              list[pool].known[list[pool].filled] = 1'b1;
              list[pool].filled = list[pool].filled + 1'b1;
            end
            list[pool].tail = edits[slot].tag_id;
            delta[pool] = delta[pool] + 1'b1;
            low[pool] = low[pool] + 1'b1;
          end
        end
      end

      if (outcome == OUTCOME_PLAIN) begin
        // Set the referenced bit of a member whose state word has arrived,
        // unless a later operation has written the word since the reference
        // was taken. Later operations saw the bit in the lookahead already.
        ref_write = ref_apply && !ref_flight_stale_q[1];
        for (int unsigned slot = 0; slot < CHANGES; slot++) begin
          if (state_valid[slot] && state_id[slot] == ref_apply_id) ref_write = 1'b0;
        end
        if (ref_write) begin
          state_valid[CHANGES-1] = 1'b1;
          state_id[CHANGES-1] = ref_apply_id;
          state_data[CHANGES-1] = {1'b1, ref_pool, 1'b1};
        end
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          if (ref_write && ref_pool == zf_pool_t'(pool)) begin
            for (int unsigned position = 0; position < AHEAD; position++) begin
              if (AHEAD_W'(position) < list[pool].filled &&
                  list[pool].ahead[position] == ref_apply_id) begin
                list[pool].referenced[position] = 1'b1;
                list[pool].known[position] = 1'b1;
              end
            end
          end
        end

        // Set the bit of a lookahead entry at once when its reference is
        // taken, so the operations behind the reference see it
        if (ref_valid) begin
          for (int unsigned pool = 0; pool < POOLS; pool++) begin
            for (int unsigned position = 0; position < AHEAD; position++) begin
              if (AHEAD_W'(position) < list[pool].filled &&
                  list[pool].ahead[position] == ref_id) begin
                list[pool].referenced[position] = 1'b1;
              end
            end
          end
        end

        // Take the first write ports for the sweep, which holds every other
        // write. The sweep stays off the late pick of the slow outcome.
        if (sweep_clear) begin
          state_valid[0] = 1'b1;
          state_id[0]    = sweep_word_id;
          state_data[0]  = '0;
        end
        if (sweep_refresh) begin
          prev_valid[0]           = 1'b1;
          prev_id[0]              = sweep_word_id;
          prev_data[0].generation = list_q[sweep_word_pool].generation;
          prev_data[0].id         = prev_rsp_data.id;
        end
      end

      // Add each pool's net change to its count once
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        list[pool].count = base[pool] + {{(POOL_COUNT_W - DELTA_W) {delta[pool][DELTA_W-1]}}, delta[pool]};
      end
    end
  end

  // Take the slow operation's outcome when it goes
  always_comb begin
    if (slow_apply) begin
      work           = g_outcome[OUTCOME_SLOW].edits;
      n_list         = g_outcome[OUTCOME_SLOW].list;
      next_wr_valid  = g_outcome[OUTCOME_SLOW].next_valid;
      next_wr_id     = g_outcome[OUTCOME_SLOW].next_id;
      next_wr_data   = g_outcome[OUTCOME_SLOW].next_data;
      prev_wr_valid  = g_outcome[OUTCOME_SLOW].prev_valid;
      prev_wr_id     = g_outcome[OUTCOME_SLOW].prev_id;
      prev_wr_data   = g_outcome[OUTCOME_SLOW].prev_data;
      state_wr_valid = g_outcome[OUTCOME_SLOW].state_valid;
      state_wr_id    = g_outcome[OUTCOME_SLOW].state_id;
      state_wr_data  = g_outcome[OUTCOME_SLOW].state_data;
    end else begin
      work           = g_outcome[OUTCOME_PLAIN].edits;
      n_list         = g_outcome[OUTCOME_PLAIN].list;
      next_wr_valid  = g_outcome[OUTCOME_PLAIN].next_valid;
      next_wr_id     = g_outcome[OUTCOME_PLAIN].next_id;
      next_wr_data   = g_outcome[OUTCOME_PLAIN].next_data;
      prev_wr_valid  = g_outcome[OUTCOME_PLAIN].prev_valid;
      prev_wr_id     = g_outcome[OUTCOME_PLAIN].prev_id;
      prev_wr_data   = g_outcome[OUTCOME_PLAIN].prev_data;
      state_wr_valid = g_outcome[OUTCOME_PLAIN].state_valid;
      state_wr_id    = g_outcome[OUTCOME_PLAIN].state_id;
      state_wr_data  = g_outcome[OUTCOME_PLAIN].state_data;
    end
  end

  // Pool lists
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      list_q <= '0;
    end else begin
      list_q <= n_list;
    end
  end

  // Keep the tag ID of each refill read for its error report. The ID is
  // taken from the lookahead while the read is in flight, where the changes
  // of its grant cycle have moved it, so the late read IDs carry no extra
  // load. The word returns in the second cycle and uses the first cycle's
  // ID.
  always_ff @(posedge clk) begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (list_q[pool].next_busy) begin
        refill_next_id_q[pool] <= last_known(list_q[pool].ahead, list_q[pool].filled);
      end
      if (list_q[pool].state_busy) begin
        refill_state_id_q[pool] <= entry_at(list_q[pool].ahead, list_q[pool].state_pos);
      end
    end
  end

  // Fetch the words of the two oldest operations. A word whose RAM is written
  // for the tag from its read on is read again. The second operation's words
  // move to the first place when the oldest operation leaves.
  always_comb begin
    for (int unsigned entry = 0; entry < FETCHES; entry++) begin
      slow_grant[entry][WORD_NEXT] = next_rd_grant[SLOW_PORT] &&
          read_second[WORD_NEXT] == 1'(entry);
      slow_grant[entry][WORD_PREV] = prev_rd_grant && !sweep_reading &&
          read_second[WORD_PREV] == 1'(entry);
      slow_grant[entry][WORD_STATE] = state_rd_grant[SLOW_PORT] && !sweep_reading &&
          fetch_state_read && read_second[WORD_STATE] == 1'(entry);
      slow_arrived[entry] = slow_arrive_q[entry] &
          {state_rsp_valid[SLOW_PORT], prev_rsp_valid, next_rsp_valid[SLOW_PORT]};
      slow_written[entry] = '0;
      for (int unsigned slot = 0; slot < CHANGES; slot++) begin
        if (next_wr_valid[slot] && next_wr_id[slot] == fetch_id[entry]) begin
          slow_written[entry][WORD_NEXT] = 1'b1;
        end
        if (prev_wr_valid[slot] && prev_wr_id[slot] == fetch_id[entry]) begin
          slow_written[entry][WORD_PREV] = 1'b1;
        end
        if (state_wr_valid[slot] && state_wr_id[slot] == fetch_id[entry]) begin
          slow_written[entry][WORD_STATE] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slow_asked_q  <= '0;
      slow_flight_q <= '0;
      slow_arrive_q <= '0;
      slow_got_q    <= '0;
    end else begin
      logic [FETCHES-1:0][WORDS-1:0] asked;
      logic [FETCHES-1:0][WORDS-1:0] flight;
      logic [FETCHES-1:0][WORDS-1:0] arrive;
      logic [FETCHES-1:0][WORDS-1:0] got;
      for (int unsigned entry = 0; entry < FETCHES; entry++) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          if (slow_written[entry][word] &&
              (slow_asked_q[entry][word] || slow_grant[entry][word])) begin
            asked[entry][word]  = 1'b0;
            flight[entry][word] = 1'b0;
            arrive[entry][word] = 1'b0;
            got[entry][word]    = 1'b0;
          end else begin
            asked[entry][word]  = slow_asked_q[entry][word] || slow_grant[entry][word];
            flight[entry][word] = slow_grant[entry][word];
            arrive[entry][word] = slow_flight_q[entry][word];
            got[entry][word]    = slow_got_q[entry][word] || slow_arrived[entry][word];
          end
        end
      end
      if (front_pop) begin
        asked  = {{WORDS{1'b0}}, asked[1]};
        flight = {{WORDS{1'b0}}, flight[1]};
        arrive = {{WORDS{1'b0}}, arrive[1]};
        got    = {{WORDS{1'b0}}, got[1]};
      end
      slow_asked_q  <= asked;
      slow_flight_q <= flight;
      slow_arrive_q <= arrive;
      slow_got_q    <= got;
    end
  end

  // Clock the fetched words only as they arrive or move up
  zf_clock_gate u_words_gate (
      .clk_i        (clk),
      .enable_i     (slow_arrived != '0 || front_pop),
      .test_enable_i(1'b0),
      .clk_o        (words_clk)
  );

  always_ff @(posedge words_clk) begin
    words_t [FETCHES-1:0] words;
    words = words_q;
    for (int unsigned entry = 0; entry < FETCHES; entry++) begin
      if (slow_arrived[entry][WORD_NEXT]) begin
        words[entry].next        = next_rsp_data[SLOW_PORT];
        words[entry].next_single = next_rsp_single[SLOW_PORT];
        words[entry].next_double = next_rsp_double[SLOW_PORT];
      end
      if (slow_arrived[entry][WORD_PREV]) begin
        words[entry].prev        = prev_rsp_data;
        words[entry].prev_single = prev_rsp_single;
        words[entry].prev_double = prev_rsp_double;
      end
      if (slow_arrived[entry][WORD_STATE]) begin
        words[entry].pool         = state_rsp_data[SLOW_PORT][STATE_MEMBER-1:1];
        words[entry].member       = state_rsp_data[SLOW_PORT][STATE_MEMBER];
        words[entry].state_single = state_rsp_single[SLOW_PORT];
        words[entry].state_double = state_rsp_double[SLOW_PORT];
      end
    end
    if (front_pop) words[0] = words[1];
    words_q <= words;
  end

  // Reference pipe
  assign ref_read = state_rd_grant[SLOW_PORT] && !sweep_reading && !fetch_state_read;
  assign ref_apply_id = ref_flight_id_q[1];
  assign ref_pool = state_rsp_data[SLOW_PORT][STATE_MEMBER-1:1];
  assign ref_apply = ref_flight_q[1] && state_rsp_data[SLOW_PORT][STATE_MEMBER] &&
      !state_rsp_double[SLOW_PORT];
  assign ref_space = !ref_wait_q[REF_WAIT-1];
  assign refs_busy = ref_wait_q != '0 || ref_flight_q != '0;
  assign ref_applying = ref_flight_q[1];

  // A refill that reads the state word of a tag with a reference in the pipe
  // takes the bit from the reference, because the word may not be written yet
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      ref_listed[pool] = 1'b0;
      for (int unsigned entry = 0; entry < REF_WAIT; entry++) begin
        if (ref_wait_q[entry] && !ref_wait_stale_q[entry] && ref_wait_id_q[entry] == entry_at(
                list_q[pool].ahead, list_q[pool].state_pos
            )) begin
          ref_listed[pool] = 1'b1;
        end
      end
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (ref_flight_q[entry] && !ref_flight_stale_q[entry] && ref_flight_id_q[entry] == entry_at(
                list_q[pool].ahead, list_q[pool].state_pos
            )) begin
          ref_listed[pool] = 1'b1;
        end
      end
    end
  end

  // Mark the references whose state word another operation writes
  always_comb begin
    ref_wait_written   = '0;
    ref_flight_written = '0;
    for (int unsigned slot = 0; slot < CHANGES; slot++) begin
      for (int unsigned entry = 0; entry < REF_WAIT; entry++) begin
        if (state_wr_valid[slot] && state_wr_id[slot] == ref_wait_id_q[entry]) begin
          ref_wait_written[entry] = 1'b1;
        end
      end
      if (state_wr_valid[slot] && state_wr_id[slot] == ref_flight_id_q[0]) begin
        ref_flight_written = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_wait_q   <= '0;
      ref_flight_q <= '0;
    end else begin
      logic [REF_WAIT-1:0] waiting;
      waiting = ref_wait_q;
      if (ref_read) waiting = {1'b0, waiting[REF_WAIT-1:1]};
      if (ref_valid) begin
        for (int entry = REF_WAIT - 1; entry >= 0; entry--) begin
          if (!waiting[entry] && (entry == 0 || waiting[entry-1])) waiting[entry] = 1'b1;
        end
      end
      ref_wait_q   <= waiting;
      ref_flight_q <= {ref_flight_q[0], ref_read};
    end
  end

  // Clock the reference IDs only while references are taken or in the pipe
  zf_clock_gate u_ref_gate (
      .clk_i        (clk),
      .enable_i     (ref_valid || refs_busy),
      .test_enable_i(1'b0),
      .clk_o        (ref_clk)
  );

  always_ff @(posedge ref_clk) begin
    logic [REF_WAIT-1:0] waiting;
    waiting = ref_wait_q;
    if (ref_read) begin
      for (int unsigned entry = 0; entry + 1 < REF_WAIT; entry++) begin
        ref_wait_id_q[entry] <= ref_wait_id_q[entry+1];
      end
      waiting = {1'b0, waiting[REF_WAIT-1:1]};
    end
    if (ref_valid) begin
      for (int entry = REF_WAIT - 1; entry >= 0; entry--) begin
        if (!waiting[entry] && (entry == 0 || waiting[entry-1])) ref_wait_id_q[entry] <= ref_id;
      end
    end
    ref_flight_id_q <= {ref_flight_id_q[0], ref_wait_id_q[0]};
  end

  always_ff @(posedge clk) begin
    logic [REF_WAIT-1:0] stale;
    logic [REF_WAIT-1:0] waiting;
    stale   = ref_wait_stale_q | ref_wait_written;
    waiting = ref_wait_q;
    ref_flight_stale_q <= {ref_flight_stale_q[0] || ref_flight_written, stale[0]};
    if (ref_read) begin
      stale   = {1'b0, stale[REF_WAIT-1:1]};
      waiting = {1'b0, waiting[REF_WAIT-1:1]};
    end
    if (ref_valid) begin
      for (int entry = REF_WAIT - 1; entry >= 0; entry--) begin
        if (!waiting[entry] && (entry == 0 || waiting[entry-1])) stale[entry] = 1'b0;
      end
    end
    ref_wait_stale_q <= stale;
  end


  always_comb begin
    refills_busy = 1'b0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (list_q[pool].next_busy || list_q[pool].state_busy) refills_busy = 1'b1;
    end
  end

  // Quiet: every lookahead full and no read in flight
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      pool_full[pool] = !list_q[pool].next_busy && !list_q[pool].state_busy &&
          (POOL_COUNT_W'(list_q[pool].filled) == list_q[pool].count || list_q[pool].filled == AHEAD_W'(AHEAD));
      for (int unsigned position = 0; position < AHEAD; position++) begin
        if (AHEAD_W'(position) < list_q[pool].filled && !list_q[pool].known[position])
          pool_full[pool] = 1'b0;
      end
    end
  end

  assign quiet = pool_full == '1 && !refs_busy && !sweep_hold;

  // Heads: a head may move when its successor is known or on its way
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      heads[pool].id = list_q[pool].ahead[0];
      heads[pool].referenced = list_q[pool].referenced[0];
      heads[pool].count = list_q[pool].count;
      heads[pool].ready = list_q[pool].filled != '0 && list_q[pool].known[0] &&
          (list_q[pool].filled >= AHEAD_W'(2) || list_q[pool].count == POOL_COUNT_W'(1) || list_q[pool].next_busy);
    end
  end

  // A pool's members carry generations from its floor to its current one,
  // and only the members lost behind a cut carry one other than the current
  // generation. Once a pool is eight cuts ahead of its floor, the sweep holds
  // the engine, reads the state and previous words of every tag ID, clears
  // the state word of every lost member, writes the current generation into
  // the previous links of the held members and then moves the floors up.
  // A pool can be nine ahead when the sweep is asked for, and two cuts in
  // that cycle and two from the refills in flight take it to 13 at most, so
  // a generation never comes round to one that a lost member carries.
  localparam zf_repl_generation_t SWEEP_AT = GENERATION_W'(8);

  always_comb begin
    sweep_due = 1'b0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (zf_repl_generation_t'(list_q[pool].generation - floor_q[pool]) >= SWEEP_AT) begin
        sweep_due = 1'b1;
      end
    end
  end

  assign sweep_hold = sweep_q != SWEEP_IDLE;
  assign sweep_reading = sweep_q == SWEEP_READ;
  assign sweeping = sweep_hold;
  assign sweep_granted = sweep_reading && prev_rd_grant && state_rd_grant[SLOW_PORT];

  // Judge a returned pair of words as a removal would. A damaged word is left
  // alone and not counted, because the word can be one that was never
  // written.
  assign sweep_word_id = sweep_flight_id_q[1];
  assign sweep_word_pool = state_rsp_data[SLOW_PORT][STATE_MEMBER-1:1];
  assign sweep_current = prev_rsp_data.generation == list_q[sweep_word_pool].generation;
  assign sweep_judged = sweep_flight_q[1] && state_rsp_data[SLOW_PORT][STATE_MEMBER] &&
      !state_rsp_double[SLOW_PORT] && !prev_rsp_double;

  // Find the tag in the lookahead or at the tail of the pool its word names
  always_comb begin
    sweep_held = list_q[sweep_word_pool].count != '0 &&
        list_q[sweep_word_pool].tail == sweep_word_id;
    for (int unsigned position = 0; position < AHEAD; position++) begin
      if (AHEAD_W'(position) < list_q[sweep_word_pool].filled &&
          list_q[sweep_word_pool].ahead[position] == sweep_word_id) begin
        sweep_held = 1'b1;
      end
    end
  end

  // Clear a member that is not listed, and bring a held one to the current
  // generation so that it carries it when a later cut loses it
  assign sweep_clear = sweep_judged && !sweep_held &&
      !(sweep_current && list_q[sweep_word_pool].count != '0);
  assign sweep_refresh = sweep_judged && sweep_held && !sweep_current;

  // Step the sweep
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sweep_q        <= SWEEP_IDLE;
      floor_q        <= '0;
      sweep_flight_q <= '0;
    end else begin
      sweep_flight_q <= {sweep_flight_q[0], sweep_granted};
      unique case (sweep_q)
        SWEEP_IDLE: if (sweep_due) sweep_q <= SWEEP_DRAIN;
        // Wait for the refills and references in flight
        SWEEP_DRAIN: if (!refills_busy && !refs_busy) sweep_q <= SWEEP_READ;
        SWEEP_READ: if (sweep_granted && sweep_id_q == '1) sweep_q <= SWEEP_FINISH;
        default: begin
          if (sweep_flight_q == '0) begin
            for (int unsigned pool = 0; pool < POOLS; pool++) floor_q[pool] <= list_q[pool].generation;
            sweep_q <= SWEEP_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_q == SWEEP_DRAIN) sweep_id_q <= '0;
    else if (sweep_granted) sweep_id_q <= sweep_id_q + 1'b1;
    if (sweep_hold) sweep_flight_id_q <= {sweep_flight_id_q[0], sweep_id_q};
  end

  // Name the damaged words of the cycle with their tag IDs, and count them
  always_comb begin
    corrected = '0;
    damaged_words = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      corrected += ERRORS_W'(next_rsp_valid[pool] && next_rsp_single[pool]);
      corrected += ERRORS_W'(state_rsp_valid[pool] && state_rsp_single[pool]);
      damaged_words[DAMAGED_NEXT+pool] = next_rsp_valid[pool] && next_rsp_double[pool];
      damaged_words[DAMAGED_STATE+pool] = state_rsp_valid[pool] && state_rsp_double[pool];
    end

    if (ref_flight_q[1]) begin
      corrected += ERRORS_W'(state_rsp_single[SLOW_PORT]);
      damaged_words[DAMAGED_REF] = state_rsp_double[SLOW_PORT];
    end

    // Count the slow operation's words once it knows which it uses
    if (slow_apply) begin
      corrected += ERRORS_W'(state_single);
      corrected += ERRORS_W'(next_used && next_single);
      corrected += ERRORS_W'(prev_used && prev_single);
      damaged_words[DAMAGED_SLOW] = state_double;
      damaged_words[DAMAGED_SLOW+1] = next_used && next_double;
      damaged_words[DAMAGED_SLOW+2] = prev_used && prev_double;
    end

    uncorrectable = '0;
    for (int unsigned word = 0; word < LIST_WORDS; word++) begin
      uncorrectable += ERRORS_W'(damaged_words[word]);
    end
  end

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      damaged_ids[DAMAGED_NEXT+pool]  = refill_next_id_q[pool];
      damaged_ids[DAMAGED_STATE+pool] = refill_state_id_q[pool];
    end
    damaged_ids[DAMAGED_REF]  = ref_apply_id;
    damaged_ids[DAMAGED_SLOW] = slow_id;
  end

endmodule
