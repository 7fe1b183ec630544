// Tag pipeline search stage

module zf_tag_pipe_search
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    // The search reads only part of the operation and of the walked nodes
    /* verilator lint_off UNUSEDSIGNAL */
    input zf_tp_op_t                    op,
    input zf_tp_row_t                   row,
    input logic         [     WAYS-1:0] entry_double,
    input zf_tp_walk_t                  walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input zf_pending_t                  pending,
    input logic         [HIT_SLOTS-1:0] slot_valid,
    input zf_tag_id_t                   slot_id        [HIT_SLOTS],
    input logic         [    MSHRS-1:0] hold_valid,
    input zf_tag_id_t                   hold_id        [    MSHRS],
    input zf_tag_id_t                   search_id,
    input logic                         search_live,

    output zf_tp_found_t found
);

  // Results
  logic                    hit_found;
  logic [POS_W-1:0]        hit_pos;
  logic                    hit_busy;
  logic                    id_found;
  logic [POS_W-1:0]        id_pos;
  logic                    orphan;
  logic                    op_busy;
  logic                    op_pending;
  logic                    invalid_found;
  logic [WAY_W-1:0]        invalid_way;
  logic                    empty_found;
  logic [POS_W-1:0]        empty_pos;
  logic                    dirty_found;
  logic [POS_W-1:0]        dirty_pos;
  logic                    dirty_busy;
  logic                    more_partial;
  logic                    victim_found;
  logic                    victim_unknown;
  logic [POS_W-1:0]        victim_pos;
  logic                    second_busy;
  logic                    node_error;
  logic [CHAIN_LEN_W-1:0]  cut_len;
  logic [CHAIN_LEN_W-2:0]  bad_node;
  logic                    bad_slot;
  logic                    bad_entry;
  logic [WAY_W-1:0]        bad_way;
  logic                    claim;
  logic [POS_W-1:0]        claim_pos;

  // Position view of the set: 16 primary ways, then the chained slots
  zf_tag_entry_t [POSITIONS-1:0] pos_entry;
  zf_tag_id_t    [POSITIONS-1:0] pos_id;
  logic          [POSITIONS-1:0] pos_valid;
  logic          [POSITIONS-1:0] pos_known;
  logic          [POSITIONS-1:0] pos_busy;
  logic          [POSITIONS-1:0] pos_pending;
  logic          [POSITIONS-1:0] candidate;
  logic          [POSITIONS-1:0] unknown;

  // Busy and pending-victim checks of every position and of the named tag
  always_comb begin
    pos_busy = '0;
    pos_pending = '0;
    op_busy = 1'b0;
    op_pending = 1'b0;
    for (int unsigned i = 0; i < HIT_SLOTS; i++) begin
      for (int unsigned p = 0; p < POSITIONS; p++) begin
        if (slot_valid[i] && slot_id[i] == pos_id[p]) pos_busy[p] = 1'b1;
      end
      if (slot_valid[i] && slot_id[i] == op.tag_id) op_busy = 1'b1;
    end
    for (int unsigned i = 0; i < MSHRS; i++) begin
      for (int unsigned p = 0; p < POSITIONS; p++) begin
        if (hold_valid[i] && hold_id[i] == pos_id[p]) pos_busy[p] = 1'b1;
      end
      if (hold_valid[i] && hold_id[i] == op.tag_id) op_busy = 1'b1;
    end
    for (int unsigned i = 0; i < PENDING_VICTIMS; i++) begin
      for (int unsigned p = 0; p < POSITIONS; p++) begin
        if (pending.valid[i] && pending.tag_id[i] == pos_id[p]) pos_pending[p] = 1'b1;
      end
      if (pending.valid[i] && pending.tag_id[i] == op.tag_id) op_pending = 1'b1;
    end
  end

  // Positions
  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (p < WAYS) begin
        pos_entry[p] = row.way[p];
        pos_id[p] = tag_id_primary(op.set, WAY_W'(p));
        pos_valid[p] = row.way[p].valid;
        pos_known[p] = 1'b1;
      end else begin
        pos_entry[p] = walk.data[(p-WAYS)/2].entry[(p-WAYS)%2];
        pos_id[p] = tag_id_chained(walk.node[(p-WAYS)/2], SLOT_W'((p - WAYS) % 2));
        pos_valid[p] = row.header.chain_valid[p-WAYS];
        pos_known[p] = op.walked && 32'((p - WAYS) / 2) < 32'(walk.count);
      end
    end
  end

  // Searches over the positions
  always_comb begin
    hit_found = 1'b0;
    hit_pos = '0;
    id_found = 1'b0;
    id_pos = '0;
    invalid_found = 1'b0;
    invalid_way = '0;
    empty_found = 1'b0;
    empty_pos = '0;
    dirty_found = 1'b0;
    dirty_pos = '0;
    for (int p = POSITIONS - 1; p >= 0; p--) begin
      if (pos_known[p] && pos_valid[p] && pos_entry[p].valid && pos_entry[p].dirty) begin
        dirty_found = 1'b1;
        dirty_pos   = POS_W'(p);
      end
      if (pos_known[p] && pos_valid[p] && pos_entry[p].valid && pos_entry[p].tag == op.tag) begin
        hit_found = 1'b1;
        hit_pos   = POS_W'(p);
      end
      if (pos_known[p] && pos_id[p] == op.tag_id) begin
        id_found = 1'b1;
        id_pos   = POS_W'(p);
      end
      if (p < WAYS && !row.way[p].valid) begin
        invalid_found = 1'b1;
        invalid_way   = WAY_W'(p);
      end
      if (p >= WAYS && pos_known[p] && !pos_valid[p]) begin
        empty_found = 1'b1;
        empty_pos   = POS_W'(p);
      end
    end
    // A chain cut to nothing is not walked, and its tags are orphans as well
    orphan = tag_id_is_chained(op.tag_id) && (op.walked || row.header.len == '0) &&
        !id_found;
  end

  // Busy or pending blocks among the positions that the write stage may take, selected by the
  // first matches themselves rather than by their encoded positions
  always_comb begin
    logic hit_seen;
    logic dirty_seen;
    hit_busy = 1'b0;
    dirty_busy = 1'b0;
    hit_seen = 1'b0;
    dirty_seen = 1'b0;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      if (!hit_seen && pos_known[p] && pos_valid[p] && pos_entry[p].valid &&
          pos_entry[p].tag == op.tag) begin
        hit_seen = 1'b1;
        hit_busy = pos_busy[p] || pos_pending[p];
      end
      if (!dirty_seen && pos_known[p] && pos_valid[p] && pos_entry[p].valid &&
          pos_entry[p].dirty) begin
        dirty_seen = 1'b1;
        dirty_busy = pos_busy[p] || pos_pending[p];
      end
    end
  end

  assign second_busy = pos_busy[op.victim_pos] || pos_pending[op.victim_pos];

  // Partial matches behind the nodes walked so far
  always_comb begin
    more_partial = 1'b0;
    for (int unsigned p = 0; p < CHAIN_SLOTS; p++) begin
      if (p >= 2 * 32'(walk.count) && row.header.chain_valid[p] &&
          row.header.partial[p] == partial_tag(op.tag)) begin
        more_partial = 1'b1;
      end
    end
  end

  // Set-local victim: first candidate at or after the rotating pointer, wrapping round to the
  // first one before it. Skip the head that the victim search examines in this cycle, because it
  // can be picked before the hold is seen. A chained slot not walked yet ends the search as well,
  // and the walk then goes on. Both searches run side by side on a mask taken from the pointer
  // alone, rather than on a rotated vector and a sum, to keep the stage within the clock.
  always_comb begin
    logic [POSITIONS-1:0] stop;
    logic                 ahead_found;
    logic                 ahead_unknown;
    logic [    POS_W-1:0] ahead_pos;
    logic                 wrap_found;
    logic                 wrap_unknown;
    logic [    POS_W-1:0] wrap_pos;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      candidate[p] = pos_known[p] && pos_valid[p] && pos_entry[p].valid &&
          !pos_busy[p] && !pos_pending[p] && !(search_live && pos_id[p] == search_id);
      unknown[p] = !pos_known[p] && pos_valid[p];
    end
    stop = candidate | unknown;

    // First stop at or after the pointer, and first stop of all
    ahead_found = 1'b0;
    ahead_unknown = 1'b0;
    ahead_pos = '0;
    wrap_found = 1'b0;
    wrap_unknown = 1'b0;
    wrap_pos = '0;
    for (int p = POSITIONS - 1; p >= 0; p--) begin
      if (stop[p] && POS_W'(p) >= row.header.victim) begin
        ahead_found = 1'b1;
        ahead_unknown = unknown[p];
        ahead_pos = POS_W'(p);
      end
      if (stop[p]) begin
        wrap_found = 1'b1;
        wrap_unknown = unknown[p];
        wrap_pos = POS_W'(p);
      end
    end

    // Take the first stop at or after the pointer, else wrap round
    victim_found = 1'b0;
    victim_unknown = 1'b0;
    victim_pos = row.header.victim;
    if (ahead_found) begin
      victim_found = !ahead_unknown;
      victim_unknown = ahead_unknown;
      victim_pos = ahead_pos;
    end else if (wrap_found) begin
      victim_found = !wrap_unknown;
      victim_unknown = wrap_unknown;
      victim_pos = wrap_pos;
    end
  end

  // Uncorrectable errors found by this pass
  always_comb begin
    node_error = 1'b0;
    cut_len = row.header.len;
    bad_node = '0;
    bad_slot = 1'b0;
    bad_entry = 1'b0;
    bad_way = '0;
    for (int k = MAX_NODES_PER_SET - 1; k >= 0; k--) begin
      if (op.walked && 32'(k) < 32'(walk.count)) begin
        if (walk.link_double[k]) begin
          node_error = 1'b1;
          cut_len = CHAIN_LEN_W'(k);
        end
        for (int s = SLOTS_PER_NODE - 1; s >= 0; s--) begin
          if (walk.entry_double[k][s] && row.header.chain_valid[2*k+s]) begin
            bad_entry = 1'b1;
            bad_node  = (CHAIN_LEN_W - 1)'(k);
            bad_slot  = s[0];
          end
        end
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) if (entry_double[w]) bad_way = WAY_W'(w);
  end

  // Block that the write stage may take from the set in the next cycle, which the victim search
  // must then see as busy
  always_comb begin
    claim = 1'b0;
    claim_pos = victim_pos;
    if (op.kind == OPK_INSTALL && !op.second) begin
      claim = victim_found;
    end else if (op.kind == OPK_LOOKUP && !op.second && op.whole) begin
      claim = dirty_found;
      claim_pos = dirty_pos;
    end else if (op.kind == OPK_LOOKUP && !op.second && op.req_kind[2]) begin
      claim = hit_found;
      claim_pos = hit_pos;
    end
  end

  // Hand the results to the write stage
  always_comb begin
    found.hit_found = hit_found;
    found.hit_pos = hit_pos;
    found.hit_busy = hit_busy;
    found.id_found = id_found;
    found.id_pos = id_pos;
    found.orphan = orphan;
    found.op_busy = op_busy;
    found.op_pending = op_pending;
    found.invalid_found = invalid_found;
    found.invalid_way = invalid_way;
    found.empty_found = empty_found;
    found.empty_pos = empty_pos;
    found.dirty_found = dirty_found;
    found.dirty_pos = dirty_pos;
    found.dirty_busy = dirty_busy;
    found.more_partial = more_partial;
    found.victim_found = victim_found;
    found.victim_unknown = victim_unknown;
    found.victim_pos = victim_pos;
    found.second_busy = second_busy;
    found.node_error = node_error;
    found.cut_len = cut_len;
    found.bad_node = bad_node;
    found.bad_slot = bad_slot;
    found.bad_entry = bad_entry;
    found.bad_way = bad_way;
    found.claim = claim;
    found.claim_pos = claim_pos;
  end

endmodule
