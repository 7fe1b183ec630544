// Pool movement probes

// Removal of the slow operation's tag from the middle of its list
bind zf_repl zf_top_pool_probe u_pool_probe_remove (
    .clk      (clk),
    .valid    (rst_n && !clear && u_lists.slow_unlink),
    .kind     (3'd5),
    .tag_id   (16'(u_lists.slow_id)),
    .pool_from(3'(u_lists.link_pool)),
    .pool_to  (3'd4)
);

// List changes, one probe per change slot
bind zf_repl zf_top_pool_probe u_pool_probe_change_0 (
    .clk      (clk),
    .valid    (rst_n && !clear && u_lists.work[0].valid && (u_lists.work[0].unlink || u_lists.work[0].append)),
    .kind     (!u_lists.work[0].unlink ?
                   ((u_seq.op_turn && u_seq.front_kind == zf_pkg::REPL_VICTIM_REFUSED) ? 3'd6 : 3'd0) :
               !u_lists.work[0].append ? 3'd4 :
               u_seq.search_run ? (u_search.rotate ? 3'd3 : 3'd7) :
               u_lists.work[0].dest < u_lists.work[0].source ? 3'd2 : 3'd1),
    .tag_id   (16'(u_lists.work[0].tag_id)),
    .pool_from(u_lists.work[0].unlink ? 3'(u_lists.work[0].source) : 3'd4),
    .pool_to  (u_lists.work[0].append ? 3'(u_lists.work[0].dest) : 3'd4)
);

bind zf_repl zf_top_pool_probe u_pool_probe_change_1 (
    .clk      (clk),
    .valid    (rst_n && !clear && u_lists.work[1].valid && (u_lists.work[1].unlink || u_lists.work[1].append)),
    .kind     (!u_lists.work[1].unlink ?
                   ((u_seq.op_turn && u_seq.front_kind == zf_pkg::REPL_VICTIM_REFUSED &&
                     !(u_lists.slow_apply && u_lists.slow_kind == zf_repl_pkg::SLOW_REPLACE)) ?
                        3'd6 : 3'd0) :
               !u_lists.work[1].append ? 3'd4 :
               u_lists.work[1].dest < u_lists.work[1].source ? 3'd2 : 3'd1),
    .tag_id   (16'(u_lists.work[1].tag_id)),
    .pool_from(u_lists.work[1].unlink ? 3'(u_lists.work[1].source) : 3'd4),
    .pool_to  (u_lists.work[1].append ? 3'(u_lists.work[1].dest) : 3'd4)
);
