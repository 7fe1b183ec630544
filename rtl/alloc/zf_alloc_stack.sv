// Free stack with a flop cache

module zf_alloc_stack
  import zf_pkg::*;
#(
    parameter  int unsigned ROWS        = 512,
    parameter  int unsigned CACHE_DEPTH = 4,
    localparam int unsigned SLOTS       = CACHE_DEPTH + 2,
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned COUNT_W     = $clog2(ROWS + 1),
    localparam int unsigned CODE_W      = ROW_W + secded_chk_w(ROW_W),
    localparam int unsigned CACHE_W     = $clog2(SLOTS + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    output logic             avail,
    output logic [ROW_W-1:0] top,
    input  logic             pop,

    input logic             push,
    input logic [ROW_W-1:0] push_row,

    output logic [COUNT_W-1:0] free_count,
    output logic               corrected,
    output logic               dropped
);

  // Hand out a fresh row at this cache level or below, and read back while
  // the cached and returning rows stay below the cache depth
  localparam logic [CACHE_W-1:0] FILL_LEVEL = CACHE_W'(CACHE_DEPTH / 2);
  localparam logic [CACHE_W-1:0] READ_LEVEL = CACHE_W'(CACHE_DEPTH - 1);
  localparam logic [COUNT_W-1:0] ROWS_COUNT = COUNT_W'(ROWS);

  logic [  ROW_W-1:0] cache_q      [SLOTS];
  logic [CACHE_W-1:0] count_q;
  logic [COUNT_W-1:0] depth_q;
  logic [COUNT_W-1:0] fresh_q;
  logic [COUNT_W-1:0] free_q;
  logic               refill_q;
  logic               fetch_q;
  logic [ CODE_W-1:0] fetch_code_q;
  logic               spill_q;
  logic [  ROW_W-1:0] spill_row_q;

  logic [  ROW_W-1:0] next_cache   [SLOTS];
  logic [CACHE_W-1:0] next_count;
  logic               spill_held;
  logic               spill_popped;
  logic               spill;
  logic [CACHE_W-1:0] kept_held;
  logic [CACHE_W-1:0] kept_popped;
  logic [CACHE_W-1:0] kept;
  logic [  SLOTS-1:0] push_slot;
  logic               fresh_take;
  logic               refill_issue;
  logic               insert;
  logic [  ROW_W-1:0] insert_row;

  logic [ CODE_W-1:0] ram_wdata;
  logic [ CODE_W-1:0] ram_rdata;
  logic [  ROW_W-1:0] ram_row;
  logic               ram_single;
  logic               ram_double;
  logic               ram_en;
  logic [  ROW_W-1:0] ram_addr;
  logic [COUNT_W-1:0] depth_less;
  logic [COUNT_W-1:0] free_next;
  logic               cache_clk;

  // Register the read-back word before it is checked, so that the RAM output
  // does not run through the decoder into the cache in one cycle
  always_ff @(posedge clk) begin
    if (!rst_n || clear) fetch_q <= 1'b0;
    else fetch_q <= refill_q;
  end

  always_ff @(posedge clk) begin
    if (refill_q) fetch_code_q <= ram_rdata;
  end

  // Check the read-back entry
  zf_secded_dec #(
      .DATA_W(ROW_W)
  ) u_dec (
      .code_i        (fetch_code_q),
      .data_o        (ram_row),
      .single_error_o(ram_single),
      .double_error_o(ram_double)
  );

  // Read the top through a mux over the filled counts. An empty cache reads
  // slot 0 and is never popped, and the checker holds the count to the slots.
  assign avail = count_q != '0;

  always_comb begin
    top = cache_q[0];
    for (int unsigned index = 1; index < SLOTS; index++) begin
      if (count_q == CACHE_W'(index + 1)) top = cache_q[index];
    end
  end

  // Choose the bottom fill
  assign fresh_take = depth_q == '0 && !refill_q && !fetch_q && fresh_q != ROWS_COUNT
      && count_q <= FILL_LEVEL;
  assign insert = fresh_take || (fetch_q && !ram_double);
  assign insert_row = fresh_take ? ROW_W'(fresh_q) : ram_row;

  // Spill the bottom while the cache stays above its depth after the pop.
  // The decision reads the registered count and the pop alone, so that the
  // insert and the push only steer the slot muxes. Rows read back arrive two
  // cycles after their read and pushes fill the cache meanwhile, so the cache
  // has two slots above the spill level, and the count never passes them.
  assign spill_held = count_q > CACHE_W'(CACHE_DEPTH);
  assign spill_popped = count_q > CACHE_W'(CACHE_DEPTH + 1);
  assign spill = pop ? spill_popped : spill_held;

  // Count the rows kept below the push
  assign kept_held = count_q - CACHE_W'(spill_held);
  assign kept_popped = count_q - CACHE_W'(spill_popped) - CACHE_W'(1);
  assign kept = (pop ? kept_popped : kept_held) + CACHE_W'(insert);
  assign next_count = kept + CACHE_W'(push);

  // Decode the push slot for each pop and insert from the register alone,
  // so that the late pop and insert only select a decoded slot
  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      logic [3:0] hit;
      hit[0] = kept_held == CACHE_W'(index);
      hit[1] = kept_held + CACHE_W'(1) == CACHE_W'(index);
      hit[2] = kept_popped == CACHE_W'(index);
      hit[3] = kept_popped + CACHE_W'(1) == CACHE_W'(index);
      push_slot[index] = hit[{pop, insert}];
    end
  end

  // Shift down on a spill and up on an insert. With both, the insert takes
  // the place of the spilled bottom row.
  always_comb begin
    logic [ROW_W-1:0] above[SLOTS];
    for (int unsigned index = 0; index + 1 < SLOTS; index++) above[index] = cache_q[index+1];
    above[SLOTS-1] = '0;
    next_cache[0]  = insert ? insert_row : spill ? above[0] : cache_q[0];
    for (int unsigned index = 1; index < SLOTS; index++) begin
      if (spill && !insert) next_cache[index] = above[index];
      else if (insert && !spill) next_cache[index] = cache_q[index-1];
      else next_cache[index] = cache_q[index];
    end
    for (int unsigned index = 0; index < SLOTS; index++) begin
      if (push && push_slot[index]) next_cache[index] = push_row;
    end
  end

  // Read the stack top back while the cache runs low. A read needs the count
  // at the read level or below, so it never meets a spill, and the spill
  // write of the next cycle holds the port.
  assign refill_issue = depth_q != '0 && !spill_q
      && (count_q + CACHE_W'(refill_q) + CACHE_W'(fetch_q)) <= READ_LEVEL;

  // Write a spilled row one cycle late from its register, so that the RAM
  // write data does not wait for the read-back check and the cache shift
  always_ff @(posedge clk) begin
    if (!rst_n || clear) spill_q <= 1'b0;
    else spill_q <= spill;
  end

  always_ff @(posedge clk) begin
    if (spill) spill_row_q <= cache_q[0];
  end

  assign depth_less = depth_q - COUNT_W'(1);
  assign ram_en = spill_q || refill_issue;
  assign ram_addr = spill_q ? ROW_W'(depth_q) : ROW_W'(depth_less);

  zf_secded_enc #(
      .DATA_W(ROW_W)
  ) u_enc (
      .data_i(spill_row_q),
      .code_o(ram_wdata)
  );

  zf_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (spill_q),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Step the free count by selecting among sums of the register alone, so
  // that the late push and pop do not ripple through an adder
  always_comb begin
    logic [1:0] taken;
    taken = 2'(pop) + 2'(fetch_q && ram_double);
    unique case ({
      push, taken
    })
      3'b100: free_next = free_q + COUNT_W'(1);
      3'b000, 3'b101: free_next = free_q;
      3'b001, 3'b110: free_next = free_q - COUNT_W'(1);
      default: free_next = free_q - COUNT_W'(2);
    endcase
  end

  // Update the stack state
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q  <= '0;
      depth_q  <= '0;
      fresh_q  <= '0;
      free_q   <= ROWS_COUNT;
      refill_q <= 1'b0;
    end else begin
      count_q  <= next_count;
      refill_q <= refill_issue;
      if (spill_q) depth_q <= depth_q + COUNT_W'(1);
      else if (refill_issue) depth_q <= depth_less;
      if (fresh_take) fresh_q <= fresh_q + COUNT_W'(1);
      free_q <= free_next;
    end
  end

  // Gate the cache, which moves only when a row is inserted or pushed, or
  // when it can spill
  zf_clock_gate u_cache_gate (
      .clk_i        (clk),
      .enable_i     (insert || push || count_q > CACHE_W'(CACHE_DEPTH)),
      .test_enable_i(1'b0),
      .clk_o        (cache_clk)
  );

  // Cache contents need no reset
  always_ff @(posedge cache_clk) begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      cache_q[index] <= next_cache[index];
    end
  end

  assign free_count = free_q;
  assign corrected = fetch_q && ram_single;
  assign dropped = fetch_q && ram_double;

endmodule
