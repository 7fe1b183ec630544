// Replacement engine

module zf_repl
  import zf_pkg::*;
  import zf_repl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    zf_repl_if.repl    repl,
    zf_reclaim_if.repl reclaim,
    zf_offer_if.repl   offer,
    zf_ctrl_if.unit    ctrl
);

  localparam int unsigned STEP_MAX = 2 ** COUNT_STEP_W - 1;
  localparam int unsigned OWED_W = ERRORS_W + 2;
  localparam int unsigned BATCHES = 4;
  localparam int unsigned BATCH_W = $clog2(BATCHES + 1);
  localparam int unsigned REPORT_WORDS = 3 + LIST_WORDS;

  // Damaged words of one cycle with their tag IDs, the tag store's first
  typedef struct packed {
    logic [LIST_WORDS-1:0]           list_words;
    logic [2:0]                      tag_words;
    zf_tag_id_t [LIST_IDS-1:0]       list_ids;
    zf_tag_id_t [2:0]                tag_ids;
  } zf_repl_batch_t;

  logic                                            init_done_q;
  zf_count_steps_t                                 count_q;
  logic                                            clear;
  logic                                            enable;
  logic                                            pause;

  // Lists
  zf_repl_change_t [     CHANGES-1:0]              change;
  zf_repl_head_t   [       POOLS-1:0]              heads;
  zf_repl_count_t  [       POOLS-1:0]              pool_count;
  logic                                            quiet;
  logic                                            sweeping;
  logic            [     FETCHES-1:0]              fetch_valid;
  zf_tag_id_t      [     FETCHES-1:0]              fetch_id;
  logic                                            fetch_turn;
  logic                                            front_pop;
  logic                                            slow_ready;
  logic                                            slow_valid;
  zf_repl_slow_e                                   slow_kind;
  logic                                            ref_valid;
  logic                                            ref_space;
  logic                                            ref_applying;
  logic            [    ERRORS_W-1:0]              corrected;
  logic            [    ERRORS_W-1:0]              uncorrectable;

  // RAM ports
  logic            [     CHANGES-1:0]              next_wr_valid;
  zf_tag_id_t      [     CHANGES-1:0]              next_wr_id;
  zf_tag_id_t      [     CHANGES-1:0]              next_wr_data;
  logic            [  LIST_READS-1:0]              next_rd_valid;
  zf_tag_id_t      [  LIST_READS-1:0]              next_rd_id;
  logic            [  LIST_READS-1:0]              next_rd_grant;
  logic            [  LIST_READS-1:0]              next_rsp_valid;
  zf_tag_id_t      [  LIST_READS-1:0]              next_rsp_data;
  logic            [  LIST_READS-1:0]              next_rsp_single;
  logic            [  LIST_READS-1:0]              next_rsp_double;
  logic            [     CHANGES-1:0]              prev_wr_valid;
  zf_tag_id_t      [     CHANGES-1:0]              prev_wr_id;
  zf_repl_prev_t   [     CHANGES-1:0]              prev_wr_data;
  logic                                            prev_rd_valid;
  zf_tag_id_t                                      prev_rd_id;
  logic                                            prev_rd_grant;
  logic                                            prev_rsp_valid;
  zf_repl_prev_t                                   prev_rsp_data;
  logic                                            prev_rsp_single;
  logic                                            prev_rsp_double;
  logic            [     CHANGES-1:0]              state_wr_valid;
  zf_tag_id_t      [     CHANGES-1:0]              state_wr_id;
  logic            [     CHANGES-1:0][STATE_W-1:0] state_wr_data;
  logic            [  LIST_READS-1:0]              state_rd_valid;
  zf_tag_id_t      [  LIST_READS-1:0]              state_rd_id;
  logic            [  LIST_READS-1:0]              state_rd_grant;
  logic            [  LIST_READS-1:0]              state_rsp_valid;
  logic            [  LIST_READS-1:0][STATE_W-1:0] state_rsp_data;
  logic            [  LIST_READS-1:0]              state_rsp_single;
  logic            [  LIST_READS-1:0]              state_rsp_double;
  logic                                            next_space;
  logic                                            prev_space;
  logic                                            state_space;
  logic                                            next_empty;
  logic                                            prev_empty;
  logic                                            state_empty;

  // Sequencer, search and pending table
  zf_tag_id_t                                      lookup_id;
  zf_tag_id_t                                      lookup_next_id;
  logic                                            pending_hit;
  zf_pool_t                                        pending_pool;
  logic                                            pending_release;
  logic                                            pending_space;
  logic                                            pending_empty;
  logic                                            search_request;
  logic                                            search_decline;
  logic                                            search_active;
  logic                                            search_start;
  logic                                            search_run;
  zf_repl_change_t                                 search_change;
  logic                                            pick;
  zf_tag_id_t                                      pick_id;
  zf_pool_t                                        pick_pool;
  logic                                            search_finish;
  logic                                            backlog_step;

  // Tag store
  logic            [             1:0]              move_valid;
  logic            [             1:0]              move_pop;
  zf_repl_move_t   [             1:0]              move;
  logic                                            tag_write_valid;
  zf_tag_id_t                                      tag_write_id;
  zf_tag_t                                         tag_write_tag;
  zf_tag_t                                         victim_tag;
  logic            [    ERRORS_W-1:0]              tag_corrected;
  logic            [    ERRORS_W-1:0]              tag_uncorrectable;
  logic            [             2:0]              tag_damaged_words;
  zf_tag_id_t      [             2:0]              tag_damaged_ids;
  logic                                            tags_empty;
  logic            [    ERRORS_W-1:0]              list_corrected;
  logic            [    ERRORS_W-1:0]              list_uncorrectable;
  logic            [      OWED_W-1:0]              corrected_owed_q;
  logic            [      OWED_W-1:0]              uncorrectable_owed_q;
  logic            [      OWED_W-1:0]              corrected_total;
  logic            [      OWED_W-1:0]              uncorrectable_total;
  logic            [COUNT_STEP_W-1:0]              corrected_step;
  logic            [COUNT_STEP_W-1:0]              uncorrectable_step;
  logic            [  LIST_WORDS-1:0]              list_damaged_words;
  zf_tag_id_t      [    LIST_IDS-1:0]              list_damaged_ids;
  logic                                            seq_idle;
  logic                                            ticking;
  logic                                            engine_idle;

  logic                                            errlog_valid_q;
  zf_err_event_t                                   errlog_q;
  zf_repl_batch_t                                  arrived_q;
  logic                                            arrived_valid_q;
  zf_repl_batch_t                                  batch_q         [BATCHES];
  logic            [     BATCH_W-1:0]              batch_count_q;
  logic                                            lost_q;
  logic                                            report_load;
  logic                                            report_word;
  logic            [REPORT_WORDS-1:0]              report_words;
  logic            [REPORT_WORDS-1:0]              report_rest;
  zf_tag_id_t                                      report_id;
  logic                                            batch_done;
  logic                                            batch_push;
  logic                                            batch_refused;
  logic                                            reports_empty;

  assign clear  = ctrl.cmd.reinit;
  assign pause  = ctrl.cmd.pause;
  assign enable = init_done_q && !clear;

  zf_repl_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .enable         (enable),
      .pause          (pause),
      .op_valid       (repl.op_valid),
      .op_ready       (repl.op_ready),
      .op             (repl.op),
      .heads          (heads),
      .write_space    (next_space && prev_space && state_space && !sweeping),
      .change         (change),
      .fetch_valid    (fetch_valid),
      .fetch_turn     (fetch_turn),
      .front_pop      (front_pop),
      .fetch_id       (fetch_id),
      .slow_ready     (slow_ready),
      .slow_valid     (slow_valid),
      .slow_kind      (slow_kind),
      .ref_valid      (ref_valid),
      .ref_space      (ref_space),
      .ref_applying   (ref_applying),
      .lookup_id      (lookup_id),
      .lookup_next_id (lookup_next_id),
      .pending_hit    (pending_hit),
      .pending_pool   (pending_pool),
      .pending_release(pending_release),
      .search_request (search_request),
      .search_decline (search_decline),
      .search_active  (search_active),
      .search_change  (search_change),
      .search_start   (search_start),
      .search_run     (search_run),
      .offer_valid    (move_valid),
      .offer_pop      (move_pop),
      .offer          (move),
      .tag_write_valid(tag_write_valid),
      .tag_write_id   (tag_write_id),
      .tag_write_tag  (tag_write_tag),
      .backlog_step   (backlog_step),
      .ticking        (ticking),
      .idle           (seq_idle)
  );

  assign search_request = reclaim.reclaim_valid && pending_space;

  zf_repl_search u_search (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .pause    (pause),
      .start    (search_start),
      .step     (search_run),
      .active   (search_active),
      .heads    (heads),
      .busy_id  (repl.busy_id),
      .busy     (repl.busy),
      .change   (search_change),
      .pick     (pick),
      .pick_id  (pick_id),
      .pick_pool(pick_pool),
      .finish   (search_finish)
  );

  // End a request that finds the engine paused at once, without a victim, so
  // the allocator can acknowledge the pause as well
  assign search_decline = pause && reclaim.reclaim_valid && !search_active;
  assign reclaim.reclaim_ready = search_finish || search_decline;

  // Take the head under examination from set-local choice only while a search
  // runs or is asked for
  assign repl.busy_live = search_active || reclaim.reclaim_valid;

  zf_repl_pending u_pending (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .lookup_next_id(lookup_next_id),
      .hit           (pending_hit),
      .hit_pool      (pending_pool),
      .release_hit   (pending_release),
      .space         (pending_space),
      .pick          (pick),
      .pick_id       (pick_id),
      .pick_pool     (pick_pool),
      .pick_tag      (victim_tag),
      .victim_valid  (repl.victim_valid),
      .victim_ready  (repl.victim_ready),
      .victim        (repl.victim),
      .pending       (repl.pending),
      .empty         (pending_empty)
  );

  zf_repl_lists u_lists (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .change          (change),
      .fetch_valid     (fetch_valid),
      .fetch_turn      (fetch_turn),
      .front_pop       (front_pop),
      .fetch_id        (fetch_id),
      .slow_ready      (slow_ready),
      .slow_valid      (slow_valid),
      .slow_kind       (slow_kind),
      .ref_valid       (ref_valid),
      .ref_id          (lookup_id),
      .ref_space       (ref_space),
      .ref_applying    (ref_applying),
      .heads           (heads),
      .quiet           (quiet),
      .sweeping        (sweeping),
      .corrected       (list_corrected),
      .uncorrectable   (list_uncorrectable),
      .damaged_words   (list_damaged_words),
      .damaged_ids     (list_damaged_ids),
      .next_wr_valid   (next_wr_valid),
      .next_wr_id      (next_wr_id),
      .next_wr_data    (next_wr_data),
      .next_rd_valid   (next_rd_valid),
      .next_rd_id      (next_rd_id),
      .next_rd_grant   (next_rd_grant),
      .next_rsp_valid  (next_rsp_valid),
      .next_rsp_data   (next_rsp_data),
      .next_rsp_single (next_rsp_single),
      .next_rsp_double (next_rsp_double),
      .prev_wr_valid   (prev_wr_valid),
      .prev_wr_id      (prev_wr_id),
      .prev_wr_data    (prev_wr_data),
      .prev_rd_valid   (prev_rd_valid),
      .prev_rd_id      (prev_rd_id),
      .prev_rd_grant   (prev_rd_grant),
      .prev_rsp_valid  (prev_rsp_valid),
      .prev_rsp_data   (prev_rsp_data),
      .prev_rsp_single (prev_rsp_single),
      .prev_rsp_double (prev_rsp_double),
      .state_wr_valid  (state_wr_valid),
      .state_wr_id     (state_wr_id),
      .state_wr_data   (state_wr_data),
      .state_rd_valid  (state_rd_valid),
      .state_rd_id     (state_rd_id),
      .state_rd_grant  (state_rd_grant),
      .state_rsp_valid (state_rsp_valid),
      .state_rsp_data  (state_rsp_data),
      .state_rsp_single(state_rsp_single),
      .state_rsp_double(state_rsp_double)
  );

  zf_repl_tags u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .write_valid  (tag_write_valid),
      .write_id     (tag_write_id),
      .write_tag    (tag_write_tag),
      .search_step  (search_run),
      .pick         (pick),
      .pick_id      (pick_id),
      .victim_tag   (victim_tag),
      .head_valid   (move_valid),
      .head         (move),
      .head_pop     (move_pop),
      .offer_valid  (offer.offer_valid),
      .offer_ready  (offer.offer_ready),
      .offer        (offer.offer),
      .corrected    (tag_corrected),
      .uncorrectable(tag_uncorrectable),
      .damaged_words(tag_damaged_words),
      .damaged_ids  (tag_damaged_ids),
      .empty        (tags_empty)
  );

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) pool_count[pool] = heads[pool].count;
  end

  // Merge the damaged words of the lists and the tag store
  assign corrected = list_corrected + tag_corrected;
  assign uncorrectable = list_uncorrectable + tag_uncorrectable;

  // Link and state RAMs
  zf_repl_ram_group #(
      .READS (LIST_READS),
      .DATA_W(TAG_ID_W)
  ) u_next (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .wr_valid  (next_wr_valid),
      .wr_id     (next_wr_id),
      .wr_data   (next_wr_data),
      .wr_space  (next_space),
      .wr_empty  (next_empty),
      .rd_valid  (next_rd_valid),
      .rd_id     (next_rd_id),
      .rd_grant  (next_rd_grant),
      .rsp_valid (next_rsp_valid),
      .rsp_data  (next_rsp_data),
      .rsp_single(next_rsp_single),
      .rsp_double(next_rsp_double)
  );

  zf_repl_ram_group #(
      .READS (1),
      .DATA_W(PREV_W)
  ) u_prev (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .wr_valid  (prev_wr_valid),
      .wr_id     (prev_wr_id),
      .wr_data   (prev_wr_data),
      .wr_space  (prev_space),
      .wr_empty  (prev_empty),
      .rd_valid  (prev_rd_valid),
      .rd_id     (prev_rd_id),
      .rd_grant  (prev_rd_grant),
      .rsp_valid (prev_rsp_valid),
      .rsp_data  (prev_rsp_data),
      .rsp_single(prev_rsp_single),
      .rsp_double(prev_rsp_double)
  );

  zf_repl_ram_group #(
      .READS (LIST_READS),
      .DATA_W(STATE_W),
      .SPARE (REF_WRITES)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .wr_valid  (state_wr_valid),
      .wr_id     (state_wr_id),
      .wr_data   (state_wr_data),
      .wr_space  (state_space),
      .wr_empty  (state_empty),
      .rd_valid  (state_rd_valid),
      .rd_id     (state_rd_id),
      .rd_grant  (state_rd_grant),
      .rsp_valid (state_rsp_valid),
      .rsp_data  (state_rsp_data),
      .rsp_single(state_rsp_single),
      .rsp_double(state_rsp_double)
  );

  // Register the damaged words of a cycle, because they come late from the
  // decoders
  always_ff @(posedge clk) begin
    if (!rst_n) arrived_valid_q <= 1'b0;
    else arrived_valid_q <= tag_damaged_words != '0 || list_damaged_words != '0;
  end

  always_ff @(posedge clk) begin
    arrived_q.list_words <= list_damaged_words;
    arrived_q.tag_words  <= tag_damaged_words;
    arrived_q.list_ids   <= list_damaged_ids;
    arrived_q.tag_ids    <= tag_damaged_ids;
  end

  // Pick the head batch's lowest word. The slow operation's three words
  // share the last list ID.
  assign report_words = {batch_q[0].list_words, batch_q[0].tag_words};
  assign report_rest  = report_words & (report_words - 1'b1);

  always_comb begin
    report_id = '0;
    for (int word = REPORT_WORDS - 1; word >= 0; word--) begin
      if (report_words[word]) begin
        if (word < 3) report_id = batch_q[0].tag_ids[word];
        else if (word - 3 < LIST_IDS) report_id = batch_q[0].list_ids[word-3];
        else report_id = batch_q[0].list_ids[LIST_IDS-1];
      end
    end
  end

  // Send one word a cycle, and a lost report before the queued ones
  assign report_load = !errlog_valid_q || ctrl.errlog_ready;
  assign report_word = report_load && !lost_q && batch_count_q != '0;
  assign batch_done = report_word && report_rest == '0;
  assign batch_push = arrived_valid_q && (batch_count_q != BATCH_W'(BATCHES) || batch_done);
  assign batch_refused = arrived_valid_q && !batch_push;

  // Queue the batches, and drop one that finds the queue full with a lost report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_count_q <= '0;
      lost_q <= 1'b0;
    end else begin
      batch_count_q <= batch_count_q - BATCH_W'(batch_done) + BATCH_W'(batch_push);
      if (batch_refused) lost_q <= 1'b1;
      else if (report_load) lost_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < BATCHES; index++) begin
      logic [BATCH_W-1:0] place;
      place = batch_count_q - BATCH_W'(batch_done);
      if (batch_done && index + 1 < BATCHES) batch_q[index] <= batch_q[index+1];
      if (index == 0 && report_word && !batch_done) begin
        {batch_q[0].list_words, batch_q[0].tag_words} <= report_rest;
      end
      if (batch_push && BATCH_W'(index) == place) batch_q[index] <= arrived_q;
    end
  end

  assign reports_empty = !arrived_valid_q && batch_count_q == '0 && !lost_q && !errlog_valid_q;

  // Error log register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errlog_valid_q <= 1'b0;
    end else if (report_load) begin
      errlog_valid_q <= lost_q || batch_count_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (report_load && (lost_q || batch_count_q != '0)) begin
      errlog_q.kind   <= lost_q ? ERR_ENTRY_LOST : ERR_REPL_LINK_UNCORRECTABLE;
      errlog_q.source <= UNIT_REPL;
      errlog_q.detail <= ERR_DETAIL_W'(report_id);
      errlog_q.addr   <= '0;
    end
  end

  assign ctrl.errlog_valid = errlog_valid_q;
  assign ctrl.errlog = errlog_q;

  // Pass on at most one counter step of damaged words per cycle and carry the
  // rest, because a cycle can find more words than a step holds
  assign corrected_total = corrected_owed_q + OWED_W'(corrected);
  assign uncorrectable_total = uncorrectable_owed_q + OWED_W'(uncorrectable);
  assign corrected_step = corrected_total > OWED_W'(STEP_MAX) ? COUNT_STEP_W'(STEP_MAX) :
      COUNT_STEP_W'(corrected_total);
  assign uncorrectable_step = uncorrectable_total > OWED_W'(STEP_MAX) ?
      COUNT_STEP_W'(STEP_MAX) : COUNT_STEP_W'(uncorrectable_total);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_owed_q <= '0;
      uncorrectable_owed_q <= '0;
    end else begin
      if (corrected_total != '0) begin
        corrected_owed_q <= corrected_total - OWED_W'(corrected_step);
      end
      if (uncorrectable_total != '0) begin
        uncorrectable_owed_q <= uncorrectable_total - OWED_W'(uncorrectable_step);
      end
    end
  end

  // Register the counter steps, because the damaged-word sums come late from
  // the decoders and the counters add the steps of every unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= '0;
      count_q[CNT_TICK_BACKLOG] <= COUNT_STEP_W'(backlog_step);
      count_q[CNT_CORRECTED_ERRORS] <= corrected_step;
      count_q[CNT_UNCORRECTABLE_ERRORS] <= uncorrectable_step;
    end
  end

  assign ctrl.count = count_q;

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= 1'b1;
  end

  assign engine_idle = seq_idle && !search_active && quiet && next_empty && prev_empty &&
      state_empty && tags_empty && corrected_owed_q == '0 && uncorrectable_owed_q == '0 &&
      reports_empty;

  // Acknowledge a pause once the tick and the search in flight have ended
  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = init_done_q;
    ctrl.status.drained = engine_idle && pending_empty;
    ctrl.status.paused = pause && !ticking && !search_active;
    ctrl.status.pool_count = pool_count;
  end

endmodule
