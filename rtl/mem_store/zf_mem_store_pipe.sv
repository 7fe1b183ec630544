// Request pipeline: metadata lookup, decision and block transfer issue

module zf_mem_store_pipe
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            enabled,
    input  zf_addr_t                        smt_base,
    input  zf_addr_t                        heap_base,
    // Block requests
    input  logic                            req_valid,
    output logic                            req_ready,
    input  zf_xfer_req_t                    req,
    // Write data slots
    input  logic                            slot_free_found,
    input  zf_data_slot_t                   slot_free,
    output logic                            slot_take,
    input  logic                            slot_receiving,
    input  logic           [DATA_SLOTS-1:0] slot_filled,
    output logic                            slot_release,
    output zf_data_slot_t                   slot_release_idx,
    output zf_data_slot_t                   write_slot,
    // Local answers
    output logic                            answer_valid,
    output zf_answer_t                      answer,
    input  logic                            answer_ready_r,
    input  logic                            answer_ready_b,
    // Metadata write-back of the whole cache
    input  logic                            flush_valid,
    output logic                            flush_ready,
    output logic                            flush_done,
    input  logic                            flush_done_ready,
    output logic                            flush_error,
    // Metadata cache
    output logic                            md_lookup,
    output zf_line_num_t                    md_lookup_line,
    input  logic                            md_result_valid,
    input  logic                            md_result_hit,
    input  zf_md_way_t                      md_result_way,
    input  zf_md_way_t                      md_result_victim,
    input  logic                            md_result_victim_dirty,
    input  zf_md_row_t                      md_result_row,
    input  logic           [   MD_WAYS-1:0] md_result_valid_ways,
    input  logic           [   MD_WAYS-1:0] md_result_dirty_ways,
    input  logic                            md_result_corrected,
    input  logic                            md_result_damaged,
    output logic                            md_data_read,
    output zf_md_set_t                      md_data_set,
    output zf_md_way_t                      md_data_way,
    input  logic                            md_data_valid,
    input  zf_smt_line_t                    md_data_line,
    input  logic                            md_data_corrected,
    input  logic                            md_data_damaged,
    output logic                            md_update,
    output zf_md_set_t                      md_update_set,
    output zf_md_way_t                      md_update_way,
    output zf_smt_line_t                    md_update_line,
    output logic                            md_install,
    output zf_md_set_t                      md_install_set,
    output zf_md_way_t                      md_install_way,
    output zf_md_tag_t                      md_install_tag,
    output zf_smt_line_t                    md_install_line,
    output logic                            md_clean,
    output zf_md_set_t                      md_clean_set,
    output zf_md_way_t                      md_clean_way,
    output logic                            md_drop,
    output zf_md_set_t                      md_drop_set,
    output zf_md_way_t                      md_drop_way,
    output logic                            md_touch,
    output zf_md_set_t                      md_touch_set,
    output zf_md_way_t                      md_touch_way,
    input  logic                            md_probe_dirty,
    output zf_md_set_t                      md_probe_set,
    output zf_md_way_t                      md_probe_way,
    // Allocation queue
    output logic                            hq_push,
    output zf_xfer_req_t                    hq_push_req,
    output zf_data_slot_t                   hq_push_slot,
    output logic                            hq_push_need_run,
    output zf_cap_t                         hq_push_cap,
    output zf_cap_t                         hq_push_old_cap,
    output zf_run_t                         hq_push_old_base,
    output zf_block_addr_t                  hq_query_block,
    input  logic                            hq_match,
    input  zf_data_slot_t                   hq_match_slot,
    input  zf_size_t                        hq_match_size,
    input  logic                            replay_valid,
    input  zf_xfer_req_t                    replay_req,
    input  zf_data_slot_t                   replay_slot,
    input  logic                            replay_have_run,
    input  zf_run_t                         replay_run,
    input  zf_cap_t                         replay_cap,
    output logic                            replay_done,
    output logic                            replay_error,
    output logic                            replay_need_run,
    output zf_cap_t                         replay_done_cap,
    output zf_cap_t                         replay_old_cap,
    output zf_run_t                         replay_old_base,
    // Downstream commands
    output logic                            rd_valid,
    input  logic                            rd_ready,
    output logic           [ DOWN_ID_W-1:0] rd_id,
    output zf_addr_t                        rd_addr,
    output logic           [ SEG_IDX_W-1:0] rd_len,
    output logic                            rd_track,
    output logic                            wr_valid,
    input  logic                            wr_ready,
    output logic           [ DOWN_ID_W-1:0] wr_id,
    output zf_addr_t                        wr_addr,
    output logic           [ SEG_IDX_W-1:0] wr_len,
    output logic                            wr_line,
    output zf_smt_line_t                    wr_line_data,
    output logic                            wr_track,
    output zf_run_t                         check_base,
    output zf_run_t                         check_end,
    output logic                            check_write,
    output zf_block_addr_t                  track_block,
    input  logic                            hazard,
    output zf_line_num_t                    query_line,
    input  logic                            line_busy,
    input  logic                            meta_r_valid,
    input  logic           [ DOWN_ID_W-1:0] meta_r_id,
    input  zf_seg_data_t                    meta_r_data,
    input  logic                            meta_r_error,
    input  logic                            meta_b_valid,
    input  logic           [ DOWN_ID_W-1:0] meta_b_id,
    input  logic                            meta_b_error,
    // Events
    output logic                            front_event_valid,
    output zf_err_kind_e                    front_event_kind,
    output zf_addr_t                        front_event_addr,
    output logic                            line_event_valid,
    output zf_err_kind_e                    line_event_kind,
    output zf_addr_t                        line_event_addr,
    output logic                            count_hit,
    output logic                            count_miss,
    output logic                            count_corrected,
    output logic                            count_uncorrectable,
    output logic                            idle
);

  typedef enum logic [1:0] {
    X_READ,
    X_WRITE,
    X_ANSWER
  } x_kind_e;

  localparam int unsigned LOOKUP_STAGES = 3;
  localparam int unsigned READ_STAGES = 2;

  // Operation queue, in arrival order
  zf_xfer_req_t                 op_req_q    [OP_SLOTS];
  zf_data_slot_t                op_slot_q   [OP_SLOTS];
  logic          [OP_SLOTS-1:0] op_missed_q;
  logic          [      OP_W:0] head_q;
  logic          [      OP_W:0] issue_q;
  logic          [      OP_W:0] tail_q;
  logic                         queue_full;
  logic                         queue_empty;

  assign queue_full  = (tail_q - head_q) == (OP_W + 1)'(OP_SLOTS);
  assign queue_empty = tail_q == head_q;

  // Replay of the allocation queue head
  logic                                  replay_issued_q;
  logic                                  replay_missed_q;

  // Squash and restart requests
  logic                                  squash_lookup;
  logic                                  squash_all;
  logic                                  front_run;

  // Lookup stages
  logic         [       LOOKUP_STAGES:1] lk_valid_q;
  zf_op_ref_t                            lk_ref_q         [LOOKUP_STAGES+1];
  zf_line_num_t                          lk_line_q        [LOOKUP_STAGES+1];
  logic         [       LOOKUP_STAGES:1] lk_writer_q;

  // Line read stages
  logic         [         READ_STAGES:1] rd_stage_valid_q;
  zf_op_ref_t                            rd_ref_q         [  READ_STAGES+1];
  zf_line_num_t                          rd_line_q        [  READ_STAGES+1];
  zf_md_way_t                            rd_way_q         [  READ_STAGES+1];
  logic         [         READ_STAGES:1] rd_writer_q;

  // Ops with their line, waiting for the decision
  logic         [        LINE_QUEUE-1:0] lq_valid_q;
  zf_op_ref_t                            lq_ref_q         [     LINE_QUEUE];
  zf_line_num_t                          lq_line_num_q    [     LINE_QUEUE];
  zf_md_way_t                            lq_way_q         [     LINE_QUEUE];
  logic         [        LINE_QUEUE-1:0] lq_writer_q;
  zf_smt_line_t                          lq_data_q        [     LINE_QUEUE];
  logic         [        LINE_QUEUE-1:0] lq_corrected_q;
  logic         [        LINE_QUEUE-1:0] lq_damaged_q;
  logic         [$clog2(LINE_QUEUE)-1:0] lq_head_q;
  logic         [$clog2(LINE_QUEUE)-1:0] lq_tail_q;
  logic         [  $clog2(LINE_QUEUE):0] lq_count;

  always_comb begin
    lq_count = '0;
    for (int unsigned entry = 0; entry < LINE_QUEUE; entry++) begin
      lq_count = lq_count + ($clog2(LINE_QUEUE) + 1)'(lq_valid_q[entry]);
    end
  end

  // Issue stage
  logic                           x_valid_q;
  logic                           x_checked_q;
  x_kind_e                        x_kind_q;
  zf_xfer_id_t                    x_id_q;
  zf_block_addr_t                 x_block_q;
  zf_data_slot_t                  x_slot_q;
  logic                           x_release_q;
  zf_run_t                        x_base_q;
  zf_run_t                        x_end_q;
  zf_addr_t                       x_addr_q;
  logic           [SEG_IDX_W-1:0] x_len_q;
  zf_answer_t                     x_answer_q;
  logic                           x_fire;
  logic                           x_free;
  logic                           x_port;

  // Miss sequence state
  logic                           miss_idle;
  logic                           miss_quiet;
  logic                           miss_decide_open;
  zf_op_ref_t                     miss_ref;
  zf_xfer_req_t                   miss_req;
  zf_data_slot_t                  miss_slot;
  logic                           miss_answer_fire;
  zf_answer_t                     miss_answer;
  logic                           miss_lookup;
  zf_line_num_t                   miss_lookup_line;
  logic                           miss_data_read;
  zf_md_set_t                     miss_data_set;
  zf_md_way_t                     miss_data_way;
  logic                           line_rd_valid;
  zf_addr_t                       line_rd_addr;
  logic                           line_wr_valid;
  zf_addr_t                       line_wr_addr;
  zf_smt_line_t                   line_wr_data;

  // Drained below the lookup
  logic                           back_empty;

  assign back_empty = rd_stage_valid_q == '0 && lq_valid_q == '0 && !x_valid_q;

  // Acceptance
  logic accept;

  // Requests are still taken while a metadata write-back waits, which then
  // starts once they have passed the decision
  assign req_ready = enabled && !queue_full && !slot_receiving && slot_free_found;
  assign accept = req_valid && req_ready;
  assign slot_take = accept && req.write && req.size != '0;

  always_ff @(posedge clk) begin
    if (accept) begin
      op_req_q[tail_q[OP_W-1:0]]  <= req;
      op_slot_q[tail_q[OP_W-1:0]] <= slot_free;
    end
  end

  // Lookup issue
  logic         cand_valid;
  zf_op_ref_t   cand;
  zf_line_num_t cand_line;
  logic         cand_writer;
  logic         interlock;
  logic         issue;

  always_comb begin
    cand_valid = 1'b0;
    cand = '{replay: 1'b0, pos: issue_q};
    cand_line = op_req_q[issue_q[OP_W-1:0]].block[BLOCK_ADDR_W-1:ENTRY_IDX_W];
    cand_writer = op_req_q[issue_q[OP_W-1:0]].write;
    if (replay_valid && !replay_issued_q && !flush_valid) begin
      cand_valid  = 1'b1;
      cand.replay = 1'b1;
      cand_line   = replay_req.block[BLOCK_ADDR_W-1:ENTRY_IDX_W];
      cand_writer = 1'b1;
    end else if (issue_q != tail_q) begin
      cand_valid = 1'b1;
    end
  end


  // A later op of a line waits until every earlier write to it has updated
  // the cached line, so a line read never needs forwarding
  always_comb begin
    interlock = 1'b0;
    for (int unsigned stage = 1; stage <= LOOKUP_STAGES; stage++) begin
      if (lk_valid_q[stage] && lk_writer_q[stage] && lk_line_q[stage] == cand_line)
        interlock = 1'b1;
    end
    for (int unsigned stage = 1; stage <= READ_STAGES; stage++) begin
      if (rd_stage_valid_q[stage] && rd_writer_q[stage] && rd_line_q[stage] == cand_line)
        interlock = 1'b1;
    end
    for (int unsigned entry = 0; entry < LINE_QUEUE; entry++) begin
      if (lq_valid_q[entry] && lq_writer_q[entry] && lq_line_num_q[entry] == cand_line)
        interlock = 1'b1;
    end
  end

  assign front_run = miss_idle && !squash_lookup && !squash_all;
  assign issue = cand_valid && front_run && !interlock;

  // Lookup result
  zf_op_ref_t     l3_ref;
  zf_block_addr_t l3_block;
  logic           l3_live;
  logic           l3_hit_go;
  logic           l3_miss;
  logic           l3_missed_before;
  logic           lq_room;

  assign l3_ref = lk_ref_q[LOOKUP_STAGES];
  assign l3_block = l3_ref.replay ? replay_req.block : op_req_q[l3_ref.pos[OP_W-1:0]].block;
  assign l3_live = lk_valid_q[LOOKUP_STAGES] && md_result_valid && !squash_all;
  assign l3_missed_before = l3_ref.replay ? replay_missed_q : op_missed_q[l3_ref.pos[OP_W-1:0]];

  // Room for the op and for those whose line read is on its way
  assign lq_room = lq_count + ($clog2(
      LINE_QUEUE
  ) + 1)'(rd_stage_valid_q[1]) + ($clog2(
      LINE_QUEUE
  ) + 1)'(rd_stage_valid_q[2]) < ($clog2(
      LINE_QUEUE
  ) + 1)'(LINE_QUEUE);

  assign l3_hit_go = l3_live && md_result_hit && lq_room && !md_update && miss_idle;
  assign l3_miss = l3_live && !md_result_hit && miss_idle;
  assign squash_lookup = l3_live && !l3_hit_go;

  // Oldest queued op among the squashed lookups, where issue restarts
  logic [OP_W:0] restart_pos;
  logic          restart_queue;
  logic          restart_replay;

  always_comb begin
    restart_pos = issue_q;
    restart_queue = 1'b0;
    restart_replay = 1'b0;
    for (int stage = 1; stage <= LOOKUP_STAGES; stage++) begin
      if (lk_valid_q[stage] && !lk_ref_q[stage].replay) begin
        restart_pos   = lk_ref_q[stage].pos;
        restart_queue = 1'b1;
      end
      if (lk_valid_q[stage] && lk_ref_q[stage].replay) restart_replay = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lk_valid_q <= '0;
    end else if (squash_lookup || squash_all) begin
      lk_valid_q <= '0;
    end else begin
      lk_valid_q <= {lk_valid_q[LOOKUP_STAGES-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      lk_ref_q[1] <= cand;
      lk_line_q[1] <= cand_line;
      lk_writer_q[1] <= cand_writer;
    end
    for (int unsigned stage = 2; stage <= LOOKUP_STAGES; stage++) begin
      if (lk_valid_q[stage-1]) begin
        lk_ref_q[stage] <= lk_ref_q[stage-1];
        lk_line_q[stage] <= lk_line_q[stage-1];
        lk_writer_q[stage] <= lk_writer_q[stage-1];
      end
    end
  end

  // Line read
  always_ff @(posedge clk) begin
    if (!rst_n) rd_stage_valid_q <= '0;
    else if (squash_all) rd_stage_valid_q <= '0;
    else rd_stage_valid_q <= {rd_stage_valid_q[READ_STAGES-1:1], l3_hit_go};
  end

  always_ff @(posedge clk) begin
    if (l3_hit_go) begin
      rd_ref_q[1] <= l3_ref;
      rd_line_q[1] <= lk_line_q[LOOKUP_STAGES];
      rd_way_q[1] <= md_result_way;
      rd_writer_q[1] <= lk_writer_q[LOOKUP_STAGES];
    end
    if (rd_stage_valid_q[1]) begin
      rd_ref_q[2] <= rd_ref_q[1];
      rd_line_q[2] <= rd_line_q[1];
      rd_way_q[2] <= rd_way_q[1];
      rd_writer_q[2] <= rd_writer_q[1];
    end
  end

  // Decision on the oldest op with its line
  zf_op_ref_t                      d_ref;
  zf_xfer_req_t                    d_req;
  zf_data_slot_t                   d_slot;
  zf_smt_line_t                    d_line;
  zf_line_num_t                    d_line_num;
  zf_md_way_t                      d_way;
  logic          [ENTRY_IDX_W-1:0] d_index;
  zf_smt_entry_t                   d_entry;
  logic                            d_bad;
  zf_cap_t                         d_cap_now;
  logic                            d_valid;
  logic                            d_damaged;
  logic                            d_fits;
  logic                            d_forward;

  assign d_valid        = lq_valid_q[lq_head_q];
  assign d_ref          = lq_ref_q[lq_head_q];
  assign d_req          = d_ref.replay ? replay_req : op_req_q[d_ref.pos[OP_W-1:0]];
  assign d_slot         = d_ref.replay ? replay_slot : op_slot_q[d_ref.pos[OP_W-1:0]];
  assign d_line         = lq_data_q[lq_head_q];
  assign d_line_num     = lq_line_num_q[lq_head_q];
  assign d_way          = lq_way_q[lq_head_q];
  assign d_damaged      = lq_damaged_q[lq_head_q];
  assign d_index        = d_req.block[ENTRY_IDX_W-1:0];
  assign d_entry        = d_line[d_index];
  assign d_bad          = smt_invalid(d_entry);
  assign d_cap_now      = d_bad ? '0 : d_entry.capacity;
  assign d_fits         = d_req.size == '0 || CAP_W'(d_req.size) <= d_cap_now;
  assign hq_query_block = d_req.block;
  assign d_forward      = !d_ref.replay && hq_match;

  // Decision outcome
  logic                          d_to_x;
  logic                          d_to_queue;
  logic                          d_update;
  logic                          d_done;
  zf_smt_entry_t                 d_new_entry;
  x_kind_e                       d_x_kind;
  zf_answer_t                    d_answer;
  zf_run_t                       d_base;
  logic          [SEG_IDX_W-1:0] d_len;
  logic                          d_release;

  always_comb begin
    d_to_x = 1'b0;
    d_to_queue = 1'b0;
    d_update = 1'b0;
    d_new_entry = d_entry;
    d_x_kind = X_ANSWER;
    d_answer = '{kind: ANSWER_ZERO, id: d_req.id, resp: RESP_OKAY, size: '0, slot: d_slot};
    d_base = d_entry.base;
    d_len = SEG_IDX_W'(d_req.size - 1'b1);
    d_release = 1'b0;
    replay_need_run = 1'b0;
    if (!d_req.write) begin
      d_to_x = 1'b1;
      if (d_forward) begin
        d_answer.kind = ANSWER_FORWARD;
        d_answer.size = hq_match_size;
        d_answer.slot = hq_match_slot;
      end else if (d_bad) begin
        d_answer.kind = ANSWER_ERROR;
        d_answer.resp = RESP_SLVERR;
      end else if (d_entry.size != '0) begin
        d_x_kind = X_READ;
        d_len = SEG_IDX_W'(d_entry.size - 1'b1);
      end
    end else if (d_forward) begin
      // A later write-back of a block already queued for a run waits behind it
      d_to_queue = 1'b1;
    end else if (d_ref.replay && replay_have_run) begin
      d_to_x = 1'b1;
      d_update = 1'b1;
      d_new_entry = '0;
      d_new_entry.size = d_req.size;
      d_new_entry.capacity = replay_cap;
      d_new_entry.base = replay_run;
      d_base = replay_run;
      d_x_kind = X_WRITE;
      d_release = 1'b1;
    end else if (d_fits) begin
      d_to_x = 1'b1;
      d_update = 1'b1;
      d_new_entry = d_bad ? '0 : d_entry;
      d_new_entry.size = d_req.size;
      d_x_kind = d_req.size == '0 ? X_ANSWER : X_WRITE;
      d_answer.kind = ANSWER_WRITE;
      d_release = d_req.size != '0;
    end else if (d_ref.replay) begin
      replay_need_run = 1'b1;
    end else begin
      d_to_queue = 1'b1;
    end
  end

  // The op completes unless it waits for the issue stage or its line is damaged
  assign d_done = d_valid && !d_damaged && !squash_all && (!d_to_x || x_free) && miss_decide_open;

  // Entry update of the cached line
  zf_smt_line_t updated_line;

  always_comb begin
    updated_line = d_line;
    updated_line[d_index] = d_new_entry;
  end

  assign md_update        = d_done && d_update;
  assign md_update_set    = d_line_num[MD_SET_W-1:0];
  assign md_update_way    = d_way;
  assign md_update_line   = updated_line;

  // Allocation queue entries
  assign hq_push          = d_done && d_to_queue;
  assign hq_push_req      = d_req;
  assign hq_push_slot     = d_slot;
  assign hq_push_need_run = !d_forward;
  assign hq_push_cap      = d_cap_now == '0 ? CAP_W'(d_req.size) : CAP_GROWTH;
  assign hq_push_old_cap  = d_cap_now;
  assign hq_push_old_base = d_entry.base;

  assign replay_done      = d_done && d_ref.replay;
  assign replay_done_cap  = hq_push_cap;
  assign replay_old_cap   = d_cap_now;
  assign replay_old_base  = d_entry.base;

  // A damaged line is dropped and every op from this one on looks up again
  logic drop_start;

  assign drop_start = d_valid && d_damaged && miss_decide_open;
  assign squash_all = drop_start;

  // Line queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lq_valid_q <= '0;
      lq_head_q  <= '0;
      lq_tail_q  <= '0;
    end else if (squash_all) begin
      lq_valid_q <= '0;
      lq_head_q  <= '0;
      lq_tail_q  <= '0;
    end else begin
      if (d_done) begin
        lq_valid_q[lq_head_q] <= 1'b0;
        lq_head_q <= lq_head_q + 1'b1;
      end
      if (rd_stage_valid_q[READ_STAGES] && md_data_valid) begin
        lq_valid_q[lq_tail_q] <= 1'b1;
        lq_tail_q <= lq_tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_stage_valid_q[READ_STAGES] && md_data_valid) begin
      lq_ref_q[lq_tail_q] <= rd_ref_q[READ_STAGES];
      lq_line_num_q[lq_tail_q] <= rd_line_q[READ_STAGES];
      lq_way_q[lq_tail_q] <= rd_way_q[READ_STAGES];
      lq_writer_q[lq_tail_q] <= rd_writer_q[READ_STAGES];
      lq_data_q[lq_tail_q] <= md_data_line;
      lq_corrected_q[lq_tail_q] <= md_data_corrected;
      lq_damaged_q[lq_tail_q] <= md_data_damaged;
    end
  end

  // Issue stage
  logic x_answer_room;


  assign x_answer_room = x_answer_q.kind == ANSWER_WRITE ? answer_ready_b : answer_ready_r;

  always_comb begin
    x_fire = 1'b0;
    if (x_valid_q) begin
      unique case (x_kind_q)
        X_READ:  x_fire = x_checked_q && !hazard && rd_ready && x_port;
        X_WRITE: begin
          x_fire = x_checked_q && !hazard && wr_ready && answer_ready_b
              && slot_filled[x_slot_q] && x_port;
        end
        default: x_fire = x_answer_room;
      endcase
    end
  end

  assign x_free = !x_valid_q || x_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid_q   <= 1'b0;
      x_checked_q <= 1'b0;
    end else begin
      if (d_done && d_to_x) begin
        x_valid_q   <= 1'b1;
        x_checked_q <= 1'b0;
      end else begin
        if (x_fire) x_valid_q <= 1'b0;
        if (x_valid_q) x_checked_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d_done && d_to_x) begin
      x_kind_q <= d_x_kind;
      x_id_q <= d_req.id;
      x_block_q <= d_req.block;
      x_slot_q <= d_slot;
      x_release_q <= d_release;
      x_base_q <= d_base;
      x_end_q <= d_base + RUN_W'(d_len) + 1'b1;
      x_addr_q <= heap_base + ADDR_W'({d_base, 5'b0});
      x_len_q <= d_len;
      x_answer_q <= d_x_kind == X_WRITE ?
      '{kind: ANSWER_WRITE, id: d_req.id, resp: RESP_OKAY, size: d_req.size, slot: d_slot}
      : d_answer;
    end
  end

  assign check_base = x_base_q;
  assign check_end = x_end_q;
  assign check_write = x_kind_q == X_WRITE;
  assign track_block = x_block_q;
  assign write_slot = x_slot_q;

  // Misses, dropped lines and the whole-cache write-back
  assign miss_req = miss_ref.replay ? replay_req : op_req_q[miss_ref.pos[OP_W-1:0]];
  assign miss_slot = miss_ref.replay ? replay_slot : op_slot_q[miss_ref.pos[OP_W-1:0]];
  assign replay_error = miss_answer_fire && miss_ref.replay;

  zf_mem_store_miss u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .smt_base            (smt_base),
      .l3_miss             (l3_miss),
      .l3_ref              (l3_ref),
      .l3_line             (lk_line_q[LOOKUP_STAGES]),
      .drop_start          (drop_start),
      .drop_line           (d_line_num),
      .drop_way            (d_way),
      .drop_data           (d_line),
      .back_empty          (back_empty),
      .front_empty         (queue_empty && lk_valid_q == '0),
      .x_valid             (x_valid_q),
      .idle                (miss_idle),
      .quiet               (miss_quiet),
      .decide_open         (miss_decide_open),
      .port_open           (x_port),
      .miss_ref            (miss_ref),
      .miss_req            (miss_req),
      .miss_slot           (miss_slot),
      .answer_fire         (miss_answer_fire),
      .answer              (miss_answer),
      .answer_ready_r      (answer_ready_r),
      .answer_ready_b      (answer_ready_b),
      .slot_filled         (slot_filled),
      .flush_valid         (flush_valid),
      .flush_ready         (flush_ready),
      .flush_done          (flush_done),
      .flush_done_ready    (flush_done_ready),
      .flush_error         (flush_error),
      .md_lookup           (miss_lookup),
      .md_lookup_line      (miss_lookup_line),
      .md_result_valid     (md_result_valid),
      .md_result_victim    (md_result_victim),
      .md_result_row       (md_result_row),
      .md_result_dirty_ways(md_result_dirty_ways),
      .md_data_read        (miss_data_read),
      .md_data_set         (miss_data_set),
      .md_data_way         (miss_data_way),
      .md_data_valid       (md_data_valid),
      .md_data_line        (md_data_line),
      .md_data_damaged     (md_data_damaged),
      .md_install          (md_install),
      .md_install_set      (md_install_set),
      .md_install_way      (md_install_way),
      .md_install_tag      (md_install_tag),
      .md_install_line     (md_install_line),
      .md_clean            (md_clean),
      .md_clean_set        (md_clean_set),
      .md_clean_way        (md_clean_way),
      .md_drop             (md_drop),
      .md_drop_set         (md_drop_set),
      .md_drop_way         (md_drop_way),
      .md_probe_dirty      (md_probe_dirty),
      .md_probe_set        (md_probe_set),
      .md_probe_way        (md_probe_way),
      .line_rd_valid       (line_rd_valid),
      .rd_ready            (rd_ready),
      .line_rd_addr        (line_rd_addr),
      .line_wr_valid       (line_wr_valid),
      .wr_ready            (wr_ready),
      .line_wr_addr        (line_wr_addr),
      .line_wr_data        (line_wr_data),
      .query_line          (query_line),
      .line_busy           (line_busy),
      .meta_r_valid        (meta_r_valid),
      .meta_r_id           (meta_r_id),
      .meta_r_data         (meta_r_data),
      .meta_r_error        (meta_r_error),
      .meta_b_valid        (meta_b_valid),
      .meta_b_id           (meta_b_id),
      .meta_b_error        (meta_b_error),
      .event_valid         (line_event_valid),
      .event_kind          (line_event_kind),
      .event_addr          (line_event_addr)
  );

  // Queue pointers and the replay state
  logic pop_head;
  logic miss_pop;

  assign miss_pop = miss_answer_fire && !miss_ref.replay;
  assign pop_head = (d_done && !d_ref.replay) || miss_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      issue_q <= '0;
      tail_q <= '0;
      op_missed_q <= '0;
      replay_issued_q <= 1'b0;
      replay_missed_q <= 1'b0;
    end else begin
      if (accept) begin
        tail_q <= tail_q + 1'b1;
        op_missed_q[tail_q[OP_W-1:0]] <= 1'b0;
      end
      if (pop_head) head_q <= head_q + 1'b1;

      // Issue pointer: restart at the head after a drop, at the oldest
      // squashed lookup otherwise
      if (squash_all) issue_q <= head_q;
      else if (squash_lookup && restart_queue) issue_q <= restart_pos;
      else if (miss_pop) issue_q <= issue_q + 1'b1;
      else if (issue && !cand.replay) issue_q <= issue_q + 1'b1;

      if (l3_miss) begin
        if (l3_ref.replay) replay_missed_q <= 1'b1;
        else op_missed_q[l3_ref.pos[OP_W-1:0]] <= 1'b1;
      end

      if (squash_all || replay_done || replay_error) begin
        replay_issued_q <= 1'b0;
      end else if (squash_lookup && restart_replay) begin
        replay_issued_q <= 1'b0;
      end else if (issue && cand.replay) begin
        replay_issued_q <= 1'b1;
      end
      if (replay_done || replay_error) replay_missed_q <= 1'b0;
    end
  end

  // Metadata cache commands
  assign md_lookup = issue || miss_lookup;
  assign md_lookup_line = miss_lookup ? miss_lookup_line : cand_line;

  always_comb begin
    md_data_read = l3_hit_go || miss_data_read;
    md_data_set  = lk_line_q[LOOKUP_STAGES][MD_SET_W-1:0];
    md_data_way  = md_result_way;
    if (miss_data_read) begin
      md_data_set = miss_data_set;
      md_data_way = miss_data_way;
    end
  end

  assign md_touch = l3_hit_go || md_install;
  assign md_touch_set = l3_hit_go ? lk_line_q[LOOKUP_STAGES][MD_SET_W-1:0] : md_install_set;
  assign md_touch_way = l3_hit_go ? md_result_way : md_install_way;

  // Downstream commands: SMT lines while a miss runs, block transfers otherwise
  always_comb begin
    rd_valid = 1'b0;
    rd_id = DOWN_ID_W'(x_id_q);
    rd_addr = x_addr_q;
    rd_len = x_len_q;
    rd_track = 1'b1;
    if (line_rd_valid) begin
      rd_valid = 1'b1;
      rd_id = ID_SMT_LINE;
      rd_addr = line_rd_addr;
      rd_len = '0;
      rd_track = 1'b0;
    end else if (x_valid_q && x_kind_q == X_READ) begin
      rd_valid = x_checked_q && !hazard && x_port;
    end
  end

  always_comb begin
    wr_valid = 1'b0;
    wr_id = ID_SMT_LINE;
    wr_addr = x_addr_q;
    wr_len = x_len_q;
    wr_line = 1'b0;
    wr_line_data = line_wr_data;
    wr_track = 1'b1;
    if (line_wr_valid) begin
      wr_valid = 1'b1;
      wr_addr  = line_wr_addr;
      wr_len   = '0;
      wr_line  = 1'b1;
      wr_track = 1'b0;
    end else if (x_valid_q && x_kind_q == X_WRITE) begin
      wr_valid = x_checked_q && !hazard && answer_ready_b && slot_filled[x_slot_q] && x_port;
    end
  end

  // Answers and slot release
  always_comb begin
    answer_valid = 1'b0;
    answer = x_answer_q;
    slot_release = 1'b0;
    slot_release_idx = x_slot_q;
    if (miss_answer_fire) begin
      answer_valid = 1'b1;
      answer = miss_answer;
      slot_release = miss_req.write && miss_req.size != '0;
      slot_release_idx = miss_slot;
    end else if (x_fire) begin
      answer_valid = x_kind_q != X_READ;
      slot_release = x_release_q;
    end
  end

  // Events and counters
  always_comb begin
    front_event_valid = 1'b0;
    front_event_kind  = ERR_MDCACHE_UNCORRECTABLE;
    front_event_addr  = block_base(d_req.block);
    if (drop_start) begin
      front_event_valid = 1'b1;
    end else if (d_done && !d_req.write && !d_forward && d_bad) begin
      front_event_valid = 1'b1;
    end else if (l3_live && md_result_damaged && (l3_hit_go || l3_miss)) begin
      front_event_valid = 1'b1;
      front_event_addr  = block_base(l3_block);
    end
  end

  assign count_hit = l3_hit_go && !l3_missed_before;
  assign count_miss = l3_miss;
  assign count_corrected = (l3_live && (l3_hit_go || l3_miss) && md_result_corrected)
      || (d_done && lq_corrected_q[lq_head_q]);
  assign count_uncorrectable = (l3_live && (l3_hit_go || l3_miss) && md_result_damaged)
      || drop_start;

  assign idle = queue_empty && lk_valid_q == '0 && back_empty && miss_quiet;

  // The victim is probed again after the drain, so the lookup copy is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MD_WAYS-1:0] unused_valid_ways;
  logic unused_victim_dirty;
  assign unused_valid_ways   = md_result_valid_ways;
  assign unused_victim_dirty = md_result_victim_dirty;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
