// Replacement pending-victim table

module zf_repl_pending
  import zf_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    // Lookup and release of the waiting operation's tag, named a cycle ahead
    input  zf_tag_id_t  lookup_next_id,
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

  logic       [PENDING_VICTIMS-1:0] valid_q;
  logic       [PENDING_VICTIMS-1:0] valid_next;
  logic                             space_q;
  logic       [PENDING_VICTIMS-1:0] match_q;
  logic       [PENDING_VICTIMS-1:0] match_next;
  zf_tag_id_t [PENDING_VICTIMS-1:0] id_q;
  zf_pool_t   [PENDING_VICTIMS-1:0] pool_q;
  localparam int unsigned HELD = 2;
  localparam int unsigned HELD_W = $clog2(HELD + 1);

  logic                         load_q;
  zf_tag_id_t                   load_id_q;
  zf_pool_t                     load_pool_q;
  zf_pending_idx_t              load_index_q;
  zf_victim_t      [  HELD-1:0] held_q;
  logic            [HELD_W-1:0] held_count_q;
  logic                         victim_fire;
  zf_pending_idx_t              hit_index;
  zf_pending_idx_t              free_index;
  logic                         entry_clk;
  zf_victim_t      [  HELD-1:0] held_next;
  logic            [HELD_W-1:0] held_next_count;

  // Find the tag and the lowest free entry
  always_comb begin
    hit = 1'b0;
    hit_index = '0;
    free_index = '0;
    for (int unsigned index = 0; index < PENDING_VICTIMS; index++) begin
      if (valid_q[index] && match_q[index]) begin
        hit = 1'b1;
        hit_index = zf_pending_idx_t'(index);
      end
    end
    for (int index = PENDING_VICTIMS - 1; index >= 0; index--) begin
      if (!valid_q[index]) free_index = zf_pending_idx_t'(index);
    end
  end

  assign hit_pool = pool_q[hit_index];

  // Compare the next front operation's tag with the entries as they will
  // stand, a pick included, because the compare would lead the sequencer's
  // decisions
  always_comb begin
    for (int unsigned index = 0; index < PENDING_VICTIMS; index++) begin
      if (pick && free_index == zf_pending_idx_t'(index))
        match_next[index] = pick_id == lookup_next_id;
      else match_next[index] = id_q[index] == lookup_next_id;
    end
  end

  always_ff @(posedge clk) begin
    match_q <= match_next;
  end
  // Leave room for the pick whose tag bits are being read. The room is judged
  // on the next entries and registered, because it gates the victim search.
  assign space = space_q;
  assign victim_fire = held_count_q != '0 && victim_ready;

  // Drop a victim not yet handed on whose entry is released, because an
  // eviction or a replacement from its set has taken the block meanwhile
  always_comb begin
    held_next = held_q;
    held_next_count = '0;
    for (int unsigned entry = 0; entry < HELD; entry++) begin
      if (HELD_W'(entry) < held_count_q && !(entry == 0 && victim_fire) &&
          !(release_hit && held_q[entry].pending == hit_index)) begin
        held_next[held_next_count] = held_q[entry];
        held_next_count = held_next_count + 1'b1;
      end
    end
    if (load_q && !(release_hit && load_index_q == hit_index)) begin
      held_next[held_next_count].tag_id = load_id_q;
      held_next[held_next_count].tag = pick_tag;
      held_next[held_next_count].pool = load_pool_q;
      held_next[held_next_count].pending = load_index_q;
      held_next_count = held_next_count + 1'b1;
    end
  end

  always_comb begin
    valid_next = valid_q;
    if (release_hit) valid_next[hit_index] = 1'b0;
    if (pick) valid_next[free_index] = 1'b1;
  end

  // Enter the pick at once and hand it on once its tag bits are read
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
      load_q <= 1'b0;
      held_count_q <= '0;
      space_q <= 1'b1;
    end else begin
      valid_q <= valid_next;
      load_q <= pick;
      held_count_q <= held_next_count;
      space_q <= valid_next != '1 && HELD_W'(pick) + held_next_count < HELD_W'(HELD);
    end
  end

  // Clock the entries only for a pick, a victim load, a handover or a release
  zf_clock_gate u_entry_gate (
      .clk_i        (clk),
      .enable_i     (pick || load_q || victim_fire || release_hit),
      .test_enable_i(1'b0),
      .clk_o        (entry_clk)
  );

  always_ff @(posedge entry_clk) begin
    if (pick) begin
      id_q[free_index] <= pick_id;
      pool_q[free_index] <= pick_pool;
      load_id_q <= pick_id;
      load_pool_q <= pick_pool;
      load_index_q <= free_index;
    end
    held_q <= held_next;
  end

  assign victim_valid = held_count_q != '0;
  assign victim = held_q[0];
  assign pending.valid = valid_q;
  assign pending.tag_id = id_q;
  assign empty = valid_q == '0 && !load_q && held_count_q == '0;

endmodule
