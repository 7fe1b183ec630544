// Operation queue

module zf_mem_store_ops
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Arrivals
    input  logic                          accept,
    input  zf_xfer_req_t                  accept_req,
    input  zf_data_slot_t                 accept_slot,
    output logic                          full,
    output logic                          empty,
    // Oldest op that waits for its lookup
    output logic                          cand_valid,
    output logic          [     OP_W-1:0] cand_pos,
    output zf_line_num_t                  cand_line,
    input  logic                          issue,
    // Older ops of the same line, found one stage ahead, and whether they
    // have passed the lookup by now
    input  logic          [     OP_W-1:0] order_pos,
    input  zf_line_num_t                  order_line,
    output logic          [ OP_SLOTS-1:0] order_older,
    input  logic          [ OP_SLOTS-1:0] order_older_q,
    output logic                          order_wait,
    output logic                          order_park,
    output zf_miss_idx_t                  order_entry,
    // Outcome at the end of the lookup
    input  logic                          resolve,
    input  logic          [     OP_W-1:0] resolve_pos,
    input  zf_op_state_e                  resolve_state,
    input  zf_miss_idx_t                  resolve_entry,
    // Restarts
    input  logic                          squash_all,
    input  logic                          squash_lookup,
    input  logic          [MD_MISSES-1:0] wake,
    // Completion at the decision or with an error answer
    input  logic                          decide,
    input  logic          [     OP_W-1:0] decide_pos,
    input  logic                          fail,
    input  logic          [     OP_W-1:0] fail_pos,
    // Request of the line queue head, loaded with the head's reference
    input  logic                          head_load,
    input  logic          [     OP_W-1:0] head_pos,
    output zf_xfer_req_t                  head_req,
    // Requests read back
    input  logic          [     OP_W-1:0] read_pos     [3],
    output zf_xfer_req_t                  read_req     [3],
    output zf_data_slot_t                 read_slot    [3],
    output logic                          read_missed  [3],
    input  logic                          missed_valid,
    input  logic          [     OP_W-1:0] missed_pos
);

  zf_xfer_req_t                 req_q    [OP_SLOTS];
  zf_data_slot_t                slot_q   [OP_SLOTS];
  zf_op_state_e                 state_q  [OP_SLOTS];
  zf_miss_idx_t                 entry_q  [OP_SLOTS];
  logic          [OP_SLOTS-1:0] missed_q;
  logic          [      OP_W:0] head_q;
  logic          [      OP_W:0] tail_q;
  logic          [      OP_W:0] count;

  assign count = tail_q - head_q;
  assign full  = count == (OP_W + 1)'(OP_SLOTS);
  assign empty = count == '0;

  // Flag the slots that hold an op, beside the pointers
  logic [OP_SLOTS-1:0] live_q;

  // Age of each slot from the head
  logic [OP_W-1:0] age[OP_SLOTS];

  always_comb begin
    for (int unsigned slot = 0; slot < OP_SLOTS; slot++) age[slot] = OP_W'(slot) - head_q[OP_W-1:0];
  end

  // Find the lowest set bit in log depth
  function automatic logic [OP_SLOTS-1:0] first_set(input logic [OP_SLOTS-1:0] bits);
    logic [OP_SLOTS-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < OP_SLOTS; span *= 2) below |= below << span;
    return bits & ~below;
  endfunction

  // Pick the oldest waiting op. The pick feeds the tag RAM address in the
  // same cycle, so it uses the held flags and plain slot order rather than
  // ages from the head. Waiting ops at or above the head index are older
  // than those that wrapped below it.
  logic         [OP_SLOTS-1:0] waiting;
  logic         [OP_SLOTS-1:0] upper;
  logic         [OP_SLOTS-1:0] upper_pick;
  logic         [OP_SLOTS-1:0] lower_pick;
  logic         [    OP_W-1:0] upper_pos;
  logic         [    OP_W-1:0] lower_pos;
  zf_line_num_t                upper_line;
  zf_line_num_t                lower_line;
  logic         [    OP_W-1:0] pick_pos;
  zf_line_num_t                pick_line;

  // Flag the slots at or above the head index, updated with the head
  logic         [OP_SLOTS-1:0] from_head_q;

  always_comb begin
    for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
      waiting[slot] = live_q[slot] && state_q[slot] == OP_WAIT;
      upper[slot]   = waiting[slot] && from_head_q[slot];
    end
  end

  assign upper_pick = first_set(upper);
  assign lower_pick = first_set(waiting);

  // Select position and line straight from both one-hot picks, then choose
  // between them
  always_comb begin
    upper_pos  = '0;
    lower_pos  = '0;
    upper_line = '0;
    lower_line = '0;
    for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
      if (upper_pick[slot]) begin
        upper_pos  |= OP_W'(slot);
        upper_line |= req_q[slot].block[BLOCK_ADDR_W-1:ENTRY_IDX_W];
      end
      if (lower_pick[slot]) begin
        lower_pos  |= OP_W'(slot);
        lower_line |= req_q[slot].block[BLOCK_ADDR_W-1:ENTRY_IDX_W];
      end
    end
  end

  assign pick_pos  = |upper ? upper_pos : lower_pos;
  assign pick_line = |upper ? upper_line : lower_line;

  assign cand_valid = |waiting;
  assign cand_pos   = cand_valid ? pick_pos : head_q[OP_W-1:0];
  assign cand_line  = pick_line;

  // Older ops of the same line
  always_comb begin
    for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
      order_older[slot] = live_q[slot] && age[slot] < age[order_pos]
          && req_q[slot].block[BLOCK_ADDR_W-1:ENTRY_IDX_W] == order_line;
    end
  end

  // A slot retired and taken again since then holds a younger op, which
  // only makes the answer cautious
  always_comb begin
    order_wait  = 1'b0;
    order_park  = 1'b0;
    order_entry = '0;
    for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
      if (order_older_q[slot]) begin
        if (state_q[slot] == OP_PARK) begin
          order_park  = 1'b1;
          order_entry = entry_q[slot];
        end else if (state_q[slot] inside {OP_WAIT, OP_LOOK}) begin
          order_wait = 1'b1;
        end
      end
    end
  end

  // Read ports
  for (genvar port = 0; port < 3; port++) begin : g_read
    assign read_req[port]    = req_q[read_pos[port]];
    assign read_slot[port]   = slot_q[read_pos[port]];
    assign read_missed[port] = missed_q[read_pos[port]];
  end

  // Copy the request of the line queue head as its reference loads, so
  // that the decision starts from a register. The op stays live while it
  // heads the line queue, so its request cannot change under the copy.
  zf_xfer_req_t head_req_q;

  always_ff @(posedge clk) begin
    if (head_load) head_req_q <= req_q[head_pos];
  end

  assign head_req = head_req_q;

  // Retire done ops from the head, up to two a cycle, one of them possibly
  // finishing in this cycle
  logic [OP_SLOTS-1:0] finished;
  logic [    OP_W-1:0] head_next;
  logic                pop_first;
  logic                pop_second;

  always_comb begin
    for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
      finished[slot] = state_q[slot] == OP_DONE || (decide && decide_pos == OP_W'(slot))
          || (fail && fail_pos == OP_W'(slot));
    end
  end

  assign head_next  = head_q[OP_W-1:0] + 1'b1;
  assign pop_first  = !empty && finished[head_q[OP_W-1:0]];
  assign pop_second = pop_first && count > (OP_W + 1)'(1) && finished[head_next];

  logic [OP_W:0] head_move;

  always_comb begin
    head_move = head_q;
    if (pop_second) head_move = head_q + (OP_W + 1)'(2);
    else if (pop_first) head_move = head_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      live_q <= '0;
      from_head_q <= '1;
    end else begin
      if (accept) tail_q <= tail_q + 1'b1;
      head_q <= head_move;
      for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
        from_head_q[slot] <= OP_W'(slot) >= head_move[OP_W-1:0];
      end
      if (pop_first) live_q[head_q[OP_W-1:0]] <= 1'b0;
      if (pop_second) live_q[head_next] <= 1'b0;
      if (accept) live_q[tail_q[OP_W-1:0]] <= 1'b1;
    end
  end

  // Gate the request registers, which load only with a new op
  logic accept_clk;

  zf_clock_gate u_accept_gate (
      .clk_i        (clk),
      .enable_i     (accept),
      .test_enable_i(1'b0),
      .clk_o        (accept_clk)
  );

  always_ff @(posedge accept_clk) begin
    if (accept) begin
      req_q[tail_q[OP_W-1:0]]  <= accept_req;
      slot_q[tail_q[OP_W-1:0]] <= accept_slot;
    end
  end

  // Op states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < OP_SLOTS; slot++) state_q[slot] <= OP_DONE;
      missed_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < OP_SLOTS; slot++) begin
        if (squash_all && state_q[slot] inside {OP_LOOK, OP_PAST}) state_q[slot] <= OP_WAIT;
        if (squash_lookup && state_q[slot] == OP_LOOK) state_q[slot] <= OP_WAIT;
        if (state_q[slot] == OP_PARK && wake[entry_q[slot]]) state_q[slot] <= OP_WAIT;
      end
      if (issue) state_q[cand_pos] <= OP_LOOK;
      if (resolve && !squash_all) begin
        if (resolve_state == OP_PARK && wake[resolve_entry]) state_q[resolve_pos] <= OP_WAIT;
        else state_q[resolve_pos] <= resolve_state;
      end
      if (decide) state_q[decide_pos] <= OP_DONE;
      if (fail) state_q[fail_pos] <= OP_DONE;
      if (missed_valid) missed_q[missed_pos] <= 1'b1;
      if (accept) begin
        state_q[tail_q[OP_W-1:0]]  <= OP_WAIT;
        missed_q[tail_q[OP_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resolve && resolve_state == OP_PARK) entry_q[resolve_pos] <= resolve_entry;
  end

endmodule
