// Upstream port request table

module zf_up_port_table
  import zf_pkg::*;
  import zf_up_port_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // New entries, A before B in acceptance order
    input  logic                              ins_a_valid,
    input  zf_req_idx_t                       ins_a_entry,
    input  zf_up_insert_t                     ins_a,
    // ID on the AR channel, which is the ID of every read at A
    input  logic            [    UP_ID_W-1:0] ar_id,
    input  logic                              ins_b_valid,
    input  zf_req_idx_t                       ins_b_entry,
    input  zf_up_insert_t                     ins_b,
    // Last W beat of a write
    input  logic                              wdone_valid,
    input  zf_req_idx_t                       wdone_entry,
    // Lookups to the tag pipeline
    output logic                              lookup_valid,
    input  logic                              lookup_ready,
    output zf_lookup_t                        lookup,
    output logic                              lookup_whole,
    output logic                              lookup_critical,
    // Pipeline passes and miss answers
    input  logic                              complete_valid,
    // The MSHR index of a pass is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_complete_t                      complete,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              target_done_valid,
    input  zf_target_done_t                   target_done,
    input  zf_wake_t                          wake,
    // Last R beat handshaked
    input  logic                              r_free_valid,
    input  zf_req_idx_t                       r_free_entry,
    // Write responses, held back while b_hold is set
    input  logic                              b_hold,
    output logic                              bvalid,
    input  logic                              bready,
    output logic            [    UP_ID_W-1:0] bid,
    output logic            [            1:0] bresp,
    // Maintenance step answers
    output logic                              maint_done_valid,
    input  logic                              maint_done_ready,
    output zf_maint_done_t                    maint_done,
    // Entry state for the read data path and the checker
    output logic            [REQ_ENTRIES-1:0] entry_valid,
    output logic            [REQ_ENTRIES-1:0] entry_read,
    output logic            [REQ_ENTRIES-1:0] entry_id_pred,
    output logic            [REQ_ENTRIES-1:0] entry_unsupported,
    output logic            [REQ_ENTRIES-1:0] entry_critical,
    output logic            [REQ_ENTRIES-1:0] entry_done,
    output logic            [REQ_ENTRIES-1:0] entry_done_error,
    output logic            [REQ_ENTRIES-1:0] entry_held,
    output logic            [REQ_ENTRIES-1:0] entry_wdata_done,
    output logic            [REQ_ENTRIES-1:0] entry_wake_wait,
    output logic            [REQ_ENTRIES-1:0] entry_whole,
    output logic            [    UP_ID_W-1:0] entry_id         [REQ_ENTRIES],
    output logic            [  AXI_LEN_W-1:0] entry_len        [REQ_ENTRIES],
    output zf_up_stage_e                      entry_stage      [REQ_ENTRIES],
    output zf_req_kind_e                      entry_kind       [REQ_ENTRIES],
    output zf_block_addr_t                    entry_block      [REQ_ENTRIES],
    output logic            [REQ_ENTRIES-1:0] entry_b_sent,
    output logic                              b_waiting,
    output logic                              b_sent,
    output logic                              b_free_valid,
    output zf_req_idx_t                       b_free_entry,
    output logic                              m_free_valid,
    output zf_req_idx_t                       m_free_entry
);

  localparam int unsigned N = REQ_ENTRIES;
  localparam int unsigned DONE_COUNT_W = REQ_W + 1;

  // Entry control state
  logic           [           N-1:0] valid_q;
  zf_up_stage_e                      stage_q          [     N];
  logic           [           N-1:0] held_q;
  logic           [           N-1:0] wake_wait_q;
  zf_retry_e                         retry_q          [     N];
  zf_wake_t                          seen_wake_q      [     N];
  logic           [           N-1:0] error_q;
  logic           [           N-1:0] early_q;
  logic           [           N-1:0] wdata_done_q;
  logic           [           N-1:0] b_sent_q;
  logic           [           N-1:0] id_pred_q;
  logic           [           N-1:0] id_succ_valid_q;
  zf_req_idx_t                       id_succ_q        [     N];
  logic           [           N-1:0] blk_tail_q;
  logic           [           N-1:0] blk_succ_valid_q;
  zf_req_idx_t                       blk_succ_q       [     N];

  // Entry fields, written at insertion
  zf_req_kind_e                      kind_q           [     N];
  zf_block_addr_t                    block_q          [     N];
  logic           [           N-1:0] sector_q;
  logic           [           N-1:0] critical_q;
  logic           [           N-1:0] unsupported_q;
  logic           [           N-1:0] whole_q;
  logic           [     UP_ID_W-1:0] id_q             [     N];
  logic           [   AXI_LEN_W-1:0] len_q            [     N];

  // Gated clocks of the datapath registers
  logic                              insert_clk;
  logic                              link_clk;
  logic                              b_clk;

  // Youngest entry per ID and direction
  logic           [      UP_IDS-1:0] rd_tail_valid_q;
  zf_req_idx_t                       rd_tail_q        [UP_IDS];
  logic           [      UP_IDS-1:0] wr_tail_valid_q;
  zf_req_idx_t                       wr_tail_q        [UP_IDS];

  // Derived entry state
  logic           [           N-1:0] passed;
  logic           [           N-1:0] chained;
  logic           [           N-1:0] is_read;
  logic           [           N-1:0] is_write;
  logic           [           N-1:0] eligible;
  logic           [           N-1:0] b_ready_vec;

  // Insertion links, the same-block ones resolved a cycle after insertion
  logic                              a_chain;
  logic                              b_chain;
  logic                              link_a_q;
  logic                              link_b_q;
  logic                              chain_a_q;
  logic                              chain_b_q;
  logic                              link_wait;
  zf_req_idx_t                       link_a_entry_q;
  zf_req_idx_t                       link_b_entry_q;
  zf_block_addr_t                    link_a_block_q;
  zf_block_addr_t                    link_b_block_q;
  logic                              a_read;
  logic                              a_is_read;
  logic                              b_is_write;
  logic                              a_link_ready;
  logic                              b_link_ready;
  logic           [           N-1:0] a_match;
  logic           [           N-1:0] b_match;
  logic                              ab_same_block;
  logic           [           N-1:0] pass_now;
  logic           [           N-1:0] passed_next;
  logic                              a_held;
  logic                              b_held;
  logic                              a_id_link;
  logic                              b_id_link;
  zf_req_idx_t                       a_id_tail;
  zf_req_idx_t                       b_id_tail;
  logic                              a_id_link_q;
  logic                              b_id_link_q;
  zf_req_idx_t                       a_id_tail_q;
  zf_req_idx_t                       b_id_tail_q;

  // Issue
  logic                              issue_any;
  zf_req_idx_t                       issue_pick;
  logic                              lock_q;
  zf_req_idx_t                       lock_entry_q;
  zf_req_idx_t                       issue_entry;
  logic                              lookup_fire;

  // Completions
  logic                              pass_valid;
  zf_req_idx_t                       pass_entry;
  logic                              retry_woken;
  logic           [           N-1:0] held_clear;
  logic           [           N-1:0] id_pred_clear;

  // Write responses
  logic                              b_any;
  zf_req_idx_t                       b_pick;
  logic                              b_load;
  logic                              bvalid_q;
  zf_req_idx_t                       b_entry_q;
  logic           [     UP_ID_W-1:0] bid_q;
  logic                              berror_q;

  // Maintenance answers
  logic           [DONE_COUNT_W-1:0] maint_count_q;
  logic                              maint_error_q;
  logic                              maint_finish;
  logic                              maint_take;

  // Entry classes
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      passed[e] = stage_q[e] inside {ST_PARKED, ST_DONE};
      chained[e] = valid_q[e] && blk_tail_q[e];
      is_read[e] = kind_q[e] == REQ_READ;
      is_write[e] = kind_q[e] == REQ_WRITE;
      eligible[e] = valid_q[e] && stage_q[e] == ST_WAIT && !held_q[e] && !wake_wait_q[e] &&
          (!is_write[e] || wdata_done_q[e]);
      b_ready_vec[e] = valid_q[e] && is_write[e] && !id_pred_q[e] && stage_q[e] == ST_DONE &&
          wdata_done_q[e] && !b_sent_q[e];
    end
  end

  // Pass of an entry through the pipeline: done or parked
  assign pass_valid = complete_valid && complete.outcome inside {OUTCOME_DONE, OUTCOME_PARKED};
  assign pass_entry = complete.req;

  always_comb begin
    pass_now = '0;
    if (pass_valid) pass_now[pass_entry] = 1'b1;
  end

  assign passed_next = passed | pass_now;

  // Same-block links: each new entry finds the youngest entry of its block
  assign a_chain = ins_a_valid && !ins_a.unsupported && !ins_a.whole;
  assign b_chain = ins_b_valid && !ins_b.unsupported && !ins_b.whole;

  // Compare the new blocks in the cycle after insertion, so that the 64 compares start from flops
  // and not from the address pins. Until then the new entries are not tails, so they cannot match
  // each other or be found by the next insertion too early. A new entry is held for that cycle
  // only when some tail or unresolved entry could be its predecessor, so that a request into an
  // empty table loses no cycle. The hold does not wait for the address checks either, because
  // variant U compares the whole address with the SMT size.
  assign link_wait = chained != '0 || chain_a_q || chain_b_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_a_q  <= 1'b0;
      link_b_q  <= 1'b0;
      chain_a_q <= 1'b0;
      chain_b_q <= 1'b0;
    end else begin
      link_a_q  <= ins_a_valid;
      link_b_q  <= ins_b_valid;
      chain_a_q <= a_chain;
      chain_b_q <= b_chain;
    end
  end

  // Gate the registers that load only with a new entry
  zf_clock_gate u_insert_gate (
      .clk_i        (clk),
      .enable_i     (ins_a_valid || ins_b_valid),
      .test_enable_i(1'b0),
      .clk_o        (insert_clk)
  );

  always_ff @(posedge insert_clk) begin
    if (ins_a_valid) begin
      link_a_entry_q <= ins_a_entry;
      link_a_block_q <= ins_a.block;
    end
    if (ins_b_valid) begin
      link_b_entry_q <= ins_b_entry;
      link_b_block_q <= ins_b.block;
    end
  end

  assign ab_same_block = chain_a_q && chain_b_q && link_a_block_q == link_b_block_q;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      a_match[e] = chain_a_q && chained[e] && block_q[e] == link_a_block_q;
      b_match[e] = chain_b_q && !ab_same_block && chained[e] && block_q[e] == link_b_block_q;
    end
  end

  // A new entry waits while the youngest older entry of its block has not passed
  assign a_held = |(a_match & ~passed_next);
  assign b_held = ab_same_block || |(b_match & ~passed_next);

  // Same-ID links, reads and writes apart. Whether a new entry links is decided from the
  // channel's ID before the handshake, and the handshake only selects the entry, so the
  // acceptance logic stays off the tail lookup.
  assign a_read = ins_a.kind == REQ_READ;
  assign a_is_read = ins_a_valid && a_read;
  assign b_is_write = ins_b_valid && ins_b.kind == REQ_WRITE;
  assign a_id_tail = rd_tail_q[ar_id];
  assign b_id_tail = wr_tail_q[ins_b.id];
  assign a_link_ready = a_read && rd_tail_valid_q[ar_id] &&
      !(r_free_valid && r_free_entry == a_id_tail);
  assign b_link_ready = ins_b.kind == REQ_WRITE && wr_tail_valid_q[ins_b.id] &&
      !(b_free_valid && b_free_entry == b_id_tail);
  assign a_id_link = ins_a_valid && a_link_ready;
  assign b_id_link = ins_b_valid && b_link_ready;

  // Link the old tail to its successor one cycle after insertion, from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_id_link_q <= 1'b0;
      b_id_link_q <= 1'b0;
    end else begin
      a_id_link_q <= a_id_link;
      b_id_link_q <= b_id_link;
    end
  end

  always_ff @(posedge insert_clk) begin
    if (a_id_link) a_id_tail_q <= a_id_tail;
    if (b_id_link) b_id_tail_q <= b_id_tail;
  end

  // Wake-ups and link releases
  assign retry_woken = complete.retry == RETRY_REPLAY || wake[complete.retry] ||
      seen_wake_q[complete.req][complete.retry];

  always_comb begin
    held_clear = '0;
    if (pass_valid && blk_succ_valid_q[pass_entry]) held_clear[blk_succ_q[pass_entry]] = 1'b1;
    id_pred_clear = '0;
    if (r_free_valid && id_succ_valid_q[r_free_entry]) begin
      id_pred_clear[id_succ_q[r_free_entry]] = 1'b1;
    end
    if (b_free_valid && id_succ_valid_q[b_free_entry]) begin
      id_pred_clear[id_succ_q[b_free_entry]] = 1'b1;
    end
    // A tail freed while its link is being made releases the new entry directly
    if (a_id_link_q && r_free_valid && r_free_entry == a_id_tail_q) begin
      id_pred_clear[link_a_entry_q] = 1'b1;
    end
    if (b_id_link_q && b_free_valid && b_free_entry == b_id_tail_q) begin
      id_pred_clear[link_b_entry_q] = 1'b1;
    end
  end

  // Frees of writes and maintenance steps
  assign b_free_valid = bvalid_q && bready;
  assign b_free_entry = b_entry_q;
  assign maint_finish = complete_valid && complete.outcome == OUTCOME_DONE && is_maint(
      kind_q[complete.req]
  );
  assign m_free_valid = maint_finish;
  assign m_free_entry = complete.req;

  // Issue in round-robin order; a shown lookup stays until taken. The pointer
  // moves past a pick when it is first shown, because the lock holds the pick
  // from then on, so the pointer does not wait for the pipeline's ready.
  zf_up_port_arb #(
      .N(N)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (!lock_q),
      .grant_valid(issue_any),
      .grant      (issue_pick)
  );

  assign issue_entry  = lock_q ? lock_entry_q : issue_pick;
  assign lookup_valid = lock_q || issue_any;
  assign lookup_fire  = lookup_valid && lookup_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) lock_q <= 1'b0;
    else lock_q <= lookup_valid && !lookup_ready;
  end

  always_ff @(posedge clk) begin
    if (lookup_valid && !lookup_ready) lock_entry_q <= issue_entry;
  end

  always_comb begin
    lookup = '0;
    lookup.req = issue_entry;
    lookup.kind = kind_q[issue_entry];
    lookup.block = block_q[issue_entry];
    lookup.sector = sector_q[issue_entry];
  end

  assign lookup_whole = whole_q[issue_entry];
  assign lookup_critical = critical_q[issue_entry];

  // Entry state
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (!rst_n) begin
        valid_q[e] <= 1'b0;
        stage_q[e] <= ST_WAIT;
        held_q[e] <= 1'b0;
        wake_wait_q[e] <= 1'b0;
        retry_q[e] <= RETRY_NO_MSHR;
        seen_wake_q[e] <= '0;
        error_q[e] <= 1'b0;
        early_q[e] <= 1'b0;
        wdata_done_q[e] <= 1'b0;
        b_sent_q[e] <= 1'b0;
        id_pred_q[e] <= 1'b0;
        id_succ_valid_q[e] <= 1'b0;
        blk_tail_q[e] <= 1'b0;
        blk_succ_valid_q[e] <= 1'b0;
      end else if ((ins_a_valid && ins_a_entry == REQ_W'(e)) ||
                   (ins_b_valid && ins_b_entry == REQ_W'(e))) begin
        // Start a new entry; unsupported requests are answered at once
        valid_q[e] <= 1'b1;
        wake_wait_q[e] <= 1'b0;
        seen_wake_q[e] <= '0;
        early_q[e] <= 1'b0;
        wdata_done_q[e] <= 1'b0;
        b_sent_q[e] <= 1'b0;
        id_succ_valid_q[e] <= 1'b0;
        blk_tail_q[e] <= 1'b0;
        blk_succ_valid_q[e] <= 1'b0;
        if (ins_a_valid && ins_a_entry == REQ_W'(e)) begin
          stage_q[e] <= ins_a.unsupported ? ST_DONE : ST_WAIT;
          error_q[e] <= ins_a.unsupported;
          held_q[e] <= link_wait;
          id_pred_q[e] <= a_link_ready;
        end else begin
          stage_q[e] <= ins_b.unsupported ? ST_DONE : ST_WAIT;
          error_q[e] <= ins_b.unsupported;
          held_q[e] <= link_wait || ins_a_valid;
          id_pred_q[e] <= b_link_ready;
        end
      end else begin
        // Issue, pass, retry and answer
        if (lookup_fire && issue_entry == REQ_W'(e)) begin
          stage_q[e] <= ST_PIPE;
          seen_wake_q[e] <= '0;
        end else if (stage_q[e] == ST_PIPE) begin
          seen_wake_q[e] <= seen_wake_q[e] | wake;
        end
        if (complete_valid && complete.req == REQ_W'(e)) begin
          unique case (complete.outcome)
            OUTCOME_DONE: begin
              stage_q[e] <= ST_DONE;
              error_q[e] <= complete.resp != RESP_OKAY;
            end
            OUTCOME_PARKED: begin
              if (early_q[e] || (target_done_valid && target_done.req == REQ_W'(e))) begin
                stage_q[e] <= ST_DONE;
              end else begin
                stage_q[e] <= ST_PARKED;
              end
            end
            default: begin
              stage_q[e] <= ST_WAIT;
              retry_q[e] <= complete.retry;
              wake_wait_q[e] <= !retry_woken;
            end
          endcase
        end
        // The miss engine can answer before the pass reaches the port
        if (target_done_valid && target_done.req == REQ_W'(e)) begin
          if (stage_q[e] == ST_PIPE) early_q[e] <= 1'b1;
          else stage_q[e] <= ST_DONE;
          error_q[e] <= target_done.resp != RESP_OKAY;
        end

        // Wake-up of a retried entry
        if (wake_wait_q[e] && wake[retry_q[e]]) wake_wait_q[e] <= 1'b0;

        // Links
        if (link_a_q && link_a_entry_q == REQ_W'(e)) begin
          held_q[e] <= a_held;
          blk_tail_q[e] <= chain_a_q && !ab_same_block;
          blk_succ_valid_q[e] <= ab_same_block;
        end
        if (link_b_q && link_b_entry_q == REQ_W'(e)) begin
          held_q[e] <= b_held;
          blk_tail_q[e] <= chain_b_q;
        end
        if (held_clear[e]) held_q[e] <= 1'b0;
        if (id_pred_clear[e]) id_pred_q[e] <= 1'b0;
        if (a_match[e] || b_match[e]) begin
          blk_tail_q[e] <= 1'b0;
          blk_succ_valid_q[e] <= 1'b1;
        end
        if ((a_id_link_q && a_id_tail_q == REQ_W'(e)) ||
            (b_id_link_q && b_id_tail_q == REQ_W'(e))) begin
          id_succ_valid_q[e] <= 1'b1;
        end

        // Write data and responses
        if (wdone_valid && wdone_entry == REQ_W'(e)) wdata_done_q[e] <= 1'b1;
        if (b_load && b_pick == REQ_W'(e)) b_sent_q[e] <= 1'b1;

        // Frees
        if ((r_free_valid && r_free_entry == REQ_W'(e)) ||
            (b_free_valid && b_free_entry == REQ_W'(e)) ||
            (m_free_valid && m_free_entry == REQ_W'(e))) begin
          valid_q[e] <= 1'b0;
          blk_tail_q[e] <= 1'b0;
        end
      end
    end
  end

  // Gate the successor indices, which load only in the cycle after an insertion
  zf_clock_gate u_link_gate (
      .clk_i        (clk),
      .enable_i     (link_a_q || link_b_q),
      .test_enable_i(1'b0),
      .clk_o        (link_clk)
  );

  // Successor indices and fields
  always_ff @(posedge link_clk) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (a_match[e]) blk_succ_q[e] <= link_a_entry_q;
      if (b_match[e]) blk_succ_q[e] <= link_b_entry_q;
      if (a_id_link_q && a_id_tail_q == REQ_W'(e)) id_succ_q[e] <= link_a_entry_q;
      if (b_id_link_q && b_id_tail_q == REQ_W'(e)) id_succ_q[e] <= link_b_entry_q;
    end
    if (ab_same_block) blk_succ_q[link_a_entry_q] <= link_b_entry_q;
  end

  always_ff @(posedge insert_clk) begin
    if (ins_a_valid) begin
      kind_q[ins_a_entry] <= ins_a.kind;
      block_q[ins_a_entry] <= ins_a.block;
      sector_q[ins_a_entry] <= ins_a.sector;
      critical_q[ins_a_entry] <= ins_a.critical;
      unsupported_q[ins_a_entry] <= ins_a.unsupported;
      whole_q[ins_a_entry] <= ins_a.whole;
      id_q[ins_a_entry] <= ins_a.id;
      len_q[ins_a_entry] <= ins_a.len;
    end
    if (ins_b_valid) begin
      kind_q[ins_b_entry] <= ins_b.kind;
      block_q[ins_b_entry] <= ins_b.block;
      sector_q[ins_b_entry] <= ins_b.sector;
      critical_q[ins_b_entry] <= ins_b.critical;
      unsupported_q[ins_b_entry] <= ins_b.unsupported;
      whole_q[ins_b_entry] <= ins_b.whole;
      id_q[ins_b_entry] <= ins_b.id;
      len_q[ins_b_entry] <= ins_b.len;
    end
  end

  // Youngest entry per ID; a new entry replaces a freed one of its ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_tail_valid_q <= '0;
      wr_tail_valid_q <= '0;
    end else begin
      if (r_free_valid && rd_tail_valid_q[id_q[r_free_entry]] &&
          rd_tail_q[id_q[r_free_entry]] == r_free_entry) begin
        rd_tail_valid_q[id_q[r_free_entry]] <= 1'b0;
      end
      if (b_free_valid && wr_tail_valid_q[id_q[b_free_entry]] &&
          wr_tail_q[id_q[b_free_entry]] == b_free_entry) begin
        wr_tail_valid_q[id_q[b_free_entry]] <= 1'b0;
      end
      if (a_is_read) rd_tail_valid_q[ar_id] <= 1'b1;
      if (b_is_write) wr_tail_valid_q[ins_b.id] <= 1'b1;
    end
  end

  always_ff @(posedge insert_clk) begin
    if (a_is_read) rd_tail_q[ar_id] <= ins_a_entry;
    if (b_is_write) wr_tail_q[ins_b.id] <= ins_b_entry;
  end

  // Write responses in per-ID order, one register
  zf_up_port_arb #(
      .N(N)
  ) u_b_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (b_ready_vec),
      .advance    (b_load),
      .grant_valid(b_any),
      .grant      (b_pick)
  );

  assign b_load = b_any && (!bvalid_q || bready) && !b_hold;
  assign b_waiting = b_any;
  assign b_sent = b_load;

  always_ff @(posedge clk) begin
    if (!rst_n) bvalid_q <= 1'b0;
    else if (b_load) bvalid_q <= 1'b1;
    else if (bready) bvalid_q <= 1'b0;
  end

  // Gate the response register, which loads only with a new response
  zf_clock_gate u_b_gate (
      .clk_i        (clk),
      .enable_i     (b_load),
      .test_enable_i(1'b0),
      .clk_o        (b_clk)
  );

  always_ff @(posedge b_clk) begin
    if (b_load) begin
      b_entry_q <= b_pick;
      bid_q <= id_q[b_pick];
      berror_q <= error_q[b_pick];
    end
  end

  assign bvalid = bvalid_q;
  assign bid = bid_q;
  // Hold the response at OKAY while no response is valid, because the
  // response register has no reset and the port's outputs must be known
  // from the end of reset on
  assign bresp = (bvalid_q && berror_q) ? RESP_SLVERR : RESP_OKAY;

  // Maintenance answers wait in a counter
  assign maint_take = maint_done_valid && maint_done_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_count_q <= '0;
      maint_error_q <= 1'b0;
    end else begin
      maint_count_q <= maint_count_q + DONE_COUNT_W'(maint_finish) - DONE_COUNT_W'(maint_take);
      if (maint_finish && complete.resp != RESP_OKAY) maint_error_q <= 1'b1;
      else if (maint_take && maint_count_q == DONE_COUNT_W'(1)) maint_error_q <= 1'b0;
    end
  end

  assign maint_done_valid = maint_count_q != '0;
  assign maint_done.resp  = maint_error_q ? RESP_SLVERR : RESP_OKAY;

  // Entry state out
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      entry_valid[e] = valid_q[e];
      entry_read[e] = valid_q[e] && is_read[e];
      entry_id_pred[e] = id_pred_q[e];
      entry_unsupported[e] = unsupported_q[e];
      entry_critical[e] = critical_q[e];
      entry_done[e] = stage_q[e] == ST_DONE;
      entry_done_error[e] = stage_q[e] == ST_DONE && error_q[e];
      entry_held[e] = held_q[e];
      entry_wdata_done[e] = wdata_done_q[e];
      entry_b_sent[e] = b_sent_q[e];
      entry_wake_wait[e] = wake_wait_q[e];
      entry_whole[e] = whole_q[e];
      entry_id[e] = id_q[e];
      entry_len[e] = len_q[e];
      entry_stage[e] = stage_q[e];
      entry_kind[e] = kind_q[e];
      entry_block[e] = block_q[e];
    end
  end

endmodule
