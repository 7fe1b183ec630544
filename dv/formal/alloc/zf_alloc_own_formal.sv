// Allocator ownership proof top

module zf_alloc_own_formal
  import zf_pkg::*;
#(
    parameter int unsigned CLIENTS      = 3,
    parameter int unsigned STAGE_DEPTH  = 8,
    parameter int unsigned FENCE_DEPTH  = 16,
    parameter int unsigned RESET_CYCLES = 1
) (
    input logic clk,

    // Clients
    input logic         [CLIENTS-1:0] reserve_valid,
    input zf_reserve_t  [CLIENTS-1:0] reserve,
    input logic         [CLIENTS-1:0] grant_ready,
    input logic         [CLIENTS-1:0] free_valid,
    input zf_seg_free_t [CLIENTS-1:0] free,

    // Link nodes
    input logic          node_req_valid,
    input zf_node_req_t  node_req,
    input logic          node_grant_ready,
    input logic          node_free_valid,
    input zf_node_free_t node_free,

    // Data-array reads, reclaim and control
    input logic         [DATA_PORTS-1:0] read_issued,
    input logic         [DATA_PORTS-1:0] read_done,
    input logic                          reclaim_ready,
    input zf_ctrl_cmd_t                  cmd,
    input logic                          errlog_ready,

    // Watched segment and node, held for the whole trace
    input zf_seg_ptr_t watch_seg,
    input zf_node_t    watch_node
);

  localparam int unsigned STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned FENCE_PTR_W = $clog2(FENCE_DEPTH);
  localparam int unsigned BANK_NODES = NUM_NODES / TAG_BANKS;
  localparam int unsigned COUNT_W = 4;

  // The proof needs a known first cycle to place the reset; the design starts from any state
  /* verilator lint_off PROCASSINIT */
  logic [3:0] cycle_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    if (cycle_q != 4'hf) cycle_q <= cycle_q + 4'd1;
  end

  assign rst_n = cycle_q >= 4'(RESET_CYCLES);

  // Keep the watched segment and node for the whole trace
  zf_seg_ptr_t watch_seg_q;
  zf_node_t    watch_node_q;

  always_ff @(posedge clk) begin
    watch_seg_q  <= watch_seg;
    watch_node_q <= watch_node;
  end

  always_comb begin
    if (cycle_q != '0) assume (watch_seg == watch_seg_q && watch_node == watch_node_q);
  end

  // Design under proof
  zf_alloc_if client_if[CLIENTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_node_if node_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_fence_if fence_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_reclaim_if reclaim_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if ctrl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [CLIENTS-1:0] reserve_ready;
  logic [CLIENTS-1:0] grant_valid;
  zf_grant_t [CLIENTS-1:0] grant;
  logic [CLIENTS-1:0] free_ready;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign client_if[c].reserve_valid = reserve_valid[c];
    assign client_if[c].reserve = reserve[c];
    assign client_if[c].grant_ready = grant_ready[c];
    assign client_if[c].free_valid = free_valid[c];
    assign client_if[c].free = free[c];
    assign reserve_ready[c] = client_if[c].reserve_ready;
    assign grant_valid[c] = client_if[c].grant_valid;
    assign grant[c] = client_if[c].grant;
    assign free_ready[c] = client_if[c].free_ready;
  end

  assign node_if.node_req_valid = node_req_valid;
  assign node_if.node_req = node_req;
  assign node_if.node_grant_ready = node_grant_ready;
  assign node_if.node_free_valid = node_free_valid;
  assign node_if.node_free = node_free;
  assign fence_if.read_issued = read_issued;
  assign fence_if.read_done = read_done;
  assign reclaim_if.reclaim_ready = reclaim_ready;
  assign ctrl_if.cfg = '0;
  assign ctrl_if.cmd = cmd;
  assign ctrl_if.errlog_ready = errlog_ready;

  zf_alloc #(
      .CLIENTS    (CLIENTS),
      .STAGE_DEPTH(STAGE_DEPTH),
      .FENCE_DEPTH(FENCE_DEPTH)
  ) u_alloc (
      .clk    (clk),
      .rst_n  (rst_n),
      .client (client_if),
      .node   (node_if.alloc),
      .fence  (fence_if.alloc),
      .reclaim(reclaim_if.alloc),
      .ctrl   (ctrl_if.unit)
  );

  // Hold valid and payload until ready, as the interface rules ask
  logic         [CLIENTS-1:0] reserve_wait_q;
  zf_reserve_t  [CLIENTS-1:0] reserve_q;
  logic         [CLIENTS-1:0] free_wait_q;
  zf_seg_free_t [CLIENTS-1:0] free_q;
  logic                       node_req_wait_q;
  zf_node_req_t               node_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_wait_q  <= '0;
      free_wait_q     <= '0;
      node_req_wait_q <= 1'b0;
    end else begin
      reserve_wait_q  <= reserve_valid & ~reserve_ready;
      free_wait_q     <= free_valid & ~free_ready;
      node_req_wait_q <= node_req_valid && !node_if.node_req_ready;
    end
    reserve_q  <= reserve;
    free_q     <= free;
    node_req_q <= node_req;
  end

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (reserve_wait_q[c]) assume (reserve_valid[c] && reserve[c] == reserve_q[c]);
      if (free_wait_q[c]) assume (free_valid[c] && free[c] == free_q[c]);
      assume (reserve[c].count <= SEG_COUNT_W'(SEGS_PER_BLOCK));
    end
    if (node_req_wait_q) assume (node_req_valid && node_req == node_req_q);
  end

  // Segments and nodes held outside the allocator: by the tags and clients
  logic seg_held_q;
  logic node_held_q;
  logic seg_granted;
  logic seg_released;
  logic [COUNT_W-1:0] seg_release_names;

  always_comb begin
    seg_granted = 1'b0;
    seg_released = 1'b0;
    seg_release_names = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        if (grant_valid[c] && grant_ready[c] && grant[c].granted &&
            SEG_COUNT_W'(i) < grant[c].count && grant[c].ptrs[i] == watch_seg) begin
          seg_granted = 1'b1;
        end
        if (free_valid[c] && free[c].mask[i] && free[c].ptrs[i] == watch_seg) begin
          seg_release_names = seg_release_names + COUNT_W'(1);
          if (free_ready[c]) seg_released = 1'b1;
        end
      end
    end
  end

  // Release only what is held, and each segment once
  always_comb begin
    if (rst_n) begin
      assume (seg_release_names == '0 || (seg_held_q && seg_release_names == COUNT_W'(1)));
      assume (!node_free_valid || node_free.node != watch_node || node_held_q);
    end
  end

  // Reinitialize only once drained, when every tag has been cleared. The node
  // grant register is not cleared by a reinitialization, so no node may be
  // taken or left waiting in that cycle either.
  always_comb begin
    if (rst_n && cmd.reinit) begin
      assume (ctrl_if.status.drained);
      assume (!node_req_valid && (!node_if.node_grant_valid || node_grant_ready));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cmd.reinit) begin
      seg_held_q  <= 1'b0;
      node_held_q <= 1'b0;
    end else begin
      if (seg_granted) seg_held_q <= 1'b1;
      else if (seg_released) seg_held_q <= 1'b0;
      if (node_if.node_grant_valid && node_grant_ready && node_if.node_grant.node == watch_node) begin
        node_held_q <= 1'b1;
      end else if (node_free_valid && node_free.node == watch_node) begin
        node_held_q <= 1'b0;
      end
    end
  end

  // Mark every place that holds the watched segment, one bit a place
  localparam int unsigned SEG_STACK_PLACES = 4 + BANK_ROWS + 2;
  localparam int unsigned SEG_PLACES = SEG_STACK_PLACES + STAGE_DEPTH
      + (CLIENTS + FENCE_DEPTH) * SEGS_PER_BLOCK + 1;
  localparam int unsigned NODE_STACK_PLACES = 4 + BANK_NODES + 2;
  localparam int unsigned NODE_PLACES = NODE_STACK_PLACES + 2;

  logic [DATA_BANKS-1:0][SEG_STACK_PLACES-1:0] seg_bank_places;
  logic [SEG_STACK_PLACES-1:0] seg_in_stack;
  logic [STAGE_DEPTH-1:0] seg_in_stage;
  logic [CLIENTS-1:0][SEGS_PER_BLOCK-1:0] seg_in_grants;
  logic [FENCE_DEPTH-1:0][SEGS_PER_BLOCK-1:0] seg_in_fence;
  logic [SEG_PLACES-1:0] seg_places;

  for (genvar b = 0; b < DATA_BANKS; b++) begin : g_seg_bank
    zf_alloc_stack_places #(
        .ROWS(BANK_ROWS)
    ) u_places (
        .cache  (u_alloc.u_segs.g_bank[b].u_stack.cache_q),
        .count  (u_alloc.u_segs.g_bank[b].u_stack.count_q),
        .depth  (u_alloc.u_segs.g_bank[b].u_stack.depth_q),
        .fresh  (u_alloc.u_segs.g_bank[b].u_stack.fresh_q),
        .refill (u_alloc.u_segs.g_bank[b].u_stack.refill_q),
        .ram_row(u_alloc.u_segs.g_bank[b].u_stack.ram_row),
        .mem    (u_alloc.u_segs.g_bank[b].u_stack.u_ram.g_flops.mem),
        .watch  (watch_seg.row),
        .places (seg_bank_places[b])
    );
  end

  always_comb begin
    seg_in_stack = '0;
    for (int unsigned b = 0; b < DATA_BANKS; b++) begin
      if (watch_seg.bank == BANK_W'(b)) seg_in_stack = seg_bank_places[b];
    end
  end

  always_comb begin
    logic [STAGE_PTR_W-1:0] slot;
    for (int unsigned j = 0; j < STAGE_DEPTH; j++) begin
      slot = u_alloc.u_segs.stage_head_q + STAGE_PTR_W'(j);
      seg_in_stage[j] = 32'(j) < 32'(u_alloc.u_segs.stage_count_q) &&
          u_alloc.u_segs.stage_q[slot] == watch_seg;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        seg_in_grants[c][i] = u_alloc.u_resv.grant_valid_q[c] && u_alloc.u_resv.grant_q[c].granted &&
            SEG_COUNT_W'(i) < u_alloc.u_resv.grant_q[c].count &&
            u_alloc.u_resv.grant_q[c].ptrs[i] == watch_seg;
      end
    end
  end

  always_comb begin
    logic [FENCE_PTR_W-1:0] entry;
    for (int unsigned j = 0; j < FENCE_DEPTH; j++) begin
      entry = u_alloc.u_fence.head_q + FENCE_PTR_W'(j);
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        seg_in_fence[j][i] = 32'(j) < 32'(u_alloc.u_fence.level_q) &&
            u_alloc.u_fence.group_q[entry].mask[i] && !(j == 0 && u_alloc.u_fence.sent_q[i]) &&
            u_alloc.u_fence.group_q[entry].ptrs[i] == watch_seg;
      end
    end
  end

  assign seg_places = {seg_in_stack, seg_in_stage, seg_in_grants, seg_in_fence, seg_held_q};

  // Mark every place that holds the watched node
  logic [TAG_BANKS-1:0][NODE_STACK_PLACES-1:0] node_bank_places;
  logic [NODE_STACK_PLACES-1:0] node_in_stack;
  logic [NODE_PLACES-1:0] node_places;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_node_bank
    zf_alloc_stack_places #(
        .ROWS(BANK_NODES)
    ) u_places (
        .cache  (u_alloc.u_nodes.g_bank[b].u_stack.cache_q),
        .count  (u_alloc.u_nodes.g_bank[b].u_stack.count_q),
        .depth  (u_alloc.u_nodes.g_bank[b].u_stack.depth_q),
        .fresh  (u_alloc.u_nodes.g_bank[b].u_stack.fresh_q),
        .refill (u_alloc.u_nodes.g_bank[b].u_stack.refill_q),
        .ram_row(u_alloc.u_nodes.g_bank[b].u_stack.ram_row),
        .mem    (u_alloc.u_nodes.g_bank[b].u_stack.u_ram.g_flops.mem),
        .watch  (watch_node.row),
        .places (node_bank_places[b])
    );
  end

  always_comb begin
    node_in_stack = '0;
    for (int unsigned b = 0; b < TAG_BANKS; b++) begin
      if (watch_node.bank == TAG_BANK_W'(b)) node_in_stack = node_bank_places[b];
    end
  end

  assign node_places = {
    node_in_stack,
    u_alloc.u_nodes.grant_valid_q && u_alloc.u_nodes.grant_q.node == watch_node,
    node_held_q
  };

  // Exactly one owner at every cycle after reset
  function automatic logic exactly_one(logic [SEG_PLACES-1:0] places);
    logic one;
    logic two;
    one = 1'b0;
    two = 1'b0;
    for (int unsigned i = 0; i < SEG_PLACES; i++) begin
      two = two || (one && places[i]);
      one = one || places[i];
    end
    return one && !two;
  endfunction

  always_comb begin
    if (rst_n) begin
      seg_one_owner : assert (exactly_one(seg_places));
      node_one_owner : assert (exactly_one(SEG_PLACES'(node_places)));
    end
  end

endmodule
