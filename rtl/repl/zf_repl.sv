// Replacement engine

module zf_repl
  import zf_pkg::*;
#(
    localparam int unsigned NEXT_SLOTS     = 3,
    localparam int unsigned PREV_SLOTS     = 2,
    localparam int unsigned STATE_SLOTS    = 1,
    localparam int unsigned STATE_W        = POOL_W + 1,
    localparam int unsigned BACKLOG_W      = 8,
    localparam int unsigned PROMOTION_W    = 4,
    localparam int unsigned ROTATION_W     = 7,
    localparam int unsigned MAX_PROMOTIONS = 8,
    localparam int unsigned MAX_ROTATIONS  = 97
) (
    input  logic            clk,
    input  logic            rst_n,
    // Tag pipeline operations. The engine keeps no tag bits, and a refused
    // victim returns to the pool recorded in its pending entry.
    input  logic            op_valid,
    output logic            op_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_repl_op_t     op,
    /* verilator lint_on UNUSEDSIGNAL */
    // Global victims and the pending table
    output logic            victim_valid,
    input  logic            victim_ready,
    output zf_victim_t      victim,
    output zf_pending_t     pending,
    // Busy lookup of the head under examination
    output zf_tag_id_t      busy_id,
    input  logic            busy,
    // Victim requests from the allocator
    input  logic            reclaim_valid,
    output logic            reclaim_ready,
    // The urgency does not change the search
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_reclaim_t     reclaim,
    /* verilator lint_on UNUSEDSIGNAL */
    // Recompression offers
    output logic            offer_valid,
    input  logic            offer_ready,
    output zf_offer_t       offer,
    // Control. Drain needs no action, because drained is always reported.
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_ctrl_cmd_t    cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output zf_unit_status_t status,
    output zf_count_steps_t count,
    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog
);

  // Kind 10 has no name in the package yet
  localparam zf_err_kind_e ERR_POOL_UNCORRECTABLE = zf_err_kind_e'(4'd10);
  localparam zf_pool_t TOP_POOL = zf_pool_t'(POOLS - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_READ_WAIT,
    ST_DECIDE,
    ST_ISSUE,
    ST_FILL_WAIT
  } state_e;

  typedef enum logic [2:0] {
    ACT_REFERENCE,
    ACT_REMOVE,
    ACT_REPLACE,
    ACT_TICK,
    ACT_SEARCH,
    ACT_APPEND
  } action_e;

  typedef logic [POOL_COUNT_W-1:0] count_t;

  // Sequencer
  state_e state_q;
  action_e action_q;
  zf_tag_id_t subject_q;
  zf_pool_t pool_q;

  // Words read for the subject
  zf_tag_id_t link_next_q;
  zf_tag_id_t link_prev_q;
  zf_pool_t read_pool_q;
  logic read_ref_q;
  logic read_busy_q;
  logic read_damaged_q;

  // Pool lists: head, the next two behind it, tail and occupancy
  zf_tag_id_t [POOLS-1:0] head_q;
  zf_tag_id_t [POOLS-1:0] second_q;
  zf_tag_id_t [POOLS-1:0] third_q;
  zf_tag_id_t [POOLS-1:0] tail_q;
  count_t [POOLS-1:0] count_q;
  zf_pool_t fill_pool_q;

  // Ticks
  logic [BACKLOG_W-1:0] backlog_q;
  logic tick_active_q;
  logic [POOLS-1:0] tick_mask_q;
  zf_pool_t tick_pool_q;

  // Victim search
  logic search_active_q;
  logic search_end;
  zf_pool_t search_pool_q;
  logic [PROMOTION_W-1:0] promotions_q;
  logic [ROTATION_W-1:0] rotations_q;
  logic promoted_q;

  // Pending victims
  logic [PENDING_VICTIMS-1:0] pending_valid_q;
  zf_tag_id_t [PENDING_VICTIMS-1:0] pending_id_q;
  zf_pool_t [PENDING_VICTIMS-1:0] pending_pool_q;

  // Output registers
  logic victim_valid_q;
  zf_victim_t victim_q;
  logic offer_valid_q;
  zf_offer_t offer_q;
  logic errlog_valid_q;
  zf_err_event_t errlog_q;
  logic init_done_q;

  // RAM slots
  logic [NEXT_SLOTS-1:0] next_valid_q;
  logic [NEXT_SLOTS-1:0] next_write_q;
  zf_tag_id_t [NEXT_SLOTS-1:0] next_id_q;
  zf_tag_id_t [NEXT_SLOTS-1:0] next_data_q;
  logic [NEXT_SLOTS-1:0] next_grant;
  logic [NEXT_SLOTS-1:0] next_rsp_valid;
  // The append slots only write
  /* verilator lint_off UNUSEDSIGNAL */
  zf_tag_id_t [NEXT_SLOTS-1:0] next_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NEXT_SLOTS-1:0] next_rsp_single;
  logic [NEXT_SLOTS-1:0] next_rsp_double;

  logic [PREV_SLOTS-1:0] prev_valid_q;
  logic [PREV_SLOTS-1:0] prev_write_q;
  zf_tag_id_t [PREV_SLOTS-1:0] prev_id_q;
  zf_tag_id_t [PREV_SLOTS-1:0] prev_data_q;
  logic [PREV_SLOTS-1:0] prev_grant;
  logic [PREV_SLOTS-1:0] prev_rsp_valid;
  // The append slot only writes
  /* verilator lint_off UNUSEDSIGNAL */
  zf_tag_id_t [PREV_SLOTS-1:0] prev_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PREV_SLOTS-1:0] prev_rsp_single;
  logic [PREV_SLOTS-1:0] prev_rsp_double;

  logic [STATE_SLOTS-1:0] state_valid_q;
  logic [STATE_SLOTS-1:0] state_write_q;
  zf_tag_id_t [STATE_SLOTS-1:0] state_id_q;
  logic [STATE_SLOTS-1:0][STATE_W-1:0] state_data_q;
  logic [STATE_SLOTS-1:0] state_grant;
  logic [STATE_SLOTS-1:0] state_rsp_valid;
  logic [STATE_SLOTS-1:0][STATE_W-1:0] state_rsp_data;
  logic [STATE_SLOTS-1:0] state_rsp_single;
  logic [STATE_SLOTS-1:0] state_rsp_double;

  // Dispatch decisions
  logic accept_op;
  logic accept_tick;
  logic start_tick;
  logic tick_step;
  logic search_step;
  logic search_start;
  logic tick_head_step;
  logic search_head_step;
  logic read_op;
  logic issue_done;
  logic finish;
  logic fill_q;
  zf_tag_id_t subject_next;
  logic reinit;

  // Pending-table lookup of the operation
  logic pending_hit;
  zf_pending_idx_t pending_hit_index;
  logic pending_free;
  zf_pending_idx_t pending_free_index;

  // Plan of the list update
  logic plan_unlink;
  logic plan_append;
  logic plan_state_write;
  zf_pool_t plan_source;
  zf_pool_t plan_dest;
  logic plan_ref;
  logic plan_offer;
  logic plan_victim;
  logic plan_rotation;
  logic plan_promotion;
  zf_tag_id_t [POOLS-1:0] plan_head;
  zf_tag_id_t [POOLS-1:0] plan_second;
  zf_tag_id_t [POOLS-1:0] plan_third;
  zf_tag_id_t [POOLS-1:0] plan_tail;
  count_t [POOLS-1:0] plan_count;
  logic [NEXT_SLOTS-1:0] plan_next_valid;
  zf_tag_id_t [NEXT_SLOTS-1:0] plan_next_id;
  zf_tag_id_t [NEXT_SLOTS-1:0] plan_next_data;
  logic [PREV_SLOTS-1:0] plan_prev_valid;
  zf_tag_id_t [PREV_SLOTS-1:0] plan_prev_id;
  zf_tag_id_t [PREV_SLOTS-1:0] plan_prev_data;
  logic plan_fill;

  // Counter steps
  logic [COUNT_STEP_W-1:0] corrected_step;
  logic [COUNT_STEP_W-1:0] uncorrectable_step;
  logic backlog_step;
  logic offer_dropped;
  logic offer_load;
  logic damaged_read;

  assign reinit = cmd.reinit;

  // Look the operation up in the pending table
  always_comb begin
    pending_hit = 1'b0;
    pending_hit_index = '0;
    pending_free = 1'b0;
    pending_free_index = '0;
    for (int unsigned index = 0; index < PENDING_VICTIMS; index++) begin
      if (pending_valid_q[index] && pending_id_q[index] == op.tag_id) begin
        pending_hit = 1'b1;
        pending_hit_index = zf_pending_idx_t'(index);
      end
    end
    for (int index = PENDING_VICTIMS - 1; index >= 0; index--) begin
      if (!pending_valid_q[index]) begin
        pending_free = 1'b1;
        pending_free_index = zf_pending_idx_t'(index);
      end
    end
  end

  // Pick the work for an idle sequencer: a running tick, an operation, a new
  // tick, then a search step
  always_comb begin
    accept_op   = 1'b0;
    start_tick  = 1'b0;
    tick_step   = 1'b0;
    search_step = 1'b0;
    if (state_q == ST_IDLE && init_done_q && !reinit) begin
      if (tick_active_q) begin
        tick_step = 1'b1;
      end else if (op_valid && op.kind != REPL_TICK) begin
        accept_op = 1'b1;
      end else if (backlog_q != '0 && !cmd.pause) begin
        start_tick = 1'b1;
      end else if (search_active_q) begin
        search_step = 1'b1;
      end
    end
  end

  assign tick_head_step = tick_step && tick_mask_q[tick_pool_q];
  assign search_head_step = search_step && !cmd.pause && count_q[search_pool_q] != '0 &&
      promotions_q < PROMOTION_W'(MAX_PROMOTIONS) && rotations_q < ROTATION_W'(MAX_ROTATIONS);
  assign read_op = accept_op && !pending_hit && (op.kind == REPL_REFERENCE ||
      op.kind == REPL_REMOVE || op.kind == REPL_REPLACE);

  assign accept_tick = op_valid && op.kind == REPL_TICK && init_done_q && !reinit &&
      backlog_q != '1;
  assign op_ready = accept_op || accept_tick;

  assign search_start = reclaim_valid && !search_active_q && !victim_valid_q && pending_free && !cmd.pause && !reinit && init_done_q;

  // Slots are done when every request has its grant
  assign issue_done = ((next_valid_q & ~next_grant) == '0) &&
      ((prev_valid_q & ~prev_grant) == '0) && ((state_valid_q & ~state_grant) == '0);

  // Decide the list update of the subject
  always_comb begin
    plan_unlink = 1'b0;
    plan_append = 1'b0;
    plan_state_write = 1'b0;
    plan_source = read_pool_q;
    plan_dest = read_pool_q;
    plan_ref = 1'b0;
    plan_offer = 1'b0;
    plan_victim = 1'b0;
    plan_rotation = 1'b0;
    plan_promotion = 1'b0;
    if (state_q == ST_DECIDE && !read_damaged_q) begin
      unique case (action_q)
        ACT_REFERENCE: begin
          plan_state_write = 1'b1;
          plan_ref = 1'b1;
        end
        ACT_REMOVE: begin
          plan_unlink = 1'b1;
        end
        ACT_REPLACE: begin
          plan_unlink = 1'b1;
          plan_append = 1'b1;
          plan_dest   = '0;
        end
        ACT_TICK: begin
          plan_source = pool_q;
          if (read_ref_q) begin
            plan_dest = (pool_q == TOP_POOL) ? TOP_POOL : pool_q + 1'b1;
          end else begin
            plan_dest = (pool_q == '0) ? '0 : pool_q - 1'b1;
          end
          plan_unlink = read_ref_q || pool_q != '0;
          plan_append = plan_unlink;
          plan_offer  = plan_unlink && plan_dest != pool_q;
        end
        ACT_SEARCH: begin
          plan_source = pool_q;
          plan_dest   = pool_q;
          plan_unlink = 1'b1;
          if (read_busy_q) begin
            plan_append = 1'b1;
            plan_ref = read_ref_q;
            plan_rotation = 1'b1;
          end else if (read_ref_q) begin
            plan_append = 1'b1;
            plan_dest = (pool_q == TOP_POOL) ? TOP_POOL : pool_q + 1'b1;
            plan_offer = plan_dest != pool_q;
            plan_promotion = 1'b1;
          end else begin
            plan_victim = 1'b1;
          end
        end
        default: begin
          plan_source = pool_q;
          plan_dest   = pool_q;
          plan_append = 1'b1;
        end
      endcase
      if (plan_append) plan_state_write = 1'b1;
    end
  end

  // Work out the new lists and the link writes
  always_comb begin
    count_t source_count;
    count_t dest_count;
    zf_tag_id_t dest_tail;
    logic at_head;
    logic at_second;
    logic at_third;
    logic at_tail;

    plan_head = head_q;
    plan_second = second_q;
    plan_third = third_q;
    plan_tail = tail_q;
    plan_count = count_q;
    plan_next_valid = '0;
    plan_next_id = '0;
    plan_next_data = '0;
    plan_prev_valid = '0;
    plan_prev_id = '0;
    plan_prev_data = '0;
    plan_fill = 1'b0;

    source_count = count_q[plan_source];
    at_head = subject_q == head_q[plan_source];
    at_second = source_count >= count_t'(2) && subject_q == second_q[plan_source];
    at_third = source_count >= count_t'(3) && subject_q == third_q[plan_source];
    at_tail = subject_q == tail_q[plan_source];

    // Unlink from the source pool
    if (plan_unlink) begin
      plan_count[plan_source] = source_count - 1'b1;
      if (at_tail) plan_tail[plan_source] = link_prev_q;
      if (at_head) begin
        plan_head[plan_source]   = second_q[plan_source];
        plan_second[plan_source] = third_q[plan_source];
      end else if (at_second) begin
        plan_second[plan_source] = third_q[plan_source];
      end else if (at_third) begin
        plan_third[plan_source] = link_next_q;
      end
      plan_fill = (at_head || at_second) && source_count > count_t'(3);
      if (!at_head && !at_tail) begin
        plan_next_valid[0] = 1'b1;
        plan_next_id[0] = link_prev_q;
        plan_next_data[0] = link_next_q;
        plan_prev_valid[0] = 1'b1;
        plan_prev_id[0] = link_next_q;
        plan_prev_data[0] = link_prev_q;
      end
      plan_next_valid[2] = plan_fill;
      plan_next_id[2] = third_q[plan_source];
    end

    // Append at the tail of the destination pool
    dest_count = plan_count[plan_dest];
    dest_tail  = plan_tail[plan_dest];
    if (plan_append) begin
      if (dest_count != '0) begin
        plan_next_valid[1] = 1'b1;
        plan_next_id[1] = dest_tail;
        plan_next_data[1] = subject_q;
        plan_prev_valid[1] = 1'b1;
        plan_prev_id[1] = subject_q;
        plan_prev_data[1] = dest_tail;
      end
      if (dest_count == count_t'(0)) plan_head[plan_dest] = subject_q;
      if (dest_count == count_t'(1)) plan_second[plan_dest] = subject_q;
      if (dest_count == count_t'(2)) plan_third[plan_dest] = subject_q;
      plan_tail[plan_dest]  = subject_q;
      plan_count[plan_dest] = dest_count + 1'b1;
    end
  end

  // Sequencer and slots
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      state_q <= ST_IDLE;
      action_q <= ACT_REFERENCE;
      next_valid_q <= '0;
      prev_valid_q <= '0;
      state_valid_q <= '0;
    end else begin
      next_valid_q  <= next_valid_q & ~next_grant;
      prev_valid_q  <= prev_valid_q & ~prev_grant;
      state_valid_q <= state_valid_q & ~state_grant;
      unique case (state_q)
        ST_IDLE: begin
          if (accept_op) begin
            unique case (op.kind)
              REPL_REFERENCE: begin
                action_q <= ACT_REFERENCE;
                if (!pending_hit) state_q <= ST_READ;
              end
              REPL_INSERT: begin
                action_q <= ACT_APPEND;
                state_q  <= ST_DECIDE;
              end
              REPL_REMOVE: begin
                action_q <= ACT_REMOVE;
                if (!pending_hit) state_q <= ST_READ;
              end
              REPL_REPLACE: begin
                action_q <= pending_hit ? ACT_APPEND : ACT_REPLACE;
                state_q  <= pending_hit ? ST_DECIDE : ST_READ;
              end
              REPL_VICTIM_REFUSED: begin
                action_q <= ACT_APPEND;
                if (pending_hit) state_q <= ST_DECIDE;
              end
              default: ;
            endcase
          end else if (tick_head_step) begin
            action_q <= ACT_TICK;
            state_q  <= ST_READ;
          end else if (search_head_step) begin
            action_q <= ACT_SEARCH;
            state_q  <= ST_READ;
          end
        end
        ST_READ: begin
          if (issue_done) state_q <= ST_READ_WAIT;
        end
        ST_READ_WAIT: begin
          if (state_rsp_valid[0]) state_q <= ST_DECIDE;
        end
        ST_DECIDE: begin
          state_q <= ST_ISSUE;
        end
        ST_ISSUE: begin
          if (issue_done) state_q <= (fill_q && !next_rsp_valid[2]) ? ST_FILL_WAIT : ST_IDLE;
        end
        ST_FILL_WAIT: begin
          if (next_rsp_valid[2]) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase

      // Load the reads of the subject
      if (read_op || tick_head_step || search_head_step) begin
        state_valid_q[0] <= 1'b1;
        if (!(accept_op && op.kind == REPL_REFERENCE)) begin
          next_valid_q[0] <= 1'b1;
          prev_valid_q[0] <= 1'b1;
        end
      end

      // Load the writes of the plan
      if (state_q == ST_DECIDE) begin
        next_valid_q <= plan_next_valid;
        prev_valid_q <= plan_prev_valid;
        state_valid_q[0] <= plan_state_write;
      end
    end
  end

  // Slot addresses and data
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      next_write_q  <= '0;
      prev_write_q  <= '0;
      state_write_q <= '0;
      for (int unsigned slot = 0; slot < NEXT_SLOTS; slot++) next_id_q[slot] <= subject_next;
      for (int unsigned slot = 0; slot < PREV_SLOTS; slot++) prev_id_q[slot] <= subject_next;
      state_id_q[0] <= subject_next;
    end else if (state_q == ST_DECIDE) begin
      next_write_q <= 3'b011;
      prev_write_q <= '1;
      state_write_q <= '1;
      next_id_q <= plan_next_id;
      next_data_q <= plan_next_data;
      prev_id_q <= plan_prev_id;
      prev_data_q <= plan_prev_data;
      state_id_q[0] <= subject_q;
      state_data_q[0] <= {plan_dest, plan_ref};
    end
  end

  // Subject of the next sequence
  always_comb begin
    subject_next = op.tag_id;
    if (tick_step) subject_next = head_q[tick_pool_q];
    else if (!accept_op && search_step) subject_next = head_q[search_pool_q];
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      subject_q <= subject_next;
      if (tick_step) pool_q <= tick_pool_q;
      else if (accept_op)
        pool_q <= op.kind == REPL_VICTIM_REFUSED ? pending_pool_q[pending_hit_index] : '0;
      else pool_q <= search_pool_q;
    end
  end

  // Capture the words read
  assign damaged_read = (state_rsp_valid[0] && state_rsp_double[0]) ||
      (next_rsp_valid[0] && next_rsp_double[0]) || (prev_rsp_valid[0] && prev_rsp_double[0]);

  always_ff @(posedge clk) begin
    if (state_q == ST_READ_WAIT && state_rsp_valid[0]) begin
      link_next_q <= next_rsp_data[0];
      link_prev_q <= prev_rsp_data[0];
      {read_pool_q, read_ref_q} <= state_rsp_data[0];
      read_busy_q <= busy && action_q == ACT_SEARCH;
      read_damaged_q <= damaged_read;
    end else if (state_q == ST_IDLE) begin
      read_damaged_q <= 1'b0;
      read_busy_q <= 1'b0;
      read_ref_q <= 1'b0;
      read_pool_q <= '0;
    end
  end

  assign busy_id = subject_q;

  // The sequence ends after its writes, or after the refill of the third entry
  assign finish = (state_q == ST_ISSUE && issue_done && (!fill_q || next_rsp_valid[2])) ||
      (state_q == ST_FILL_WAIT && next_rsp_valid[2]);

  // Pool lists
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      count_q <= '0;
      head_q <= '0;
      second_q <= '0;
      third_q <= '0;
      tail_q <= '0;
      fill_pool_q <= '0;
      fill_q <= 1'b0;
    end else begin
      if (state_q == ST_DECIDE) begin
        head_q <= plan_head;
        second_q <= plan_second;
        third_q <= plan_third;
        tail_q <= plan_tail;
        count_q <= plan_count;
        fill_pool_q <= plan_source;
        fill_q <= plan_fill;
      end
      if (fill_q && next_rsp_valid[2]) begin
        third_q[fill_pool_q] <= next_rsp_data[2];
        fill_q <= 1'b0;
      end
    end
  end

  // Ticks
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      backlog_q <= '0;
      tick_active_q <= 1'b0;
      tick_mask_q <= '0;
      tick_pool_q <= '0;
    end else begin
      backlog_q <= backlog_q + BACKLOG_W'(accept_tick) - BACKLOG_W'(start_tick);
      if (start_tick) begin
        tick_active_q <= 1'b1;
        tick_pool_q   <= '0;
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          tick_mask_q[pool] <= count_q[pool] != '0;
        end
      end
      // Step to the next pool when this one is done
      if ((tick_step && !tick_mask_q[tick_pool_q]) || (finish && action_q == ACT_TICK)) begin
        tick_pool_q <= tick_pool_q + 1'b1;
        if (tick_pool_q == TOP_POOL) tick_active_q <= 1'b0;
      end
    end
  end

  assign backlog_step = accept_tick && (backlog_q != '0 || tick_active_q);

  // Victim search
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      search_active_q <= 1'b0;
      search_pool_q <= '0;
      promotions_q <= '0;
      rotations_q <= '0;
      promoted_q <= 1'b0;
    end else begin
      if (search_start) begin
        search_active_q <= 1'b1;
        search_pool_q <= '0;
        promotions_q <= '0;
        rotations_q <= '0;
        promoted_q <= 1'b0;
      end
      if (search_step && !accept_op) begin
        if (cmd.pause) begin
          search_active_q <= 1'b0;
        end else if (count_q[search_pool_q] == '0 ||
                     promotions_q >= PROMOTION_W'(MAX_PROMOTIONS) ||
                     rotations_q >= ROTATION_W'(MAX_ROTATIONS)) begin
          // Leave the pool, and sweep again only after a promotion
          search_pool_q <= search_pool_q + 1'b1;
          promotions_q  <= '0;
          rotations_q   <= '0;
          if (search_pool_q == TOP_POOL) begin
            promoted_q <= 1'b0;
            if (!promoted_q) search_active_q <= 1'b0;
          end
        end
      end
      if (state_q == ST_DECIDE && action_q == ACT_SEARCH) begin
        if (read_damaged_q) search_active_q <= 1'b0;
        if (plan_rotation) rotations_q <= rotations_q + 1'b1;
        if (plan_promotion) begin
          promotions_q <= promotions_q + 1'b1;
          promoted_q   <= 1'b1;
        end
        if (plan_victim) search_active_q <= 1'b0;
      end
    end
  end

  // Pending victims and the victim channel
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      pending_valid_q <= '0;
      victim_valid_q  <= 1'b0;
    end else begin
      if (victim_valid_q && victim_ready) victim_valid_q <= 1'b0;
      if (accept_op && pending_hit && op.kind != REPL_REFERENCE && op.kind != REPL_INSERT) begin
        pending_valid_q[pending_hit_index] <= 1'b0;
      end
      if (state_q == ST_DECIDE && plan_victim) begin
        pending_valid_q[pending_free_index] <= 1'b1;
        victim_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_DECIDE && plan_victim) begin
      pending_id_q[pending_free_index] <= subject_q;
      pending_pool_q[pending_free_index] <= pool_q;
      victim_q.tag_id <= subject_q;
      victim_q.tag <= '0;
      victim_q.pool <= pool_q;
      victim_q.pending <= pending_free_index;
    end
  end

  // End the request with a victim, or without one after a sweep that promoted
  // nothing, a pause or a damaged word. The allocator asks again later.
  assign search_end = search_step && (cmd.pause || (search_pool_q == TOP_POOL && !promoted_q &&
      (count_q[search_pool_q] == '0 || promotions_q >= PROMOTION_W'(MAX_PROMOTIONS) ||
       rotations_q >= ROTATION_W'(MAX_ROTATIONS))));
  assign reclaim_ready = search_end || (state_q == ST_DECIDE && action_q == ACT_SEARCH &&
      (plan_victim || read_damaged_q));
  assign victim_valid = victim_valid_q;
  assign victim = victim_q;
  assign pending.valid = pending_valid_q;
  assign pending.tag_id = pending_id_q;

  // Offers of blocks that changed pool, dropped when the receiver is full
  assign offer_load = state_q == ST_DECIDE && plan_offer;
  assign offer_dropped = offer_load && offer_valid_q && !offer_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      offer_valid_q <= 1'b0;
    end else begin
      if (offer_valid_q && offer_ready) offer_valid_q <= 1'b0;
      if (offer_load && !offer_dropped) offer_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_load && !offer_dropped) begin
      offer_q.tag_id <= subject_q;
      offer_q.pool   <= plan_dest;
    end
  end

  assign offer_valid = offer_valid_q;
  assign offer = offer_q;

  // Error log, one event waiting at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errlog_valid_q <= 1'b0;
    end else begin
      if (errlog_valid_q && errlog_ready) errlog_valid_q <= 1'b0;
      if (uncorrectable_step != '0 && !errlog_valid_q) errlog_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (uncorrectable_step != '0 && !errlog_valid_q) begin
      errlog_q.kind   <= ERR_POOL_UNCORRECTABLE;
      errlog_q.source <= UNIT_REPL;
      errlog_q.detail <= ERR_DETAIL_W'(subject_q);
      errlog_q.addr   <= '0;
    end
  end

  assign errlog_valid = errlog_valid_q;
  assign errlog = errlog_q;

  // Count the corrected and uncorrectable words
  always_comb begin
    corrected_step = '0;
    uncorrectable_step = '0;
    for (int unsigned slot = 0; slot < NEXT_SLOTS; slot++) begin
      corrected_step += COUNT_STEP_W'(next_rsp_valid[slot] && next_rsp_single[slot]);
      uncorrectable_step += COUNT_STEP_W'(next_rsp_valid[slot] && next_rsp_double[slot]);
    end
    for (int unsigned slot = 0; slot < PREV_SLOTS; slot++) begin
      corrected_step += COUNT_STEP_W'(prev_rsp_valid[slot] && prev_rsp_single[slot]);
      uncorrectable_step += COUNT_STEP_W'(prev_rsp_valid[slot] && prev_rsp_double[slot]);
    end
    corrected_step += COUNT_STEP_W'(state_rsp_valid[0] && state_rsp_single[0]);
    uncorrectable_step += COUNT_STEP_W'(state_rsp_valid[0] && state_rsp_double[0]);
  end

  always_comb begin
    count = '0;
    count[CNT_TICK_BACKLOG] = COUNT_STEP_W'(backlog_step);
    count[CNT_RECOMP_DROPPED] = COUNT_STEP_W'(offer_dropped);
    count[CNT_CORRECTED_ERRORS] = corrected_step;
    count[CNT_UNCORRECTABLE_ERRORS] = uncorrectable_step;
  end

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= 1'b1;
  end

  assign status.init_done = init_done_q;
  assign status.drained = state_q == ST_IDLE && !tick_active_q && backlog_q == '0 &&
      pending_valid_q == '0 && !victim_valid_q && !offer_valid_q;
  assign status.heap_wait = 1'b0;
  assign status.request_seen = 1'b0;
  assign status.pool_count = count_q;

  // Link and state RAMs
  zf_repl_ram_group #(
      .SLOTS (NEXT_SLOTS),
      .DATA_W(TAG_ID_W)
  ) u_next (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (next_valid_q),
      .req_write (next_write_q),
      .req_id    (next_id_q),
      .req_data  (next_data_q),
      .grant     (next_grant),
      .rsp_valid (next_rsp_valid),
      .rsp_data  (next_rsp_data),
      .rsp_single(next_rsp_single),
      .rsp_double(next_rsp_double)
  );

  zf_repl_ram_group #(
      .SLOTS (PREV_SLOTS),
      .DATA_W(TAG_ID_W)
  ) u_prev (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (prev_valid_q),
      .req_write (prev_write_q),
      .req_id    (prev_id_q),
      .req_data  (prev_data_q),
      .grant     (prev_grant),
      .rsp_valid (prev_rsp_valid),
      .rsp_data  (prev_rsp_data),
      .rsp_single(prev_rsp_single),
      .rsp_double(prev_rsp_double)
  );

  zf_repl_ram_group #(
      .SLOTS (STATE_SLOTS),
      .DATA_W(STATE_W)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (state_valid_q),
      .req_write (state_write_q),
      .req_id    (state_id_q),
      .req_data  (state_data_q),
      .grant     (state_grant),
      .rsp_valid (state_rsp_valid),
      .rsp_data  (state_rsp_data),
      .rsp_single(state_rsp_single),
      .rsp_double(state_rsp_double)
  );

endmodule
