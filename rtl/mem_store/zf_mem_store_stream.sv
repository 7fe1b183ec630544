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
    input  zf_line_num_t prefetch_end_line,
    input  logic         cancel
);

  localparam int unsigned LEFT_W = $clog2(PREFETCH_DISTANCE + 1);

  // Offsets between lines are kept to 16 bits. Lines that lie a multiple of
  // 2^16 lines apart can then look close, which at worst fetches a few lines
  // that are not needed, and the short subtracts fit the cycle.
  localparam int unsigned OFFSET_W = 16;

  typedef logic signed [OFFSET_W-1:0] line_offset_t;

  // Fills only. Write-backs are left out, because they arrive in eviction
  // order. The request is registered first, because it comes late from the
  // miss engine's request mux.
  logic         accept_fill;
  zf_line_num_t accept_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) accept_fill <= 1'b0;
    else accept_fill <= accept && !accept_write;
  end

  always_ff @(posedge clk) begin
    if (accept && !accept_write) accept_line_q <= accept_line;
  end

  // Stream state, updated by the fill in the second stage
  logic                        seen_q;
  logic         [         1:0] moves_q;
  logic         [OFFSET_W-1:0] newest_q;
  logic                        active_q;
  zf_line_num_t                next_q;
  logic         [  LEFT_W-1:0] left_q;
  logic                        last_start_ok_q;
  zf_line_num_t                last_start_q;

  always_ff @(posedge clk) begin
    last_start_ok_q <= smt_lines > LINE_NUM_W'(PREFETCH_DISTANCE);
    last_start_q <= smt_lines - LINE_NUM_W'(PREFETCH_DISTANCE);
  end

  // Subtract in the cycle after acceptance and compare in the next, to keep the
  // wide carry chains apart. The fill ahead may change the newest line and
  // the window in the cycle between, so the offset against that fill is
  // taken as well, and the second stage picks the one that holds.
  logic         fill2_q;
  zf_line_num_t line2_q;
  line_offset_t offset_kept_q;
  line_offset_t offset_moved_q;
  line_offset_t gap_kept_q;
  logic         below_last_q;
  logic         newest_moved_q;
  logic         window_restarted_q;
  logic         window_stepped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) fill2_q <= 1'b0;
    else fill2_q <= accept_fill;
  end

  always_ff @(posedge clk) begin
    if (accept_fill) begin
      line2_q <= accept_line_q;
      offset_kept_q <= line_offset_t'(accept_line_q[OFFSET_W-1:0] - newest_q);
      offset_moved_q <= line_offset_t'(accept_line_q[OFFSET_W-1:0] - line2_q[OFFSET_W-1:0]);
      gap_kept_q <= line_offset_t'(next_q[OFFSET_W-1:0] - accept_line_q[OFFSET_W-1:0]);
      below_last_q <= last_start_ok_q && accept_line_q < last_start_q;
    end
  end

  // Place the fill against the newest line of the stream. The miss engine
  // sends the fills of a stream a few lines out of order, so a fill up to
  // PREFETCH_STEP lines ahead moves the stream on, and one up to
  // PREFETCH_SPAN lines behind leaves it alone. Any other fill starts a new
  // stream. The prefetch opens on the fourth move in a row, so that random
  // fills over a few dozen lines rarely start it.
  line_offset_t offset;
  logic         ahead;
  logic         behind_newest;

  assign offset = newest_moved_q ? offset_moved_q : offset_kept_q;
  assign ahead = seen_q && offset > 0 && offset <= line_offset_t'(PREFETCH_STEP);
  assign behind_newest = seen_q && offset <= 0 && offset >= -line_offset_t'(PREFETCH_SPAN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q  <= 1'b0;
      moves_q <= '0;
    end else if (fill2_q) begin
      seen_q <= 1'b1;
      if (ahead && moves_q != '1) moves_q <= moves_q + 1'b1;
      else if (!ahead && !behind_newest) moves_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill2_q && !behind_newest) newest_q <= line2_q[OFFSET_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) newest_moved_q <= 1'b0;
    else newest_moved_q <= fill2_q && !behind_newest;
  end

  // Window of lines to fetch, from the next line not yet fetched up to
  // PREFETCH_DISTANCE lines past the newest line. A window that the stream
  // has overtaken, or that lies past its reach, restarts at the line after
  // the newest one, so the window never passes the newest line by more than
  // PREFETCH_DISTANCE and never passes the SMT end. The gap to the window is
  // taken from the first stage, moved on by a fetch or a restart since then.
  logic              trigger;
  logic              gap_low;
  logic              gap_high;
  logic [LEFT_W-1:0] gap_size;
  logic              restart;
  logic [LEFT_W-1:0] left_kept;

  always_comb begin
    if (window_restarted_q) begin
      // The window starts at the line after the fill ahead, so the gap is
      // 1 - offset_moved_q
      gap_low  = offset_moved_q > 0;
      gap_high = offset_moved_q < 1 - line_offset_t'(PREFETCH_DISTANCE);
      gap_size = LEFT_W'(1) - LEFT_W'(offset_moved_q);
    end else if (window_stepped_q) begin
      gap_low  = gap_kept_q < 0;
      gap_high = gap_kept_q >= line_offset_t'(PREFETCH_DISTANCE);
      gap_size = LEFT_W'(gap_kept_q) + 1'b1;
    end else begin
      gap_low  = gap_kept_q <= 0;
      gap_high = gap_kept_q > line_offset_t'(PREFETCH_DISTANCE);
      gap_size = LEFT_W'(gap_kept_q);
    end
  end

  assign trigger = fill2_q && ahead && moves_q == '1 && below_last_q;
  assign restart = !active_q || gap_low || gap_high;

  // A prefetch issued before the window restarted may end after it. Only an
  // end of the line at the window start steps the window, or the line after
  // the restart would be skipped.
  logic fetched;

  assign fetched   = prefetch_done && prefetch_end_line == next_q;
  assign left_kept = LEFT_W'(PREFETCH_DISTANCE + 1) - gap_size - LEFT_W'(fetched);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      left_q   <= '0;
    end else if (cancel) begin
      active_q <= 1'b0;
      left_q   <= '0;
    end else if (trigger && restart) begin
      active_q <= 1'b1;
      left_q   <= LEFT_W'(PREFETCH_DISTANCE);
    end else if (trigger) begin
      left_q <= left_kept;
    end else if (fetched && left_q != '0) begin
      left_q <= left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (trigger && restart) next_q <= line2_q + 1'b1;
    else if (fetched) next_q <= next_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_restarted_q <= 1'b0;
      window_stepped_q   <= 1'b0;
    end else begin
      window_restarted_q <= trigger && restart;
      window_stepped_q   <= !(trigger && restart) && fetched;
    end
  end

  assign prefetch_valid = left_q != '0 && !prefetch_in_lookup && spare && !cancel;
  assign prefetch_line  = next_q;

endmodule
