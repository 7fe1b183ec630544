// Tag pipeline write stage

module zf_tag_pipe_write
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input zf_tp_op_t                    op,
    input zf_tp_row_t                   row,
    input logic         [     WAYS-1:0] entry_double,
    input logic                         header_double,
    input logic                         row_single,
    input logic                         bounce,
    input logic                         park_ok,
    // Pointers read one cycle ahead, and the tag ID they belong to
    input logic                         early_valid,
    input zf_tag_id_t                   early_id,
    input zf_seg_ptrs_t                 early_ptrs,
    input logic    [SEGS_PER_BLOCK-1:0] early_ptrs_bad,
    // The search stage has used the walk's count and check bits
    /* verilator lint_off UNUSEDSIGNAL */
    input zf_tp_walk_t                  walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         query_hit,
    input zf_mshr_idx_t                 query_mshr,
    input logic                         query_wb,
    input zf_tp_found_t                 found,
    input logic                         free_slot_valid,
    input logic                         spare_valid,
    input zf_node_t                     spare,
    input logic       [RECOMP_JOBS-1:0] recomp_active,
    input logic       [RECOMP_JOBS-1:0] recomp_abort,
    input zf_tag_id_t [RECOMP_JOBS-1:0] recomp_id,

    output zf_tp_row_t         row_out,
    output logic               row_write,
    output logic               node_write,
    output zf_node_t           node_index,
    output zf_link_node_t      node_data,
    output logic               ptr_write,
    output logic               ptr_read,
    output zf_tag_id_t         ptr_id,
    output zf_seg_ptrs_t       ptr_data,
    output logic               repl_valid,
    output zf_repl_op_t        repl_op,
    output logic               complete_valid,
    output zf_complete_t       complete_data,
    output logic               open_valid,
    output zf_mshr_open_t      open_data,
    output zf_tp_ctx_t         ctx,
    output logic               install_valid,
    output zf_install_resp_t   install_data,
    output logic               start_valid,
    output zf_recomp_started_t start_data,
    output logic               commit_valid,
    output zf_recomp_done_t    commit_data,
    output logic               free_valid,
    output zf_seg_free_t       free_data,
    output logic               node_free_valid,
    output zf_node_free_t      node_free_data,
    output logic               spare_take,
    output logic               replay_valid,
    output zf_tp_op_t          replay_op,
    output logic               park,
    output logic               park_open,
    output zf_tp_op_t          park_op,
    output logic               release_slot,
    output logic               walk_on,
    output logic               hit,
    output zf_tp_job_t         job,
    output logic               job_open,
    output zf_tag_id_t         hit_id,
    output zf_tag_entry_t      hit_entry,
    output logic               hold_clear,
    output logic               recomp_set,
    output logic               recomp_clear,
    output logic [RECOMP_JOBS-1:0] recomp_set_abort,
    output logic               err_valid,
    output zf_err_event_t      err_data,
    output logic               pointer_error,
    output logic [SEGS_PER_BLOCK-1:0] leak,
    output zf_count_steps_t    count
);

  // Position view of the set: 16 primary ways, then the chained slots
  zf_tag_entry_t [POSITIONS-1:0] pos_entry;
  zf_tag_id_t    [POSITIONS-1:0] pos_id;

  logic early_victim;
  logic unused_found;

  // The claim is for the victim search, the busy checks of the positions for the search stage
  assign unused_found = ^{found.claim, found.claim_pos};

  // The victim's pointers are on the pointer RAM output when they were read ahead for it
  assign early_victim = early_valid && found.victim_found && pos_id[found.victim_pos] == early_id;

  // Positions
  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (p < WAYS) begin
        pos_entry[p] = row.way[p];
        pos_id[p] = tag_id_primary(op.set, WAY_W'(p));
      end else begin
        pos_entry[p] = walk.data[(p-WAYS)/2].entry[(p-WAYS)%2];
        pos_id[p] = tag_id_chained(walk.node[(p-WAYS)/2], SLOT_W'((p - WAYS) % 2));
      end
    end
  end

  zf_tp_edit_t edit;

  assign row_out = edit.row;
  assign node_write = edit.node_write;
  assign node_index = edit.node_index;
  assign node_data = edit.node_data;
  assign node_free_valid = edit.node_free;
  assign node_free_data.node = edit.node_free_index;

  always_comb begin
    zf_tag_entry_t entry;
    zf_tag_entry_t new_entry;
    logic [POS_W-1:0] target;
    logic install_slot;
    logic ptrs_same;
    logic replace;
    zf_seg_ptrs_t replace_ptrs;
    logic [SEGS_PER_BLOCK-1:0] replace_bad;
    logic [SEGS_PER_BLOCK-1:0] victim_bad;
    logic [SEGS_PER_BLOCK-1:0] id_bad;
    logic drop_damaged;
    logic [SEGS_PER_BLOCK-1:0] dropped_bad;
    zf_tag_t dropped_tag;

    edit = '0;
    edit.row = row;
    row_write = 1'b0;
    ptr_write = 1'b0;
    ptr_read = 1'b0;
    ptr_id = op.tag_id;
    ptr_data = op.ptrs;
    repl_valid = 1'b0;
    repl_op = '0;
    repl_op.tag_id = op.tag_id;
    repl_op.tag = op.tag;
    complete_valid = 1'b0;
    complete_data = '0;
    complete_data.req = op.req;
    complete_data.outcome = OUTCOME_DONE;
    complete_data.resp = RESP_OKAY;
    open_valid = 1'b0;
    open_data = '0;
    open_data.block = block_of(op.tag, op.set);
    open_data.req = op.req;
    open_data.req_kind = op.req_kind;
    open_data.sector = op.sector;
    ctx = '0;
    ctx.kind = CTX_LOOKUP;
    ctx.write = op.req_kind == REQ_WRITE;
    ctx.job.req = op.req;
    install_valid = 1'b0;
    install_data = '0;
    install_data.mshr = op.mshr;
    install_data.result = INSTALL_DONE;
    start_valid = 1'b0;
    start_data = '0;
    start_data.slot = op.slot;
    commit_valid = 1'b0;
    commit_data = '0;
    commit_data.slot = op.slot;
    free_valid = 1'b0;
    free_data = '0;
    spare_take = 1'b0;
    replay_valid = 1'b0;
    replay_op = op;
    replay_op.walked = 1'b0;
    replay_op.second = 1'b0;
    park = 1'b0;
    park_open = 1'b0;
    park_op = op;
    release_slot = op.walked || op.second;
    walk_on = 1'b0;
    hit = 1'b0;
    job = '0;
    job.req = op.req;
    job.sector = op.sector;
    job.critical = op.critical;
    job_open = 1'b0;
    hit_id = '0;
    hit_entry = '0;
    hold_clear = 1'b0;
    recomp_set = 1'b0;
    recomp_clear = 1'b0;
    recomp_set_abort = '0;
    err_valid = 1'b0;
    err_data = '0;
    err_data.source = UNIT_TAG_PIPE;
    err_data.addr = block_base(block_of(op.tag, op.set));
    pointer_error = 1'b0;
    leak = '0;
    count = '0;
    entry = pos_entry[found.id_pos];
    new_entry = '0;
    target = '0;
    install_slot = 1'b0;
    ptrs_same = 1'b1;
    replace = 1'b0;
    replace_ptrs = op.victim_ptrs;
    replace_bad = op.victim_ptr_bad;
    victim_bad = ptr_mask(pos_entry[op.victim_pos].size) & op.victim_ptr_bad;
    id_bad = ptr_mask(entry.size) & op.id_ptr_bad;
    drop_damaged = 1'b0;
    dropped_bad = '0;
    dropped_tag = op.tag;

    if (row_single || (op.walked && (walk.entry_single != '0 || walk.link_single != '0))) begin
      count[CNT_CORRECTED_ERRORS] = COUNT_STEP_W'(1);
    end

    if (bounce) begin
      // A walk found its walker taken and comes back from the replay queue
      replay_valid = 1'b1;
    end else if (entry_double != '0 || header_double || found.bad_entry || found.node_error) begin
      // Uncorrectable errors: repair the row, then run the operation again
      row_write = 1'b1;
      replay_valid = 1'b1;
      count[CNT_UNCORRECTABLE_ERRORS] = COUNT_STEP_W'(1);
      err_valid = 1'b1;
      err_data.addr = block_base(block_of('0, op.set));
      if (entry_double != '0) begin
        edit.row.way[found.bad_way] = '0;
        err_data.kind = ERR_TAG_UNCORRECTABLE;
        err_data.detail = ERR_DETAIL_W'(tag_id_primary(op.set, found.bad_way));
        repl_valid = 1'b1;
        repl_op.kind = REPL_REMOVE;
        repl_op.tag_id = tag_id_primary(op.set, found.bad_way);
        leak = '1;
      end else if (header_double) begin
        edit.row.header = '0;
        err_data.kind   = ERR_LINK_UNCORRECTABLE;
      end else if (found.node_error) begin
        edit.row.header.len = found.cut_len;
        for (int unsigned p = 0; p < CHAIN_SLOTS; p++) begin
          if (p >= 2 * 32'(found.cut_len)) begin
            edit.row.header.chain_valid[p] = 1'b0;
            edit.row.header.partial[p] = '0;
          end
        end
        err_data.kind = ERR_LINK_UNCORRECTABLE;
        err_data.detail = ERR_DETAIL_W'(walk.node[found.cut_len[CHAIN_LEN_W-2:0]]);
      end else begin
        edit.row.header.chain_valid[{found.bad_node, found.bad_slot}] = 1'b0;
        edit.row.header.partial[{found.bad_node, found.bad_slot}] = '0;
        edit.node_write = 1'b1;
        edit.node_index = walk.node[found.bad_node];
        edit.node_data = walk.data[found.bad_node];
        edit.node_data.set = op.set;
        edit.node_data.entry[found.bad_slot] = '0;
        err_data.kind = ERR_TAG_UNCORRECTABLE;
        err_data.detail = ERR_DETAIL_W'(tag_id_chained(walk.node[found.bad_node], found.bad_slot));
        repl_valid = 1'b1;
        repl_op.kind = REPL_REMOVE;
        repl_op.tag_id = tag_id_chained(walk.node[found.bad_node], found.bad_slot);
        leak = '1;
      end
    end else begin
      unique case (op.kind)
        // -----------------------------------------------------------------
        OPK_LOOKUP: begin
          entry = pos_entry[found.hit_pos];
          hit_id = pos_id[found.hit_pos];
          hit_entry = entry;
          if (found.hit_found) recomp_set_abort = recomp_match(recomp_active, recomp_id, hit_id);
          if (found.hit_found) begin
            repl_valid = 1'b1;
            repl_op.kind = REPL_REFERENCE;
            repl_op.tag_id = hit_id;
          end
          if (op.whole) begin
            repl_valid = 1'b0;
            recomp_set_abort = '0;
            complete_valid = 1'b1;
            complete_data.outcome = OUTCOME_RETRY;
            complete_data.retry = RETRY_REPLAY;
            if (op.req_kind == REQ_INVALIDATE || (!op.second && !found.dirty_found)) begin
              // Nothing left to write back; the invalidating forms clear the set afterwards
              complete_data.outcome = OUTCOME_DONE;
            end else if (!op.second) begin
              // Write back the first dirty block of the set, one per pass
              if (!found.dirty_busy) begin
                complete_valid = 1'b0;
                park = 1'b1;
                park_open = 1'b1;
                park_op.second = 1'b1;
                park_op.victim_pos = found.dirty_pos;
                park_op.victim_id = pos_id[found.dirty_pos];
                park_op.wb_ok = 1'b0;
                release_slot = 1'b0;
                ptr_read = 1'b1;
                ptr_id = pos_id[found.dirty_pos];
                hit_id = pos_id[found.dirty_pos];
                hit_entry = pos_entry[found.dirty_pos];
              end
            end else if (victim_bad != '0) begin
              // Drop a block whose pointers are damaged, because its write-back would follow them
              row_write = 1'b1;
              edit = remove_entry(edit, walk, op.set, op.victim_pos);
              repl_valid = 1'b1;
              repl_op.kind = REPL_REMOVE;
              repl_op.tag_id = op.victim_id;
              recomp_set_abort = recomp_match(recomp_active, recomp_id, op.victim_id);
              free_valid = pos_entry[op.victim_pos].size != '0;
              free_data.mask = ptr_mask(pos_entry[op.victim_pos].size) & ~op.victim_ptr_bad;
              free_data.ptrs = op.victim_ptrs;
              dropped_bad = victim_bad;
              dropped_tag = pos_entry[op.victim_pos].tag;
            end else if (!op.wb_ok) begin
              complete_data.retry = RETRY_WRITE_BACK;
            end else begin
              // The block stays where it is, clean; the step comes back for the next one
              new_entry = pos_entry[op.victim_pos];
              new_entry.dirty = 1'b0;
              edit = put_entry(edit, walk, op.set, op.victim_pos, new_entry);
              row_write = 1'b1;
            end
          end else if (op.req_kind[2]) begin
            repl_valid = 1'b0;
            recomp_set_abort = '0;
            complete_valid = 1'b1;
            complete_data.outcome = OUTCOME_RETRY;
            complete_data.retry = RETRY_REPLAY;
            if (!op.second) begin
              if (op.walked && !found.hit_found && found.more_partial) begin
                complete_valid = 1'b0;
                walk_on = 1'b1;
              end else if (query_hit) begin
                // An MSHR holds the block: wait until it has freed
                complete_data.retry = RETRY_NO_MSHR;
              end else if (!found.hit_found || (!entry.dirty && op.req_kind == REQ_CLEAN)) begin
                // Done once an earlier write-back of the block has its response
                if (query_wb) complete_data.retry = RETRY_WRITE_BACK;
                else complete_data.outcome = OUTCOME_DONE;
              end else if (found.hit_busy) begin
                complete_data.retry = RETRY_REPLAY;
              end else if (entry.dirty && op.req_kind != REQ_INVALIDATE && query_wb) begin
                complete_data.retry = RETRY_WRITE_BACK;
              end else begin
                // Read the pointers, and take a write-back slot for a dirty block to clean
                complete_valid = 1'b0;
                park = 1'b1;
                park_open = entry.dirty && op.req_kind != REQ_INVALIDATE;
                park_op.second = 1'b1;
                park_op.victim_pos = found.hit_pos;
                park_op.victim_id = hit_id;
                park_op.wb_ok = 1'b0;
                release_slot = 1'b0;
                ptr_read = 1'b1;
                ptr_id = hit_id;
              end
            end else begin
              entry = pos_entry[op.victim_pos];
              if (entry.dirty && op.req_kind != REQ_INVALIDATE && !op.wb_ok && victim_bad == '0) begin
                complete_data.retry = RETRY_WRITE_BACK;
              end else if (op.req_kind == REQ_CLEAN && victim_bad == '0) begin
                new_entry = entry;
                new_entry.dirty = 1'b0;
                edit = put_entry(edit, walk, op.set, op.victim_pos, new_entry);
                row_write = 1'b1;
                complete_data.retry = RETRY_WRITE_BACK;
              end else begin
                // Remove the block; the write-back slot releases a cleaned block's segments. A block
                // with damaged pointers is dropped without a write-back.
                row_write = 1'b1;
                edit = remove_entry(edit, walk, op.set, op.victim_pos);
                repl_valid = 1'b1;
                repl_op.kind = REPL_REMOVE;
                repl_op.tag_id = op.victim_id;
                recomp_set_abort = recomp_match(recomp_active, recomp_id, op.victim_id);
                if (entry.dirty && op.req_kind == REQ_CLEAN_INVALIDATE && victim_bad == '0) begin
                  complete_data.retry = RETRY_WRITE_BACK;
                end else begin
                  free_valid = entry.size != '0;
                  free_data.mask = ptr_mask(entry.size) & ~op.victim_ptr_bad;
                  free_data.ptrs = op.victim_ptrs;
                  dropped_bad = victim_bad;
                end
              end
            end
          end else if (op.walked && !found.hit_found && found.more_partial) begin
            // A partial match that was not the block: walk on to the next one
            walk_on = 1'b1;
          end else if (query_hit) begin
            open_valid = 1'b1;
            open_data.kind = OPEN_MERGE;
            open_data.mshr = query_mshr;
            ctx.merge = 1'b1;
          end else if (found.hit_found && !free_slot_valid) begin
            complete_valid = 1'b1;
            complete_data.outcome = OUTCOME_RETRY;
            complete_data.retry = RETRY_REPLAY;
            repl_valid = 1'b0;
            recomp_set_abort = '0;
          end else if (found.hit_found) begin
            hit = 1'b1;
            ptr_read = 1'b1;
            ptr_id = hit_id;
            job.size = entry.size;
            if (op.req_kind == REQ_WRITE) begin
              if (entry.size >= SIZE_RAW) begin
                job.kind = JOB_RAW_WRITE;
                new_entry = entry;
                new_entry.dirty = 1'b1;
                new_entry.incompressible = 1'b0;
                edit = put_entry(edit, walk, op.set, found.hit_pos, new_entry);
                row_write = 1'b1;
                count[CNT_WRITE_HITS] = COUNT_STEP_W'(1);
              end else begin
                job.kind = JOB_GROWTH;
                job_open = 1'b1;
              end
            end else begin
              count[CNT_READ_HITS] = COUNT_STEP_W'(1);
              if (entry.size >= SIZE_RAW) begin
                job.kind = JOB_RAW_READ;
              end else begin
                job.kind = JOB_COMP_READ;
                job_open = 1'b1;
              end
            end
          end else if (query_wb) begin
            complete_valid = 1'b1;
            complete_data.outcome = OUTCOME_RETRY;
            complete_data.retry = RETRY_WRITE_BACK;
          end else begin
            // A lookup sent round again for want of an MSHR had its tick on the first pass
            open_valid = 1'b1;
            open_data.kind = OPEN_MISS;
            repl_valid = !op.tick_sent;
            repl_op.kind = REPL_TICK;
          end
        end

        // -----------------------------------------------------------------
        OPK_INSTALL: begin
          install_valid   = 1'b1;
          new_entry.tag   = op.tag;
          new_entry.valid = 1'b1;
          new_entry.dirty = op.dirty;
          new_entry.size  = SIZE_RAW;
          // Store-back and growth keep the tag if its undamaged pointers are the recorded ones
          for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) begin
            if (ptr_mask(
                    entry.size
                ) [k] && !op.id_ptr_bad[k] && op.id_ptrs[k] != op.old_ptrs[k]) begin
              ptrs_same = 1'b0;
            end
          end
          if (op.install_kind != INSTALL_FILL && found.id_found && entry.valid && entry.tag == op.tag &&
              ptrs_same) begin
            hold_clear = 1'b1;
            new_entry.dirty = entry.dirty || op.dirty;
            edit = put_entry(edit, walk, op.set, found.id_pos, new_entry);
            row_write = 1'b1;
            ptr_write = 1'b1;
            ptr_id = op.tag_id;
            // The old image is dropped with its damaged pointers, and the new block takes its place
            free_valid = (ptr_mask(entry.size) & ~op.id_ptr_bad) != '0;
            free_data.mask = ptr_mask(entry.size) & ~op.id_ptr_bad;
            free_data.ptrs = op.old_ptrs;
            dropped_bad = id_bad;
            dropped_tag = entry.tag;
            install_data.tag_id = op.tag_id;
            if (op.install_kind == INSTALL_STORE_BACK) begin
              count[CNT_STORE_BACKS] = COUNT_STEP_W'(1);
            end else begin
              count[CNT_GROWTH_INSTALLS] = COUNT_STEP_W'(1);
            end
          end else begin
            hold_clear = op.install_kind != INSTALL_FILL;
            if (op.install_kind != INSTALL_FILL) install_data.result = INSTALL_STALE;
            if (found.invalid_found) begin
              target = POS_W'(found.invalid_way);
              install_slot = 1'b1;
            end else if (found.empty_found) begin
              target = found.empty_pos;
              install_slot = 1'b1;
            end else if (row.header.len < CHAIN_LEN_W'(MAX_NODES_PER_SET) && spare_valid &&
                         !op.second) begin
              // New node at the head; its slots take chain positions 0 and 1
              spare_take = 1'b1;
              row_write = 1'b1;
              edit.node_write = 1'b1;
              edit.node_index = spare;
              edit.node_data = '0;
              edit.node_data.entry[0] = new_entry;
              edit.node_data.set = op.set;
              edit.node_data.next = row.header.head;
              edit.row.header.head = spare;
              edit.row.header.len = row.header.len + 1'b1;
              edit.row.header.chain_valid = {row.header.chain_valid[CHAIN_SLOTS-3:0], 2'b01};
              edit.row.header.partial = {
                row.header.partial[CHAIN_SLOTS-3:0], PARTIAL_TAG_W'(0), partial_tag(op.tag)
              };
              ptr_write = 1'b1;
              ptr_id = tag_id_chained(spare, 1'b0);
              install_data.tag_id = ptr_id;
              repl_valid = 1'b1;
              repl_op.kind = REPL_INSERT;
              repl_op.tag_id = ptr_id;
            end else if (!op.second) begin
              if (found.victim_unknown) begin
                // Walk on to the victim, or walk the whole chain on the next pass
                install_valid = 1'b0;
                hold_clear = 1'b0;
                walk_on = op.walked;
                replay_valid = !op.walked;
                replay_op.walk_all = 1'b1;
              end else if (!found.victim_found) begin
                install_data.result = INSTALL_REPLAY;
                install_valid = 1'b1;
                hold_clear = 1'b0;
              end else if (!pos_entry[found.victim_pos].dirty && early_victim) begin
                // The clean victim's pointers were read ahead, so it is replaced in this pass
                replace = 1'b1;
                target = found.victim_pos;
                replace_ptrs = early_ptrs;
                replace_bad = early_ptrs_bad;
              end else begin
                // Read the victim's pointers and wait for a write-back slot if dirty
                install_valid = 1'b0;
                hold_clear = 1'b0;
                park = 1'b1;
                park_open = pos_entry[found.victim_pos].dirty;
                park_op.second = 1'b1;
                park_op.victim_pos = found.victim_pos;
                park_op.victim_id = pos_id[found.victim_pos];
                park_op.wb_ok = 1'b0;
                release_slot = 1'b0;
                ptr_read = 1'b1;
                ptr_id = pos_id[found.victim_pos];
                hit_id = pos_id[found.victim_pos];
                hit_entry = pos_entry[found.victim_pos];
              end
            end else if (pos_entry[op.victim_pos].dirty && !op.wb_ok && victim_bad == '0) begin
              install_data.result = INSTALL_REPLAY;
              hold_clear = 1'b0;
            end else if ((!pos_entry[op.victim_pos].dirty || victim_bad != '0) && found.second_busy) begin
              // Picked as a global victim or touched while the install waited. A dirty victim whose
              // write-back has started is evicted all the same, because its slot releases it. A
              // dirty victim with damaged pointers has no write-back, so it waits as a clean one.
              install_data.result = INSTALL_REPLAY;
              hold_clear = 1'b0;
            end else begin
              replace = 1'b1;
              target = op.victim_pos;
              replace_ptrs = op.victim_ptrs;
              replace_bad = op.victim_ptr_bad;
            end
            if (replace) begin
              row_write = 1'b1;
              edit = put_entry(edit, walk, op.set, target, new_entry);
              ptr_write = 1'b1;
              ptr_id = pos_id[target];
              install_data.tag_id = ptr_id;
              edit.row.header.victim = target + 1'b1;
              repl_valid = 1'b1;
              repl_op.kind = REPL_REPLACE;
              repl_op.tag_id = ptr_id;
              free_valid = (!pos_entry[target].dirty || (op.second && victim_bad != '0)) &&
                  pos_entry[target].size != '0;
              free_data.mask = ptr_mask(pos_entry[target].size) & ~replace_bad;
              free_data.ptrs = replace_ptrs;
              dropped_bad = ptr_mask(pos_entry[target].size) & replace_bad;
              dropped_tag = pos_entry[target].tag;
              recomp_set_abort |= recomp_match(recomp_active, recomp_id, ptr_id);
              count[CNT_EVICTIONS] = COUNT_STEP_W'(1);
            end
            if (install_slot) begin
              row_write = 1'b1;
              edit = put_entry(edit, walk, op.set, target, new_entry);
              ptr_write = 1'b1;
              ptr_id = pos_id[target];
              install_data.tag_id = ptr_id;
              repl_valid = 1'b1;
              repl_op.kind = REPL_INSERT;
              repl_op.tag_id = ptr_id;
            end
          end
        end

        // -----------------------------------------------------------------
        OPK_EVICT, OPK_DROP: begin
          repl_valid = op.kind == OPK_EVICT;
          if (found.orphan) begin
            // Off the chain: release the storage named by the entry read with the node's set
            repl_op.kind = REPL_VICTIM_DROPPED;
            count[CNT_DROPPED_ORPHANS] = COUNT_STEP_W'(1);
            if (op.id_entry_ok && op.id_entry.valid && op.id_entry.tag == op.tag && found.op_pending) begin
              free_valid = op.id_entry.size != '0;
              free_data.mask = ptr_mask(op.id_entry.size) & ~op.id_ptr_bad;
              free_data.ptrs = op.id_ptrs;
              dropped_bad = ptr_mask(op.id_entry.size) & op.id_ptr_bad;
            end
          end else if (!found.id_found || !entry.valid || entry.tag != op.tag ||
                       (op.data_error && entry.size != op.size)) begin
            // A store-back that made the block raw again has replaced the damaged image
            repl_op.kind = REPL_VICTIM_DROPPED;
          end else if (op.kind == OPK_EVICT && found.op_busy) begin
            repl_op.kind = REPL_VICTIM_REFUSED;
          end else if (op.kind == OPK_EVICT && entry.dirty && !op.second &&
                       (ptr_mask(entry.size) & op.id_ptr_bad) == '0) begin
            // Wait for a write-back slot, asked for with the pointers read at issue. A block with
            // damaged pointers is dropped at once instead.
            repl_valid = 1'b0;
            park = 1'b1;
            park_open = 1'b1;
            park_op.second = 1'b1;
            park_op.victim_pos = found.id_pos;
            release_slot = 1'b0;
            hit_id = op.tag_id;
            hit_entry = entry;
          end else if (op.kind == OPK_EVICT && entry.dirty && !op.wb_ok &&
                       (ptr_mask(entry.size) & op.id_ptr_bad) == '0) begin
            repl_op.kind = REPL_VICTIM_REFUSED;
          end else begin
            repl_valid = 1'b1;
            repl_op.kind = REPL_REMOVE;
            row_write = 1'b1;
            edit = remove_entry(edit, walk, op.set, found.id_pos);
            free_valid = !entry.dirty || op.kind == OPK_DROP ||
                (ptr_mask(entry.size) & op.id_ptr_bad) != '0;
            free_data.mask = ptr_mask(entry.size) & ~op.id_ptr_bad;
            free_data.ptrs = op.id_ptrs;
            dropped_bad = ptr_mask(entry.size) & op.id_ptr_bad;
            recomp_set_abort |= recomp_match(recomp_active, recomp_id, op.tag_id);
            if (op.kind == OPK_EVICT) count[CNT_EVICTIONS] = COUNT_STEP_W'(1);
            if (op.data_error) begin
              err_valid = 1'b1;
              err_data.kind = ERR_DATA_UNCORRECTABLE;
              err_data.detail = ERR_DETAIL_W'(op.ptrs[0]);
              count[CNT_UNCORRECTABLE_ERRORS] = COUNT_STEP_W'(1);
            end
          end
        end

        // -----------------------------------------------------------------
        // The recompression controller counts starts, skips, commits and
        // aborts from these answers, cancelled commits included
        OPK_START: begin
          start_valid = 1'b1;
          start_data.block = block_of(entry.tag, op.set);
          start_data.ptrs = op.id_ptrs;
          if (found.id_found && !found.orphan && entry.valid && entry.tag == op.tag &&
              !found.op_busy && !found.op_pending && id_bad != '0) begin
            start_data.status = START_DROPPED;
            drop_damaged = 1'b1;
            recomp_set_abort = recomp_match(recomp_active, recomp_id, op.tag_id);
          end else if (found.id_found && !found.orphan && entry.valid && entry.tag == op.tag && entry.size == SIZE_RAW &&
              !entry.incompressible && !found.op_busy && !found.op_pending &&
              op.id_ptr_bad == '0 && recomp_match(recomp_active, recomp_id, op.tag_id) == '0) begin
            start_data.status = START_ACCEPTED;
            recomp_set = 1'b1;
          end else begin
            start_data.status = START_SKIPPED;
          end
        end

        // -----------------------------------------------------------------
        OPK_COMMIT: begin
          commit_valid = 1'b1;
          recomp_clear = 1'b1;
          if (op.cancel) begin
            commit_data.status = COMMIT_CANCELLED;
          end else if (recomp_abort[op.slot] || !recomp_active[op.slot] || !found.id_found || found.orphan || !entry.valid ||
                       entry.tag != op.tag || entry.size != SIZE_RAW) begin
            commit_data.status = COMMIT_ABORTED;
            free_valid = op.size < SIZE_RAW && op.size != '0;
            free_data.mask = ptr_mask(op.size);
            free_data.ptrs = op.ptrs;
          end else if (op.size >= SIZE_RAW && id_bad != '0) begin
            // An incompressible block would keep its damaged pointers, so it is dropped
            commit_data.status = COMMIT_ABORTED;
            drop_damaged = 1'b1;
          end else begin
            commit_data.status = COMMIT_DONE;
            new_entry = entry;
            row_write = 1'b1;
            if (op.size >= SIZE_RAW) begin
              new_entry.incompressible = 1'b1;
            end else begin
              // The compressed image replaces a raw one whose damaged pointers are dropped
              new_entry.size = op.size;
              ptr_write = 1'b1;
              ptr_id = op.tag_id;
              ptr_data = op.ptrs;
              free_valid = (ptr_mask(SIZE_RAW) & ~op.id_ptr_bad) != '0;
              free_data.mask = ptr_mask(SIZE_RAW) & ~op.id_ptr_bad;
              free_data.ptrs = op.old_ptrs;
              dropped_bad = id_bad;
              dropped_tag = entry.tag;
            end
            edit = put_entry(edit, walk, op.set, found.id_pos, new_entry);
          end
        end

        default: ;
      endcase
    end

    // Drop a block whose damaged pointers a start or commit found, as an eviction would
    if (drop_damaged) begin
      row_write = 1'b1;
      edit = remove_entry(edit, walk, op.set, found.id_pos);
      repl_valid = 1'b1;
      repl_op.kind = REPL_REMOVE;
      free_valid = (ptr_mask(entry.size) & ~op.id_ptr_bad) != '0;
      free_data.mask = ptr_mask(entry.size) & ~op.id_ptr_bad;
      free_data.ptrs = op.id_ptrs;
      dropped_bad = id_bad;
      dropped_tag = entry.tag;
    end

    // Report the damaged pointers of a block dropped here. Only the operation that drops the
    // block reports them, so a read that finds them leaves that to its drop. The queues name
    // each damaged pointer from the leak mask.
    if (dropped_bad != '0) begin
      leak = dropped_bad;
      pointer_error = 1'b1;
      err_valid = 1'b1;
      err_data.kind = ERR_POINTER_UNCORRECTABLE;
      err_data.addr = block_base(block_of(dropped_tag, op.set));
    end

    if (park || walk_on) release_slot = 1'b0;

    // Send a park round again when its walker is taken
    if (bounce || (park && !park_ok)) begin
      park = 1'b0;
      park_open = 1'b0;
      ptr_read = 1'b0;
      replay_valid = 1'b1;
      count = '0;
      leak = '0;
      pointer_error = 1'b0;
    end
  end

endmodule
