// Tag write-stage step proof top

module zf_tag_write_formal
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
#(
    // Property to prove, or 0 for all of them
    parameter int unsigned CHECK = 0,
    // Passes to cover: 0 all, 1 installs only, 2 all but installs, 3 walked
    // lookups only, 4 lookups that were not walked only
    parameter int unsigned SPLIT = 0,
    // One-tag rule over every pair of entries (0), or for one watched tag (1)
    parameter int unsigned WATCH = 0,
    // Operation kind held at this value, or free from 8 up. A held kind lets
    // synthesis drop the logic of the other kinds before the solver starts.
    parameter int unsigned KIND = 8
) (
    // Tag watched by the one-tag rule and segment watched by the ownership
    // rules, chosen freely
    input zf_tag_t     watched_tag,
    input zf_seg_ptr_t watched_seg,

    // Write-stage inputs, all free
    input zf_tp_op_t                      op_in,
    input zf_tp_row_t                     row,
    input logic         [       WAYS-1:0] entry_double,
    input logic                           header_double,
    input logic                           row_single,
    input logic                           bounce,
    input logic                           park_ok,
    input logic                           early_valid,
    input zf_tag_id_t                     early_id,
    input zf_seg_ptrs_t                   early_ptrs,
    input logic    [SEGS_PER_BLOCK-1:0]   early_ptrs_bad,
    input zf_tp_walk_t                    walk,
    input logic                           query_hit,
    input zf_mshr_idx_t                   query_mshr,
    input logic                           query_wb,
    input zf_pending_t                    pending,
    input logic         [  HIT_SLOTS-1:0] slot_valid,
    input zf_tag_id_t   [  HIT_SLOTS-1:0] slot_ids,
    input logic         [      MSHRS-1:0] hold_valid,
    input zf_tag_id_t   [      MSHRS-1:0] hold_ids,
    input logic                           free_slot_valid,
    input logic                           spare_valid,
    input zf_node_t                       spare,
    input logic         [RECOMP_JOBS-1:0] recomp_active,
    input logic         [RECOMP_JOBS-1:0] recomp_abort,
    input zf_tag_id_t   [RECOMP_JOBS-1:0] recomp_id,
    input zf_tag_id_t                     search_id,

    // The set's chain as the link RAM holds it before the pass
    input zf_node_t      [MAX_NODES_PER_SET-1:0] chain_node,
    input zf_link_node_t [MAX_NODES_PER_SET-1:0] chain_data,

    // Segment pointers of every position before the pass, as the pointer RAM
    // holds them by tag ID
    input zf_seg_ptrs_t [WAYS+CHAIN_SLOTS-1:0] pos_ptrs
);

  localparam int unsigned NODES = MAX_NODES_PER_SET;

  // Operation of the pass, with its kind held where the task asks for it
  zf_tp_op_t op;

  always_comb begin
    op = op_in;
    if (KIND < 8) op.kind = zf_tp_kind_e'(KIND[2:0]);
  end

  zf_tag_id_t slot_id[HIT_SLOTS];
  zf_tag_id_t hold_id[MSHRS];

  always_comb begin
    for (int unsigned i = 0; i < HIT_SLOTS; i++) slot_id[i] = slot_ids[i];
    for (int unsigned i = 0; i < MSHRS; i++) hold_id[i] = hold_ids[i];
  end

  // Stage under proof
  zf_tp_row_t    row_out;
  logic          row_write;
  logic          node_write;
  zf_node_t      node_index;
  zf_link_node_t node_data;
  logic          node_free_valid;
  zf_node_free_t node_free_data;
  logic          spare_take;
  logic          open_valid;
  zf_mshr_open_t open_data;
  logic          ptr_write;
  zf_tag_id_t    ptr_id;
  zf_seg_ptrs_t  ptr_data;
  logic          free_valid;
  zf_seg_free_t  free_data;

  zf_tp_found_t  found;

  // The search and write stages, taken together as one step
  /* verilator lint_off PINCONNECTEMPTY */
  zf_tag_pipe_search u_search (
      .op          (op),
      .row         (row),
      .entry_double(entry_double),
      .walk        (walk),
      .pending     (pending),
      .slot_valid  (slot_valid),
      .slot_id     (slot_id),
      .hold_valid  (hold_valid),
      .hold_id     (hold_id),
      .search_id   (search_id),
      .search_live (1'b1),
      .found       (found)
  );

  zf_tag_pipe_write u_write (
      .op              (op),
      .row             (row),
      .entry_double    (entry_double),
      .header_double   (header_double),
      .row_single      (row_single),
      .bounce          (bounce),
      .park_ok         (park_ok),
      .early_valid     (early_valid),
      .early_id        (early_id),
      .early_ptrs      (early_ptrs),
      .early_ptrs_bad  (early_ptrs_bad),
      .walk            (walk),
      .query_hit       (query_hit),
      .query_mshr      (query_mshr),
      .query_wb        (query_wb),
      .found           (found),
      .free_slot_valid (free_slot_valid),
      .spare_valid     (spare_valid),
      .spare           (spare),
      .recomp_active   (recomp_active),
      .recomp_abort    (recomp_abort),
      .recomp_id       (recomp_id),
      .row_out         (row_out),
      .row_write       (row_write),
      .node_write      (node_write),
      .node_index      (node_index),
      .node_data       (node_data),
      .ptr_write       (ptr_write),
      .ptr_read        (),
      .ptr_id          (ptr_id),
      .ptr_data        (ptr_data),
      .repl_valid      (),
      .repl_op         (),
      .complete_valid  (),
      .complete_data   (),
      .open_valid      (open_valid),
      .open_data       (open_data),
      .ctx             (),
      .install_valid   (),
      .install_data    (),
      .start_valid     (),
      .start_data      (),
      .commit_valid    (),
      .commit_data     (),
      .free_valid      (free_valid),
      .free_data       (free_data),
      .node_free_valid (node_free_valid),
      .node_free_data  (node_free_data),
      .spare_take      (spare_take),
      .replay_valid    (),
      .replay_op       (),
      .park            (),
      .park_open       (),
      .park_op         (),
      .release_slot    (),
      .walk_on         (),
      .hit             (),
      .job             (),
      .job_open        (),
      .hit_id          (),
      .hit_entry       (),
      .hold_clear      (),
      .recomp_set      (),
      .recomp_clear    (),
      .recomp_set_abort(),
      .err_valid       (),
      .err_data        (),
      .pointer_error   (),
      .leak            (),
      .count           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Set state before the pass: every position with its entry, ID and validity
  zf_tag_entry_t [POSITIONS-1:0] pre_entry;
  zf_tag_id_t    [POSITIONS-1:0] pre_id;
  logic          [POSITIONS-1:0] pre_valid;
  logic          [POSITIONS-1:0] pre_known;
  logic          [    NODES-1:0] on_chain;

  always_comb begin
    for (int unsigned k = 0; k < NODES; k++) on_chain[k] = 32'(k) < 32'(row.header.len);
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (p < WAYS) begin
        pre_entry[p] = row.way[p];
        pre_id[p] = tag_id_primary(op.set, WAY_W'(p));
        pre_valid[p] = row.way[p].valid;
        pre_known[p] = 1'b1;
      end else begin
        pre_entry[p] = chain_data[(p-WAYS)/2].entry[(p-WAYS)%2];
        pre_id[p] = tag_id_chained(chain_node[(p-WAYS)/2], SLOT_W'((p - WAYS) % 2));
        pre_valid[p] = on_chain[(p-WAYS)/2] && pre_entry[p].valid;
        pre_known[p] = op.walked && 32'((p - WAYS) / 2) < 32'(walk.count);
      end
    end
  end

  // Invariants of one set: chain shape, mirrored header and one tag per block
  function automatic logic chain_ok(zf_tp_row_t r, zf_node_t [NODES-1:0] nodes,
                                    zf_link_node_t [NODES-1:0] data, logic [NODES-1:0] known,
                                    zf_set_t set);
    logic ok;
    ok = r.header.len <= CHAIN_LEN_W'(NODES);
    for (int unsigned k = 0; k < NODES; k++) begin
      if (32'(k) < 32'(r.header.len)) begin
        if (!known[k]) ok = 1'b0;
        if (k == 0 && nodes[k] != r.header.head) ok = 1'b0;
        if (k > 0 && nodes[k] != data[k-1].next) ok = 1'b0;
        if (nodes[k].bank != set_bank(set) || data[k].set != set) ok = 1'b0;
        for (int unsigned j = 0; j < k; j++) if (nodes[j] == nodes[k]) ok = 1'b0;
        for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
          if (r.header.chain_valid[2*k+s] != data[k].entry[s].valid) ok = 1'b0;
          if (r.header.partial[2*k+s] != (data[k].entry[s].valid ? partial_tag(
                  data[k].entry[s].tag
              ) : '0)) begin
            ok = 1'b0;
          end
        end
      end else begin
        for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
          if (r.header.chain_valid[2*k+s] || r.header.partial[2*k+s] != '0) ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic one_tag_ok(zf_tp_row_t r, zf_link_node_t [NODES-1:0] data);
    zf_tag_entry_t [POSITIONS-1:0] entry;
    logic [POSITIONS-1:0] valid;
    logic ok;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (p < WAYS) begin
        entry[p] = r.way[p];
        valid[p] = r.way[p].valid;
      end else begin
        entry[p] = data[(p-WAYS)/2].entry[(p-WAYS)%2];
        valid[p] = 32'((p - WAYS) / 2) < 32'(r.header.len) && entry[p].valid;
      end
    end
    ok = 1'b1;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      for (int unsigned q = 0; q < p; q++) begin
        if (valid[p] && valid[q] && entry[p].tag == entry[q].tag) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Header mirror alone: length bound, chain valid bits and partial tags
  function automatic logic mirror_ok(zf_tp_row_t r, zf_link_node_t [NODES-1:0] data);
    logic ok;
    ok = r.header.len <= CHAIN_LEN_W'(NODES);
    for (int unsigned k = 0; k < NODES; k++) begin
      for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
        if (32'(k) < 32'(r.header.len)) begin
          if (r.header.chain_valid[2*k+s] != data[k].entry[s].valid) ok = 1'b0;
          if (r.header.partial[2*k+s] != (data[k].entry[s].valid ? partial_tag(
                  data[k].entry[s].tag
              ) : '0)) begin
            ok = 1'b0;
          end
        end else if (r.header.chain_valid[2*k+s] || r.header.partial[2*k+s] != '0) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // At most one valid entry of the set holds the tag
  function automatic logic tag_once(zf_tp_row_t r, zf_link_node_t [NODES-1:0] data, zf_tag_t tag);
    zf_tag_entry_t entry;
    logic valid;
    logic seen;
    logic ok;
    seen = 1'b0;
    ok = 1'b1;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (p < WAYS) begin
        entry = r.way[p];
        valid = r.way[p].valid;
      end else begin
        entry = data[(p-WAYS)/2].entry[(p-WAYS)%2];
        valid = 32'((p - WAYS) / 2) < 32'(r.header.len) && entry.valid;
      end
      if (valid && entry.tag == tag) begin
        if (seen) ok = 1'b0;
        seen = 1'b1;
      end
    end
    return ok;
  endfunction

  // Assume the invariants before the pass. With a watched tag only that tag
  // is assumed to be held once, which is weaker than the rule for every tag.
  // The miss rule needs only the header mirror, so its proof assumes nothing
  // more, which leaves it valid for every set that keeps the invariants.
  always_comb begin
    if (CHECK == 5) assume (mirror_ok(row, chain_data));
    if (CHECK != 5) assume (chain_ok(row, chain_node, chain_data, '1, op.set));
    if (CHECK != 5 && CHECK != 7 && WATCH == 0) assume (one_tag_ok(row, chain_data));
    if (CHECK != 5 && WATCH != 0) assume (tag_once(row, chain_data, watched_tag));
  end

  // Split the passes into cases that are proved one by one
  always_comb begin
    if (SPLIT == 1) assume (op.kind == OPK_INSTALL);
    if (SPLIT == 2) assume (op.kind != OPK_INSTALL);
    if (SPLIT == 3) assume (op.kind == OPK_LOOKUP && op.walked);
    if (SPLIT == 4) assume (op.kind == OPK_LOOKUP && !op.walked);
  end

  logic [NODES-1:0] walked_mask;

  always_comb begin
    for (int unsigned k = 0; k < NODES; k++) walked_mask[k] = 32'(k) < 32'(walk.count);
  end

  // The walker hands over the chain as it is, from the head. Only lookups
  // and fills stop early, and a damaged link cuts every walk.
  always_comb begin
    if (op.walked) begin
      assume (walk.count <= row.header.len);
      if (op.kind != OPK_LOOKUP &&
          !(op.kind == OPK_INSTALL && op.install_kind == INSTALL_FILL && !op.walk_all)) begin
        assume (walk.count == row.header.len || (walk.link_double & walked_mask) != '0);
      end
      for (int unsigned k = 0; k < NODES; k++) begin
        if (32'(k) < 32'(walk.count)) begin
          assume (walk.node[k] == chain_node[k] && walk.data[k] == chain_data[k]);
        end
      end
    end
  end

  // The spare node comes from the set's own link bank and is on no chain
  always_comb begin
    if (spare_valid) begin
      assume (spare.bank == set_bank(op.set));
      for (int unsigned k = 0; k < NODES; k++) begin
        if (on_chain[k]) assume (spare != chain_node[k]);
      end
    end
  end

  // Routing rules of the pipeline and the miss engine
  logic present;
  logic present_elsewhere;
  logic partial_seen;
  logic ptrs_same;

  always_comb begin
    present = 1'b0;
    present_elsewhere = 1'b0;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (pre_valid[p] && pre_entry[p].tag == op.tag) begin
        present = 1'b1;
        if (!(pre_known[p] && pre_id[p] == op.tag_id)) present_elsewhere = 1'b1;
      end
    end
    partial_seen = 1'b0;
    for (int unsigned p = 0; p < CHAIN_SLOTS; p++) begin
      if (row.header.chain_valid[p] && row.header.partial[p] == partial_tag(op.tag))
        partial_seen = 1'b1;
    end
    ptrs_same = op.id_ptr_bad == '0 && op.id_ptrs == op.old_ptrs;
  end

  always_comb begin
    // A second pass keeps the row and walk of its first, where the victim was picked
    if (op.second && op.victim_pos >= POS_W'(WAYS)) begin
      assume (op.walked && 32'((op.victim_pos - POS_W'(WAYS)) >> 1) < 32'(walk.count));
    end
    // The entry a first pass picked is still there at the second
    if (op.second && (op.kind == OPK_LOOKUP || op.kind == OPK_INSTALL)) begin
      assume (pre_valid[op.victim_pos]);
      if (op.kind == OPK_LOOKUP && !op.whole) assume (pre_entry[op.victim_pos].tag == op.tag);
    end
    // A lookup with a partial match in the chain is walked
    if (op.kind == OPK_LOOKUP && !op.walked) assume (!partial_seen);
    // A fill installs a block that missed and is held by one MSHR
    if (op.kind == OPK_INSTALL && op.install_kind == INSTALL_FILL) assume (!present);
    // A store-back or growth keeps its block busy, so the block sits unchanged at its tag ID
    if (op.kind == OPK_INSTALL && op.install_kind != INSTALL_FILL && present) begin
      assume (!present_elsewhere && ptrs_same);
    end
  end

  // Set state after the pass
  zf_tp_row_t post_row;
  zf_node_t [NODES-1:0] post_node;
  zf_link_node_t [NODES-1:0] post_data;
  logic [NODES-1:0] post_known;
  logic [NODES-1:0] post_is_spare;
  logic [NODES-1:0] kept;

  assign post_row = row_write ? row_out : row;

  // Follow the new chain from its head through the nodes this set owns
  always_comb begin
    zf_node_t node;
    for (int unsigned k = 0; k < NODES; k++) begin
      node = (k == 0) ? post_row.header.head : post_data[(k>0)?k-1 : 0].next;
      post_node[k] = node;
      post_known[k] = 1'b0;
      post_is_spare[k] = 1'b0;
      post_data[k] = '0;
      for (int unsigned j = 0; j < NODES; j++) begin
        if (on_chain[j] && chain_node[j] == node) begin
          post_known[k] = 1'b1;
          post_data[k]  = chain_data[j];
        end
      end
      if (spare_take && spare_valid && spare == node) begin
        post_known[k] = 1'b1;
        post_is_spare[k] = 1'b1;
        post_data[k] = '0;
      end
      if (node_write && node_index == node) post_data[k] = node_data;
      // A taken spare holds only what this pass writes into it
      if (post_is_spare[k] && !(node_write && node_index == node)) post_known[k] = 1'b0;
    end
  end

  // Nodes of the old chain still on the new one
  always_comb begin
    for (int unsigned j = 0; j < NODES; j++) begin
      kept[j] = 1'b0;
      for (int unsigned k = 0; k < NODES; k++) begin
        if (32'(k) < 32'(post_row.header.len) && post_node[k] == chain_node[j]) kept[j] = 1'b1;
      end
    end
  end

  logic node_write_owned;
  logic free_owned;
  logic spare_linked;
  logic none_lost;
  logic no_error;

  always_comb begin
    node_write_owned = spare_take && spare_valid && node_index == spare;
    free_owned = 1'b0;
    none_lost = 1'b1;
    for (int unsigned j = 0; j < NODES; j++) begin
      if (on_chain[j] && node_index == chain_node[j]) node_write_owned = 1'b1;
      if (on_chain[j] && node_free_data.node == chain_node[j] && !kept[j]) free_owned = 1'b1;
      if (on_chain[j] && !kept[j] && !(node_free_valid && node_free_data.node == chain_node[j])) begin
        none_lost = 1'b0;
      end
    end
    spare_linked = 1'b0;
    for (int unsigned k = 0; k < NODES; k++) begin
      if (32'(k) < 32'(post_row.header.len) && post_is_spare[k]) spare_linked = 1'b1;
    end
    no_error = entry_double == '0 && !header_double &&
        !(op.walked && (walk.entry_double != '0 || walk.link_double != '0));
  end


  // Segment ownership across the pass. The watched segment is free, so the
  // rules cover every segment. A position holds a segment when its entry is
  // valid and the pointer is among the used ones of its size.
  function automatic logic holds(zf_tag_entry_t entry, logic valid, zf_seg_ptrs_t ptrs,
                                 zf_seg_ptr_t seg);
    logic [SEGS_PER_BLOCK-1:0] used;
    used  = ptr_mask(entry.size);
    holds = 1'b0;
    for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
      if (valid && used[i] && ptrs[i] == seg) holds = 1'b1;
    end
  endfunction

  function automatic logic named(zf_seg_ptrs_t ptrs, logic [SEGS_PER_BLOCK-1:0] mask,
                                 zf_seg_ptr_t seg);
    named = 1'b0;
    for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
      if (mask[i] && ptrs[i] == seg) named = 1'b1;
    end
  endfunction

  logic [POSITIONS-1:0] pre_holds;
  logic [POSITIONS-1:0] post_holds;
  logic [POSITIONS-1:0] post_unknown;
  logic                 pre_dirty_holder;
  logic                 seg_granted;
  logic                 seg_freed;
  logic                 id_seen;

  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      pre_holds[p] = holds(pre_entry[p], pre_valid[p], pos_ptrs[p], watched_seg);
    end
    pre_dirty_holder = 1'b0;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (pre_holds[p] && pre_entry[p].dirty) pre_dirty_holder = 1'b1;
    end
    seg_granted = (op.kind == OPK_INSTALL && named(op.ptrs, ptr_mask(SIZE_RAW), watched_seg)) ||
        (op.kind == OPK_COMMIT && named(op.ptrs, ptr_mask(op.size), watched_seg));
    seg_freed = free_valid && named(free_data.ptrs, free_data.mask, watched_seg);
    id_seen = 1'b0;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if ((p < WAYS || on_chain[(p-WAYS)/2]) && pre_id[p] == op.tag_id) id_seen = 1'b1;
    end
  end

  // Positions after the pass, by tag ID, with the pointers the pass wrote
  always_comb begin
    zf_tag_id_t id;
    zf_tag_entry_t entry;
    zf_seg_ptrs_t ptrs;
    logic valid;
    logic found;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (p < WAYS) begin
        id = tag_id_primary(op.set, WAY_W'(p));
        entry = post_row.way[p];
        valid = entry.valid;
        ptrs = pos_ptrs[p];
        found = 1'b1;
      end else begin
        id = tag_id_chained(post_node[(p-WAYS)/2], SLOT_W'((p - WAYS) % 2));
        entry = post_data[(p-WAYS)/2].entry[(p-WAYS)%2];
        valid = 32'((p - WAYS) / 2) < 32'(post_row.header.len) && entry.valid;
        ptrs = '0;
        found = 1'b0;
        for (int unsigned q = WAYS; q < POSITIONS; q++) begin
          if (on_chain[(q-WAYS)/2] && pre_id[q] == id) begin
            ptrs  = pos_ptrs[q];
            found = 1'b1;
          end
        end
      end
      if (ptr_write && ptr_id == id) begin
        ptrs  = ptr_data;
        found = 1'b1;
      end
      post_holds[p] = holds(entry, valid, ptrs, watched_seg);
      post_unknown[p] = valid && !found;
    end
  end

  // Contracts of the pointer reads, the allocator and the recompression
  // controller, for the segment task only
  always_comb begin
    if (CHECK == 7) begin
      // Before the pass the watched segment has at most one holder in the set
      assume ($countones(pre_holds) <= 1);
      // Granted segments are held by no tag
      if (seg_granted) assume (pre_holds == '0);
      for (int unsigned p = 0; p < POSITIONS; p++) begin
        if (p < WAYS || on_chain[(p-WAYS)/2]) begin
          for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
            // Pointers read at issue, read ahead for a victim, or read at the first pass
            if (pre_id[p] == op.tag_id && !op.id_ptr_bad[i]) assume (op.id_ptrs[i] == pos_ptrs[p][i]);
            if (early_valid && pre_id[p] == early_id && !early_ptrs_bad[i]) begin
              assume (early_ptrs[i] == pos_ptrs[p][i]);
            end
            if (op.second && op.victim_pos == POS_W'(p) && !op.victim_ptr_bad[i]) begin
              assume (op.victim_ptrs[i] == pos_ptrs[p][i]);
            end
            // A commit that is neither cancelled nor aborted names the pointers of its start
            if (op.kind == OPK_COMMIT && recomp_active[op.slot] && !recomp_abort[op.slot] &&
                pre_id[p] == op.tag_id) begin
              assume (op.old_ptrs[i] == pos_ptrs[p][i]);
            end
          end
        end
      end
      // An entry off the chain holds segments that no entry of the set holds
      if (!id_seen && named(op.id_ptrs, ptr_mask(op.id_entry.size) & ~op.id_ptr_bad, watched_seg)) begin
        assume (pre_holds == '0);
      end
    end
  end

  // Fields named for counterexample traces
  zf_tp_kind_e view_kind;
  logic view_walked;
  logic view_second;
  logic [CHAIN_LEN_W-1:0] view_walk_count;
  logic [CHAIN_LEN_W-1:0] view_len;
  logic [CHAIN_LEN_W-1:0] view_post_len;
  zf_node_t view_head;
  zf_node_t view_post_head;
  logic [CHAIN_SLOTS-1:0] view_chain_valid;
  logic [CHAIN_SLOTS-1:0] view_post_chain_valid;
  logic [POS_W-1:0] view_victim_pos;

  assign view_kind = op.kind;
  assign view_walked = op.walked;
  assign view_second = op.second;
  assign view_walk_count = walk.count;
  assign view_len = row.header.len;
  assign view_post_len = post_row.header.len;
  assign view_head = row.header.head;
  assign view_post_head = post_row.header.head;
  assign view_chain_valid = row.header.chain_valid;
  assign view_post_chain_valid = post_row.header.chain_valid;
  assign view_victim_pos = op.victim_pos;

  // Invariants after the pass, and the node moves that keep them
  always_comb begin
    if (CHECK == 0 || CHECK == 1) begin
      chain_kept : assert (chain_ok(post_row, post_node, post_data, post_known, op.set));
    end
    if ((CHECK == 0 || CHECK == 2) && WATCH == 0) begin
      one_tag_kept : assert (one_tag_ok(post_row, post_data));
    end
    if ((CHECK == 0 || CHECK == 2) && WATCH != 0) begin
      watched_tag_once : assert (tag_once(post_row, post_data, watched_tag));
    end
    if (CHECK == 0 || CHECK == 3) begin
      node_write_own : assert (!node_write || node_write_owned);
      node_free_own : assert (!node_free_valid || free_owned);
      spare_used : assert (!spare_take || (spare_valid && spare_linked));
    end
    if (CHECK == 0 || CHECK == 4) nodes_kept : assert (!no_error || none_lost);
    if (CHECK == 7) begin
      seg_once : assert ($countones(post_holds) <= 1);
      seg_ptrs_known : assert (post_unknown == '0);
      seg_freed_unheld : assert (!seg_freed || post_holds == '0);
      seg_new_granted : assert (post_holds == '0 || pre_holds != '0 || seg_granted);
      seg_kept : assert (!no_error || pre_holds == '0 || post_holds != '0 || seg_freed ||
                         pre_dirty_holder || op.id_ptr_bad != '0 || op.victim_ptr_bad != '0 ||
                         early_ptrs_bad != '0);
    end
    if (CHECK == 0 || CHECK == 5) begin
      miss_absent :
      assert (!(op.kind == OPK_LOOKUP && open_valid && open_data.kind == OPEN_MISS) || !present);
    end
    // Passes that must stay reachable under the assumptions
    if (CHECK == 6) begin
      head_added : cover (spare_take && row_write);
      node_unlinked : cover (node_free_valid);
      chained_install : cover (op.kind == OPK_INSTALL && node_write && !spare_take && !op.second);
      chained_victim : cover (op.kind == OPK_INSTALL && op.second && node_write && row_write);
      full_chain_miss :
      cover (op.kind == OPK_LOOKUP && open_valid && open_data.kind == OPEN_MISS && op.walked &&
             row.header.len == CHAIN_LEN_W'(NODES));
    end
  end

endmodule
