// Link-node ownership proof top

module zf_alloc_nodes_formal
  import zf_pkg::*;
#(
    parameter  int unsigned RESET_CYCLES = 1,
    localparam int unsigned BANK_NODES   = NUM_NODES / TAG_BANKS,
    localparam int unsigned STACK_PLACES = 6 + BANK_NODES + 4,
    localparam int unsigned PLACES       = STACK_PLACES + 2
) (
    input logic          clk,
    input logic          clear,
    input logic          req_valid,
    input zf_node_req_t  req,
    input logic          grant_ready,
    input logic          free_valid,
    input zf_node_free_t free,
    input zf_node_t      watch
);

  // The proof needs a known first cycle to place the reset; the design starts from any state
  /* verilator lint_off PROCASSINIT */
  logic [1:0] cycle_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    if (cycle_q != 2'd3) cycle_q <= cycle_q + 2'd1;
  end

  assign rst_n = cycle_q >= 2'(RESET_CYCLES);

  // Node lists under proof
  logic                           req_ready;
  logic                           grant_valid;
  zf_node_grant_t                 grant;
  logic                           free_ready;
  logic           [TAG_BANKS-1:0] node_avail;
  logic           [TAG_BANKS-1:0] corrected;
  logic           [TAG_BANKS-1:0] dropped;

  zf_alloc_nodes u_nodes (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant         (grant),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free          (free),
      .node_avail    (node_avail),
      .bank_corrected(corrected),
      .bank_dropped  (dropped)
  );

  // Keep the watched node for the whole trace
  zf_node_t watch_q;

  always_ff @(posedge clk) watch_q <= watch;

  always_comb begin
    if (cycle_q != '0) assume (watch == watch_q);
  end

  // Hold a request until it is taken
  logic         req_wait_q;
  zf_node_req_t req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) req_wait_q <= 1'b0;
    else req_wait_q <= req_valid && !req_ready;
    req_q <= req;
  end

  // Free only a node that is held, and count the nodes held outside by bank
  localparam int unsigned HELD_W = $clog2(BANK_NODES + 1);

  logic held_q;
  logic [TAG_BANKS-1:0][HELD_W-1:0] held_nodes_q;
  logic granted;

  assign granted = grant_valid && grant_ready;

  always_comb begin
    if (rst_n) begin
      if (req_wait_q) assume (req_valid && req == req_q);
      assume (!(free_valid && free.node == watch) || held_q);
      assume (!free_valid || held_nodes_q[free.node.bank] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held_q <= 1'b0;
      held_nodes_q <= '0;
    end else begin
      for (int unsigned b = 0; b < TAG_BANKS; b++) begin
        held_nodes_q[b] <= held_nodes_q[b]
            + HELD_W'(granted && grant.node.bank == TAG_BANK_W'(b))
            - HELD_W'(free_valid && free.node.bank == TAG_BANK_W'(b));
      end
      if (granted && grant.node == watch) held_q <= 1'b1;
      else if (free_valid && free.node == watch) held_q <= 1'b0;
    end
  end

  // Remember the bank of the last request taken
  logic [TAG_BANK_W-1:0] taken_bank_q;

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) taken_bank_q <= req.bank;
  end

  // Mark every place that holds the watched node
  logic [TAG_BANKS-1:0][STACK_PLACES-1:0] bank_places;
  logic [STACK_PLACES-1:0] in_stack;
  logic [PLACES-1:0] places;
  logic one;
  logic two;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_bank
    zf_alloc_stack_places #(
        .ROWS(BANK_NODES)
    ) u_places (
        .cache      (u_nodes.g_bank[b].u_stack.cache_q),
        .count      (u_nodes.g_bank[b].u_stack.count_q),
        .depth      (u_nodes.g_bank[b].u_stack.depth_q),
        .fresh      (u_nodes.g_bank[b].u_stack.fresh_q),
        .refill     (u_nodes.g_bank[b].u_stack.refill_q),
        .refill_code(u_nodes.g_bank[b].u_stack.ram_rdata),
        .fetch      (u_nodes.g_bank[b].u_stack.fetch_q),
        .fetch_code (u_nodes.g_bank[b].u_stack.fetch_code_q),
        .spill      (u_nodes.g_bank[b].u_stack.spill_q),
        .spill_row  (u_nodes.g_bank[b].u_stack.spill_row_q),
        .mem        (u_nodes.g_bank[b].u_stack.u_ram.g_flops.mem),
        .watch      (watch.row),
        .places     (bank_places[b])
    );
  end

  // Facts that close the induction
  logic [TAG_BANKS-1:0][$clog2(BANK_NODES+1)-1:0] bank_free;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_facts
    zf_alloc_stack_facts #(
        .ROWS(BANK_NODES)
    ) u_facts (
        .rst_n (rst_n),
        .count (u_nodes.g_bank[b].u_stack.count_q),
        .depth (u_nodes.g_bank[b].u_stack.depth_q),
        .fresh (u_nodes.g_bank[b].u_stack.fresh_q),
        .free  (u_nodes.g_bank[b].u_stack.free_q),
        .refill(u_nodes.g_bank[b].u_stack.refill_q),
        .fetch (u_nodes.g_bank[b].u_stack.fetch_q),
        .spill (u_nodes.g_bank[b].u_stack.spill_q),
        .rdata (u_nodes.g_bank[b].u_stack.ram_rdata),
        .fetch_code(u_nodes.g_bank[b].u_stack.fetch_code_q),
        .mem   (u_nodes.g_bank[b].u_stack.u_ram.g_flops.mem)
    );

    assign bank_free[b] = u_nodes.g_bank[b].u_stack.free_q;
  end

  // Count every node of a bank: held, in the grant register or free
  logic [TAG_BANKS-1:0] bank_counted;

  always_comb begin
    for (int unsigned b = 0; b < TAG_BANKS; b++) begin
      bank_counted[b] = 32'(held_nodes_q[b]) + 32'(grant_valid && grant.node.bank == TAG_BANK_W'(b))
          + 32'(bank_free[b]) == BANK_NODES;
    end
  end

  always_comb begin
    in_stack = '0;
    for (int unsigned b = 0; b < TAG_BANKS; b++) begin
      if (watch.bank == TAG_BANK_W'(b)) in_stack = bank_places[b];
    end
  end

  assign places = {in_stack, grant_valid && grant.node == watch, held_q};

  always_comb begin
    one = 1'b0;
    two = 1'b0;
    for (int unsigned i = 0; i < PLACES; i++) begin
      two = two || (one && places[i]);
      one = one || places[i];
    end
  end

  // Exactly one owner, and a grant only from the bank asked for
  always_comb begin
    if (rst_n) begin
      nodes_held : assert (bank_counted == '1);
      node_one_owner : assert (one && !two);
      no_drop : assert (dropped == '0 && corrected == '0);
      grant_bank : assert (!grant_valid || grant.node.bank == taken_bank_q);
    end
  end

endmodule
