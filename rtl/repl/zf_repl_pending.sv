// Replacement pending-victim table

module zf_repl_pending
  import zf_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    // Lookup and release of the waiting operation's tag
    input  zf_tag_id_t  lookup_id,
    output logic        hit,
    output zf_pool_t    hit_pool,
    input  logic        release_hit,
    // New victim
    output logic        space,
    input  logic        pick,
    input  zf_tag_id_t  pick_id,
    input  zf_pool_t    pick_pool,
    input  zf_tag_t     pick_tag,
    // Victim channel and table
    output logic        victim_valid,
    input  logic        victim_ready,
    output zf_victim_t  victim,
    output zf_pending_t pending,
    output logic        empty
);

  logic            [PENDING_VICTIMS-1:0] valid_q;
  zf_tag_id_t      [PENDING_VICTIMS-1:0] id_q;
  zf_pool_t        [PENDING_VICTIMS-1:0] pool_q;
  logic                                  load_q;
  logic                                  victim_valid_q;
  zf_victim_t                            victim_q;
  zf_pending_idx_t                       hit_index;
  zf_pending_idx_t                       free_index;
  logic                                  free;

  // Find the tag and the lowest free entry
  always_comb begin
    hit = 1'b0;
    hit_index = '0;
    free = 1'b0;
    free_index = '0;
    for (int unsigned index = 0; index < PENDING_VICTIMS; index++) begin
      if (valid_q[index] && id_q[index] == lookup_id) begin
        hit = 1'b1;
        hit_index = zf_pending_idx_t'(index);
      end
    end
    for (int index = PENDING_VICTIMS - 1; index >= 0; index--) begin
      if (!valid_q[index]) begin
        free = 1'b1;
        free_index = zf_pending_idx_t'(index);
      end
    end
  end

  assign hit_pool = pool_q[hit_index];
  assign space = free && !load_q && !victim_valid_q;

  // Enter the pick at once and offer it once its tag bits are read
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
      load_q <= 1'b0;
      victim_valid_q <= 1'b0;
    end else begin
      if (victim_valid_q && victim_ready) victim_valid_q <= 1'b0;
      if (release_hit) valid_q[hit_index] <= 1'b0;
      if (pick) valid_q[free_index] <= 1'b1;
      load_q <= pick;
      if (load_q) victim_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      id_q[free_index] <= pick_id;
      pool_q[free_index] <= pick_pool;
      victim_q.tag_id <= pick_id;
      victim_q.pool <= pick_pool;
      victim_q.pending <= free_index;
    end
    if (load_q) victim_q.tag <= pick_tag;
  end

  assign victim_valid = victim_valid_q;
  assign victim = victim_q;
  assign pending.valid = valid_q;
  assign pending.tag_id = id_q;
  assign empty = valid_q == '0 && !load_q && !victim_valid_q;

endmodule
