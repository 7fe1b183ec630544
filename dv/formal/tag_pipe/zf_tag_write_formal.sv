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
    // Tag watched by the one-tag rule, chosen freely
    input zf_tag_t watched_tag,

    // Write-stage inputs, all free
    input zf_tp_op_t                      op_in,
    input zf_tp_row_t                     row,
    input logic         [       WAYS-1:0] entry_double,
    input logic                           header_double,
    input logic                           row_single,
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
    input zf_link_node_t [MAX_NODES_PER_SET-1:0] chain_data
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
      .ptr_write       (),
      .ptr_read        (),
      .ptr_id          (),
      .ptr_data        (),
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
      .free_valid      (),
      .free_data       (),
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
    else assume (chain_ok(row, chain_node, chain_data, '1, op.set));
    if (CHECK != 5 && WATCH == 0) assume (one_tag_ok(row, chain_data));
    if (CHECK != 5 && WATCH != 0) assume (tag_once(row, chain_data, watched_tag));
  end

  // Equal tags have equal partial tags. This holds for every pair of values,
  // so assuming it removes no behaviour. The miss proof is given it because
  // it would otherwise have to find it through the folding XORs, which took
  // past the limit.
  always_comb begin
    for (int unsigned k = 0; k < NODES && CHECK == 5; k++) begin
      for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
        if (chain_data[k].entry[s].tag == op.tag) begin
          assume (partial_tag(chain_data[k].entry[s].tag) == partial_tag(op.tag));
        end
        if (walk.data[k].entry[s].tag == op.tag) begin
          assume (partial_tag(walk.data[k].entry[s].tag) == partial_tag(op.tag));
        end
      end
    end
  end

  // Comparisons with the watched tag, given the same way: transitivity of
  // equality, which holds for all values, and the walked copies of the
  // chain's tags, which the walker assumption implies
  always_comb begin
    if (WATCH != 0) begin
      for (int unsigned p = 0; p < POSITIONS; p++) begin
        if (pre_entry[p].tag == watched_tag && op.tag == watched_tag) begin
          assume (pre_entry[p].tag == op.tag);
        end
      end
      if (op.walked) begin
        for (int unsigned k = 0; k < NODES; k++) begin
          for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
            if (32'(k) < 32'(walk.count)) begin
              assume ((walk.data[k].entry[s].tag == watched_tag) ==
                      (chain_data[k].entry[s].tag == watched_tag));
            end
          end
        end
      end
    end
  end

  // Split the passes into cases that are proved one by one
  always_comb begin
    if (SPLIT == 1) assume (op.kind == OPK_INSTALL);
    if (SPLIT == 2) assume (op.kind != OPK_INSTALL);
    if (SPLIT == 3) assume (op.kind == OPK_LOOKUP && op.walked);
    if (SPLIT == 4) assume (op.kind == OPK_LOOKUP && !op.walked);
  end

  // The walker hands over the chain as it is, from the head
  always_comb begin
    if (op.walked) begin
      assume (walk.count <= row.header.len);
      for (int unsigned k = 0; k < NODES; k++) begin
        if (32'(k) < 32'(walk.count)) begin
          assume (walk.node[k] == chain_node[k] && walk.data[k] == chain_data[k]);
          // Implied by the line above, and given to the miss proof so that no
          // tag is compared bit by bit
          for (int unsigned s = 0; s < SLOTS_PER_NODE && CHECK == 5; s++) begin
            assume ((walk.data[k].entry[s].tag == op.tag) == (chain_data[k].entry[s].tag == op.tag));
          end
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
