// Free stack ownership proof top

module zf_alloc_stack_formal
  import zf_pkg::*;
#(
    parameter  int unsigned ROWS         = 32,
    parameter  int unsigned RESET_CYCLES = 1,
    localparam int unsigned ROW_W        = $clog2(ROWS),
    localparam int unsigned LEVEL_W      = $clog2(ROWS + 1),
    localparam int unsigned PLACES       = 6 + ROWS + 4
) (
    input logic             clk,
    input logic             clear,
    input logic             pop,
    input logic             push,
    input logic [ROW_W-1:0] push_row,
    input logic [ROW_W-1:0] watch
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

  // Stack under proof
  logic               avail;
  logic [  ROW_W-1:0] top;
  logic [LEVEL_W-1:0] free_count;
  logic               corrected;
  logic               dropped;

  zf_alloc_stack #(
      .ROWS(ROWS)
  ) u_stack (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .avail     (avail),
      .top       (top),
      .pop       (pop),
      .push      (push),
      .push_row  (push_row),
      .free_count(free_count),
      .corrected (corrected),
      .dropped   (dropped)
  );

  // Keep the watched row for the whole trace
  logic [ROW_W-1:0] watch_q;

  always_ff @(posedge clk) watch_q <= watch;

  always_comb begin
    if (cycle_q != '0) assume (watch == watch_q);
  end

  // Pop only while a row is offered, and push back only a row that is held
  logic held_q;
  logic [LEVEL_W-1:0] held_rows_q;

  always_comb begin
    if (rst_n) begin
      assume (!pop || avail);
      assume (!push || held_rows_q != '0);
      assume (!(push && push_row == watch) || (held_q && !(pop && top == watch)));
    end
  end

  // A reinitialization forgets every row held outside
  always_ff @(posedge clk) begin
    if (!rst_n || clear) held_rows_q <= '0;
    else held_rows_q <= held_rows_q + LEVEL_W'(pop) - LEVEL_W'(push);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) held_q <= 1'b0;
    else if (pop && top == watch) held_q <= 1'b1;
    else if (push && push_row == watch) held_q <= 1'b0;
  end

  // Exactly one owner: a place in the stack or the holder
  logic [PLACES-1:0] places;
  logic one;
  logic two;

  zf_alloc_stack_places #(
      .ROWS(ROWS)
  ) u_places (
      .cache      (u_stack.cache_q),
      .count      (u_stack.count_q),
      .depth      (u_stack.depth_q),
      .fresh      (u_stack.fresh_q),
      .refill     (u_stack.refill_q),
      .refill_code(u_stack.ram_rdata),
      .fetch      (u_stack.fetch_q),
      .fetch_code (u_stack.fetch_code_q),
      .spill      (u_stack.spill_q),
      .spill_row  (u_stack.spill_row_q),
      .mem        (u_stack.u_ram.g_flops.mem),
      .watch      (watch),
      .places     (places)
  );

  always_comb begin
    one = held_q;
    two = 1'b0;
    for (int unsigned i = 0; i < PLACES; i++) begin
      two = two || (one && places[i]);
      one = one || places[i];
    end
  end

  // Facts that close the induction
  zf_alloc_stack_facts #(
      .ROWS(ROWS)
  ) u_facts (
      .rst_n (rst_n),
      .count (u_stack.count_q),
      .depth (u_stack.depth_q),
      .fresh (u_stack.fresh_q),
      .free  (u_stack.free_q),
      .refill(u_stack.refill_q),
      .fetch (u_stack.fetch_q),
      .spill (u_stack.spill_q),
      .rdata (u_stack.ram_rdata),
      .fetch_code(u_stack.fetch_code_q),
      .mem   (u_stack.u_ram.g_flops.mem)
  );

  // Exactly one owner of the watched row, and every row counted
  always_comb begin
    if (rst_n) begin
      rows_held : assert (32'(held_rows_q) + 32'(free_count) == ROWS);
      row_one_owner : assert (one && !two);
      no_drop : assert (!dropped && !corrected);
    end
  end

  // Stack moves that must stay reachable: a spill to the RAM, a read-back,
  // and the watched row returned from the RAM
  always_comb begin
    if (rst_n) begin
      spilled : cover (u_stack.spill);
      read_back_taken : cover (u_stack.fetch_q && pop);
      watched_read_back : cover (u_stack.fetch_q && u_stack.ram_row == watch && held_q == 1'b0);
    end
  end

endmodule
