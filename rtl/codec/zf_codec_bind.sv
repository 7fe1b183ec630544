// Codec checker binding

bind zf_compressor zf_compressor_checker #(
    .TAG_W(TAG_W)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .in_valid            (in_valid),
    .in_ready            (in_ready),
    .in_data             (in_data),
    .in_tag              (in_tag),
    .out_valid           (out_valid),
    .out_ready           (out_ready),
    .out_size            (out_size),
    .out_image           (out_image),
    .out_tag             (out_tag),
    .beat_count          (beat_count_q),
    .pack_done           (pack_done_q),
    .pack_literal_count  (pack_literal_count_q),
    .pack_reference_count(pack_reference_count_q)
);

bind zf_decompressor zf_decompressor_checker #(
    .TAG_W(TAG_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cmd_size     (cmd_size),
    .cmd_sector   (cmd_sector),
    .cmd_tag      (cmd_tag),
    .seg_valid    (seg_valid),
    .seg_ready    (seg_ready),
    .seg_data     (seg_data),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .out_index    (out_index),
    .out_last     (out_last),
    .out_error    (out_error),
    .out_tag      (out_tag),
    .command_valid(command_valid_q),
    .command_size (command_size_q),
    .fill_load    (fill_load),
    .fill_valid   (fill_valid_q),
    .fill_size    (fill_size_q),
    .fill_count   (fill_count_q),
    .hold_valid   (hold_valid_q),
    .skid_valid   (skid_valid_q)
);
