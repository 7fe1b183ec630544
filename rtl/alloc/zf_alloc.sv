// Segment and link-node allocator

module zf_alloc
  import zf_pkg::*;
#(
    parameter  int unsigned RESERVE_CLIENTS = 2,
    parameter  int unsigned RELEASE_CLIENTS = 1,
    parameter  int unsigned LOW_WATERMARK   = 128,
    parameter  int unsigned STAGE_DEPTH     = 8,
    parameter  int unsigned FENCE_DEPTH     = 16,
    localparam int unsigned CLIENTS         = RESERVE_CLIENTS + RELEASE_CLIENTS,
    localparam int unsigned TOTAL_W         = $clog2(NUM_SEGS + 1),
    localparam int unsigned STAGE_W         = $clog2(STAGE_DEPTH + 1),
    localparam int unsigned FENCE_SEGS_W    = $clog2(FENCE_DEPTH * SEGS_PER_BLOCK + 1),
    localparam int unsigned WAIT_W          = $clog2(RESERVE_CLIENTS * SEGS_PER_BLOCK + 1)
) (
    input logic clk,
    input logic rst_n,

    // Reserving clients (miss engine, recompression) and release-only clients
    // (tag pipeline)
    zf_alloc_if.alloc   client  [RESERVE_CLIENTS],
    zf_release_if.alloc releaser[RELEASE_CLIENTS],
    zf_node_if.alloc    node,
    zf_fence_if.alloc   fence,
    zf_reclaim_if.alloc reclaim,
    zf_ctrl_if.unit     ctrl
);

  localparam int unsigned SUM_W = TOTAL_W + 1;

  // Client channels as arrays, releases numbered after the reserving clients
  logic         [RESERVE_CLIENTS-1:0] reserve_valid;
  logic         [RESERVE_CLIENTS-1:0] reserve_ready;
  zf_reserve_t  [RESERVE_CLIENTS-1:0] reserve;
  logic         [RESERVE_CLIENTS-1:0] grant_valid;
  logic         [RESERVE_CLIENTS-1:0] grant_ready;
  zf_grant_t    [RESERVE_CLIENTS-1:0] grant;
  logic         [        CLIENTS-1:0] free_valid;
  logic         [        CLIENTS-1:0] free_ready;
  zf_seg_free_t [        CLIENTS-1:0] free;

  // Release arbitration
  logic         [        CLIENTS-1:0] free_rotated;
  logic         [        CLIENTS-1:0] free_pick;
  logic         [        CLIENTS-1:0] free_turn_q;
  logic                               fence_in_valid;
  logic                               fence_in_ready;
  zf_seg_free_t                       fence_in;

  // Segment lists
  logic                               clear;
  logic         [        STAGE_W-1:0] stage_count;
  zf_seg_ptrs_t                       stage_head;
  logic         [    SEG_COUNT_W-1:0] stage_take;
  logic                               return_valid;
  logic                               return_ready;
  zf_seg_ptr_t                        return_ptr;
  logic         [        TOTAL_W-1:0] free_total;
  logic         [     DATA_BANKS-1:0] seg_corrected;
  logic         [     DATA_BANKS-1:0] seg_dropped;
  logic                               fence_empty;
  logic         [   FENCE_SEGS_W-1:0] fence_count;

  // Node lists
  logic         [      TAG_BANKS-1:0] node_corrected;
  logic         [      TAG_BANKS-1:0] node_dropped;

  // Reservations and reclaim
  logic                               hold_waiting;
  logic                               short_of_segs;
  logic         [         WAIT_W-1:0] waiting_segs;
  logic                               resv_idle;
  logic                               below_q;
  logic                               reclaim_valid_q;
  zf_reclaim_t                        reclaim_q;
  logic                               init_done_q;

  assign clear = ctrl.cmd.reinit;

  for (genvar index = 0; index < RESERVE_CLIENTS; index++) begin : g_client
    assign reserve_valid[index] = client[index].reserve_valid;
    assign reserve[index] = client[index].reserve;
    assign client[index].reserve_ready = reserve_ready[index];
    assign client[index].grant_valid = grant_valid[index];
    assign client[index].grant = grant[index];
    assign grant_ready[index] = client[index].grant_ready;
    assign free_valid[index] = client[index].free_valid;
    assign free[index] = client[index].free;
    assign client[index].free_ready = free_ready[index];
  end

  for (genvar index = 0; index < RELEASE_CLIENTS; index++) begin : g_releaser
    assign free_valid[RESERVE_CLIENTS+index] = releaser[index].free_valid;
    assign free[RESERVE_CLIENTS+index] = releaser[index].free;
    assign releaser[index].free_ready = free_ready[RESERVE_CLIENTS+index];
  end

  // Reservations
  zf_alloc_resv #(
      .CLIENTS(RESERVE_CLIENTS),
      .STAGE_W(STAGE_W)
  ) u_resv (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_ready(reserve_ready),
      .reserve      (reserve),
      .grant_valid  (grant_valid),
      .grant_ready  (grant_ready),
      .grant        (grant),
      .stage_count  (stage_count),
      .stage_head   (stage_head),
      .stage_take   (stage_take),
      .free_total   (free_total),
      .hold_waiting (hold_waiting),
      .waiting_segs (waiting_segs),
      .idle         (resv_idle)
  );

  // Take one release per cycle, rotating over the clients
  always_comb begin
    logic taken;
    taken = 1'b0;
    free_pick = '0;
    free_rotated = free_valid & free_turn_q;
    for (int unsigned index = 0; index < CLIENTS; index++) begin
      if (free_rotated[index] && !taken) begin
        free_pick[index] = 1'b1;
        taken = 1'b1;
      end
    end
    for (int unsigned index = 0; index < CLIENTS; index++) begin
      if (free_valid[index] && !taken) begin
        free_pick[index] = 1'b1;
        taken = 1'b1;
      end
    end
  end

  always_comb begin
    fence_in = '0;
    for (int unsigned index = 0; index < CLIENTS; index++) begin
      if (free_pick[index]) fence_in = free[index];
    end
  end

  assign fence_in_valid = free_pick != '0;
  assign free_ready = fence_in_ready ? free_pick : '0;

  // Give the turn to the clients above the one served
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_turn_q <= '1;
    end else if (fence_in_valid && fence_in_ready) begin
      for (int unsigned index = 0; index < CLIENTS; index++) begin
        free_turn_q[index] <= (free_pick & ((CLIENTS'(1) << index) - CLIENTS'(1))) != '0;
      end
    end
  end

  // Release fence
  zf_alloc_fence #(
      .DEPTH(FENCE_DEPTH)
  ) u_fence (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (fence_in_valid),
      .in_ready   (fence_in_ready),
      .in         (fence_in),
      .read_issued(fence.read_issued),
      .read_done  (fence.read_done),
      .out_valid  (return_valid),
      .out_ready  (return_ready),
      .out_ptr    (return_ptr),
      .empty      (fence_empty),
      .seg_count  (fence_count)
  );

  // Segment lists
  zf_alloc_segs #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_segs (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .stage_count   (stage_count),
      .stage_head    (stage_head),
      .stage_take    (stage_take),
      .return_valid  (return_valid),
      .return_ready  (return_ready),
      .return_ptr    (return_ptr),
      .free_total    (free_total),
      .bank_corrected(seg_corrected),
      .bank_dropped  (seg_dropped)
  );

  // Node lists
  zf_alloc_nodes u_nodes (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .req_valid     (node.node_req_valid),
      .req_ready     (node.node_req_ready),
      .req           (node.node_req),
      .grant_valid   (node.node_grant_valid),
      .grant_ready   (node.node_grant_ready),
      .grant         (node.node_grant),
      .free_valid    (node.node_free_valid),
      .free_ready    (node.node_free_ready),
      .free          (node.node_free),
      .node_avail    (node.node_avail),
      .bank_corrected(node_corrected),
      .bank_dropped  (node_dropped)
  );

  // Error log and counters
  zf_alloc_errlog u_errlog (
      .clk         (clk),
      .rst_n       (rst_n),
      .corrected   ({node_corrected, seg_corrected}),
      .dropped     ({node_dropped, seg_dropped}),
      .errlog_valid(ctrl.errlog_valid),
      .errlog_ready(ctrl.errlog_ready),
      .errlog      (ctrl.errlog),
      .count       (ctrl.count)
  );

  // A waiting reservation that the free lists cannot cover
  assign short_of_segs = hold_waiting && SUM_W'(free_total) < SUM_W'(waiting_segs);

  // Ask for victims below the low watermark, unless paused. A request stays
  // valid until the engine ends its search. Once a slice of variant C is
  // quiet, only a reservation short of segments asks. A refill would evict
  // dirty victims whose write-backs still run long after the pause, so it
  // waits for the next request. Variant U refills while quiet, because with
  // the refill held its recompressions stopped committing in write streams
  // with quiet gaps.
  localparam logic QUIET_HOLDS_REFILL = VARIANT == VARIANT_C;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      below_q         <= 1'b0;
      reclaim_valid_q <= 1'b0;
      reclaim_q       <= '0;
    end else begin
      below_q <= SUM_W'(free_total) + SUM_W'(fence_count)
          < SUM_W'(LOW_WATERMARK) + SUM_W'(waiting_segs);
      if (reclaim_valid_q && reclaim.reclaim_ready) begin
        reclaim_valid_q <= 1'b0;
      end else if (!reclaim_valid_q && below_q && !ctrl.cmd.pause &&
                   (short_of_segs || !(QUIET_HOLDS_REFILL && ctrl.cmd.quiet))) begin
        reclaim_valid_q  <= 1'b1;
        reclaim_q.urgent <= hold_waiting;
      end
    end
  end

  assign reclaim.reclaim_valid = reclaim_valid_q;
  assign reclaim.reclaim = reclaim_q;

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= 1'b1;
  end

  // Acknowledge a pause once no victim search is outstanding
  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = init_done_q;
    ctrl.status.drained = fence_empty && resv_idle;
    ctrl.status.reservation_waiting = hold_waiting;
    ctrl.status.paused = ctrl.cmd.pause && !reclaim_valid_q;
    ctrl.status.free_segs = zf_seg_level_t'(free_total);
    ctrl.status.fenced_segs = zf_seg_level_t'(fence_count);
  end

endmodule
