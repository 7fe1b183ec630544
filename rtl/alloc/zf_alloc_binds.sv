// Allocator checker binding

bind zf_alloc zf_alloc_checker #(
    .STAGE_W(STAGE_W),
    .FENCE_W(FENCE_SEGS_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .pick_valid   (u_segs.pick_valid),
    .pick_ptr     (u_segs.pick_ptr),
    .return_valid (return_valid),
    .return_ptr   (return_ptr),
    .stage_take   (stage_take),
    .stage_count  (stage_count),
    .stage_head   (stage_head),
    .release_valid(fence_in_valid && fence_in_ready),
    .release_seg  (fence_in),
    .dropped      (seg_dropped),
    .bank_free    (u_segs.bank_free),
    .fence_count  (fence_count)
);

bind zf_alloc_stack zf_alloc_stack_checker #(
    .SLOTS  (SLOTS),
    .CACHE_W(CACHE_W)
) u_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .clear (clear),
    .count (count_q),
    .avail (avail),
    .pop   (pop),
    .refill(refill_q),
    .fetch (fetch_q)
);
