// Allocator checks

module zf_alloc_checker
  import zf_pkg::*;
#(
    parameter  int unsigned STAGE_W = 4,
    parameter  int unsigned FENCE_W = 7,
    localparam int unsigned TOTAL_W = $clog2(NUM_SEGS + 1),
    localparam int unsigned BANK_W_ = $clog2(BANK_ROWS + 1),
    localparam int unsigned SUM_W   = TOTAL_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                                        pick_valid,
    input zf_seg_ptr_t                                 pick_ptr,
    input logic                                        return_valid,
    input zf_seg_ptr_t                                 return_ptr,
    input logic         [SEG_COUNT_W-1:0]              stage_take,
    input logic         [    STAGE_W-1:0]              stage_count,
    input zf_seg_ptrs_t                                stage_head,
    input logic                                        release_valid,
    input zf_seg_free_t                                release_seg,
    input logic         [ DATA_BANKS-1:0]              dropped,
    input logic         [ DATA_BANKS-1:0][BANK_W_-1:0] bank_free,
    input logic         [    FENCE_W-1:0]              fence_count
);

  logic               out_q         [NUM_SEGS];
  logic               held_q        [NUM_SEGS];
  logic [TOTAL_W-1:0] held_count_q;
  logic [TOTAL_W-1:0] leaked_q;
  logic [  SUM_W-1:0] total;
  logic [TOTAL_W-1:0] release_count;
  logic [TOTAL_W-1:0] drop_count;

  // Count the released and dropped segments
  always_comb begin
    release_count = '0;
    for (int unsigned index = 0; index < SEGS_PER_BLOCK; index++) begin
      release_count = release_count + TOTAL_W'(release_valid && release_seg.mask[index]);
    end
    drop_count = '0;
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      drop_count = drop_count + TOTAL_W'(dropped[bank]);
    end
  end

  // Track every segment out of its list and every one held by a client
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned seg = 0; seg < NUM_SEGS; seg++) begin
        out_q[seg]  <= 1'b0;
        held_q[seg] <= 1'b0;
      end
      held_count_q <= '0;
      leaked_q     <= '0;
    end else begin
      if (pick_valid) out_q[pick_ptr] <= 1'b1;
      if (return_valid) out_q[return_ptr] <= 1'b0;
      for (int unsigned index = 0; index < SEGS_PER_BLOCK; index++) begin
        if (SEG_COUNT_W'(index) < stage_take) held_q[stage_head[index]] <= 1'b1;
        if (release_valid && release_seg.mask[index]) held_q[release_seg.ptrs[index]] <= 1'b0;
      end
      held_count_q <= held_count_q + TOTAL_W'(stage_take) - release_count;
      leaked_q <= leaked_q + drop_count;
    end
  end

  // Add up free, staged, held, fenced and leaked segments
  always_comb begin
    total = SUM_W'(stage_count) + SUM_W'(held_count_q) + SUM_W'(fence_count) + SUM_W'(leaked_q);
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      total = total + SUM_W'(bank_free[bank]);
    end
  end

  // Conserve segments
  segments_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || clear) total == SUM_W'(NUM_SEGS))
  else $error("%m: segment count %0d, expected %0d", total, NUM_SEGS);

  // Pick only rows that are in their list
  pick_from_list :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pick_valid |-> !out_q[pick_ptr])
  else $error("%m: segment %0h picked while out of its list", pick_ptr);

  // Return only rows that were out
  return_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) return_valid |-> out_q[return_ptr])
  else $error("%m: segment %0h returned while in its list", return_ptr);

  // Grant only staged rows, never one already held
  grant_take_bound :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      STAGE_W'(stage_take) <= stage_count && stage_take <= SEG_COUNT_W'(SEGS_PER_BLOCK))
  else $error("%m: grant of %0d with %0d staged", stage_take, stage_count);

  for (genvar index = 0; index < SEGS_PER_BLOCK; index++) begin : g_seg
    granted_once :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        SEG_COUNT_W'(index) < stage_take |-> !held_q[stage_head[index]] && out_q[stage_head[index]])
    else $error("%m: segment %0h granted twice", stage_head[index]);

    released_held :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        release_valid && release_seg.mask[index] |-> held_q[release_seg.ptrs[index]])
    else $error("%m: segment %0h released while not held", release_seg.ptrs[index]);
  end

endmodule
