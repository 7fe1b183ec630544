// Allocator segment ownership proof top

module zf_alloc_own_formal
  import zf_pkg::*;
#(
    parameter  int unsigned RESERVE_CLIENTS = 2,
    parameter  int unsigned RELEASE_CLIENTS = 1,
    localparam int unsigned CLIENTS         = RESERVE_CLIENTS + RELEASE_CLIENTS,
    parameter  int unsigned STAGE_DEPTH     = 8,
    parameter  int unsigned FENCE_DEPTH     = 16,
    parameter  int unsigned RESET_CYCLES    = 1
) (
    input logic clk,

    // Clients
    input logic         [CLIENTS-1:0] reserve_valid,
    input zf_reserve_t  [CLIENTS-1:0] reserve,
    input logic         [CLIENTS-1:0] grant_ready,
    input logic         [CLIENTS-1:0] free_valid,
    input zf_seg_free_t [CLIENTS-1:0] free,

    // Link nodes, which have a proof of their own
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

    // Watched segment, held for the whole trace
    input zf_seg_ptr_t watch_seg
);

  localparam int unsigned STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned FENCE_PTR_W = $clog2(FENCE_DEPTH);
  localparam int unsigned HELD_W = $clog2(BANK_ROWS + 1);
  // Reservation states as the allocator codes them
  localparam logic [1:0] ClientIdle = 2'd0;
  localparam logic [1:0] ClientHold = 2'd1;
  localparam logic [1:0] ClientGranted = 2'd3;

  // The proof needs a known first cycle to place the reset; the design starts from any state
  /* verilator lint_off PROCASSINIT */
  logic [1:0] cycle_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    if (cycle_q != 2'd3) cycle_q <= cycle_q + 2'd1;
  end

  assign rst_n = cycle_q >= 2'(RESET_CYCLES);

  // Keep the watched segment for the whole trace
  zf_seg_ptr_t watch_seg_q;

  always_ff @(posedge clk) watch_seg_q <= watch_seg;

  always_comb begin
    if (cycle_q != '0) assume (watch_seg == watch_seg_q);
  end

  // Design under proof
  zf_alloc_if client_if[RESERVE_CLIENTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_release_if release_if[RELEASE_CLIENTS] (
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

  logic      [CLIENTS-1:0] reserve_ready;
  logic      [CLIENTS-1:0] grant_valid;
  zf_grant_t [CLIENTS-1:0] grant;
  logic      [CLIENTS-1:0] free_ready;

  for (genvar c = 0; c < RESERVE_CLIENTS; c++) begin : g_client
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

  // Release-only clients never reserve, so their reserve inputs are left free
  for (genvar c = RESERVE_CLIENTS; c < CLIENTS; c++) begin : g_releaser
    assign release_if[c-RESERVE_CLIENTS].free_valid = free_valid[c];
    assign release_if[c-RESERVE_CLIENTS].free = free[c];
    assign reserve_ready[c] = 1'b0;
    assign grant_valid[c] = 1'b0;
    assign grant[c] = '0;
    assign free_ready[c] = release_if[c-RESERVE_CLIENTS].free_ready;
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
      .RESERVE_CLIENTS(RESERVE_CLIENTS),
      .RELEASE_CLIENTS(RELEASE_CLIENTS),
      .STAGE_DEPTH    (STAGE_DEPTH),
      .FENCE_DEPTH    (FENCE_DEPTH)
  ) u_alloc (
      .clk     (clk),
      .rst_n   (rst_n),
      .client  (client_if),
      .releaser(release_if),
      .node    (node_if.alloc),
      .fence   (fence_if.alloc),
      .reclaim (reclaim_if.alloc),
      .ctrl    (ctrl_if.unit)
  );

  // Hold valid and payload until ready, as the interface rules ask
  logic         [CLIENTS-1:0] reserve_wait_q;
  zf_reserve_t  [CLIENTS-1:0] reserve_q;
  logic         [CLIENTS-1:0] free_wait_q;
  zf_seg_free_t [CLIENTS-1:0] free_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_wait_q <= '0;
      free_wait_q    <= '0;
    end else begin
      reserve_wait_q <= reserve_valid & ~reserve_ready;
      free_wait_q    <= free_valid & ~free_ready;
    end
    reserve_q <= reserve;
    free_q    <= free;
  end

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (reserve_wait_q[c]) assume (reserve_valid[c] && reserve[c] == reserve_q[c]);
      if (free_wait_q[c]) assume (free_valid[c] && free[c] == free_q[c]);
      assume (reserve[c].count <= SEG_COUNT_W'(SEGS_PER_BLOCK));
    end
  end

  // Segments held outside the allocator, by the tags and clients: the watched
  // one, and how many of every bank
  logic                                  seg_held_q;
  logic [DATA_BANKS-1:0][    HELD_W-1:0] held_rows_q;
  logic                                  seg_granted;
  logic                                  seg_released;
  logic [           3:0]                 seg_release_names;
  logic [DATA_BANKS-1:0][    HELD_W-1:0] bank_granted;
  logic [DATA_BANKS-1:0][    HELD_W-1:0] bank_released;
  logic [   CLIENTS-1:0][DATA_BANKS-1:0] bank_over;

  always_comb begin
    seg_granted = 1'b0;
    seg_released = 1'b0;
    seg_release_names = '0;
    bank_granted = '0;
    bank_released = '0;
    bank_over = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      logic [DATA_BANKS-1:0][HELD_W-1:0] named;
      named = '0;
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        if (grant_valid[c] && grant_ready[c] && grant[c].granted &&
            SEG_COUNT_W'(i) < grant[c].count) begin
          bank_granted[grant[c].ptrs[i].bank] += HELD_W'(1);
          if (grant[c].ptrs[i] == watch_seg) seg_granted = 1'b1;
        end
        if (free_valid[c] && free[c].mask[i]) begin
          named[free[c].ptrs[i].bank] += HELD_W'(1);
          if (free_ready[c]) bank_released[free[c].ptrs[i].bank] += HELD_W'(1);
          if (free[c].ptrs[i] == watch_seg) begin
            seg_release_names = seg_release_names + 4'd1;
            if (free_ready[c]) seg_released = 1'b1;
          end
        end
      end
      for (int unsigned b = 0; b < DATA_BANKS; b++) bank_over[c][b] = named[b] > held_rows_q[b];
    end
  end

  // Release only what is held, and the watched segment once
  always_comb begin
    if (rst_n) begin
      assume (seg_release_names == '0 || (seg_held_q && seg_release_names == 4'd1));
      assume (bank_over == '0);
    end
  end

  // Reinitialize only once drained, when every tag has been cleared
  always_comb begin
    if (rst_n && cmd.reinit) assume (ctrl_if.status.drained);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cmd.reinit) begin
      seg_held_q  <= 1'b0;
      held_rows_q <= '0;
    end else begin
      if (seg_granted) seg_held_q <= 1'b1;
      else if (seg_released) seg_held_q <= 1'b0;
      for (int unsigned b = 0; b < DATA_BANKS; b++) begin
        held_rows_q[b] <= held_rows_q[b] + bank_granted[b] - bank_released[b];
      end
    end
  end

  // Mark every place that holds the watched segment, one bit a place
  localparam int unsigned SEG_STACK_PLACES = 6 + BANK_ROWS + 4;
  localparam int unsigned SEG_PLACES = SEG_STACK_PLACES + STAGE_DEPTH
      + (CLIENTS + FENCE_DEPTH) * SEGS_PER_BLOCK + 1;

  logic [DATA_BANKS-1:0][SEG_STACK_PLACES-1:0] seg_bank_places;
  logic [SEG_STACK_PLACES-1:0] seg_in_stack;
  logic [STAGE_DEPTH-1:0] seg_in_stage;
  logic [CLIENTS-1:0][SEGS_PER_BLOCK-1:0] seg_in_grants;
  logic [FENCE_DEPTH-1:0][SEGS_PER_BLOCK-1:0] seg_in_fence;
  logic [SEG_PLACES-1:0] seg_places;
  logic [DATA_BANKS-1:0][HELD_W-1:0] bank_free;

  for (genvar b = 0; b < DATA_BANKS; b++) begin : g_seg_bank
    zf_alloc_stack_places #(
        .ROWS(BANK_ROWS)
    ) u_places (
        .cache      (u_alloc.u_segs.g_bank[b].u_stack.cache_q),
        .count      (u_alloc.u_segs.g_bank[b].u_stack.count_q),
        .depth      (u_alloc.u_segs.g_bank[b].u_stack.depth_q),
        .fresh      (u_alloc.u_segs.g_bank[b].u_stack.fresh_q),
        .refill     (u_alloc.u_segs.g_bank[b].u_stack.refill_q),
        .refill_code(u_alloc.u_segs.g_bank[b].u_stack.ram_rdata),
        .fetch      (u_alloc.u_segs.g_bank[b].u_stack.fetch_q),
        .fetch_code (u_alloc.u_segs.g_bank[b].u_stack.fetch_code_q),
        .spill      (u_alloc.u_segs.g_bank[b].u_stack.spill_q),
        .spill_row  (u_alloc.u_segs.g_bank[b].u_stack.spill_row_q),
        .mem        (u_alloc.u_segs.g_bank[b].u_stack.u_ram.g_flops.mem),
        .watch      (watch_seg.row),
        .places     (seg_bank_places[b])
    );

    // Facts that close the induction
    zf_alloc_stack_facts #(
        .ROWS(BANK_ROWS)
    ) u_facts (
        .rst_n (rst_n),
        .count (u_alloc.u_segs.g_bank[b].u_stack.count_q),
        .depth (u_alloc.u_segs.g_bank[b].u_stack.depth_q),
        .fresh (u_alloc.u_segs.g_bank[b].u_stack.fresh_q),
        .free  (u_alloc.u_segs.g_bank[b].u_stack.free_q),
        .refill(u_alloc.u_segs.g_bank[b].u_stack.refill_q),
        .fetch (u_alloc.u_segs.g_bank[b].u_stack.fetch_q),
        .spill (u_alloc.u_segs.g_bank[b].u_stack.spill_q),
        .rdata (u_alloc.u_segs.g_bank[b].u_stack.ram_rdata),
        .fetch_code(u_alloc.u_segs.g_bank[b].u_stack.fetch_code_q),
        .mem   (u_alloc.u_segs.g_bank[b].u_stack.u_ram.g_flops.mem)
    );

    assign bank_free[b] = u_alloc.u_segs.g_bank[b].u_stack.free_q;
  end

  always_comb begin
    seg_in_stack = '0;
    for (int unsigned b = 0; b < DATA_BANKS; b++) begin
      if (watch_seg.bank == BANK_W'(b)) seg_in_stack = seg_bank_places[b];
    end
  end

  // Staged pointers, oldest first
  zf_seg_ptr_t [STAGE_DEPTH-1:0] staged;
  logic [STAGE_DEPTH-1:0] staged_valid;

  always_comb begin
    logic [STAGE_PTR_W-1:0] slot;
    for (int unsigned j = 0; j < STAGE_DEPTH; j++) begin
      slot = u_alloc.u_segs.stage_head_q + STAGE_PTR_W'(j);
      staged[j] = u_alloc.u_segs.stage_q[slot];
      staged_valid[j] = 32'(j) < 32'(u_alloc.u_segs.stage_count_q);
      seg_in_stage[j] = staged_valid[j] && staged[j] == watch_seg;
    end
  end

  // Granted pointers not yet taken
  logic [CLIENTS-1:0][SEGS_PER_BLOCK-1:0] granted_valid;

  always_comb begin
    granted_valid = '0;
    seg_in_grants = '0;
    for (int unsigned c = 0; c < RESERVE_CLIENTS; c++) begin
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        granted_valid[c][i] = u_alloc.u_resv.grant_valid_q[c] && u_alloc.u_resv.grant_q[c].granted &&
            SEG_COUNT_W'(i) < u_alloc.u_resv.grant_q[c].count;
        seg_in_grants[c][i] = granted_valid[c][i] && u_alloc.u_resv.grant_q[c].ptrs[i] == watch_seg;
      end
    end
  end

  // Fenced pointers not yet returned
  zf_seg_ptr_t [FENCE_DEPTH-1:0][SEGS_PER_BLOCK-1:0] fenced;
  logic [FENCE_DEPTH-1:0][SEGS_PER_BLOCK-1:0] fenced_valid;

  always_comb begin
    logic [FENCE_PTR_W-1:0] entry;
    for (int unsigned j = 0; j < FENCE_DEPTH; j++) begin
      entry = u_alloc.u_fence.head_q + FENCE_PTR_W'(j);
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        fenced[j][i] = u_alloc.u_fence.group_q[entry].ptrs[i];
        fenced_valid[j][i] = 32'(j) < 32'(u_alloc.u_fence.level_q) &&
            u_alloc.u_fence.group_q[entry].mask[i] && !(j == 0 && u_alloc.u_fence.sent_q[i]);
        seg_in_fence[j][i] = fenced_valid[j][i] && fenced[j][i] == watch_seg;
      end
    end
  end

  assign seg_places = {seg_in_stack, seg_in_stage, seg_in_grants, seg_in_fence, seg_held_q};

  // Count every row of a bank: held, staged, granted, fenced or free
  logic [DATA_BANKS-1:0] bank_counted;
  logic [31:0] fence_segs;

  always_comb begin
    logic [DATA_BANKS-1:0][31:0] rows;
    for (int unsigned b = 0; b < DATA_BANKS; b++) rows[b] = 32'(held_rows_q[b]) + 32'(bank_free[b]);
    for (int unsigned j = 0; j < STAGE_DEPTH; j++) begin
      if (staged_valid[j]) rows[staged[j].bank] += 32'd1;
    end
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        if (granted_valid[c][i]) rows[u_alloc.u_resv.grant_q[c].ptrs[i].bank] += 32'd1;
      end
    end
    fence_segs = '0;
    for (int unsigned j = 0; j < FENCE_DEPTH; j++) begin
      for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) begin
        if (fenced_valid[j][i]) begin
          rows[fenced[j][i].bank] += 32'd1;
          fence_segs += 32'd1;
        end
      end
    end
    for (int unsigned b = 0; b < DATA_BANKS; b++) bank_counted[b] = rows[b] == BANK_ROWS;
  end

  // Fence, staging ring and reservation facts that close the induction
  logic fence_ok;
  logic stage_ok;
  logic resv_ok;

  always_comb begin
    fence_ok = 32'(u_alloc.u_fence.level_q) <= FENCE_DEPTH &&
        u_alloc.u_fence.tail_q == u_alloc.u_fence.head_q + FENCE_PTR_W'(u_alloc.u_fence.level_q) &&
        (u_alloc.u_fence.level_q != '0 || u_alloc.u_fence.sent_q == '0) &&
        (u_alloc.u_fence.sent_q & ~u_alloc.u_fence.group_q[u_alloc.u_fence.head_q].mask) == '0 &&
        32'(u_alloc.u_fence.seg_count_q) == fence_segs;
    stage_ok = 32'(u_alloc.u_segs.stage_count_q) <= STAGE_DEPTH &&
        u_alloc.u_segs.stage_tail_q ==
        u_alloc.u_segs.stage_head_q + STAGE_PTR_W'(u_alloc.u_segs.stage_count_q);
  end

  // Every waiting hold sits once in the order queue, in its state, and no
  // grant register is loaded outside the granted state
  always_comb begin
    logic [CLIENTS-1:0] queued;
    logic [31:0] waiting;
    resv_ok = 32'(u_alloc.u_resv.order_level_q) <= CLIENTS;
    queued  = '0;
    waiting = '0;
    for (int unsigned slot = 0; slot < CLIENTS; slot++) begin
      if (32'(slot) < 32'(u_alloc.u_resv.order_level_q)) begin
        if (32'(u_alloc.u_resv.order_q[slot]) >= CLIENTS) resv_ok = 1'b0;
        else if (queued[u_alloc.u_resv.order_q[slot]]) resv_ok = 1'b0;
        else queued[u_alloc.u_resv.order_q[slot]] = 1'b1;
      end
    end
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (queued[c] != (2'(u_alloc.u_resv.state_q[c]) == ClientHold)) resv_ok = 1'b0;
      if (u_alloc.u_resv.grant_valid_q[c] != (2'(u_alloc.u_resv.state_q[c]) == ClientGranted)) begin
        resv_ok = 1'b0;
      end
      if (2'(u_alloc.u_resv.state_q[c]) != ClientIdle &&
          u_alloc.u_resv.count_q[c] > SEG_COUNT_W'(SEGS_PER_BLOCK)) begin
        resv_ok = 1'b0;
      end
      if (u_alloc.u_resv.grant_valid_q[c] &&
          u_alloc.u_resv.grant_q[c].count > SEG_COUNT_W'(SEGS_PER_BLOCK)) begin
        resv_ok = 1'b0;
      end
      if (queued[c]) waiting += 32'(u_alloc.u_resv.count_q[c]);
    end
    if (32'(u_alloc.u_resv.waiting_q) != waiting) resv_ok = 1'b0;
  end

  // Exactly one owner at every cycle after reset, and every row counted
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
      fence_facts : assert (fence_ok);
      stage_facts : assert (stage_ok);
      resv_facts : assert (resv_ok);
      rows_counted : assert (bank_counted == '1);
      seg_one_owner : assert (exactly_one(seg_places));
    end
  end

  // A round trip of the watched segment stays reachable: granted, released
  // and returned from the fence to its stack
  logic seg_was_granted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) seg_was_granted_q <= 1'b0;
    else if (seg_granted) seg_was_granted_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      round_trip :
      cover (u_alloc.return_valid && u_alloc.return_ptr == watch_seg && seg_was_granted_q);
    end
  end

endmodule
