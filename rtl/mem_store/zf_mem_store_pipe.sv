// Request pipeline: metadata lookup, decision and block transfer issue

module zf_mem_store_pipe
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enabled,
    input  zf_addr_t                 smt_base,
    input  zf_line_num_t             smt_lines,
    input  zf_addr_t                 heap_base,
    // Block requests
    input  logic                     req_valid,
    output logic                     req_ready,
    input  zf_xfer_req_t             req,
    // Write data slots and local answers
           zf_mem_store_slot_if.user slot,
    // Metadata write-back of the whole cache
           zf_maint_if.unit          store_maint,
    // Metadata cache and allocation queue
           zf_mem_store_md_if.user   md,
           zf_mem_store_hq_if.user   hq,
    // Downstream commands and metadata responses
           zf_mem_store_down_if.pipe down,
    input  zf_meta_rsp_t             meta,
    // Events
    output zf_store_event_t          front_event,
    output logic                     front_lost,
    output zf_store_event_t          lookup_event,
    output zf_store_event_t          line_event,
    output zf_store_event_t          write_event,
    output zf_md_count_t             count,
    output logic                     idle,
    output logic                     work_left
);


  // Operation queue
  logic                          ops_full;
  logic                          ops_empty;
  logic                          ops_cand_valid;
  logic          [     OP_W-1:0] ops_cand_pos;
  zf_line_num_t                  ops_cand_line;
  logic                          issue_queued;
  logic          [     OP_W-1:0] order_pos;
  zf_line_num_t                  order_line;
  logic                          order_valid;
  logic          [ OP_SLOTS-1:0] order_older;
  logic                          order_wait;
  logic                          order_park;
  zf_miss_idx_t                  order_entry;
  logic                          resolve_queued;
  zf_op_state_e                  resolve_state;
  zf_miss_idx_t                  resolve_entry;
  logic                          squash_all;
  logic                          squash_lookup;
  logic          [MD_MISSES-1:0] wake;
  logic                          decide_queued;
  logic                          fail_queued;
  logic          [     OP_W-1:0] read_pos       [3];
  zf_xfer_req_t                  read_req       [3];
  zf_data_slot_t                 read_slot      [3];
  logic                          read_missed    [3];
  logic                          miss_queued;
  logic                          head_ref_load;
  logic          [     OP_W-1:0] head_next_pos;
  zf_xfer_req_t                  head_req;

  // Maintenance steps: the metadata write-back of a whole-slice clean, and
  // the write fence that ends a clean by address
  logic                          flush_request;
  logic                          flush_ready;
  logic                          flush_done;
  logic                          fence_request;
  logic                          fence_active_q;
  logic                          fence_done;

  assign flush_request = store_maint.maint_valid && store_maint.maint.whole;
  assign fence_request = store_maint.maint_valid && !store_maint.maint.whole;

  // Acceptance
  logic accept;

  assign req_ready = enabled && !ops_full && slot.free_found;
  assign accept = req_valid && req_ready;
  assign slot.take = accept && req.write && req.size != '0;

  // Lookup stages
  logic                        issue;
  logic                        cand_replay;
  logic                        cand_prefetch;
  zf_line_num_t                cand_line;
  logic         [OP_SLOTS-1:0] lk_older_q;
  logic                        l3_valid;
  zf_op_ref_t                  l3_ref;
  zf_line_num_t                l3_line;
  logic                        lookup_empty;

  // Issue stage
  logic                        x_valid;
  logic                        x_fire;
  logic                        line_x_write;

  // Line read stages and line queue
  logic                        lq_room;
  logic                        wait_busy;
  logic                        wait_read;
  logic                        l3_read;
  zf_md_loc_t                  read_loc;
  logic                        lineq_empty;
  logic                        back_empty;

  assign back_empty = lineq_empty && !x_valid;

  // Replay of the allocation queue head
  zf_op_state_e                  replay_state_q;
  zf_miss_idx_t                  replay_entry_q;
  logic                          replay_missed_q;

  // Metadata misses and line writes
  logic                          flushing;
  logic                          flush_error;
  logic                          lines_idle;
  logic                          miss_quiet;
  logic                          line_pending;
  zf_miss_idx_t                  line_entry;
  logic                          way_reserved;
  zf_miss_idx_t                  way_entry;
  logic                          set_busy;
  zf_miss_idx_t                  set_entry;
  logic                          miss_free_found;
  logic                          miss_spare;
  zf_miss_idx_t                  miss_free_entry;
  logic          [MD_MISSES-1:0] miss_busy;
  logic                          miss_alloc;
  zf_md_loc_t                    miss_loc          [MD_MISSES];
  logic          [MD_MISSES-1:0] way_in_use;
  logic                          victim_valid;
  zf_md_loc_t                    victim_loc;
  zf_line_num_t                  victim_line;
  logic                          victim_taken;
  zf_line_num_t                  fetch_line        [MD_MISSES];
  logic          [MD_MISSES-1:0] fetch_blocked;
  logic                          line_rd_valid;
  zf_down_cmd_t                  line_rd_cmd;
  logic                          line_wr_valid;
  zf_down_cmd_t                  line_wr_cmd;
  zf_smt_line_t                  line_wr_data;
  zf_op_ref_t                    fail_ref;
  zf_xfer_req_t                  fail_req;
  zf_data_slot_t                 fail_slot;
  logic                          fail_fire;
  zf_answer_t                    fail_answer;
  logic                          miss_clean;
  zf_md_loc_t                    miss_clean_loc;
  logic                          flush_clean;
  zf_md_loc_t                    flush_clean_loc;
  logic                          flush_lookup;
  zf_line_num_t                  flush_lookup_line;
  logic                          lines_data_read;
  zf_md_loc_t                    lines_data_loc;
  logic                          drop_ready;
  logic                          ram_free;
  zf_line_num_t                  writer_line;

  zf_mem_store_ops u_ops (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .accept_req   (req),
      .accept_slot  (slot.free_slot),
      .full         (ops_full),
      .empty        (ops_empty),
      .cand_valid   (ops_cand_valid),
      .cand_pos     (ops_cand_pos),
      .cand_line    (ops_cand_line),
      .issue        (issue_queued),
      .order_pos    (order_pos),
      .order_line   (order_line),
      .order_older  (order_older),
      .order_older_q(lk_older_q),
      .order_wait   (order_wait),
      .order_park   (order_park),
      .order_entry  (order_entry),
      .resolve      (resolve_queued),
      .resolve_pos  (l3_ref.pos[OP_W-1:0]),
      .resolve_state(resolve_state),
      .resolve_entry(resolve_entry),
      .squash_all   (squash_all),
      .squash_lookup(squash_lookup),
      .wake         (wake),
      .head_load    (head_ref_load),
      .head_pos     (head_next_pos),
      .head_req     (head_req),
      .decide       (decide_queued),
      .decide_pos   (read_pos[0]),
      .fail         (fail_queued),
      .fail_pos     (read_pos[2]),
      .read_pos     (read_pos),
      .read_req     (read_req),
      .read_slot    (read_slot),
      .read_missed  (read_missed),
      .missed_valid (miss_queued),
      .missed_pos   (read_pos[1])
  );

  // Stream prefetch
  logic         prefetch_valid;
  zf_line_num_t prefetch_line;
  logic         prefetch_in_lookup;
  logic         prefetch_done;

  zf_mem_store_stream u_stream (
      .clk               (clk),
      .rst_n             (rst_n),
      .smt_lines         (smt_lines),
      .accept            (accept),
      .accept_write      (req.write),
      .accept_line       (req.block[BLOCK_ADDR_W-1:ENTRY_IDX_W]),
      .prefetch_valid    (prefetch_valid),
      .prefetch_line     (prefetch_line),
      .prefetch_in_lookup(prefetch_in_lookup),
      .spare             (miss_spare),
      .prefetch_done     (prefetch_done),
      .prefetch_end_line (l3_line),
      .cancel            (flush_request || !enabled)
  );

  // Lookup issue and stages
  zf_mem_store_lookup u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .replay_valid      (hq.replay_valid && replay_state_q == OP_WAIT),
      .replay_line       (hq.replay_head.req.block[BLOCK_ADDR_W-1:ENTRY_IDX_W]),
      .prefetch_valid    (prefetch_valid),
      .prefetch_line     (prefetch_line),
      .ops_valid         (ops_cand_valid),
      .ops_pos           (ops_cand_pos),
      .ops_line          (ops_cand_line),
      .flush_valid       (flush_request),
      .hold              (flushing || md.install_valid),
      .squash_all        (squash_all),
      .squash_lookup     (squash_lookup),
      .issue             (issue),
      .issue_replay      (cand_replay),
      .issue_prefetch    (cand_prefetch),
      .issue_line        (cand_line),
      .order_pos         (order_pos),
      .order_line        (order_line),
      .order_valid       (order_valid),
      .order_older       (order_older),
      .older             (lk_older_q),
      .end_valid         (l3_valid),
      .end_ref           (l3_ref),
      .end_line          (l3_line),
      .prefetch_in_lookup(prefetch_in_lookup),
      .empty             (lookup_empty)
  );

  assign issue_queued = issue && !cand_replay && !cand_prefetch;

  // Lookup result
  zf_block_addr_t l3_block;
  logic           l3_live;
  logic           l3_missed;
  logic           ram_taken;
  logic           l3_hit_go;
  logic           l3_no_room;
  logic           l3_counts_miss;

  assign read_pos[1] = l3_ref.pos[OP_W-1:0];
  assign l3_block = l3_ref.prefetch ? {l3_line, ENTRY_IDX_W'(0)}
      : l3_ref.replay ? hq.replay_head.req.block : read_req[1].block;
  assign l3_missed = l3_ref.replay ? replay_missed_q : read_missed[1];
  assign l3_live = l3_valid && md.result_valid && !squash_all;


  // An install, an entry update or a victim read takes the data RAM first.
  // A hit that finds it taken waits one cycle in the wait register instead
  // of looking up again.
  assign ram_taken = md.install_valid || md.update_valid || victim_taken;

  // Outcome: pass to the line read, park on a line miss, or look up again
  always_comb begin
    l3_hit_go = 1'b0;
    l3_no_room = 1'b0;
    l3_counts_miss = 1'b0;
    miss_alloc = 1'b0;
    resolve_state = OP_WAIT;
    resolve_entry = '0;
    if (l3_ref.prefetch) begin
      // A prefetch only fetches a missing line, and leaves spare entries
      miss_alloc = !md.result_hit && !line_pending && !set_busy && miss_spare;
    end else if (line_pending) begin
      resolve_state  = OP_PARK;
      resolve_entry  = line_entry;
      l3_counts_miss = 1'b1;
    end else if (order_park && miss_busy[order_entry]) begin
      resolve_state = OP_PARK;
      resolve_entry = order_entry;
    end else if (order_wait || order_park) begin
      resolve_state = OP_WAIT;
    end else if (md.result_hit && way_reserved) begin
      resolve_state  = OP_PARK;
      resolve_entry  = way_entry;
      l3_counts_miss = 1'b1;
    end else if (md.result_hit) begin
      l3_hit_go = lq_room && (!wait_busy || wait_read);
      l3_no_room = !l3_hit_go;
      resolve_state = l3_hit_go ? OP_PAST : OP_WAIT;
    end else if (set_busy) begin
      resolve_state  = OP_PARK;
      resolve_entry  = set_entry;
      l3_counts_miss = 1'b1;
    end else begin
      // With every entry busy the op waits on entry 0
      resolve_state = OP_PARK;
      resolve_entry = miss_free_found ? miss_free_entry : '0;
      miss_alloc = miss_free_found;
      l3_counts_miss = 1'b1;
    end
    if (!l3_live) begin
      l3_hit_go = 1'b0;
      l3_no_room = 1'b0;
      l3_counts_miss = 1'b0;
      miss_alloc = 1'b0;
    end
  end

  // A prefetch lookup ends when its line is there, on its way or taken; it
  // is tried again when it found no spare entry or a busy set

  assign prefetch_done = l3_live && l3_ref.prefetch && (md.result_hit || line_pending || miss_alloc);

  // A hit that finds no room starts again together with the lookups behind
  // it, so that younger ops do not take the room ahead of it
  assign squash_lookup = l3_no_room;

  assign resolve_queued = l3_live && !l3_ref.replay && !l3_ref.prefetch;
  // An op counts as a miss at its first lookup that misses, and otherwise
  // as a hit when it passes the decision. A hit whose line is then dropped
  // as damaged looks up again and misses, so it counts as that miss.
  assign miss_queued = resolve_queued && l3_counts_miss;

  // Oldest op with its line
  logic                                  d_valid;
  zf_op_ref_t                            d_ref;
  zf_line_num_t                          d_line_num;
  zf_md_way_t                            d_way;
  zf_smt_line_t                          d_line;
  logic                                  d_corrected;
  logic           [ENTRIES_PER_LINE-1:0] d_damaged;
  zf_block_addr_t                        d_block;
  logic                                  d_done;
  logic                                  drop_start;
  zf_md_loc_t                            drop_loc;
  zf_smt_line_t                          drop_data;
  logic                                  bad_fill;

  // Line read and line queue
  zf_mem_store_lineq u_lineq (
      .clk           (clk),
      .rst_n         (rst_n),
      .squash_all    (squash_all),
      .hit_go        (l3_hit_go),
      .hit_ref       (l3_ref),
      .hit_line      (l3_line),
      .hit_way       (md.result_way),
      .wait_busy     (wait_busy),
      .room          (lq_room),
      .ram_taken     (ram_taken),
      .hit_read      (l3_read),
      .wait_read     (wait_read),
      .read_loc      (read_loc),
      .data_valid    (md.data_valid),
      .data_line     (md.data_line),
      .data_corrected(md.data_corrected),
      .data_damaged  (md.data_damaged_entries),
      .head_valid    (d_valid),
      .head_ref      (d_ref),
      .head_ref_load (head_ref_load),
      .head_next_pos (head_next_pos),
      .head_line_num (d_line_num),
      .head_way      (d_way),
      .head_line     (d_line),
      .head_corrected(d_corrected),
      .head_damaged  (d_damaged),
      .head_done     (d_done),
      .update_valid  (md.update_valid),
      .update_loc    (md.update_loc),
      .update_line   (md.update_line),
      .miss_loc      (miss_loc),
      .way_in_use    (way_in_use),
      .empty         (lineq_empty)
  );

  assign read_pos[0] = d_ref.pos[OP_W-1:0];

  zf_mem_store_decide u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .heap_base        (heap_base),
      .d_valid          (d_valid),
      .d_replay         (d_ref.replay),
      .op_req           (head_req),
      .op_slot          (read_slot[0]),
      .d_line           (d_line),
      .d_loc            ('{set: d_line_num[MD_SET_W-1:0], way: d_way}),
      .d_damaged_entries(d_damaged),
      .hold             (md.install_valid || flushing),
      .d_done           (d_done),
      .d_block          (d_block),
      .drop_ready       (drop_ready),
      .drop_start       (drop_start),
      .drop_loc         (drop_loc),
      .drop_data        (drop_data),
      .md_update        (md.update_valid),
      .md_update_loc    (md.update_loc),
      .md_update_line   (md.update_line),
      .hq               (hq),
      .slot             (slot),
      .fail_fire        (fail_fire),
      .fail_answer      (fail_answer),
      .fail_release     (fail_req.write && fail_req.size != '0),
      .fail_slot        (fail_slot),
      .x_fire           (x_fire),
      .line_rd_valid    (line_rd_valid),
      .line_rd_cmd      (line_rd_cmd),
      .line_wr_valid    (line_wr_valid),
      .line_wr_cmd      (line_wr_cmd),
      .line_wr_data     (line_wr_data),
      .line_query       (writer_line),
      .line_x_write     (line_x_write),
      .down             (down),
      .bad_fill         (bad_fill),
      .x_valid          (x_valid)
  );

  assign decide_queued = d_done && !d_ref.replay;

  // A damaged line is dropped, and the ops past the lookup look up again
  assign squash_all = drop_start;
  assign md.drop_valid = drop_start;
  assign md.drop_loc = drop_loc;

  // Replay state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_state_q  <= OP_WAIT;
      replay_missed_q <= 1'b0;
    end else begin
      if (squash_all && replay_state_q inside {OP_LOOK, OP_PAST}) replay_state_q <= OP_WAIT;
      if (squash_lookup && replay_state_q == OP_LOOK) replay_state_q <= OP_WAIT;
      if (replay_state_q == OP_PARK && wake[replay_entry_q]) replay_state_q <= OP_WAIT;
      if (issue && cand_replay) replay_state_q <= OP_LOOK;
      if (l3_live && l3_ref.replay) begin
        if (resolve_state == OP_PARK && wake[resolve_entry]) replay_state_q <= OP_WAIT;
        else replay_state_q <= resolve_state;
        if (l3_counts_miss) replay_missed_q <= 1'b1;
      end
      if (hq.replay_done || hq.replay_error) begin
        replay_state_q  <= OP_WAIT;
        replay_missed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l3_live && l3_ref.replay && resolve_state == OP_PARK) replay_entry_q <= resolve_entry;
  end

  // Line misses
  assign read_pos[2] = fail_ref.pos[OP_W-1:0];
  assign fail_req = fail_ref.replay ? hq.replay_head.req : read_req[2];
  assign fail_slot = fail_ref.replay ? hq.replay_head.slot : read_slot[2];
  assign fail_queued = fail_fire && !fail_ref.replay && !fail_ref.prefetch;
  assign hq.replay_error = fail_fire && fail_ref.replay;
  assign ram_free = !md.install_valid && !md.update_valid;

  zf_mem_store_miss u_miss (
      .clk             (clk),
      .rst_n           (rst_n),
      .smt_base        (smt_base),
      .query_line      (l3_line),
      .query_next_valid(order_valid),
      .query_next_line (order_line),
      .query_way       (md.result_way),
      .line_pending    (line_pending),
      .line_entry      (line_entry),
      .way_reserved    (way_reserved),
      .way_entry       (way_entry),
      .set_busy        (set_busy),
      .set_entry       (set_entry),
      .free_found      (miss_free_found),
      .free_entry      (miss_free_entry),
      .spare           (miss_spare),
      .busy            (miss_busy),
      .wake            (wake),
      .alloc           (miss_alloc),
      .alloc_ref       (l3_ref),
      .alloc_victim    (md.result_victim),
      .alloc_victim_tag(md.result_row[md.result_victim]),
      .entry_loc       (miss_loc),
      .way_in_use      (way_in_use),
      .hold            (flushing),
      .dirty_ways      (md.dirty_ways),
      .victim_valid    (victim_valid),
      .victim_loc      (victim_loc),
      .victim_line     (victim_line),
      .victim_taken    (victim_taken),
      .fetch_line      (fetch_line),
      .fetch_blocked   (fetch_blocked),
      .line_rd_valid   (line_rd_valid),
      .rd_ready        (down.rd_ready),
      .line_rd_cmd     (line_rd_cmd),
      .meta_r_valid    (meta.r_valid),
      .meta_r_id       (meta.r_id),
      .meta_r_data     (meta.r_data),
      .meta_r_error    (meta.r_error),
      .meta_r_decerr   (meta.r_decerr),
      .md_install      (md.install_valid),
      .md_install_loc  (md.install_loc),
      .md_install_tag  (md.install_tag),
      .md_install_line (md.install_line),
      .fail_ref        (fail_ref),
      .fail_req        (fail_req),
      .fail_slot       (fail_slot),
      .fail_fire       (fail_fire),
      .fail_answer     (fail_answer),
      .answer_ready_r  (slot.answer_ready_r),
      .answer_ready_b  (slot.answer_ready_b),
      .slot_filled     (slot.filled),
      .md_clean        (miss_clean),
      .md_clean_loc    (miss_clean_loc),
      .event_out       (line_event),
      .quiet           (miss_quiet)
  );

  // A line is written only after the block writes of its blocks, including
  // one that waits in the issue stage
  logic line_writes_pending;

  assign down.query_line = writer_line;
  assign line_writes_pending = down.line_busy || line_x_write;

  zf_mem_store_lines u_lines (
      .clk                 (clk),
      .rst_n               (rst_n),
      .smt_base            (smt_base),
      .victim_valid        (victim_valid),
      .victim_loc          (victim_loc),
      .victim_line         (victim_line),
      .ram_free            (ram_free),
      .victim_taken        (victim_taken),
      .drop_ready          (drop_ready),
      .drop_valid          (drop_start),
      .drop_dirty          (md.dirty_ways[drop_loc]),
      .drop_line           (d_line_num),
      .drop_data           (drop_data),
      .flush_valid         (flush_request),
      .flush_allowed       (ops_empty && lookup_empty && back_empty && miss_quiet),
      .flush_ready         (flush_ready),
      .flush_done          (flush_done),
      .flush_done_ready    (store_maint.maint_done_ready),
      .flush_error         (flush_error),
      .flushing            (flushing),
      .md_lookup           (flush_lookup),
      .md_lookup_line      (flush_lookup_line),
      .md_result_valid     (md.result_valid),
      .md_result_row       (md.result_row),
      .md_result_dirty_ways(md.result_dirty_ways),
      .md_data_read        (lines_data_read),
      .md_data_loc         (lines_data_loc),
      .md_data_valid       (md.data_valid),
      .md_data_line        (md.data_line),
      .md_data_damaged     (md.data_damaged_entries),
      .md_clean            (flush_clean),
      .md_clean_loc        (flush_clean_loc),
      .fetch_line          (fetch_line),
      .fetch_load          (miss_alloc ? MD_MISSES'(1) << miss_free_entry : '0),
      .fetch_load_line     (l3_line),
      .fetch_blocked       (fetch_blocked),
      .line_wr_valid       (line_wr_valid),
      .wr_ready            (down.wr_ready),
      .line_wr_cmd         (line_wr_cmd),
      .line_wr_data        (line_wr_data),
      .query_line          (writer_line),
      .line_busy           (line_writes_pending),
      .meta_b_valid        (meta.b_valid),
      .meta_b_id           (meta.b_id),
      .meta_b_error        (meta.b_error),
      .meta_b_decerr       (meta.b_decerr),
      .event_valid         (write_event.valid),
      .event_addr          (write_event.addr),
      .event_detail        (write_event.detail),
      .idle                (lines_idle)
  );

  // Metadata cache commands
  assign md.lookup_valid = issue || flush_lookup;
  assign md.lookup_line = flushing ? flush_lookup_line : cand_line;

  // Data RAM reads, which also set the pseudo-LRU bits of a hit
  assign md.data_read = wait_read || l3_read || lines_data_read;
  assign md.data_loc = lines_data_read ? lines_data_loc : read_loc;

  assign md.touch_valid = wait_read || l3_read || md.install_valid;
  assign md.touch_loc = md.install_valid ? md.install_loc : read_loc;

  assign md.clean_valid = miss_clean || flush_clean;
  assign md.clean_loc = miss_clean ? miss_clean_loc : flush_clean_loc;

  // Fence: taken at once, answered when the block writes issued before it
  // have their response. A write-back is answered at its issue, so the
  // clean that caused it is complete only after the fence.
  assign down.fence_start = fence_request && !fence_active_q;
  assign fence_done = fence_active_q && down.fence_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) fence_active_q <= 1'b0;
    else if (down.fence_start) fence_active_q <= 1'b1;
    else if (fence_done && store_maint.maint_done_ready) fence_active_q <= 1'b0;
  end

  // Maintenance answers
  assign store_maint.maint_ready = store_maint.maint.whole ? flush_ready : !fence_active_q;
  assign store_maint.maint_done_valid = flush_done || fence_done;
  assign store_maint.maint_done.resp = flush_done && flush_error ? RESP_SLVERR : RESP_OKAY;

  // Events and counters
  assign write_event.kind = ERR_WRITE_BACK_DOWNSTREAM;

  // Damaged cached entries are logged with the address of their SMT line
  zf_line_num_t                   front_line;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ENTRY_IDX_W-1:0] unused_entry_bits;
  assign unused_entry_bits = d_block[ENTRY_IDX_W-1:0] ^ l3_block[ENTRY_IDX_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // The decision and the lookup can each find a damaged entry in the same
  // cycle, so each has a report of its own
  logic         front_valid;
  logic         lookup_valid;
  zf_line_num_t lookup_line;
  logic [ENTRY_IDX_W:0] front_count;

  // Every damaged entry of a dropped line is an error of its own
  assign front_valid = drop_start || bad_fill;
  assign front_count = drop_start ? (ENTRY_IDX_W + 1)'($countones(d_damaged)) : (ENTRY_IDX_W + 1)'(1);
  assign front_line = d_block[BLOCK_ADDR_W-1:ENTRY_IDX_W];
  assign lookup_valid = l3_live && md.result_damaged && (resolve_state != OP_WAIT || l3_ref.prefetch);
  assign lookup_line = l3_block[BLOCK_ADDR_W-1:ENTRY_IDX_W];

  // Register the lines, then add the SMT base in a cycle of its own, so that
  // neither the decision nor the add runs into the log register
  logic         front_valid_q;
  zf_line_num_t front_line_q;
  logic [ENTRY_IDX_W:0] front_count_q;
  logic         front_event_valid_q;
  zf_addr_t     front_event_addr_q;
  logic [ENTRY_IDX_W:0] front_repeat_q;
  logic         front_event_free;
  logic         front_move;
  logic         front_lost_q;
  logic         lookup_valid_q;
  zf_line_num_t lookup_line_q;
  logic         lookup_event_valid_q;
  zf_addr_t     lookup_event_addr_q;

  // Offer a line's report once for each of its damaged entries, one a cycle,
  // which the event collector takes at once for this source. The line stage
  // holds the next report meanwhile. A third report that comes while the line
  // stage holds is dropped, and the collector is told so that OVERFLOW is set.
  assign front_event_free = !front_event_valid_q || front_repeat_q == (ENTRY_IDX_W + 1)'(1);
  assign front_move = front_valid_q && front_event_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_valid_q <= 1'b0;
      front_event_valid_q <= 1'b0;
      front_lost_q <= 1'b0;
      lookup_valid_q <= 1'b0;
      lookup_event_valid_q <= 1'b0;
    end else begin
      front_valid_q <= front_valid || (front_valid_q && !front_move);
      front_lost_q <= front_valid && front_valid_q && !front_move;
      if (front_move) front_event_valid_q <= 1'b1;
      else if (front_event_free) front_event_valid_q <= 1'b0;
      lookup_valid_q <= lookup_valid;
      lookup_event_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (front_valid && (!front_valid_q || front_move)) begin
      front_line_q  <= front_line;
      front_count_q <= front_count;
    end
    if (front_move) begin
      front_event_addr_q <= smt_base + ADDR_W'({front_line_q, 5'b0});
      front_repeat_q <= front_count_q;
    end else if (front_event_valid_q) begin
      front_repeat_q <= front_repeat_q - 1'b1;
    end
    if (lookup_valid) lookup_line_q <= lookup_line;
    if (lookup_valid_q) lookup_event_addr_q <= smt_base + ADDR_W'({lookup_line_q, 5'b0});
  end

  assign front_event.valid = front_event_valid_q;
  assign front_lost = front_lost_q;
  assign front_event.kind = ERR_MDCACHE_UNCORRECTABLE;
  assign front_event.detail = '0;
  assign front_event.addr = front_event_addr_q;

  assign lookup_event.valid = lookup_event_valid_q;
  assign lookup_event.kind = ERR_MDCACHE_UNCORRECTABLE;
  assign lookup_event.detail = '0;
  assign lookup_event.addr = lookup_event_addr_q;

  // Register the counter steps here, next to the decision and the lookup
  // end that make them, so that no step runs through a port
  zf_md_count_t count_next;

  assign count_next.hit = d_done && !(d_ref.replay ? replay_missed_q : read_missed[0]);
  assign count_next.miss = l3_counts_miss && !l3_missed;
  assign count_next.corrected = (l3_live && (resolve_state != OP_WAIT || l3_ref.prefetch)
      && md.result_corrected)
      || (d_done && d_corrected);
  assign count_next.uncorrectable = 3'(lookup_valid) + (front_valid ? 3'(front_count) : 3'(0));

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else count <= count_next;
  end

  assign idle = ops_empty && lookup_empty && back_empty && miss_quiet && lines_idle
      && !prefetch_valid;

  // Work that will still reach the metadata cache or move an SMT line. A sent
  // line write counts until its response, because the response can log an
  // error and the line transfer must end before the idle pause.
  assign work_left = !ops_empty || !lookup_empty || !back_empty || !miss_quiet || !lines_idle
      || prefetch_valid;

  // The victim is read back from the dirty flags, so the lookup copies are
  // unused, a prefetch never reaches the decision, and a step is told apart
  // only by its whole flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [MD_WAYS-1:0] unused_valid_ways;
  logic                        unused_victim_dirty;
  logic                        unused_decide_prefetch;
  zf_maint_cmd_t               unused_maint;
  assign unused_maint           = store_maint.maint;
  assign unused_valid_ways      = md.result_valid_ways;
  assign unused_victim_dirty    = md.result_victim_dirty;
  assign unused_decide_prefetch = d_ref.prefetch;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
