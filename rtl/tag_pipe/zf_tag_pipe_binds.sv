// Tag pipeline checker binding

bind zf_tag_pipe zf_tag_pipe_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s1_valid          (s1_valid_q),
    .s1_set            (s1_op_q.set),
    .s2_valid          (s2_valid_q),
    .s2_set            (s2_op_q.set),
    .s3_valid          (s3_valid_q),
    .s3_set            (s3_op_q.set),
    .s4_valid          (s4_valid_q),
    .s4_set            (s4_set_q),
    .issue             (issue),
    .issue_set         (pick_op.set),
    .walker_busy       (walker_busy),
    .walker_set        (walker_set),
    .walk_start        (walk_start),
    .park              (park),
    .s3_held           (s3_op_q.walked || s3_op_q.second),
    .row_write         (row_write_q),
    .s2_advance        (s2_advance),
    .enter_grant       (enter_grant),
    .early_fire        (early_fire),
    .s3_ptr_busy       (ptr_access_q),
    .s3_walked         (s3_op_q.walked),
    .w_walk_on         (w_walk_on),
    .fast_valid        (fast_valid),
    .fast_taken        (fast_taken),
    .job_valid         (job_valid),
    .early_hit         (early_hit),
    .w_job_kind        (w_job.kind),
    .s3_row            (s3_row_q),
    .w_hit             (w_hit),
    .free_slot_valid   (free_slot_valid),
    .w_park            (w_park),
    .w_replay          (w_replay),
    .replay_ready      (replay_pop),
    .complete_valid    (complete.complete_valid),
    .complete_ready    (complete.complete_ready),
    .complete          (complete.complete),
    .install_resp_valid(miss.install_resp_valid),
    .install_resp_ready(miss.install_resp_ready),
    .install_resp      (miss.install_resp),
    .slot_valid        (slot_valid_q),
    .jobs_pending      (jobs_pending),
    .data_idle         (data_idle)
);

bind zf_tag_pipe_data zf_tag_pipe_data_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .write_ack        (rsp_valid && track_head.route == ROUTE_WACK),
    .write_block_valid(wblock_valid),
    .write_err_valid  (write_err_valid),
    .write_err_ready  (write_err_ready),
    .write_err        (write_err)
);

bind zf_tag_pipe_fifo zf_tag_pipe_fifo_checker #(
    .DEPTH (DEPTH),
    .PUSHES(PUSHES)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .push     (push),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .space    (space)
);
