// Miss engine open rule checker binding

bind zf_miss zf_miss_open_checker u_open_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .query_valid     (tag.query_valid),
    .query_block     (tag.query.block),
    .query_resp_valid(tag.query_resp_valid),
    .query_resp_hit  (tag.query_resp.hit),
    .open_valid      (tag.open_valid),
    .open_ready      (tag.open_ready),
    .open_kind       (tag.open.kind),
    .open_block      (tag.open.block),
    .mshr_valid      (mshr_valid),
    .mshr_block      (mshr_block),
    .table_valid     (table_valid),
    .table_block     (table_block)
);
