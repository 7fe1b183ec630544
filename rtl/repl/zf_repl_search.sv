// Replacement global victim search

module zf_repl_search
  import zf_pkg::*;
  import zf_repl_pkg::*;
#(
    localparam int unsigned PROMOTION_W    = 4,
    localparam int unsigned ROTATION_W     = 7,
    localparam int unsigned MAX_PROMOTIONS = 8,
    localparam int unsigned MAX_ROTATIONS  = 97
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        pause,
    // Start and step permission from the sequencer
    input  logic                        start,
    input  logic                        step,
    output logic                        active,
    // Pool heads
    input  zf_repl_head_t   [POOLS-1:0] heads,
    // Busy lookup of the head under examination
    output zf_tag_id_t                  busy_id,
    input  logic                        busy,
    // Change of this step
    output zf_repl_change_t             change,
    // Result: a victim, or the end of the search without one
    output logic                        pick,
    output zf_tag_id_t                  pick_id,
    output zf_pool_t                    pick_pool,
    output logic                        finish
);

  localparam zf_pool_t TOP_POOL = zf_pool_t'(POOLS - 1);

  logic                       active_q;
  zf_pool_t                   pool_q;
  logic     [PROMOTION_W-1:0] promotions_q;
  logic     [ ROTATION_W-1:0] rotations_q;
  logic                       promoted_q;

  logic                       leave;
  logic                       examine;
  logic                       rotate;
  logic                       promote;

  // Leave a pool when it is empty or its bounds are reached
  assign leave = heads[pool_q].count == '0 || promotions_q >= PROMOTION_W'(MAX_PROMOTIONS) ||
      rotations_q >= ROTATION_W'(MAX_ROTATIONS);
  assign examine = step && !pause && !leave && heads[pool_q].ready;
  assign rotate = examine && busy;
  assign promote = examine && !busy && heads[pool_q].referenced;
  assign pick = examine && !busy && !heads[pool_q].referenced;

  assign busy_id = heads[pool_q].id;
  assign pick_id = heads[pool_q].id;
  assign pick_pool = pool_q;

  // Rotate a busy head, promote a referenced one, or take the head
  always_comb begin
    change = '0;
    change.valid = examine;
    change.unlink = examine;
    change.append = rotate || promote;
    change.source = pool_q;
    change.dest = pool_q;
    change.tag_id = heads[pool_q].id;
    change.referenced = rotate && heads[pool_q].referenced;
    if (promote && pool_q != TOP_POOL) change.dest = pool_q + 1'b1;
  end

  // End without a victim on a pause, or after a sweep that promoted nothing
  assign finish = pick || (step && (pause || (leave && pool_q == TOP_POOL && !promoted_q)));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active_q <= 1'b0;
      pool_q <= '0;
      promotions_q <= '0;
      rotations_q <= '0;
      promoted_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        pool_q <= '0;
        promotions_q <= '0;
        rotations_q <= '0;
        promoted_q <= 1'b0;
      end
      if (step && !pause && leave) begin
        pool_q <= pool_q + 1'b1;
        promotions_q <= '0;
        rotations_q <= '0;
        if (pool_q == TOP_POOL) promoted_q <= 1'b0;
      end
      if (rotate) rotations_q <= rotations_q + 1'b1;
      if (promote) begin
        promotions_q <= promotions_q + 1'b1;
        promoted_q   <= 1'b1;
      end
      // Rest at the start values, so a search takes its first step at once
      if (finish) begin
        active_q <= 1'b0;
        pool_q <= '0;
        promotions_q <= '0;
        rotations_q <= '0;
        promoted_q <= 1'b0;
      end
    end
  end

  assign active = active_q;

endmodule
