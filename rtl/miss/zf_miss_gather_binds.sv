// Fill gather checker binding

bind zf_miss_gather zf_miss_gather_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .beat_valid  (beat_valid),
    .beat_mshr   (beat_mshr),
    .push        (push),
    .pop         (pop),
    .pop_mshr    (cmd_mshr),
    .count       (count_q),
    .stream      (stream_q),
    .stream_beat (stream_beat),
    .stream_size (stream_size_q),
    .stream_count(stream_count_q),
    .cmd_valid   (cmd_valid),
    .cmd_ready   (cmd_ready),
    .cmd_size    (cmd_size),
    .cmd_mshr    (cmd_mshr),
    .seg_valid   (seg_valid),
    .seg_ready   (seg_ready),
    .seg_data    (seg_data)
);
