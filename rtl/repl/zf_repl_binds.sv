// Replacement engine checker bindings

bind zf_repl zf_repl_checker #(
    .OWED_W  (OWED_W),
    .ERRORS_W(zf_repl_pkg::ERRORS_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .reclaim_valid     (reclaim.reclaim_valid),
    .reclaim_ready     (reclaim.reclaim_ready),
    .victim_valid      (repl.victim_valid),
    .victim_id         (repl.victim.tag_id),
    .victim_index      (repl.victim.pending),
    .pending           (repl.pending),
    .lookup_id         (lookup_id),
    .lookup_hit        (pending_hit),
    .op_valid          (repl.op_valid),
    .op_ready          (repl.op_ready),
    .op_kind           (repl.op.kind),
    .trailing          (u_seq.trailing_q),
    .front_ticks       (u_seq.front_ticks),
    .front_waiting     (u_seq.front_waiting_q),
    .pool_count        (pool_count),
    .corrected_owed    (corrected_owed_q),
    .uncorrectable_owed(uncorrectable_owed_q)
);

bind zf_repl_lists zf_repl_lists_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .change       (change),
    .heads        (heads),
    .lists        (list_q),
    .slow_apply   (slow_apply),
    .ref_valid    (ref_valid),
    .ref_applying (ref_applying),
    .sweeping     (sweeping),
    .sweep_reading(sweep_reading),
    .floor        (floor_q)
);

bind zf_repl_ram_group zf_repl_ram_group_checker #(
    .READS (READS),
    .DEPTH (DEPTH),
    .FILL_W(FILL_W)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_valid (rd_valid),
    .rd_grant (rd_grant),
    .rd_id    (rd_id),
    .bank_read(bank_read),
    .fill     (fill_q)
);

bind zf_repl_tags zf_repl_tags_checker #(
    .OUTPUTS(OUTPUTS),
    .OUT_W  (OUT_W)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .search_step(search_step),
    .pick       (pick),
    .pick_half  (pick_id[0]),
    .head_valid (head_valid),
    .head       (head),
    .head_pop   (head_pop),
    .offer_read (offer_read_q),
    .out_count  (out_count_q)
);
