// SMT line prefetch for request streams

module zf_mem_store_stream
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // Lines past the SMT end are never fetched
    input  zf_line_num_t smt_lines,
    // Accepted requests
    input  logic         accept,
    input  logic         accept_write,
    input  zf_line_num_t accept_line,
    // Prefetch lookups, one in flight at a time and only while a miss entry
    // is spare
    output logic         prefetch_valid,
    output zf_line_num_t prefetch_line,
    input  logic         prefetch_in_lookup,
    input  logic         spare,
    // A finished lookup moves to the next line; one that found no spare miss
    // entry or a busy set tries the same line again
    input  logic         prefetch_done,
    input  logic         cancel
);

  // Last and next line of the fills. Write-backs leave the record alone,
  // because they arrive in eviction order. A stream counts from its second
  // step to the next line, so random traffic rarely starts a prefetch.
  logic         fill;
  zf_line_num_t line;
  logic         seen_q;
  logic         stepped_q;
  zf_line_num_t last_q;
  zf_line_num_t expect_q;
  logic         step;
  logic         same;

  assign fill = accept && !accept_write;
  assign line = accept_line;
  assign step = seen_q && line == expect_q;
  assign same = seen_q && line == last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q    <= 1'b0;
      stepped_q <= 1'b0;
    end else if (fill) begin
      seen_q <= 1'b1;
      if (!same) stepped_q <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (fill) begin
      last_q   <= line;
      expect_q <= line + 1'b1;
    end
  end

  // Register the second step, then fetch the line ahead if it lies in the
  // SMT
  logic         match_q;
  zf_line_num_t match_line_q;
  zf_line_num_t last_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) match_q <= 1'b0;
    else match_q <= fill && step && stepped_q;
  end

  always_ff @(posedge clk) begin
    if (fill) match_line_q <= line;
    last_start_q <= smt_lines > LINE_NUM_W'(PREFETCH_DISTANCE) ?
        smt_lines - LINE_NUM_W'(PREFETCH_DISTANCE) : '0;
  end

  // Window of lines to fetch: the next line not yet fetched and how many
  // lines are left up to PREFETCH_DISTANCE past the newest step. Every step
  // widens the window by one line, and a stream that overtakes it restarts
  // it at its next line.
  localparam int unsigned LEFT_W = $clog2(PREFETCH_DISTANCE + 1);

  logic                      active_q;
  zf_line_num_t              next_q;
  logic         [LEFT_W-1:0] left_q;
  logic                      trigger;
  logic                      behind;
  logic                      widen;
  logic                      narrow;

  assign trigger = match_q && match_line_q < last_start_q;
  assign behind  = !active_q || next_q <= match_line_q;
  assign widen   = trigger && left_q != LEFT_W'(PREFETCH_DISTANCE);
  assign narrow  = prefetch_done && left_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      left_q   <= '0;
    end else if (cancel) begin
      active_q <= 1'b0;
      left_q   <= '0;
    end else if (trigger && behind) begin
      active_q <= 1'b1;
      left_q   <= LEFT_W'(PREFETCH_DISTANCE);
    end else if (widen && !narrow) begin
      left_q <= left_q + 1'b1;
    end else if (narrow && !widen) begin
      left_q <= left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (trigger && behind) next_q <= match_line_q + 1'b1;
    else if (prefetch_done) next_q <= next_q + 1'b1;
  end

  assign prefetch_valid = left_q != '0 && !prefetch_in_lookup && spare && !cancel;
  assign prefetch_line  = next_q;

endmodule
