// Round-trip checker binding

bind zf_codec_roundtrip_harness zf_codec_roundtrip_checker #(
    .TAG_W(TAG_W),
    .CYCLE_LIMIT(CYCLE_LIMIT),
    .RESULT_LIMIT(RESULT_LIMIT)
) u_roundtrip_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(state_q == StIdle),
    .done(done_o),
    .block(block_q),
    .sector(sector_q),
    .tag(tag_q),
    .comp_out_valid(comp_out_valid),
    .comp_out_ready(comp_out_ready),
    .comp_out_size(comp_out_size),
    .comp_out_tag(comp_out_tag),
    .dec_out_valid(dec_out_valid),
    .dec_out_ready(dec_out_ready),
    .dec_out_data(dec_out_data),
    .dec_out_index(dec_out_index),
    .dec_out_last(dec_out_last),
    .dec_out_error(dec_out_error),
    .dec_out_tag(dec_out_tag)
);
