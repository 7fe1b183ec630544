// Tag pipeline

module zf_tag_pipe
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

          zf_lookup_if.tag_pipe   lookup,
          zf_complete_if.tag_pipe complete,
          zf_tag_miss_if.tag_pipe miss,
          zf_release_if.client    alloc,
          zf_node_if.tag_pipe     node,
          zf_repl_if.tag_pipe     repl,
          zf_recomp_if.tag_pipe   recomp,
          zf_data_port_if.client  data,
          zf_ctrl_if.unit         ctrl
);


  // Initialization
  logic                                    init_busy_q;
  logic               [     SET_ROW_W-1:0] init_row_q;

  // Stages
  logic                                    s1_valid_q;
  zf_tp_op_t                               s1_op_q;
  logic                                    s1_ptr_q;
  logic                                    s2_valid_q;
  zf_tp_op_t                               s2_op_q;
  zf_tp_row_t                              s2_row_q;
  logic               [          WAYS-1:0] s2_entry_double_q;
  logic                                    s2_header_double_q;
  logic                                    s2_single_q;
  logic                                    s2_advance;
  logic                                    s3_valid_q;
  zf_tp_op_t                               s3_op_q;
  zf_tp_row_t                              s3_row_q;
  logic               [          WAYS-1:0] s3_entry_double_q;
  logic                                    s3_header_double_q;
  logic                                    s3_single_q;
  logic                                    s3_early_want_q;
  zf_tag_id_t                              s3_early_id_q;
  zf_tp_found_t                            s3_found;
  logic                                    s4_valid_q;
  zf_tp_op_t                               s4_op_q;
  zf_tp_row_t                              s4_row_q;
  logic               [          WAYS-1:0] s4_entry_double_q;
  logic                                    s4_header_double_q;
  logic                                    s4_single_q;
  logic                                    s4_bounce_q;
  logic                                    s4_fast_q;
  zf_tp_found_t                            s4_found_q;
  zf_node_t           [MAX_NODES_PER_SET-1:0] s4_nodes_q;
  zf_tag_id_t                              claim_id;

  // Set RAM
  zf_tp_row_t                              rd_row;
  logic               [          WAYS-1:0] rd_entry_single;
  logic               [          WAYS-1:0] rd_entry_double;
  logic                                    rd_header_single;
  logic                                    rd_header_double;
  logic                                    row_wr_en;
  zf_tp_row_t                              row_wr;

  // Row and node writes, one cycle behind the write stage
  logic                                    wr_valid_q;
  zf_set_t                                 wr_set_q;
  logic                                    row_write_q;
  zf_tp_row_t                              row_data_q;
  logic                                    node_write_q;
  zf_node_t                                node_index_q;
  zf_link_node_t                           node_data_q;

  // Pointer RAM
  logic                                    ptr_en;
  logic                                    ptr_we;
  zf_tag_id_t                              ptr_addr;
  zf_seg_ptrs_t                            ptr_wdata;
  zf_seg_ptrs_t                            ptr_rdata;
  zf_seg_ptrs_t                            ptr_raw;
  logic               [SEGS_PER_BLOCK-1:0] ptr_single;
  logic                                    ptr_read_q;
  logic               [  COUNT_STEP_W-1:0] ptr_corrected;
  logic               [SEGS_PER_BLOCK-1:0] ptr_double;
  logic               [SEGS_PER_BLOCK-1:0] ptr_clean;

  // Link RAM banks and walkers
  logic               [     TAG_BANKS-1:0] link_en;
  logic               [     TAG_BANKS-1:0] link_we;
  logic               [    LINK_ROW_W-1:0] link_addr           [TAG_BANKS];
  zf_link_node_t                           link_rdata          [TAG_BANKS];
  logic               [SLOTS_PER_NODE-1:0] link_entry_single   [TAG_BANKS];
  logic               [SLOTS_PER_NODE-1:0] link_entry_double   [TAG_BANKS];
  logic               [     TAG_BANKS-1:0] link_single;
  logic               [     TAG_BANKS-1:0] link_double;
  logic               [     TAG_BANKS-1:0] walk_rd_req;
  logic               [    LINK_ROW_W-1:0] walk_rd_row         [TAG_BANKS];
  logic               [     TAG_BANKS-1:0] walk_rd_grant;
  logic               [     TAG_BANKS-1:0] walk_start;
  logic               [     TAG_BANKS-1:0] walker_busy;
  zf_tp_walk_t                             walker_walk         [TAG_BANKS];
  zf_tp_walk_t                             walker_walk_next    [TAG_BANKS];
  logic               [     TAG_BANKS-1:0] walker_walking;
  logic               [     TAG_BANKS-1:0] walker_wait;
  logic               [     TAG_BANKS-1:0] enter_req;
  logic               [     TAG_BANKS-1:0] enter_grant;
  zf_tp_op_t                               enter_op            [TAG_BANKS];
  zf_tp_row_t                              enter_row           [TAG_BANKS];
  logic               [     TAG_BANKS-1:0] enter_row_single;
  logic               [     TAG_BANKS-1:0] walker_early_req;
  zf_tag_id_t                              walker_early_id     [TAG_BANKS];
  logic                                    walker_enter;
  logic               [    TAG_BANK_W-1:0] enter_bank;
  logic               [     TAG_BANKS-1:0] walk_on;
  logic               [     TAG_BANKS-1:0] victim_hold;
  logic               [     TAG_BANKS-1:0] maint_hold;
  zf_tag_id_t                              victim_hold_id      [TAG_BANKS];
  logic               [     TAG_BANKS-1:0] park;
  logic               [     TAG_BANKS-1:0] release_slot;
  logic               [     TAG_BANKS-1:0] slot_open_resp;
  logic               [     TAG_BANKS-1:0] slot_ptrs_valid;
  logic                                    walk_begin;
  logic                                    fill_walk;
  logic                                    fill_victim_way;
  logic                                    s2_ways_full;
  logic                                    walk_lookup;
  logic               [   CHAIN_SLOTS-1:0] partial_hit;

  // Pointer reads one cycle ahead of the write stage
  logic                                    primary_hit;
  logic               [         WAY_W-1:0] primary_way;
  logic                                    s2_early_want;
  zf_tag_id_t                              s2_early_id;
  logic                                    edit_ptr_busy;
  logic                                    ptr_access_q;
  logic                                    ptr_write_q;
  zf_tag_id_t                              ptr_id_q;
  zf_seg_ptrs_t                            ptr_data_q;
  logic                                    early_fire;
  zf_tag_id_t                              early_id;
  logic                                    early_valid_q;
  zf_tag_id_t                              early_id_q;
  logic                                    early_hit;
  zf_mshr_match_t                          w_query;

  // Issue
  logic                                    issue;
  zf_tp_op_t                               pick_op;
  logic                                    pick_ptr;
  logic                                    pick_ptr_read;
  logic                                    replay_pop;
  logic                                    s2_walk_ok;
  logic                                    edit_park_ok;
  logic                                    s3_bounce_q;
  zf_set_t                                 walker_set          [TAG_BANKS];
  logic                                    credit_ok;
  logic                                    ptr_port_free;
  logic                                    node_write_busy;
  logic                                    locate_go;
  zf_node_t                                locate_node;
  zf_set_t                                 link_set            [TAG_BANKS];

  // Busy blocks: hit slots and MSHR holds
  logic               [     HIT_SLOTS-1:0] slot_valid_q;
  zf_tag_id_t                              slot_id_q           [HIT_SLOTS];
  logic               [         MSHRS-1:0] hold_valid_q;
  zf_tag_id_t                              hold_id_q           [    MSHRS];

  // Recompression in flight
  logic       [             RECOMP_JOBS-1:0] recomp_active_q;
  logic       [             RECOMP_JOBS-1:0] recomp_abort_q;
  zf_tag_id_t [             RECOMP_JOBS-1:0] recomp_id_q;

  // Spare link nodes, one per bank
  logic               [     TAG_BANKS-1:0] spare_valid_q;
  zf_node_t                                spare_q             [TAG_BANKS];
  logic                                    node_wait_q;
  logic               [    TAG_BANK_W-1:0] node_bank_q;
  logic                                    spare_take;
  logic               [    TAG_BANK_W-1:0] s4_bank;
  logic                                    node_release;
  logic                                    node_push;
  zf_node_t                                node_push_data;
  logic                                    grant_spare;
  logic                                    node_return_valid_q;
  zf_node_t                                node_return_q;
  logic                                    node_free_empty;

  // Requests whose lookup has had its tick
  logic               [(2**REQ_W)-1:0]     ticked_q;

  // Walks of the search and write stages
  logic               [    TAG_BANK_W-1:0] s3_walk_bank;
  logic               [    TAG_BANK_W-1:0] s4_walk_bank;
  zf_tp_walk_t                             s3_walk_q;
  zf_tp_walk_t                             s4_walk_q;

  // Write stage results
  zf_tp_walk_t                             s3_walk;
  zf_tp_walk_t                             w_walk;
  zf_tp_row_t                              w_row;
  logic                                    w_row_write;
  logic                                    w_node_write;
  zf_node_t                                w_node;
  zf_link_node_t                           w_node_data;
  logic                                    w_ptr_write;
  logic                                    w_ptr_read;
  zf_tag_id_t                              w_ptr_id;
  zf_seg_ptrs_t                            w_ptr_data;
  logic                                    w_repl;
  zf_repl_op_t                             w_repl_op;
  logic                                    w_complete;
  zf_complete_t                            w_complete_data;
  logic                                    w_open;
  zf_mshr_open_t                           w_open_data;
  zf_tp_ctx_t                              w_ctx;
  logic                                    w_install_resp;
  zf_install_resp_t                        w_install_resp_data;
  logic                                    w_start_resp;
  zf_recomp_started_t                      w_start_resp_data;
  logic                                    w_commit_resp;
  zf_recomp_done_t                         w_commit_resp_data;
  logic                                    w_free;
  zf_seg_free_t                            w_free_data;
  logic                                    w_node_free;
  zf_node_t                                w_node_free_data;
  logic                                    w_replay;
  zf_tp_op_t                               w_replay_op;
  logic                                    w_park;
  logic                                    w_park_open;
  zf_tp_op_t                               w_park_op;
  logic                                    w_release;
  logic                                    w_walk_on;
  logic                                    w_hit;
  zf_tp_job_t                              w_job;
  logic                                    w_job_open;
  zf_tag_id_t                              w_hit_id;
  zf_tag_entry_t                           w_hit_entry;
  logic                                    w_hold_clear;
  logic                                    w_recomp_set;
  logic                                    w_recomp_clear;
  logic       [             RECOMP_JOBS-1:0] w_recomp_abort;
  logic                                    w_err;
  zf_err_event_t                           w_err_data;
  logic                                    w_pointer_error;
  logic               [  SEGS_PER_BLOCK-1:0] w_leak;
  zf_count_steps_t                         w_count;

  // Queues
  logic                                    replay_valid;
  zf_tp_op_t                               replay_head;
  logic                                    job_valid;
  logic                                    job_ready;
  zf_tp_job_t                              job_head;
  logic                                    park_ptrs_valid;
  logic                                    park_ptrs_dropped;
  logic               [    TAG_BANK_W-1:0] park_bank;
  logic                                    side_resp;
  logic               [    TAG_BANK_W-1:0] side_bank;
  logic                                    ptr_slot_free;
  logic               [    HIT_SLOT_W-1:0] ptr_slot_index;
  logic                                    open_slot_free;
  logic               [    HIT_SLOT_W-1:0] open_slot_index;
  logic                                    hold_set;
  zf_mshr_idx_t                            hold_mshr;
  zf_tag_id_t                              hold_id;
  logic                                    open_pending;
  logic                                    jobs_pending;
  logic                                    queues_empty;

  // Data unit
  logic                                    write_done;
  zf_req_idx_t                             write_done_req;
  logic                                    write_done_error;
  logic                                    write_err_valid;
  logic                                    write_err_ready;
  zf_err_event_t                           write_err;
  logic               [     HIT_SLOTS-1:0] slot_done;
  logic                                    data_idle;
  logic                                    job_queue_empty;
  logic                                    ctx_job_push;
  logic                                    answer_push;
  zf_tp_answer_t                           answer;
  zf_count_steps_t                         ctx_count;
  logic                                    s3_fast_q;
  logic                                    fast_walk;
  zf_tag_entry_t                           fast_walk_entry;
  logic                                    fast_select;
  logic                                    fast_valid;
  logic                                    fast_ready;
  logic                                    fast_clean;
  logic                                    fast_taken;
  zf_tp_job_t                              fast_job;
  logic                                    data_drop_valid;
  logic                                    data_drop_ready;
  zf_tp_op_t                               data_drop_op;
  logic               [    HIT_SLOT_W-1:0] free_slot;
  logic                                    free_slot_valid;
  zf_count_steps_t                         count_q;
  logic               [PENDING_VICTIMS-1:0] pending_valid_q;
  logic                                    wake_q;

  // ---------------------------------------------------------------------------

  // Clear the set RAM after reset and on a whole-slice reinitialization
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (ctrl.cmd.reinit) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == SET_ROW_W'(SETS_PER_BANK - 1)) init_busy_q <= 1'b0;
    end
  end

  // Block that the write stage may take in this cycle, named from flops alone, because the victim
  // search takes the busy answer in the same cycle
  always_comb begin
    logic [WAY_W-1:0] chain_pos;
    chain_pos = WAY_W'(s4_found_q.claim_pos - POS_W'(WAYS));
    claim_id = tag_id_primary(s4_op_q.set, s4_found_q.claim_pos[WAY_W-1:0]);
    if (s4_found_q.claim_pos >= POS_W'(WAYS)) begin
      claim_id = tag_id_chained(s4_nodes_q[chain_pos[WAY_W-1:1]], chain_pos[0]);
    end
  end

  // Busy checks
  always_comb begin
    repl.busy = 1'b0;
    for (int unsigned i = 0; i < HIT_SLOTS; i++) begin
      if (slot_valid_q[i] && slot_id_q[i] == repl.busy_id) repl.busy = 1'b1;
    end
    for (int unsigned i = 0; i < MSHRS; i++) begin
      if (hold_valid_q[i] && hold_id_q[i] == repl.busy_id) repl.busy = 1'b1;
    end
    if (s4_valid_q && s4_found_q.claim && claim_id == repl.busy_id) repl.busy = 1'b1;
    for (int unsigned b = 0; b < TAG_BANKS; b++) begin
      if (victim_hold[b] && victim_hold_id[b] == repl.busy_id) repl.busy = 1'b1;
      if (maint_hold[b] && enter_op[b].victim_id == repl.busy_id) repl.busy = 1'b1;
    end
  end

  // A maintenance step parked on its block keeps that block out of the victim search
  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_maint_hold
    assign maint_hold[b] = walker_busy[b] && enter_op[b].kind == OPK_LOOKUP && enter_op[b].second;
  end



  // ---------------------------------------------------------------------------
  // Issue

  zf_tag_pipe_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (lookup),
      .miss           (miss),
      .repl           (repl),
      .recomp         (recomp),
      .replay_valid   (replay_valid),
      .replay_head    (replay_head),
      .walker_wait    (walker_wait != '0),
      .init_busy      (init_busy_q),
      .s1_valid       (s1_valid_q),
      .s1_set         (s1_op_q.set),
      .s2_valid       (s2_valid_q),
      .s2_op          (s2_op_q),
      .s2_advance     (s2_advance),
      .s3_valid       (s3_valid_q),
      .s3_op          (s3_op_q),
      .s4_valid       (s4_valid_q),
      .s4_op          (s4_op_q),
      .row_write      (row_write_q),
      .row_set        (wr_set_q),
      .walker_busy    (walker_busy),
      .walker_set     (walker_set),
      .credit_ok      (credit_ok),
      .ptr_port_free  (ptr_port_free),
      .walk_rd_req    (walk_rd_req),
      .node_write     (node_write_busy),
      .node_write_node(node_index_q),
      .link_set       (link_set),
      .link_node      (link_rdata),
      .link_entry_bad (link_entry_double),
      .issue          (issue),
      .pick_op        (pick_op),
      .pick_ptr       (pick_ptr),
      .pick_ptr_read  (pick_ptr_read),
      .replay_pop     (replay_pop),
      .s2_walk_ok     (s2_walk_ok),
      .s4_park_ok     (edit_park_ok),
      .locate_go      (locate_go),
      .locate_node    (locate_node)
  );

  // Leave the pointer RAM to the early reads of lookups and walks in flight
  assign edit_ptr_busy = s4_valid_q && (w_ptr_write || (w_ptr_read && !early_hit));

  // Ask the MSHR file from the set read stage, so that its answer reaches the write stage
  assign miss.query_valid = s1_valid_q && s1_op_q.kind == OPK_LOOKUP;
  assign miss.query.block = block_of(s1_op_q.tag, s1_op_q.set);
  assign ptr_port_free = !ptr_access_q;
  assign node_write_busy = node_write_q;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_link_set
    assign link_set[b] = link_rdata[b].set;
    assign walker_set[b] = enter_op[b].set;
  end

  // ---------------------------------------------------------------------------
  // Stage registers

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_advance || walker_enter;
      s4_valid_q <= s3_valid_q;
    end
  end

  // Decode the row in the read cycle, so that the compare stage starts from flops
  always_ff @(posedge clk) begin
    if (issue) begin
      s1_op_q  <= pick_op;
      s1_ptr_q <= pick_ptr;
      if (pick_op.kind == OPK_LOOKUP && ticked_q[pick_op.req]) s1_op_q.tick_sent <= 1'b1;
    end
    if (s1_valid_q) begin
      s2_op_q <= s1_op_q;
      if (s1_ptr_q) begin
        s2_op_q.id_ptrs <= ptr_rdata;
        s2_op_q.id_ptr_bad <= ptr_double;
      end
      s2_row_q <= rd_row;
      s2_entry_double_q <= rd_entry_double;
      s2_header_double_q <= rd_header_double;
      s2_single_q <= (rd_entry_single != '0) || rd_header_single;
    end
    if (s2_advance) begin
      s3_op_q <= s2_op_q;
      s3_row_q <= s2_row_q;
      s3_entry_double_q <= s2_entry_double_q;
      s3_header_double_q <= s2_header_double_q;
      s3_single_q <= s2_single_q;
      s3_early_want_q <= s2_early_want;
      s3_early_id_q <= s2_early_id;
    end else if (walker_enter) begin
      s3_op_q <= enter_op[enter_bank];
      s3_row_q <= enter_row[enter_bank];
      s3_entry_double_q <= '0;
      s3_header_double_q <= 1'b0;
      s3_single_q <= enter_row_single[enter_bank];
      s3_early_want_q <= walker_early_req[enter_bank];
      s3_early_id_q <= walker_early_id[enter_bank];
    end
    if (s3_valid_q) begin
      s4_op_q <= s3_op_q;
      s4_op_q.query_late <= 1'b0;
      // A walk that ended on the head entered before its MSHR answer, which arrives now
      if (s3_op_q.walked && s3_op_q.query_late) begin
        s4_op_q.query_hit  <= miss.query_resp.hit;
        s4_op_q.query_mshr <= miss.query_resp.mshr;
        s4_op_q.query_wb   <= miss.query_resp.write_back_pending;
      end
      s4_row_q <= s3_row_q;
      s4_entry_double_q <= s3_entry_double_q;
      s4_header_double_q <= s3_header_double_q;
      s4_single_q <= s3_single_q;
      s4_bounce_q <= s3_bounce_q;
      s4_fast_q <= s3_fast_q || fast_walk;
      s4_found_q <= s3_found;
      s4_nodes_q <= s3_walk.node;
    end
  end

  zf_tag_pipe_set_ram u_set_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (issue),
      .rd_set       (pick_op.set),
      .wr_en        (row_wr_en),
      .wr_set       (wr_set_q),
      .wr_row       (row_wr),
      .clear_en     (init_busy_q),
      .clear_row    (init_row_q),
      .rd_row       (rd_row),
      .entry_single (rd_entry_single),
      .entry_double (rd_entry_double),
      .header_single(rd_header_single),
      .header_double(rd_header_double)
  );

  // Register the row and node written by the write stage and write them in the next cycle, so
  // that the encoders and the RAM setup are off the write stage's path. Their bank stays busy
  // for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      wr_valid_q <= 1'b0;
      row_write_q <= 1'b0;
      node_write_q <= 1'b0;
    end else begin
      wr_valid_q <= s4_valid_q && (w_row_write || w_node_write);
      row_write_q <= s4_valid_q && w_row_write;
      node_write_q <= s4_valid_q && w_node_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q && (w_row_write || w_node_write)) wr_set_q <= s4_op_q.set;
    if (s4_valid_q && w_row_write) row_data_q <= w_row;
    if (s4_valid_q && w_node_write) begin
      node_index_q <= w_node;
      node_data_q  <= w_node_data;
    end
  end

  assign row_wr_en = row_write_q;
  assign row_wr = row_data_q;

  // Register the write stage's pointer access, because its decision comes too late in the cycle
  // for the RAM. No other operation can reach those tag IDs meanwhile, as they belong to its set.
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) ptr_access_q <= 1'b0;
    else ptr_access_q <= edit_ptr_busy;
  end

  always_ff @(posedge clk) begin
    if (edit_ptr_busy) begin
      ptr_write_q <= w_ptr_write;
      ptr_id_q <= w_ptr_id;
      ptr_data_q <= w_ptr_data;
    end
  end

  // Pointer RAM: the write stage access first, then the issue stage, then the early read
  always_comb begin
    ptr_en = 1'b0;
    ptr_we = 1'b0;
    ptr_addr = pick_op.tag_id;
    ptr_wdata = ptr_data_q;
    if (ptr_access_q) begin
      ptr_en   = 1'b1;
      ptr_we   = ptr_write_q;
      ptr_addr = ptr_id_q;
    end else if (pick_ptr_read) begin
      ptr_en = 1'b1;
    end else if (early_fire) begin
      ptr_en   = 1'b1;
      ptr_addr = early_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) early_valid_q <= 1'b0;
    else early_valid_q <= early_fire;
  end

  always_ff @(posedge clk) begin
    if (early_fire) early_id_q <= early_id;
  end

  // The write stage takes the early pointers when they belong to its hit
  assign early_hit = s4_valid_q && w_hit && early_valid_q && early_id_q == w_hit_id;

  // A raw read hit with early pointers is settled from flops, so that port A sees it at once. The
  // write stage reaches the same decision through its own search, and the checker
  // compares the two.
  always_ff @(posedge clk) begin
    if (s2_advance) begin
      s3_bounce_q <= walk_begin;
      s3_fast_q <= s2_op_q.kind == OPK_LOOKUP && s2_op_q.req_kind == REQ_READ && !s2_op_q.whole &&
          primary_hit && s2_row_q.way[primary_way].size >= SIZE_RAW && s2_entry_double_q == '0 &&
          !s2_header_double_q;
    end else if (walker_enter) begin
      s3_bounce_q <= 1'b0;
      s3_fast_q <= 1'b0;
    end
  end

  // A walked read whose matching chained entry has its pointers asked for in the search stage
  always_comb begin
    logic [CHAIN_LEN_W-2:0] last_node;
    logic walk_damaged;
    last_node = s3_walk.count[CHAIN_LEN_W-2:0] - 1'b1;
    fast_walk_entry = s3_walk.data[last_node].entry[s3_early_id_q.chained.slot];
    walk_damaged = 1'b0;
    for (int unsigned k = 0; k < MAX_NODES_PER_SET; k++) begin
      if (32'(k) < 32'(s3_walk.count)) begin
        if (s3_walk.link_double[k]) walk_damaged = 1'b1;
        for (int unsigned slot = 0; slot < SLOTS_PER_NODE; slot++) begin
          if (s3_walk.entry_double[k][slot] && s3_row_q.header.chain_valid[2*k+slot]) begin
            walk_damaged = 1'b1;
          end
        end
      end
    end
    fast_walk = s3_op_q.walked && !s3_op_q.second && s3_op_q.kind == OPK_LOOKUP &&
        s3_op_q.req_kind == REQ_READ && !s3_op_q.whole && s3_early_want_q &&
        tag_id_is_chained(s3_early_id_q) && s3_walk.count != '0 &&
        s3_early_id_q.chained.node == s3_walk.node[last_node] &&
        s3_row_q.header.chain_valid[{last_node, s3_early_id_q.chained.slot}] &&
        fast_walk_entry.valid && fast_walk_entry.tag == s3_op_q.tag &&
        fast_walk_entry.size >= SIZE_RAW && !walk_damaged;
  end

  // Dirty and incompressible bits of the walked entry do not matter to a read
  logic unused_walk_entry;
  assign unused_walk_entry = ^{fast_walk_entry.dirty, fast_walk_entry.incompressible};

  // The fast hit needs the early read to have taken place. It takes the stored pointers before
  // correction, so that the decoder is off the path to port A, and therefore only when both
  // pointers of its sector are free of errors. Any other hit goes through the job queue.
  assign fast_select = s4_valid_q && s4_fast_q && early_valid_q;
  assign fast_ready = fast_select && !w_query.hit && free_slot_valid;
  assign fast_clean = ptr_clean[{s4_op_q.sector, 1'b0}] && ptr_clean[{s4_op_q.sector, 1'b1}];
  assign fast_valid = fast_ready && fast_clean;

  always_comb begin
    fast_job = '0;
    fast_job.kind = JOB_RAW_READ;
    fast_job.req = s4_op_q.req;
    fast_job.hit_slot = free_slot;
    fast_job.size = SIZE_RAW;
    fast_job.sector = s4_op_q.sector;
    fast_job.critical = s4_op_q.critical;
    fast_job.ptrs = ptr_raw;
    fast_job.tag_id = early_id_q;
    fast_job.block = block_of(s4_op_q.tag, s4_op_q.set);
  end

  zf_tag_pipe_ptr_ram u_ptr_ram (
      .clk   (clk),
      .en    (ptr_en),
      .we    (ptr_we),
      .addr  (ptr_addr),
      .wdata (ptr_wdata),
      .rdata (ptr_rdata),
      .raw   (ptr_raw),
      .single(ptr_single),
      .double(ptr_double),
      .clean (ptr_clean)
  );

  // ---------------------------------------------------------------------------
  // Compare stage: hand chain walks to the bank's walker

  // A fill walks only up to a node with an empty slot, or up to the set-local victim when the
  // chain is full and the victim pointer is past the ways
  always_comb begin
    s2_ways_full = 1'b1;
    for (int unsigned w = 0; w < WAYS; w++) if (!s2_row_q.way[w].valid) s2_ways_full = 1'b0;
  end

  assign fill_victim_way = s2_op_q.kind == OPK_INSTALL && s2_op_q.install_kind == INSTALL_FILL &&
      s2_ways_full && s2_entry_double_q == '0 &&
      s2_row_q.header.len == CHAIN_LEN_W'(MAX_NODES_PER_SET) &&
      s2_row_q.header.victim < POS_W'(WAYS);
  assign fill_walk = (~s2_row_q.header.chain_valid & chain_slot_mask(s2_row_q.header.len)) != '0 ||
      (s2_row_q.header.len == CHAIN_LEN_W'(MAX_NODES_PER_SET) &&
       s2_row_q.header.victim >= POS_W'(WAYS));

  always_comb begin
    logic primary_free;
    walk_begin = 1'b0;
    walk_lookup = 1'b0;
    primary_hit = 1'b0;
    primary_way = '0;
    primary_free = 1'b0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (s2_row_q.way[w].valid && s2_row_q.way[w].tag == s2_op_q.tag) begin
        primary_hit = 1'b1;
        primary_way = WAY_W'(w);
      end
      if (!s2_row_q.way[w].valid) primary_free = 1'b1;
    end
    for (int unsigned p = 0; p < CHAIN_SLOTS; p++) begin
      partial_hit[p] = s2_row_q.header.chain_valid[p] &&
          s2_row_q.header.partial[p] == partial_tag(s2_op_q.tag);
    end
    if (s2_valid_q && s2_row_q.header.len != '0 && !s2_header_double_q &&
        s2_entry_double_q == '0) begin
      unique case (s2_op_q.kind)
        OPK_LOOKUP: begin
          // A whole-slice step visits every chained slot
          walk_begin  = s2_op_q.whole || (!primary_hit && partial_hit != '0);
          walk_lookup = !s2_op_q.whole;
        end
        OPK_INSTALL: begin
          walk_begin = s2_op_q.install_kind != INSTALL_FILL ?
              tag_id_is_chained(s2_op_q.tag_id) || !primary_free :
              !primary_free && (s2_op_q.walk_all || fill_walk);
        end
        default: walk_begin = tag_id_is_chained(s2_op_q.tag_id);
      endcase
    end
  end

  // A walk without a free walker goes on, and the write stage sends it round again
  assign s2_advance = s2_valid_q && !(walk_begin && s2_walk_ok);

  // A finished walk takes the search stage when the compare stage leaves it free
  always_comb begin
    enter_grant  = '0;
    enter_bank   = '0;
    walker_enter = 1'b0;
    for (int b = TAG_BANKS - 1; b >= 0; b--) begin
      if (enter_req[b] && !s2_advance) begin
        enter_grant  = '0;
        enter_grant[b] = 1'b1;
        enter_bank   = TAG_BANK_W'(b);
        walker_enter = 1'b1;
      end
    end
  end

  // Choose the pointers to read ahead: the hit's, and those of the way that the victim pointer
  // names for a fill into a full set. The read itself takes place in the search stage, so that
  // the pointers are on the RAM output in the write stage.
  always_comb begin
    s2_early_want = s2_op_q.kind == OPK_LOOKUP && primary_hit;
    s2_early_id = tag_id_primary(s2_op_q.set, primary_way);
    if (fill_victim_way) begin
      s2_early_want = 1'b1;
      s2_early_id = tag_id_primary(s2_op_q.set, s2_row_q.header.victim[WAY_W-1:0]);
    end
  end

  // The pointer reads of the write stage and of the issue stage go first; a hit without early
  // pointers reads them in the write stage
  assign early_fire = s3_valid_q && s3_early_want_q && !ptr_access_q && !pick_ptr_read;
  assign early_id = s3_early_id_q;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_link
    assign walk_start[b] = walk_begin && s2_walk_ok && set_bank(s2_op_q.set) == TAG_BANK_W'(b);
    assign walk_on[b] = s4_valid_q && w_walk_on && set_bank(s4_op_q.set) == TAG_BANK_W'(b);
    assign park[b] = s4_valid_q && w_park && set_bank(s4_op_q.set) == TAG_BANK_W'(b);
    assign release_slot[b] = s4_valid_q && w_release && set_bank(s4_op_q.set) == TAG_BANK_W'(b);
    assign slot_open_resp[b] = side_resp && side_bank == TAG_BANK_W'(b);
    assign slot_ptrs_valid[b] = park_ptrs_valid && park_bank == TAG_BANK_W'(b);

    // Node write from the write stage, then the walker, then the locate read
    always_comb begin
      link_en[b] = 1'b0;
      link_we[b] = 1'b0;
      link_addr[b] = walk_rd_row[b];
      walk_rd_grant[b] = 1'b0;
      if (node_write_q && node_index_q.bank == TAG_BANK_W'(b)) begin
        link_en[b]   = 1'b1;
        link_we[b]   = 1'b1;
        link_addr[b] = node_index_q.row;
      end else if (walk_rd_req[b]) begin
        link_en[b] = 1'b1;
        walk_rd_grant[b] = 1'b1;
      end else if (locate_go && locate_node.bank == TAG_BANK_W'(b)) begin
        link_en[b]   = 1'b1;
        link_addr[b] = locate_node.row;
      end
    end

    zf_tag_pipe_link_ram u_link (
        .clk         (clk),
        .en          (link_en[b]),
        .we          (link_we[b]),
        .addr        (link_addr[b]),
        .wdata       (node_data_q),
        .rdata       (link_rdata[b]),
        .entry_single(link_entry_single[b]),
        .entry_double(link_entry_double[b]),
        .link_single (link_single[b]),
        .link_double (link_double[b])
    );

    zf_tag_pipe_walker u_walker (
        .clk               (clk),
        .rst_n             (rst_n && !ctrl.cmd.reinit),
        .walk_start        (walk_start[b]),
        .walk_op           (s2_op_q),
        .walk_row          (s2_row_q),
        .walk_row_single   (s2_single_q),
        .walk_partial_hit  (partial_hit),
        .walk_lookup       (walk_lookup),
        .query_resp        (miss.query_resp),
        .park              (park[b]),
        .park_op           (w_park_op),
        .park_row          (s4_row_q),
        .park_wait_open    (w_park_open),
        .open_resp_valid   (slot_open_resp[b]),
        .open_resp_accepted(miss.open_resp.accepted),
        .park_ptrs_valid   (slot_ptrs_valid[b]),
        .park_ptrs         (ptr_rdata),
        .park_ptrs_bad     (ptr_double),
        .park_ptrs_dropped (park_ptrs_dropped),
        .link_rd_req       (walk_rd_req[b]),
        .link_rd_row       (walk_rd_row[b]),
        .link_rd_grant     (walk_rd_grant[b]),
        .link_rdata        (link_rdata[b]),
        .link_entry_single (link_entry_single[b]),
        .link_entry_double (link_entry_double[b]),
        .link_single       (link_single[b]),
        .link_double       (link_double[b]),
        .enter_req         (enter_req[b]),
        .enter_grant       (enter_grant[b]),
        .enter_op          (enter_op[b]),
        .enter_row         (enter_row[b]),
        .enter_row_single  (enter_row_single[b]),
        .early_req         (walker_early_req[b]),
        .early_id          (walker_early_id[b]),
        .release_slot      (release_slot[b]),
        .walk_on           (walk_on[b]),
        .victim_hold       (victim_hold[b]),
        .victim_id         (victim_hold_id[b]),
        .busy              (walker_busy[b]),
        .walking           (walker_walking[b]),
        .waiting           (walker_wait[b]),
        .walk              (walker_walk[b]),
        .walk_next         (walker_walk_next[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Search stage: searches over the set's positions

  // Copy the walk of each stage's bank into a register of the stage in every cycle, from the
  // walker's next walk and the bank of the operation that the stage holds next. The copy equals
  // the walker's walk in the cycle that reads it, and keeps the bank select off the search and
  // write stages.
  always_comb begin
    s3_walk_bank = set_bank(s3_op_q.set);
    if (s2_advance) s3_walk_bank = set_bank(s2_op_q.set);
    else if (walker_enter) s3_walk_bank = set_bank(enter_op[enter_bank].set);
    s4_walk_bank = s3_valid_q ? set_bank(s3_op_q.set) : set_bank(s4_op_q.set);
  end

  always_ff @(posedge clk) begin
    s3_walk_q <= walker_walk_next[s3_walk_bank];
    s4_walk_q <= walker_walk_next[s4_walk_bank];
  end

  assign s3_walk = s3_walk_q;

  zf_tag_pipe_search u_search (
      .op          (s3_op_q),
      .row         (s3_row_q),
      .entry_double(s3_entry_double_q),
      .walk        (s3_walk),
      .pending     (repl.pending),
      .slot_valid  (slot_valid_q),
      .slot_id     (slot_id_q),
      .hold_valid  (hold_valid_q),
      .hold_id     (hold_id_q),
      .search_id   (repl.busy_id),
      .search_live (repl.busy_live),
      .found       (s3_found)
  );

  // ---------------------------------------------------------------------------
  // Write stage

  // The walker keeps a walked operation's nodes until the write stage lets it go
  assign w_walk = s4_walk_q;

  // A walked lookup carries the MSHR answer that arrived during its walk
  always_comb begin
    w_query = miss.query_resp;
    if (s4_op_q.walked) begin
      w_query.hit = s4_op_q.query_hit;
      w_query.mshr = s4_op_q.query_mshr;
      w_query.write_back_pending = s4_op_q.query_wb;
    end
  end

  // Lowest free hit slot
  always_comb begin
    free_slot = '0;
    free_slot_valid = 1'b0;
    for (int i = HIT_SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid_q[i]) begin
        free_slot = HIT_SLOT_W'(i);
        free_slot_valid = 1'b1;
      end
    end
  end

  zf_tag_pipe_write u_write (
      .op              (s4_op_q),
      .row             (s4_row_q),
      .entry_double    (s4_entry_double_q),
      .header_double   (s4_header_double_q),
      .row_single      (s4_single_q),
      .bounce          (s4_bounce_q),
      .park_ok         (edit_park_ok),
      .early_valid     (early_valid_q),
      .early_id        (early_id_q),
      .early_ptrs      (ptr_rdata),
      .early_ptrs_bad  (ptr_double),
      .walk            (w_walk),
      .query_hit       (w_query.hit),
      .query_mshr      (w_query.mshr),
      .query_wb        (w_query.write_back_pending),
      .found           (s4_found_q),
      .free_slot_valid (free_slot_valid),
      .spare_valid     (spare_valid_q[s4_bank]),
      .spare           (spare_q[s4_bank]),
      .recomp_active   (recomp_active_q),
      .recomp_abort    (recomp_abort_q),
      .recomp_id       (recomp_id_q),
      .row_out         (w_row),
      .row_write       (w_row_write),
      .node_write      (w_node_write),
      .node_index      (w_node),
      .node_data       (w_node_data),
      .ptr_write       (w_ptr_write),
      .ptr_read        (w_ptr_read),
      .ptr_id          (w_ptr_id),
      .ptr_data        (w_ptr_data),
      .repl_valid      (w_repl),
      .repl_op         (w_repl_op),
      .complete_valid  (w_complete),
      .complete_data   (w_complete_data),
      .open_valid      (w_open),
      .open_data       (w_open_data),
      .ctx             (w_ctx),
      .install_valid   (w_install_resp),
      .install_data    (w_install_resp_data),
      .start_valid     (w_start_resp),
      .start_data      (w_start_resp_data),
      .commit_valid    (w_commit_resp),
      .commit_data     (w_commit_resp_data),
      .free_valid      (w_free),
      .free_data       (w_free_data),
      .node_free_valid (w_node_free),
      .node_free_data  (w_node_free_data),
      .spare_take      (spare_take),
      .replay_valid    (w_replay),
      .replay_op       (w_replay_op),
      .park            (w_park),
      .park_open       (w_park_open),
      .park_op         (w_park_op),
      .release_slot    (w_release),
      .walk_on         (w_walk_on),
      .hit             (w_hit),
      .job             (w_job),
      .job_open        (w_job_open),
      .hit_id          (w_hit_id),
      .hit_entry       (w_hit_entry),
      .hold_clear      (w_hold_clear),
      .recomp_set      (w_recomp_set),
      .recomp_clear    (w_recomp_clear),
      .recomp_set_abort(w_recomp_abort),
      .err_valid       (w_err),
      .err_data        (w_err_data),
      .pointer_error   (w_pointer_error),
      .leak            (w_leak),
      .count           (w_count)
  );

  // Busy marks, holds, recompression state and spare nodes
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      slot_valid_q <= '0;
      hold_valid_q <= '0;
      recomp_active_q <= '0;
      recomp_abort_q <= '0;
      spare_valid_q <= '0;
      node_wait_q <= 1'b0;
    end else begin
      // Mark before the releases, because an early hit can lose its slot to a pointer error at once
      if (s4_valid_q && w_hit) slot_valid_q[free_slot] <= 1'b1;
      for (int unsigned i = 0; i < HIT_SLOTS; i++) begin
        if (slot_done[i]) slot_valid_q[i] <= 1'b0;
      end
      if (ptr_slot_free) slot_valid_q[ptr_slot_index] <= 1'b0;
      if (open_slot_free) slot_valid_q[open_slot_index] <= 1'b0;
      // End a hold whose MSHR freed without an install. The strobe comes a
      // cycle after the free, so an open of the same MSHR sets its hold later.
      if (miss.mshr_free_valid) hold_valid_q[miss.mshr_free] <= 1'b0;
      if (hold_set) hold_valid_q[hold_mshr] <= 1'b1;
      if (s4_valid_q && w_hold_clear) hold_valid_q[s4_op_q.mshr] <= 1'b0;
      if (s4_valid_q && w_recomp_abort != '0) recomp_abort_q <= recomp_abort_q | w_recomp_abort;
      if (s4_valid_q && w_recomp_set) begin
        recomp_active_q[s4_op_q.slot] <= 1'b1;
        recomp_abort_q[s4_op_q.slot]  <= 1'b0;
      end
      if (s4_valid_q && w_recomp_clear) recomp_active_q[s4_op_q.slot] <= 1'b0;
      if (s4_valid_q && spare_take) spare_valid_q[s4_bank] <= 1'b0;
      if (node.node_req_valid && node.node_req_ready) node_wait_q <= 1'b1;
      if (node.node_grant_valid) begin
        node_wait_q <= 1'b0;
        if (grant_spare) spare_valid_q[node_bank_q] <= 1'b1;
      end
      if (node_release) spare_valid_q[s4_bank] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q && w_hit) slot_id_q[free_slot] <= w_hit_id;
    if (hold_set) hold_id_q[hold_mshr] <= hold_id;
    if (s4_valid_q && w_recomp_set) recomp_id_q[s4_op_q.slot] <= s4_op_q.tag_id;
    if (node.node_req_valid && node.node_req_ready) node_bank_q <= node.node_req.bank;
    if (node.node_grant_valid && grant_spare) spare_q[node_bank_q] <= node.node_grant.node;
    if (node_release) spare_q[s4_bank] <= w_node_free_data;
  end

  // Keep a released node as the spare of its bank, the set's own, so that it
  // is the next node taken. A spare still held goes back to the free list in
  // its place, on top of every older entry.
  assign s4_bank = set_bank(s4_op_q.set);
  assign node_release = s4_valid_q && w_node_free;
  assign node_push = node_release && spare_valid_q[s4_bank] && !spare_take;
  assign node_push_data = spare_q[s4_bank];

  // Return a granted node when a release has already filled its spare. The
  // grant was popped before that release reached the list.
  assign grant_spare = !spare_valid_q[node_bank_q] && !(node_release && s4_bank == node_bank_q);

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      node_return_valid_q <= 1'b0;
    end else if (node.node_grant_valid && !grant_spare) begin
      node_return_valid_q <= 1'b1;
    end else if (node.node_free_ready) begin
      node_return_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (node.node_grant_valid && !grant_spare) node_return_q <= node.node_grant.node;
  end

  // Mark a request whose lookup sent its tick, until its completion leaves with an outcome other
  // than a retry. A lookup sent round again then sends no second tick.
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      ticked_q <= '0;
    end else begin
      if (complete.complete_valid && complete.complete_ready &&
          complete.complete.outcome != OUTCOME_RETRY) begin
        ticked_q[complete.complete.req] <= 1'b0;
      end
      if (s4_valid_q && w_repl && w_repl_op.kind == REPL_TICK) ticked_q[s4_op_q.req] <= 1'b1;
    end
  end

  // Wake replayed installs when a block stops being busy or a pending victim returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      wake_q <= 1'b0;
    end else begin
      pending_valid_q <= repl.pending.valid;
      wake_q <= slot_done != '0 || ptr_slot_free || open_slot_free || (s4_valid_q && w_hold_clear) ||
          (pending_valid_q & ~repl.pending.valid) != '0;
    end
  end

  assign miss.install_wake = wake_q;

  // Keep one spare node per bank that has free nodes
  always_comb begin
    node.node_req_valid = 1'b0;
    node.node_req.bank  = '0;
    for (int b = TAG_BANKS - 1; b >= 0; b--) begin
      if (!spare_valid_q[b] && node.node_avail[b] && !node_wait_q && !init_busy_q &&
          node_free_empty && !node_return_valid_q) begin
        node.node_req_valid = 1'b1;
        node.node_req.bank  = TAG_BANK_W'(b);
      end
    end
  end

  assign node.node_grant_ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Pointer stage and output queues

  zf_tag_pipe_queues u_queues (
      .clk                (clk),
      .rst_n              (rst_n),
      .complete           (complete),
      .miss               (miss),
      .alloc              (alloc),
      .node               (node),
      .repl               (repl),
      .recomp             (recomp),
      .ctrl               (ctrl),
      .s4_valid           (s4_valid_q),
      .s4_op              (s4_op_q),
      .w_hit              (w_hit),
      .early_hit          (early_hit),
      .fast_taken         (fast_taken),
      .w_job              (w_job),
      .w_job_open         (w_job_open),
      .w_hit_id           (w_hit_id),
      .w_hit_entry        (w_hit_entry),
      .w_park             (w_park),
      .w_park_open        (w_park_open),
      .w_complete         (w_complete),
      .w_complete_data    (w_complete_data),
      .w_open             (w_open),
      .w_open_data        (w_open_data),
      .w_ctx              (w_ctx),
      .w_repl             (w_repl),
      .w_repl_op          (w_repl_op),
      .w_install_resp     (w_install_resp),
      .w_install_resp_data(w_install_resp_data),
      .w_start_resp       (w_start_resp),
      .w_start_resp_data  (w_start_resp_data),
      .w_commit_resp      (w_commit_resp),
      .w_commit_resp_data (w_commit_resp_data),
      .w_node_free        (node_push),
      .w_node_free_data   (node_push_data),
      .node_return_valid  (node_return_valid_q),
      .node_return        (node_return_q),
      .node_free_empty    (node_free_empty),
      .w_free             (w_free),
      .w_free_data        (w_free_data),
      .w_err              (w_err),
      .w_err_data         (w_err_data),
      .w_pointer_error    (w_pointer_error),
      .w_leak             (w_leak),
      .w_replay           (w_replay),
      .w_replay_op        (w_replay_op),
      .free_slot          (free_slot),
      .ptr_rdata          (ptr_rdata),
      .ptr_double         (ptr_double),
      .write_done         (write_done),
      .write_done_req     (write_done_req),
      .write_done_error   (write_done_error),
      .write_err_valid    (write_err_valid),
      .write_err_ready    (write_err_ready),
      .write_err          (write_err),
      .drop_valid         (data_drop_valid),
      .drop_ready         (data_drop_ready),
      .drop_op            (data_drop_op),
      .replay_valid       (replay_valid),
      .replay_pop         (replay_pop),
      .replay_head        (replay_head),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_head           (job_head),
      .job_queue_empty    (job_queue_empty),
      .ctx_job_push       (ctx_job_push),
      .answer_push        (answer_push),
      .answer             (answer),
      .hold_valid         (hold_valid_q),
      .ctx_count          (ctx_count),
      .credit_ok          (credit_ok),
      .park_ptrs_valid    (park_ptrs_valid),
      .park_ptrs_dropped  (park_ptrs_dropped),
      .park_bank          (park_bank),
      .side_resp          (side_resp),
      .side_bank          (side_bank),
      .ptr_slot_free      (ptr_slot_free),
      .ptr_slot_index     (ptr_slot_index),
      .open_slot_free     (open_slot_free),
      .open_slot_index    (open_slot_index),
      .hold_set           (hold_set),
      .hold_mshr          (hold_mshr),
      .hold_id            (hold_id),
      .open_pending       (open_pending),
      .jobs_pending       (jobs_pending),
      .queues_empty       (queues_empty)
  );

  // ---------------------------------------------------------------------------
  // Hit data on port A

  zf_tag_pipe_data u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job_head),
      .job_queue_empty (job_queue_empty && !ctx_job_push),
      .answer_push     (answer_push),
      .answer          (answer),
      .fast_select     (fast_select),
      .fast_ready      (fast_ready),
      .fast_clean      (fast_clean),
      .fast_job        (fast_job),
      .fast_taken      (fast_taken),
      .cmd_valid       (data.cmd_valid),
      .cmd_ready       (data.cmd_ready),
      .cmd             (data.cmd),
      .rsp_valid       (data.rsp_valid),
      .rsp_ready       (data.rsp_ready),
      .rsp             (data.rsp),
      .wbuf_req_valid  (lookup.wbuf_req_valid),
      .wbuf_req_ready  (lookup.wbuf_req_ready),
      .wbuf_req        (lookup.wbuf_req),
      .wbuf_data_valid (lookup.wbuf_data_valid),
      .wbuf_data_ready (lookup.wbuf_data_ready),
      .wbuf_data       (lookup.wbuf_data),
      .hit_data_valid  (complete.hit_data_valid),
      .hit_data_ready  (complete.hit_data_ready),
      .hit_data        (complete.hit_data),
      .block_data_valid(miss.block_data_valid),
      .block_data_ready(miss.block_data_ready),
      .block_data      (miss.block_data),
      .write_done      (write_done),
      .write_done_req  (write_done_req),
      .write_done_error(write_done_error),
      .slot_done       (slot_done),
      .write_err_valid (write_err_valid),
      .write_err_ready (write_err_ready),
      .write_err       (write_err),
      .drop_valid      (data_drop_valid),
      .drop_ready      (data_drop_ready),
      .drop_op         (data_drop_op),
      .idle            (data_idle)
  );

  // ---------------------------------------------------------------------------
  // Status and counters

  // Count pointers corrected by the read of the last cycle
  always_ff @(posedge clk) begin
    if (!rst_n) ptr_read_q <= 1'b0;
    else ptr_read_q <= ptr_en && !ptr_we;
  end

  assign ptr_corrected = ptr_read_q ? COUNT_STEP_W'($countones(ptr_single)) : '0;

  // Add the counts of taken opens, corrected pointers and masked-write errors to those of the
  // write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
        count_q[i] <= (s4_valid_q ? w_count[i] : '0) + ctx_count[i];
      end
      count_q[CNT_CORRECTED_ERRORS] <= (s4_valid_q ? w_count[CNT_CORRECTED_ERRORS] : '0)
          + ctx_count[CNT_CORRECTED_ERRORS] + ptr_corrected;
      if (write_err_valid && write_err_ready) begin
        count_q[CNT_UNCORRECTABLE_ERRORS] <= (s4_valid_q ? w_count[CNT_UNCORRECTABLE_ERRORS] : '0)
            + ctx_count[CNT_UNCORRECTABLE_ERRORS] + COUNT_STEP_W'(1);
      end
    end
  end

  assign ctrl.count = count_q;

  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = !init_busy_q;
    ctrl.status.drained = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q &&
        walker_busy == '0 && !replay_valid && data_idle && !open_pending && slot_valid_q == '0 &&
        queues_empty && !wr_valid_q && !ptr_access_q && !node_wait_q && !node_return_valid_q;
  end

  // Unused parts of the interfaces
  logic unused;
  assign unused = ^{walker_walking, ctrl.cfg, ctrl.cmd.pause, ctrl.cmd.drain};

endmodule
