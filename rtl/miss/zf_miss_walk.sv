// Miss engine target walker

module zf_miss_walk
  import zf_pkg::*;
#(
    parameter int unsigned PACE_LIMIT = 5,
    localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1),
    localparam int unsigned ROW_W = MSHR_W + 1,
    localparam int unsigned SECTOR_W = SECTOR_SEGS * SEG_W,
    localparam int unsigned ANSWER_DEPTH = 4,
    localparam int unsigned ANSWER_W = $clog2(ANSWER_DEPTH),
    localparam int unsigned MERGE_DEPTH = 4,
    localparam int unsigned MERGE_W = $clog2(MERGE_DEPTH),
    localparam int unsigned PACE_W = $clog2(MSHRS + 1),
    localparam int unsigned ROOM_W = WB_SLOT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // MSHR state
    input logic        [MSHRS-1:0]                   walk_pending,
    input zf_req_idx_t [MSHRS-1:0][MSHR_TARGETS-1:0] target_req,
    input logic        [MSHRS-1:0][MSHR_TARGETS-1:0] target_write,
    input logic        [MSHRS-1:0][MSHR_TARGETS-1:0] target_sector,
    input logic        [MSHRS-1:0][     COUNT_W-1:0] target_walked,
    input logic        [MSHRS-1:0]                   fill_counted,
    input logic        [MSHRS-1:0]                   resv_granted,

    // Write-back slots free for evictions
    input logic [ROOM_W-1:0] slot_room,

    // MSHR updates
    output logic [MSHRS-1:0] walk_step,
    output logic [MSHRS-1:0] walk_dirty,

    // Fill buffer, one sector per access
    output logic                fb_rd_req,
    output logic [   ROW_W-1:0] fb_rd_row,
    input  logic                fb_rd_grant,
    input  logic [SECTOR_W-1:0] fb_rd_data,
    output logic                fb_wr_req,
    output logic [   ROW_W-1:0] fb_wr_row,
    output logic [SECTOR_W-1:0] fb_wr_data,
    input  logic                fb_wr_grant,

    // Upstream port
    output logic          wbuf_req_valid,
    input  logic          wbuf_req_ready,
    output zf_wbuf_req_t  wbuf_req,
    input  logic          wbuf_data_valid,
    output logic          wbuf_data_ready,
    input  zf_wbuf_data_t wbuf_data,
    output logic          fill_valid,
    input  logic          fill_ready,
    output zf_rbuf_beat_t fill,
    output zf_mshr_idx_t  fill_mshr,

    // Read answers
    output logic            done_valid,
    input  logic            done_ready,
    output zf_target_done_t done
);

  typedef struct packed {
    zf_mshr_idx_t        mshr;
    zf_req_idx_t         req;
    logic [SECTOR_W-1:0] data;
  } answer_t;

  typedef struct packed {
    zf_mshr_idx_t mshr;
    zf_req_idx_t  req;
    logic         sector;
  } merge_t;

  // Targets in the walker, one per MSHR
  logic         [       MSHRS-1:0] in_flight_q;
  logic         [       MSHRS-1:0] read_next;
  logic         [       MSHRS-1:0] write_next;
  logic         [       MSHRS-1:0] read_cand;
  logic         [       MSHRS-1:0] write_cand;
  logic         [       MSHRS-1:0] rotate_upper;
  logic         [       MSHRS-1:0] read_grant;
  logic         [       MSHRS-1:0] write_grant;
  zf_mshr_idx_t                    read_pick;
  zf_mshr_idx_t                    write_pick;
  logic         [       MSHRS-1:0] next_sector;
  zf_req_idx_t  [       MSHRS-1:0] next_req;
  logic                            read_sector;
  zf_req_idx_t                     read_req;
  logic                            write_sector;
  zf_req_idx_t                     write_req;
  zf_mshr_idx_t                    rotate_q;
  logic                            write_want;
  logic                            read_want;
  logic                            read_turn_q;
  logic                            answer_clk;
  logic                            merge_clk;

  // Answer pacing
  logic         [       MSHRS-1:0] paced;
  logic         [       MSHRS-1:0] held;
  logic         [       MSHRS-1:0] first_read;
  logic                            pace_start;
  logic         [      PACE_W-1:0] paced_count;
  logic         [      PACE_W-1:0] pace_limit;
  logic                            pace_hold_q;

  // Read pipeline
  logic                            issue;
  logic                            issue_q;
  zf_mshr_idx_t                    issue_mshr_q;
  zf_req_idx_t                     issue_req_q;
  answer_t      [ANSWER_DEPTH-1:0] answer_q;
  logic         [    ANSWER_W-1:0] answer_head_q;
  logic         [    ANSWER_W-1:0] answer_tail_q;
  logic         [      ANSWER_W:0] answer_level_q;
  logic                            answer_pop;
  logic                            beat_q;
  answer_t                         head;

  // Read answer register
  logic                            done_valid_q;
  zf_mshr_idx_t                    done_mshr_q;
  zf_req_idx_t                     done_req_q;

  // Write merge queue, oldest first. Pointers carry a wrap bit.
  merge_t       [ MERGE_DEPTH-1:0] merge_q;
  logic         [ MERGE_DEPTH-1:0] merged_q;
  logic         [    SECTOR_W-1:0] merge_data_q   [MERGE_DEPTH];
  logic         [       MERGE_W:0] merge_head_q;
  logic         [       MERGE_W:0] merge_tail_q;
  logic         [       MERGE_W:0] request_ptr_q;
  logic                            request_beat_q;
  logic         [       MERGE_W:0] data_ptr_q;
  logic                            data_beat_q;
  logic         [       MERGE_W:0] merge_level;
  logic                            merge_start;
  logic                            start_q;
  merge_t                          start_entry_q;
  merge_t                          start_entry;
  logic                            merge_step;
  logic                            data_fire;
  merge_t                          head_entry;
  merge_t                          request_entry;

  // Keep the lowest set bit, with a prefix OR of log depth
  function automatic logic [MSHRS-1:0] lowest_bit(input logic [MSHRS-1:0] vec);
    logic [MSHRS-1:0] below;
    below = vec << 1;
    for (int unsigned span = 1; span < MSHRS; span = span * 2) begin
      below = below | (below << span);
    end
    return vec & ~below;
  endfunction

  // Grant the lowest candidate at or above the rotating start, else the
  // lowest of all. With no candidate, grant MSHR 0 so that the read row
  // still follows an index of zero.
  function automatic logic [MSHRS-1:0] rotate_grant(input logic [MSHRS-1:0] vec,
                                                    input logic [MSHRS-1:0] upper_mask);
    logic [MSHRS-1:0] upper;
    logic [MSHRS-1:0] grant;
    upper = vec & upper_mask;
    grant = (upper != '0) ? lowest_bit(upper) : lowest_bit(vec);
    grant[0] = grant[0] | (vec == '0);
    return grant;
  endfunction

  function automatic zf_mshr_idx_t encode(input logic [MSHRS-1:0] onehot);
    zf_mshr_idx_t index;
    index = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (onehot[m]) index = index | zf_mshr_idx_t'(m);
    end
    return index;
  endfunction


  // Classify the next target of every MSHR
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      write_next[m]  = target_write[m][target_walked[m][TARGET_W-1:0]];
      read_next[m]   = !write_next[m];
      next_sector[m] = target_sector[m][target_walked[m][TARGET_W-1:0]];
      next_req[m]    = target_req[m][target_walked[m][TARGET_W-1:0]];
    end
  end

  // Count the read misses answered or being answered whose fill still counts.
  // Hold the first read of every other such MSHR at the limit, and while it
  // waits for its reservation. A held MSHR is released when its own count
  // ends.
  always_comb begin
    paced_count = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      first_read[m] = fill_counted[m] && target_walked[m] == '0;
      paced[m] = fill_counted[m] && !target_write[m][0] &&
          (in_flight_q[m] || target_walked[m] != '0);
      held[m] = first_read[m] && (pace_hold_q || !resv_granted[m]);
      paced_count = paced_count + PACE_W'(paced[m]);
    end
  end

  // Limit the misses ahead of their installs to the free write-back slots,
  // so that none of their evictions waits for memory
  assign pace_limit = (PACE_W'(slot_room) < PACE_W'(PACE_LIMIT)) ? PACE_W'(slot_room) :
      PACE_W'(PACE_LIMIT);

  // Count a first read that starts now towards the next cycle's hold, because
  // the hold is registered and the count sees the read only one cycle later
  assign pace_start = issue && fb_rd_grant && |(read_grant & first_read);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pace_hold_q <= 1'b0;
    end else begin
      pace_hold_q <= (paced_count >= pace_limit) ||
          (pace_start && (paced_count + PACE_W'(1) >= pace_limit));
    end
  end

  // Select the sector and request of each pick by its one-hot grant, not by
  // the encoded index, to keep the fill buffer's read address path short
  assign read_cand = walk_pending & ~in_flight_q & read_next & ~held;
  assign write_cand = walk_pending & ~in_flight_q & write_next;
  assign rotate_upper = ~((MSHRS'(1) << rotate_q) - MSHRS'(1));
  assign read_grant = rotate_grant(read_cand, rotate_upper);
  assign write_grant = rotate_grant(write_cand, rotate_upper);
  assign read_pick = encode(read_grant);
  assign write_pick = encode(write_grant);

  always_comb begin
    read_sector = 1'b0;
    read_req = '0;
    write_sector = 1'b0;
    write_req = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      read_sector = read_sector | (read_grant[m] & next_sector[m]);
      read_req = read_req | (next_req[m] & {$bits(zf_req_idx_t){read_grant[m]}});
      write_sector = write_sector | (write_grant[m] & next_sector[m]);
      write_req = write_req | (next_req[m] & {$bits(zf_req_idx_t){write_grant[m]}});
    end
  end

  // Start a write merge when its queue has room and issue a read when the
  // answer queue has room. When both want the read port they take turns, so
  // neither starves the other.
  assign merge_level = merge_tail_q - merge_head_q;
  assign write_want = (|write_cand) &&
      ((MERGE_W + 1)'(merge_level) + (MERGE_W + 1)'(start_q) < (MERGE_W + 1)'(MERGE_DEPTH));
  assign read_want = (|read_cand) &&
      ((ANSWER_W + 1)'(answer_level_q) + (ANSWER_W + 1)'(issue_q) < (ANSWER_W + 1)'(ANSWER_DEPTH));
  assign merge_start = write_want && !(read_want && read_turn_q);
  assign start_entry.mshr = write_pick;
  assign start_entry.req = write_req;
  assign start_entry.sector = write_sector;
  assign issue = read_want && !merge_start;

  assign fb_rd_req = merge_start || issue;
  assign fb_rd_row = merge_start ? {write_pick, start_entry.sector} : {read_pick, read_sector};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_q <= '0;
      issue_q <= 1'b0;
      read_turn_q <= 1'b0;
    end else begin
      issue_q <= issue && fb_rd_grant;
      if (fb_rd_grant && read_want && write_want) read_turn_q <= merge_start;
      if (issue && fb_rd_grant) rotate_q <= read_pick + 1'b1;
    end
  end

  // Gate the read answer registers while no read is issued, queued or sent
  zf_clock_gate u_answer_gate (
      .clk_i        (clk),
      .enable_i     ((issue && fb_rd_grant) || issue_q || answer_pop),
      .test_enable_i(1'b0),
      .clk_o        (answer_clk)
  );

  always_ff @(posedge answer_clk) begin
    if (issue && fb_rd_grant) begin
      issue_mshr_q <= read_pick;
      issue_req_q  <= read_req;
    end
  end

  // Queue the sector with its target, the RAM answers one cycle after the read
  assign answer_pop = fill_valid && fill_ready && beat_q;
  assign head = answer_q[answer_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_head_q  <= '0;
      answer_tail_q  <= '0;
      answer_level_q <= '0;
      beat_q         <= 1'b0;
    end else begin
      if (issue_q) answer_tail_q <= answer_tail_q + 1'b1;
      if (answer_pop) answer_head_q <= answer_head_q + 1'b1;
      answer_level_q <= answer_level_q + (ANSWER_W + 1)'(issue_q) - (ANSWER_W + 1)'(answer_pop);
      if (fill_valid && fill_ready) beat_q <= !beat_q;
    end
  end

  always_ff @(posedge answer_clk) begin
    if (issue_q) begin
      answer_q[answer_tail_q].mshr <= issue_mshr_q;
      answer_q[answer_tail_q].req  <= issue_req_q;
      answer_q[answer_tail_q].data <= fb_rd_data;
    end
  end

  // Send both beats, the second only when the answer register is free
  assign fill_valid = (answer_level_q != '0) && (!beat_q || !done_valid_q || done_ready);
  assign fill.req = head.req;
  assign fill.beat = beat_q;
  assign fill.data = beat_q ? head.data[SEG_W+:SEG_W] : head.data[SEG_W-1:0];
  assign fill.error = 1'b0;
  assign fill.damaged = 1'b0;
  assign fill.ptr = '0;
  assign fill_mshr = head.mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (answer_pop) begin
      done_valid_q <= 1'b1;
    end else if (done_ready) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge answer_clk) begin
    if (answer_pop) begin
      done_mshr_q <= head.mshr;
      done_req_q  <= head.req;
    end
  end

  assign done_valid = done_valid_q;
  assign done.req = done_req_q;
  assign done.resp = RESP_OKAY;

  // Queue each started write with its sector, ask the write buffer for both
  // beats in queue order, merge the beats as they return in that order, and
  // write the oldest merged sector back
  assign head_entry = merge_q[merge_head_q[MERGE_W-1:0]];
  assign request_entry = merge_q[request_ptr_q[MERGE_W-1:0]];
  assign data_fire = wbuf_data_valid && wbuf_data_ready;
  assign merge_step = fb_wr_req && fb_wr_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      merge_head_q <= '0;
      merge_tail_q <= '0;
      request_ptr_q <= '0;
      request_beat_q <= 1'b0;
      data_ptr_q <= '0;
      data_beat_q <= 1'b0;
      merged_q <= '0;
    end else begin
      start_q <= merge_start && fb_rd_grant;
      if (start_q) begin
        merge_tail_q <= merge_tail_q + 1'b1;
        merged_q[merge_tail_q[MERGE_W-1:0]] <= 1'b0;
      end
      if (wbuf_req_valid && wbuf_req_ready) begin
        request_beat_q <= !request_beat_q;
        if (request_beat_q) request_ptr_q <= request_ptr_q + 1'b1;
      end
      if (data_fire) begin
        data_beat_q <= !data_beat_q;
        if (data_beat_q) begin
          data_ptr_q <= data_ptr_q + 1'b1;
          merged_q[data_ptr_q[MERGE_W-1:0]] <= 1'b1;
        end
      end
      if (merge_step) merge_head_q <= merge_head_q + 1'b1;
    end
  end

  // Gate the merge registers while no write is started, landing or merging
  zf_clock_gate u_merge_gate (
      .clk_i        (clk),
      .enable_i     ((merge_start && fb_rd_grant) || start_q || data_fire),
      .test_enable_i(1'b0),
      .clk_o        (merge_clk)
  );

  always_ff @(posedge merge_clk) begin
    if (merge_start && fb_rd_grant) start_entry_q <= start_entry;
    if (start_q) merge_q[merge_tail_q[MERGE_W-1:0]] <= start_entry_q;
  end

  // The sector lands one cycle after its read, before any beat of its own
  always_ff @(posedge merge_clk) begin
    for (int unsigned entry = 0; entry < MERGE_DEPTH; entry++) begin
      if (start_q && merge_tail_q[MERGE_W-1:0] == MERGE_W'(entry)) begin
        merge_data_q[entry] <= fb_rd_data;
      end else if (data_fire && data_ptr_q[MERGE_W-1:0] == MERGE_W'(entry)) begin
        for (int unsigned b = 0; b < SEG_BYTES; b++) begin
          if (wbuf_data.strb[b])
            merge_data_q[entry][data_beat_q*SEG_W+8*b+:8] <= wbuf_data.data[8*b+:8];
        end
      end
    end
  end

  assign wbuf_req_valid = request_ptr_q != merge_tail_q;
  assign wbuf_req.req = request_entry.req;
  assign wbuf_req.beat = request_beat_q;
  assign wbuf_data_ready = (data_ptr_q != request_ptr_q) || (data_beat_q != request_beat_q);

  assign fb_wr_req = (merge_head_q != merge_tail_q) && merged_q[merge_head_q[MERGE_W-1:0]];
  assign fb_wr_row = {head_entry.mshr, head_entry.sector};
  assign fb_wr_data = merge_data_q[merge_head_q[MERGE_W-1:0]];

  // A target stays in the walker until its last action
  always_comb begin
    walk_step  = '0;
    walk_dirty = '0;
    if (done_valid_q && done_ready) walk_step[done_mshr_q] = 1'b1;
    if (merge_step) begin
      walk_step[head_entry.mshr]  = 1'b1;
      walk_dirty[head_entry.mshr] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= (in_flight_q & ~walk_step) |
          ({MSHRS{issue && fb_rd_grant}} & read_grant) |
          ({MSHRS{merge_start && fb_rd_grant}} & write_grant);
    end
  end

  // Write data comes back in request order
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{wbuf_data.req, wbuf_data.beat, head_entry.req, request_entry.mshr,
      request_entry.sector};

endmodule
