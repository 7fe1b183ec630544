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
    localparam int unsigned CACHE_W     = $clog2(SLOTS + 2),
    localparam int unsigned INDEX_W     = $clog2(SLOTS)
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

  logic [  ROW_W-1:0] cache_q      [  SLOTS];
  logic [CACHE_W-1:0] count_q;
  logic [COUNT_W-1:0] depth_q;
  logic [COUNT_W-1:0] fresh_q;
  logic [COUNT_W-1:0] free_q;
  logic               refill_q;
  logic               fetch_q;
  logic [ CODE_W-1:0] fetch_code_q;
  logic               spill_q;
  logic [  ROW_W-1:0] spill_row_q;

  logic [  ROW_W-1:0] next_cache   [SLOTS+1];
  logic [CACHE_W-1:0] next_count;
  logic               spill;
  logic [  ROW_W-1:0] spill_row;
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

  assign avail = count_q != '0;
  assign top = cache_q[INDEX_W'(count_q-CACHE_W'(1))];

  // Choose the bottom fill
  assign fresh_take = depth_q == '0 && !refill_q && !fetch_q && fresh_q != ROWS_COUNT
      && count_q <= FILL_LEVEL;
  assign insert = fresh_take || (fetch_q && !ram_double);
  assign insert_row = fresh_take ? ROW_W'(fresh_q) : ram_row;

  // Pop the top, fill the bottom, push the top, spill the bottom. Rows read
  // back arrive two cycles after their read, and pushes can fill the cache
  // meanwhile, so the cache has two slots above the spill level. At most two
  // rows are returning once the cache is above the read level, and one row
  // spills each cycle, so the count never passes the slots.
  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      next_cache[index] = cache_q[index];
    end
    next_cache[SLOTS] = '0;
    next_count = count_q;
    if (pop) next_count = next_count - CACHE_W'(1);
    if (insert) begin
      for (int unsigned index = SLOTS; index > 0; index--) begin
        next_cache[index] = next_cache[index-1];
      end
      next_cache[0] = insert_row;
      next_count = next_count + CACHE_W'(1);
    end
    if (push) begin
      next_cache[next_count] = push_row;
      next_count = next_count + CACHE_W'(1);
    end
    spill = next_count > CACHE_W'(CACHE_DEPTH);
    spill_row = next_cache[0];
    if (spill) begin
      for (int unsigned index = 0; index < SLOTS; index++) begin
        next_cache[index] = next_cache[index+1];
      end
      next_count = next_count - CACHE_W'(1);
    end
  end

  // Read the stack top back while the cache runs low. A read needs the cache
  // below the spill level after its cycle's insert and push, so it never
  // meets a spill, and the spill write of the next cycle holds the port.
  assign refill_issue = depth_q != '0 && !spill_q
      && (count_q + CACHE_W'(refill_q) + CACHE_W'(fetch_q)) <= READ_LEVEL;

  // Write a spilled row one cycle late from its register, so that the RAM
  // write data does not wait for the read-back check and the cache shift
  always_ff @(posedge clk) begin
    if (!rst_n || clear) spill_q <= 1'b0;
    else spill_q <= spill;
  end

  always_ff @(posedge clk) begin
    if (spill) spill_row_q <= spill_row;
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
      free_q <= free_q + COUNT_W'(push) - COUNT_W'(pop) - COUNT_W'(fetch_q && ram_double);
    end
  end

  // Gate the cache, which moves only when a row is inserted or pushed, or
  // when it spills from above the spill level with neither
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
