// Miss engine checker binding

bind zf_miss zf_miss_checker #(
    .PACE_LIMIT(PACE_LIMIT)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .mshr_valid      (mshr_valid),
    .mshr_block      (mshr_block),
    .target_count    (target_count),
    .target_walked   (target_walked),
    .target_req      (target_req),
    .walk_step       (walk_step),
    .target_write    (target_write),
    .mshr_kind       (u_mshr.kind_q),
    .mshr_error      (u_mshr.error_q),
    .walk_in_flight  (u_walk.in_flight_q),
    .write_start     (write_start),
    .write_start_mshr(write_start_mshr),
    .fill_valid      (up.fill_valid),
    .fill_req        (up.fill.req),
    .fill_mshr       (fill_mshr),
    .done_valid      (up.target_done_valid),
    .done_ready      (up.target_done_ready),
    .done_req        (up.target_done.req),
    .free_valid      (free_valid),
    .free_mshr       (free_mshr),
    .table_valid     (table_valid),
    .table_block     (table_block),
    .table_free      (table_free),
    .wresp_valid     (xfer.wresp_valid),
    .wresp_ready     (xfer.wresp_ready),
    .wresp_id        (xfer.wresp.id),
    .req_valid       (xfer.req_valid),
    .req_ready       (xfer.req_ready),
    .req_write       (xfer.req.write),
    .req_block       (xfer.req.block)
);
