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
    .s3_walk           (s3_walk_q),
    .s3_bank_walk      (walker_walk[set_bank(s3_op_q.set)]),
    .s4_valid          (s4_valid_q),
    .s4_set            (s4_op_q.set),
    .s4_walk           (s4_walk_q),
    .s4_bank_walk      (walker_walk[set_bank(s4_op_q.set)]),
    .wr_set            (wr_set_q),
    .issue             (issue),
    .issue_set         (pick_op.set),
    .walker_busy       (walker_busy),
    .walker_set        (walker_set),
    .walk_start        (walk_start),
    .park              (park),
    .s4_held           (s4_op_q.walked || s4_op_q.second),
    .row_write         (row_write_q),
    .s2_advance        (s2_advance),
    .enter_grant       (enter_grant),
    .early_fire        (early_fire),
    .ptr_busy          (ptr_access_q),
    .s4_walked         (s4_op_q.walked),
    .w_walk_on         (w_walk_on),
    .fast_valid        (fast_valid),
    .fast_taken        (fast_taken),
    .fast_pick         (u_data.fast_pick),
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

bind zf_tag_pipe zf_tag_pipe_slot_checker u_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(slot_valid_q),
    .t_hit(u_queues.t_hit_q),
    .t_slot(u_queues.t_job_q.hit_slot),
    .s4_hit(u_queues.s4_hit_q),
    .s4_slot(u_queues.s4_job_q.hit_slot),
    .job_push(u_queues.job_push),
    .job_push_slot({
      u_queues.job_push_data[2].hit_slot,
      u_queues.job_push_data[1].hit_slot,
      u_queues.job_push_data[0].hit_slot
    }),
    .job_pop(job_valid && job_ready),
    .job_pop_slot(job_head.hit_slot),
    .growth_push({
      u_queues.open_push[1] && u_queues.ctx_push_data[1].kind == zf_tag_pipe_pkg::CTX_GROWTH,
      u_queues.open_push[0] && u_queues.ctx_push_data[0].kind == zf_tag_pipe_pkg::CTX_GROWTH
    }),
    .growth_push_slot({
      u_queues.ctx_push_data[1].job.hit_slot, u_queues.ctx_push_data[0].job.hit_slot
    }),
    .growth_pop(u_queues.ctx_pop && u_queues.ctx_head.kind == zf_tag_pipe_pkg::CTX_GROWTH),
    .growth_pop_slot(u_queues.ctx_head.job.hit_slot),
    .data_busy(!job_ready),
    .data_slot(u_data.job_q.hit_slot),
    .track_push(u_data.track_push),
    .track_push_slot(u_data.track_in.hit_slot),
    .track_pop(u_data.track_pop),
    .track_pop_slot(u_data.track_head.hit_slot),
    .djob_push(u_data.djob_push),
    .djob_push_slot(u_data.dcmd_job.hit_slot),
    .djob_pop(u_data.djob_pop),
    .djob_pop_slot(u_data.djob_head.hit_slot)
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
    .PUSHES(PUSHES),
    .WIDTH ($bits(T))
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .push     (push),
    .push_data(push_data),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .pop_data (pop_data),
    .space    (space)
);

bind zf_tag_pipe zf_tag_pipe_write_checker u_write_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .pass      (s4_valid_q),
    .set       (u_write.op.set),
    .walked    (u_write.op.walked),
    .granted   (u_write.op.ptrs),
    .row       (u_write.row),
    .walk_count(u_write.walk.count),
    .walk_node (u_write.walk.node),
    .walk_data (u_write.walk.data),
    .row_out   (u_write.row_out),
    .row_write (u_write.row_write),
    .node_write(u_write.node_write),
    .node_index(u_write.node_index),
    .node_data (u_write.node_data),
    .ptr_write (u_write.ptr_write),
    .ptr_data  (u_write.ptr_data),
    .ptr_size  (u_write.op.kind == zf_tag_pipe_pkg::OPK_COMMIT ? u_write.op.size : zf_pkg::SIZE_RAW),
    .free_valid(u_write.free_valid),
    .free_data (u_write.free_data)
);
