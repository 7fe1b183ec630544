// Replacement pool membership checker binding

bind zf_repl zf_repl_member_checker #(
    .ERRORS_W(zf_repl_pkg::ERRORS_W)
) u_member_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .op_valid     (repl.op_valid),
    .op_ready     (repl.op_ready),
    .op           (repl.op),
    .victim_valid (repl.victim_valid),
    .victim_ready (repl.victim_ready),
    .victim_id    (repl.victim.tag_id),
    .pool_count   (pool_count),
    .pending      (repl.pending),
    .idle         (engine_idle),
    .slow_valid   (slow_valid),
    .slow_id      (u_lists.slow_id),
    .slow_listed  (u_lists.slow_listed),
    .pending_hit  (pending_hit),
    .uncorrectable(uncorrectable)
);
