// Tag write-stage set invariants

module zf_tag_pipe_write_checker
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          pass,
    input zf_set_t       set,
    input logic          walked,
    input zf_seg_ptrs_t  granted,
    input zf_tp_row_t    row,
    input logic          [      CHAIN_LEN_W-1:0] walk_count,
    input zf_node_t      [MAX_NODES_PER_SET-1:0] walk_node,
    input zf_link_node_t [MAX_NODES_PER_SET-1:0] walk_data,
    input zf_tp_row_t    row_out,
    input logic          row_write,
    input logic          node_write,
    input zf_node_t      node_index,
    input zf_link_node_t node_data,
      input logic          ptr_write,
    input zf_seg_ptrs_t  ptr_data,
    input zf_size_t      ptr_size,
    input logic          free_valid,
    input zf_seg_free_t  free_data
);

  localparam int unsigned NODES = MAX_NODES_PER_SET;

  // Chain after the pass, as far as the pass knows it: the walked nodes and
  // the node it writes, a taken spare included
  zf_tp_row_t                   post_row;
  zf_node_t      [   NODES-1:0] post_node;
  zf_link_node_t [   NODES-1:0] post_data;
  logic          [   NODES-1:0] post_known;
  logic          [   NODES-1:0] reached;
  logic                         chain_shape_ok;
  logic                         chain_mirror_ok;
  logic                         one_tag_ok;

  assign post_row = row_write ? row_out : row;

  always_comb begin
    zf_node_t node;
    zf_link_node_t data;
    logic known;
    node  = post_row.header.head;
    known = 1'b1;
    for (int unsigned k = 0; k < NODES; k++) begin
      reached[k] = known;
      post_node[k] = node;
      data = '0;
      if (known) begin
        known = 1'b0;
        for (int unsigned j = 0; j < NODES; j++) begin
          if (walked && 32'(j) < 32'(walk_count) && walk_node[j] == node) begin
            data  = walk_data[j];
            known = 1'b1;
          end
        end
        if (node_write && node_index == node) begin
          data  = node_data;
          known = 1'b1;
        end
      end
      post_data[k] = data;
      post_known[k] = known;
      node = data.next;
    end
  end

  // Chain shape: within its bound, no node twice, nodes of the set's own bank
  // holding the set, and header bits clear behind the chain
  always_comb begin
    chain_shape_ok = post_row.header.len <= CHAIN_LEN_W'(NODES);
    for (int unsigned k = 0; k < NODES; k++) begin
      if (32'(k) < 32'(post_row.header.len)) begin
        if (reached[k] && post_node[k].bank != set_bank(set)) chain_shape_ok = 1'b0;
        if (post_known[k] && post_data[k].set != set) chain_shape_ok = 1'b0;
        for (int unsigned j = 0; j < k; j++) begin
          if (reached[k] && post_node[j] == post_node[k]) chain_shape_ok = 1'b0;
        end
      end else begin
        for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
          if (post_row.header.chain_valid[2*k+s] || post_row.header.partial[2*k+s] != '0) begin
            chain_shape_ok = 1'b0;
          end
        end
      end
    end
  end

  // Header mirror of every known node on the chain
  always_comb begin
    chain_mirror_ok = 1'b1;
    for (int unsigned k = 0; k < NODES; k++) begin
      if (32'(k) < 32'(post_row.header.len) && post_known[k]) begin
        for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
          if (post_row.header.chain_valid[2*k+s] != post_data[k].entry[s].valid) begin
            chain_mirror_ok = 1'b0;
          end
          if (post_data[k].entry[s].valid &&
              post_row.header.partial[2*k+s] != partial_tag(post_data[k].entry[s].tag)) begin
            chain_mirror_ok = 1'b0;
          end
        end
      end
    end
  end

  // No two valid entries among the ways and the known chained slots hold one tag
  always_comb begin
    zf_tag_entry_t [WAYS+CHAIN_SLOTS-1:0] entry;
    logic [WAYS+CHAIN_SLOTS-1:0] valid;
    for (int unsigned p = 0; p < WAYS + CHAIN_SLOTS; p++) begin
      if (p < WAYS) begin
        entry[p] = post_row.way[p];
        valid[p] = post_row.way[p].valid;
      end else begin
        entry[p] = post_data[(p-WAYS)/2].entry[(p-WAYS)%2];
        valid[p] = 32'((p - WAYS) / 2) < 32'(post_row.header.len) &&
            post_known[(p-WAYS)/2] && entry[p].valid;
      end
    end
    one_tag_ok = 1'b1;
    for (int unsigned p = 0; p < WAYS + CHAIN_SLOTS; p++) begin
      for (int unsigned q = 0; q < p; q++) begin
        if (valid[p] && valid[q] && entry[p].tag == entry[q].tag) one_tag_ok = 1'b0;
      end
    end
  end

  // Segments released by the pass are not among the used pointers it writes
  // into a tag. A commit of a compressed image uses only its size's pointers.
  logic [SEGS_PER_BLOCK-1:0] ptr_used;
  logic freed_rewritten;

  always_comb begin
    ptr_used = ptr_mask(ptr_size);
    freed_rewritten = 1'b0;
    for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
      for (int unsigned j = 0; j < SEGS_PER_BLOCK; j++) begin
        if (free_valid && free_data.mask[i] && ptr_write && ptr_used[j] &&
            free_data.ptrs[i] == ptr_data[j]) begin
          freed_rewritten = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pass |-> chain_shape_ok)
  else $error("%m: chain of set %0d out of shape after the pass", set);
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> chain_mirror_ok)
  else $error("%m: chain header of set %0d does not mirror its nodes", set);
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> one_tag_ok)
  else $error("%m: set %0d holds one tag twice after the pass", set);
  assert property (@(posedge clk) disable iff (!rst_n) pass && ptr_write |-> ptr_data == granted)
  else $error("%m: pointers written into a tag are not the operation's granted ones");
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> !freed_rewritten)
  else
    $error(
        "%m: set %0d releases segments %h (mask %b) and writes %h of size %0d in the same pass",
        set,
        free_data.ptrs,
        free_data.mask,
        ptr_data,
        ptr_size
    );

endmodule
