// Replacement engine checker binding

bind zf_repl zf_repl_checker #(
    .NEXT_SLOTS(NEXT_SLOTS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .op_valid     (op_valid),
    .op_ready     (op_ready),
    .op           (op),
    .victim_valid (victim_valid),
    .victim_ready (victim_ready),
    .victim       (victim),
    .reclaim_valid(reclaim_valid),
    .reclaim_ready(reclaim_ready),
    .offer_valid  (offer_valid),
    .offer_ready  (offer_ready),
    .offer        (offer),
    .errlog_valid (errlog_valid),
    .errlog_ready (errlog_ready),
    .errlog       (errlog),
    .idle         (state_q == ST_IDLE),
    .fill_pending (fill_q),
    .fill_pool    (fill_pool_q),
    .pending_valid(pending_valid_q),
    .pending_id   (pending_id_q),
    .head         (head_q),
    .second       (second_q),
    .third        (third_q),
    .tail         (tail_q),
    .pool_count   (count_q),
    .backlog      (backlog_q),
    .next_grant   (next_grant),
    .next_id      (next_id_q)
);
