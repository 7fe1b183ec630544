// Data-array checker binding

bind zf_data_array zf_data_array_checker #(
    .RSP_DEPTH(RSP_DEPTH)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cmd_valid       (cmd_valid),
    .cmd_ready       (cmd_ready),
    .cmd             (cmd),
    .rsp_valid       (rsp_valid),
    .rsp_ready       (rsp_ready),
    .rsp             (rsp),
    .lane_merge      (lane_merge),
    .lane_credit     (lane_credit),
    .bank_request    (bank_request),
    .bank_grant      (bank_grant),
    .bank_merge_valid(bank_merge_valid),
    .bank_locked     (bank_locked),
    .bank_access     (bank_access),
    .bank_write_back (bank_write_back),
    .read_issued     (fence.read_issued),
    .read_done       (fence.read_done)
);

bind zf_data_array_bank zf_data_array_bank_checker #(
    .ROWS(ROWS)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .granted    (granted),
    .write_back (write_back),
    .locked_q   (locked_q),
    .lock_port_q(lock_port_q),
    .priority_q (priority_q),
    .write_q    (write_q),
    .row_q      (row_q),
    .wdata_q    ({poison_q, wdata_q})
);

bind zf_data_array_lane zf_data_array_lane_checker #(
    .RSP_DEPTH(RSP_DEPTH),
    .STAGE_W  ($bits(acc_q)),
    .MERGE_W  ($bits(acc_merge_q)),
    .RAW_W    ($bits(chk_raw_q)),
    .WB_W     ($bits({wb_bank_q, wb_poison_q, wb_data_q})),
    .SUM_W    ($bits(corrected_count_q))
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .accepted         (accepted),
    .acc_valid_q      (acc_valid_q),
    .rd_valid_q       (rd_valid_q),
    .chk_valid_q      (chk_valid_q),
    .chk_merge        (chk_q.merge),
    .chk_corrected    (corrected != '0),
    .acc_q            (acc_q),
    .acc_merge_q      (acc_merge_q),
    .rd_q             (rd_q),
    .rd_merge_q       (rd_merge_q),
    .chk_q            (chk_q),
    .chk_merge_q      (chk_merge_q),
    .chk_raw_q        (chk_raw_q),
    .wb_q             ({wb_bank_q, wb_poison_q, wb_data_q}),
    .corrected_count_q(corrected_count_q),
    .credit_q         (credit_q),
    .has_credit_q     (has_credit_q),
    .fifo_count       (fifo_count)
);
