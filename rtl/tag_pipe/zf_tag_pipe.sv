// Tag pipeline

module zf_tag_pipe
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

          zf_lookup_if.tag_pipe   lookup,
    input logic                   lookup_whole,
    input logic                   lookup_critical,
          zf_complete_if.tag_pipe complete,
          zf_tag_miss_if.tag_pipe miss,
          zf_alloc_if.client      alloc,
          zf_node_if.tag_pipe     node,
          zf_repl_if.tag_pipe     repl,
          zf_recomp_if.tag_pipe   recomp,
          zf_data_port_if.client  data,
          zf_ctrl_if.unit         ctrl
);

  localparam int unsigned CREDITS = 8;
  localparam int unsigned SPACE_W = $clog2(2 * OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    SRC_REPLAY = 3'd0,
    SRC_WALKER = 3'd1,
    SRC_INSTALL = 3'd2,
    SRC_VICTIM = 3'd3,
    SRC_COMMIT = 3'd4,
    SRC_START = 3'd5,
    SRC_LOOKUP = 3'd6,
    SRC_NONE = 3'd7
  } src_e;

  // Initialization
  logic                                    init_busy_q;
  logic               [     SET_ROW_W-1:0] init_row_q;

  // Stages
  logic                                    s1_valid_q;
  zf_tp_op_t                               s1_op_q;
  logic                                    s1_ptr_q;
  logic                                    s2_valid_q;
  zf_tp_op_t                               s2_op_q;
  logic                                    s3_valid_q;
  zf_tp_op_t                               s3_op_q;
  zf_tp_row_t                              s3_row_q;
  logic               [          WAYS-1:0] s3_entry_double_q;
  logic                                    s3_header_double_q;
  logic                                    s3_single_q;

  // Set RAM
  zf_tp_row_t                              rd_row;
  logic               [          WAYS-1:0] rd_entry_single;
  logic               [          WAYS-1:0] rd_entry_double;
  logic                                    rd_header_single;
  logic                                    rd_header_double;
  logic                                    row_wr_en;
  zf_tp_row_t                              row_wr;

  // Pointer RAM
  logic                                    ptr_en;
  logic                                    ptr_we;
  zf_tag_id_t                              ptr_addr;
  zf_seg_ptrs_t                            ptr_wdata;
  zf_seg_ptrs_t                            ptr_rdata;
  logic               [SEGS_PER_BLOCK-1:0] ptr_single;
  logic               [SEGS_PER_BLOCK-1:0] ptr_double;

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
  logic               [     TAG_BANKS-1:0] reenter_valid;
  logic               [     TAG_BANKS-1:0] reenter_ready;
  zf_tp_op_t                               reenter_op          [TAG_BANKS];
  logic               [     TAG_BANKS-1:0] park;
  logic               [     TAG_BANKS-1:0] release_slot;
  logic               [     TAG_BANKS-1:0] slot_open_resp;
  logic               [     TAG_BANKS-1:0] slot_ptrs_valid;
  logic                                    walk_begin;
  zf_node_t                                walk_head;
  logic               [   CHAIN_LEN_W-1:0] walk_stop;
  logic                                    walk_early;

  // Issue
  src_e                                    pick;
  zf_tp_op_t                               pick_op;
  logic                                    issue;
  logic               [     TAG_BANKS-1:0] bank_busy;
  logic                                    credit_ok;
  logic                                    ptr_port_free;
  logic                                    victim_known;
  logic                                    commit_known;
  logic                                    start_known;
  zf_set_t                                 victim_set;
  zf_set_t                                 commit_set;
  zf_set_t                                 start_set;
  logic               [     TAG_BANKS-1:0] walker_pick;
  logic               [    TAG_BANK_W-1:0] walker_bank;

  // Located sets of chained tag IDs
  logic               [               2:0] located_q;
  zf_set_t                                 located_set_q       [        3];
  logic                                    locate_valid_q;
  logic               [               1:0] locate_src_q;
  logic               [    TAG_BANK_W-1:0] locate_bank_q;
  logic                                    locate_go;
  logic               [               1:0] locate_src;
  zf_node_t                                locate_node;

  // Busy blocks: hit slots and MSHR holds
  logic               [     HIT_SLOTS-1:0] slot_valid_q;
  zf_tag_id_t                              slot_id_q           [HIT_SLOTS];
  logic               [         MSHRS-1:0] hold_valid_q;
  zf_tag_id_t                              hold_id_q           [    MSHRS];

  // Recompression in flight
  logic                                    recomp_active_q;
  logic                                    recomp_abort_q;
  zf_tag_id_t                              recomp_id_q;

  // Spare link nodes, one per bank
  logic               [     TAG_BANKS-1:0] spare_valid_q;
  zf_node_t                                spare_q             [TAG_BANKS];
  logic                                    node_wait_q;
  logic               [    TAG_BANK_W-1:0] node_bank_q;
  logic                                    spare_take;

  // Write stage results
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
  logic                                    w_hit;
  zf_tp_job_t                              w_job;
  logic                                    w_job_open;
  zf_tag_id_t                              w_hit_id;
  zf_tag_entry_t                           w_hit_entry;
  logic                                    w_hold_clear;
  logic                                    w_recomp_set;
  logic                                    w_recomp_clear;
  logic                                    w_recomp_abort;
  logic                                    w_err;
  zf_err_event_t                           w_err_data;
  zf_count_steps_t                         w_count;

  // Pointer stage
  logic                                    s4_hit_q;
  zf_tp_job_t                              s4_job_q;
  logic                                    s4_job_open_q;
  zf_tag_id_t                              s4_id_q;
  zf_tp_op_t                               s4_op_q;
  zf_tag_entry_t                           s4_entry_q;
  logic                                    s4_park_q;
  logic                                    s4_park_open_q;
  logic               [    TAG_BANK_W-1:0] s4_bank_q;
  logic               [SEGS_PER_BLOCK-1:0] s4_bad;
  logic                                    s4_drop;
  logic                                    s4_job;
  logic                                    s4_complete;
  zf_complete_t                            s4_complete_data;
  logic                                    s4_open;
  zf_mshr_open_t                           s4_open_data;
  zf_tp_ctx_t                              s4_ctx;
  zf_tp_op_t                               s4_drop_op;

  // Queues
  logic               [               1:0] open_push;
  zf_mshr_open_t      [               1:0] open_push_data;
  zf_tp_ctx_t         [               1:0] ctx_push_data;
  logic               [       SPACE_W-1:0] open_space;
  logic                                    ctx_valid;
  zf_tp_ctx_t                              ctx_head;
  logic                                    ctx_pop;
  logic               [       SPACE_W-1:0] ctx_space;
  logic               [               3:0] complete_push;
  zf_complete_t       [               3:0] complete_push_data;
  logic               [       SPACE_W-1:0] complete_space;
  logic               [       SPACE_W-1:0] repl_space;
  logic               [       SPACE_W-1:0] install_space;
  logic               [       SPACE_W-1:0] start_space;
  logic               [       SPACE_W-1:0] commit_space;
  logic               [       SPACE_W-1:0] node_free_space;
  logic               [               1:0] free_push;
  zf_seg_free_t       [               1:0] free_push_data;
  logic               [       SPACE_W-1:0] free_space;
  logic               [               1:0] err_push;
  zf_err_event_t      [               1:0] err_push_data;
  logic               [       SPACE_W-1:0] err_space;
  logic               [               1:0] replay_push;
  zf_tp_op_t          [               1:0] replay_push_data;
  logic                                    replay_valid;
  zf_tp_op_t                               replay_head;
  logic               [       SPACE_W-1:0] replay_space;
  logic               [               1:0] job_push;
  zf_tp_job_t         [               1:0] job_push_data;
  logic                                    job_valid;
  logic                                    job_ready;
  zf_tp_job_t                              job_head;
  logic               [       SPACE_W-1:0] job_space;

  // Open answers
  logic                                    ctx_accept;
  logic                                    ctx_complete;
  zf_complete_t                            ctx_complete_data;
  logic                                    ctx_job;
  zf_tp_job_t                              ctx_job_data;
  logic                                    ctx_slot_free;

  // Data unit
  logic                                    write_done;
  zf_req_idx_t                             write_done_req;
  logic                                    write_done_error;
  logic                                    slot_done;
  logic               [    HIT_SLOT_W-1:0] slot_done_index;
  logic                                    data_idle;

  logic                                    s4_slot_free;
  logic               [    HIT_SLOT_W-1:0] free_slot;
  logic                                    free_slot_valid;
  zf_count_steps_t                         count_q;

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

  // Busy checks
  always_comb begin
    repl.busy = 1'b0;
    for (int unsigned i = 0; i < HIT_SLOTS; i++) begin
      if (slot_valid_q[i] && slot_id_q[i] == repl.busy_id) repl.busy = 1'b1;
    end
    for (int unsigned i = 0; i < MSHRS; i++) begin
      if (hold_valid_q[i] && hold_id_q[i] == repl.busy_id) repl.busy = 1'b1;
    end
  end



  // ---------------------------------------------------------------------------
  // Issue

  // One operation per link bank from set read to write stage, walks included
  always_comb begin
    for (int unsigned b = 0; b < TAG_BANKS; b++) begin
      bank_busy[b] = walker_busy[b] || (s1_valid_q && set_bank(s1_op_q.set) == TAG_BANK_W'(b)) ||
          (s2_valid_q && set_bank(s2_op_q.set) == TAG_BANK_W'(b)) ||
          (s3_valid_q && set_bank(s3_op_q.set) == TAG_BANK_W'(b));
    end
  end

  // Every queue keeps room for all operations that can still push
  assign credit_ok = complete_space >= SPACE_W'(CREDITS) && repl_space >= SPACE_W'(CREDITS) &&
      install_space >= SPACE_W'(CREDITS) && start_space >= SPACE_W'(CREDITS) &&
      commit_space >= SPACE_W'(CREDITS) && node_free_space >= SPACE_W'(CREDITS) &&
      free_space >= SPACE_W'(CREDITS) && err_space >= SPACE_W'(CREDITS) &&
      replay_space >= SPACE_W'(CREDITS) && open_space >= SPACE_W'(CREDITS) &&
      job_space >= SPACE_W'(CREDITS);

  assign ptr_port_free = !(w_ptr_write || w_ptr_read);

  assign victim_known = !tag_id_is_chained(repl.victim.tag_id) || located_q[0];
  assign commit_known = !tag_id_is_chained(recomp.commit.tag_id) || located_q[1];
  assign start_known = !tag_id_is_chained(recomp.start.tag_id) || located_q[2];
  assign victim_set = tag_id_is_chained(
      repl.victim.tag_id
  ) ? located_set_q[0] : repl.victim.tag_id.primary.set;
  assign commit_set = tag_id_is_chained(
      recomp.commit.tag_id
  ) ? located_set_q[1] : recomp.commit.tag_id.primary.set;
  assign start_set = tag_id_is_chained(
      recomp.start.tag_id
  ) ? located_set_q[2] : recomp.start.tag_id.primary.set;

  always_comb begin
    walker_pick = '0;
    walker_bank = '0;
    for (int b = TAG_BANKS - 1; b >= 0; b--) begin
      if (reenter_valid[b] && !(s1_valid_q && set_bank(
              s1_op_q.set
          ) == TAG_BANK_W'(b)) && !(s2_valid_q && set_bank(
              s2_op_q.set
          ) == TAG_BANK_W'(b)) && !(s3_valid_q && set_bank(
              s3_op_q.set
          ) == TAG_BANK_W'(b))) begin
        walker_pick = '0;
        walker_pick[b] = 1'b1;
        walker_bank = TAG_BANK_W'(b);
      end
    end
  end

  // Sources in priority order
  always_comb begin
    pick = SRC_NONE;
    pick_op = '0;
    if (init_busy_q) begin
      pick = SRC_NONE;
    end else if (replay_valid && !bank_busy[set_bank(replay_head.set)] && miss.query_ready) begin
      pick = SRC_REPLAY;
      pick_op = replay_head;
    end else if (walker_pick != '0 && miss.query_ready) begin
      pick = SRC_WALKER;
      pick_op = reenter_op[walker_bank];
    end else if (!credit_ok) begin
      pick = SRC_NONE;
    end else if (miss.install_valid && !bank_busy[set_bank(
            block_set(miss.install.block)
        )] && (ptr_port_free || miss.install.kind == INSTALL_FILL)) begin
      pick = SRC_INSTALL;
    end else if (repl.victim_valid && victim_known && !bank_busy[set_bank(
            victim_set
        )] && ptr_port_free) begin
      pick = SRC_VICTIM;
    end else if (recomp.commit_valid && commit_known && !bank_busy[set_bank(
            commit_set
        )] && ptr_port_free) begin
      pick = SRC_COMMIT;
    end else if (recomp.start_valid && start_known && !bank_busy[set_bank(
            start_set
        )] && ptr_port_free) begin
      pick = SRC_START;
    end else if (lookup.lookup_valid && !bank_busy[set_bank(
            block_set(lookup.lookup.block)
        )] && miss.query_ready) begin
      pick = SRC_LOOKUP;
    end
    unique case (pick)
      SRC_INSTALL: begin
        pick_op.kind = OPK_INSTALL;
        pick_op.set = block_set(miss.install.block);
        pick_op.tag = block_tag(miss.install.block);
        pick_op.mshr = miss.install.mshr;
        pick_op.install_kind = miss.install.kind;
        pick_op.dirty = miss.install.entry.dirty;
        pick_op.ptrs = miss.install.ptrs;
        pick_op.old_ptrs = miss.install.old_ptrs;
        pick_op.tag_id = miss.install.tag_id;
      end
      SRC_VICTIM: begin
        pick_op.kind = OPK_EVICT;
        pick_op.set = victim_set;
        pick_op.tag = repl.victim.tag;
        pick_op.tag_id = repl.victim.tag_id;
      end
      SRC_COMMIT: begin
        pick_op.kind = OPK_COMMIT;
        pick_op.set = commit_set;
        pick_op.tag = recomp.commit.tag;
        pick_op.tag_id = recomp.commit.tag_id;
        pick_op.slot = recomp.commit.slot;
        pick_op.size = recomp.commit.size;
        pick_op.cancel = recomp.commit.cancel;
        pick_op.ptrs = recomp.commit.ptrs;
        pick_op.old_ptrs = recomp.commit.old_ptrs;
      end
      SRC_START: begin
        pick_op.kind = OPK_START;
        pick_op.set = start_set;
        pick_op.tag_id = recomp.start.tag_id;
        pick_op.slot = recomp.start.slot;
      end
      SRC_LOOKUP: begin
        pick_op.kind = OPK_LOOKUP;
        pick_op.set = block_set(lookup.lookup.block);
        pick_op.tag = block_tag(lookup.lookup.block);
        pick_op.req = lookup.lookup.req;
        pick_op.req_kind = lookup.lookup.kind;
        pick_op.sector = lookup.lookup.sector;
        pick_op.critical = lookup_critical;
        pick_op.whole = lookup_whole;
      end
      default: ;
    endcase
  end

  assign issue = pick != SRC_NONE;
  assign miss.install_ready = pick == SRC_INSTALL;
  assign repl.victim_ready = pick == SRC_VICTIM;
  assign recomp.commit_ready = pick == SRC_COMMIT;
  assign recomp.start_ready = pick == SRC_START;
  assign lookup.lookup_ready = pick == SRC_LOOKUP;
  assign reenter_ready = (pick == SRC_WALKER) ? walker_pick : '0;

  // Lookups ask the MSHR file, which answers at the write stage
  assign miss.query_valid = issue && pick_op.kind == OPK_LOOKUP;
  assign miss.query.block = block_of(pick_op.tag, pick_op.set);
  assign miss.query_resp_ready = 1'b1;

  // Commands by a chained tag ID read the node first for its set
  always_comb begin
    locate_go   = 1'b0;
    locate_src  = '0;
    locate_node = '0;
    if (!locate_valid_q) begin
      if (repl.victim_valid && tag_id_is_chained(repl.victim.tag_id) && !located_q[0]) begin
        locate_go   = 1'b1;
        locate_src  = 2'd0;
        locate_node = repl.victim.tag_id.chained.node;
      end else if (recomp.commit_valid && tag_id_is_chained(
              recomp.commit.tag_id
          ) && !located_q[1]) begin
        locate_go   = 1'b1;
        locate_src  = 2'd1;
        locate_node = recomp.commit.tag_id.chained.node;
      end else if (recomp.start_valid && tag_id_is_chained(
              recomp.start.tag_id
          ) && !located_q[2]) begin
        locate_go   = 1'b1;
        locate_src  = 2'd2;
        locate_node = recomp.start.tag_id.chained.node;
      end
    end
    if (locate_go && (walk_rd_req[locate_node.bank] ||
                      (w_node_write && w_node.bank == locate_node.bank))) begin
      locate_go = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locate_valid_q <= 1'b0;
      located_q <= '0;
    end else begin
      locate_valid_q <= locate_go;
      if (locate_valid_q) located_q[locate_src_q] <= 1'b1;
      if (pick == SRC_VICTIM) located_q[0] <= 1'b0;
      if (pick == SRC_COMMIT) located_q[1] <= 1'b0;
      if (pick == SRC_START) located_q[2] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (locate_go) begin
      locate_src_q  <= locate_src;
      locate_bank_q <= locate_node.bank;
    end
    if (locate_valid_q) located_set_q[locate_src_q] <= link_rdata[locate_bank_q].set;
  end

  // ---------------------------------------------------------------------------
  // Stage registers

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q && !walk_begin;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_op_q <= pick_op;
      s1_ptr_q <= pick inside {SRC_VICTIM, SRC_COMMIT, SRC_START} ||
          (pick == SRC_INSTALL && pick_op.install_kind != INSTALL_FILL);
    end
    if (s1_valid_q) begin
      s2_op_q <= s1_op_q;
      if (s1_ptr_q) begin
        s2_op_q.id_ptrs <= ptr_rdata;
        s2_op_q.id_ptr_bad <= ptr_double;
      end
    end
    if (s2_valid_q) begin
      s3_op_q <= s2_op_q;
      s3_row_q <= rd_row;
      s3_entry_double_q <= rd_entry_double;
      s3_header_double_q <= rd_header_double;
      s3_single_q <= (rd_entry_single != '0) || rd_header_single;
    end
  end

  zf_tag_pipe_set_ram u_set_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (issue),
      .rd_set       (pick_op.set),
      .wr_en        (row_wr_en),
      .wr_set       (s3_op_q.set),
      .wr_row       (row_wr),
      .clear_en     (init_busy_q),
      .clear_row    (init_row_q),
      .rd_row       (rd_row),
      .entry_single (rd_entry_single),
      .entry_double (rd_entry_double),
      .header_single(rd_header_single),
      .header_double(rd_header_double)
  );

  assign row_wr_en = s3_valid_q && w_row_write;
  assign row_wr = w_row;

  // Pointer RAM: the write stage first, then the issue stage
  always_comb begin
    ptr_en = 1'b0;
    ptr_we = 1'b0;
    ptr_addr = pick_op.tag_id;
    ptr_wdata = w_ptr_data;
    if (s3_valid_q && (w_ptr_write || w_ptr_read)) begin
      ptr_en   = 1'b1;
      ptr_we   = w_ptr_write;
      ptr_addr = w_ptr_id;
    end else if (issue && pick inside {SRC_VICTIM, SRC_COMMIT, SRC_START, SRC_INSTALL}) begin
      ptr_en = 1'b1;
    end
  end

  zf_tag_pipe_ptr_ram u_ptr_ram (
      .clk   (clk),
      .en    (ptr_en),
      .we    (ptr_we),
      .addr  (ptr_addr),
      .wdata (ptr_wdata),
      .rdata (ptr_rdata),
      .single(ptr_single),
      .double(ptr_double)
  );

  // ---------------------------------------------------------------------------
  // Compare stage: hand chain walks to the bank's walker

  always_comb begin
    logic [CHAIN_SLOTS-1:0] partial_hit;
    logic                   primary_hit;
    logic                   primary_free;
    walk_begin = 1'b0;
    walk_head = rd_row.header.head;
    walk_stop = rd_row.header.len;
    walk_early = 1'b0;
    primary_hit = 1'b0;
    primary_free = 1'b0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (rd_row.way[w].valid && rd_row.way[w].tag == s2_op_q.tag) primary_hit = 1'b1;
      if (!rd_row.way[w].valid) primary_free = 1'b1;
    end
    partial_hit = '0;
    for (int unsigned p = 0; p < CHAIN_SLOTS; p++) begin
      partial_hit[p] = rd_row.header.chain_valid[p] &&
          rd_row.header.partial[p] == partial_tag(s2_op_q.tag);
    end
    if (s2_valid_q && !s2_op_q.walked && !s2_op_q.second && rd_row.header.len != '0 &&
        !rd_header_double && rd_entry_double == '0) begin
      unique case (s2_op_q.kind)
        OPK_LOOKUP: begin
          if (!primary_hit && partial_hit != '0) begin
            walk_begin = 1'b1;
            walk_early = 1'b1;
            for (int unsigned p = 0; p < CHAIN_SLOTS; p++) begin
              if (partial_hit[p]) walk_stop = CHAIN_LEN_W'(p / 2 + 1);
            end
          end
        end
        OPK_INSTALL: begin
          walk_begin = s2_op_q.install_kind != INSTALL_FILL ?
              tag_id_is_chained(s2_op_q.tag_id) || !primary_free : !primary_free;
        end
        default: walk_begin = tag_id_is_chained(s2_op_q.tag_id);
      endcase
    end
  end

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_link
    assign walk_start[b] = walk_begin && set_bank(s2_op_q.set) == TAG_BANK_W'(b);
    assign park[b] = s3_valid_q && w_park && set_bank(s3_op_q.set) == TAG_BANK_W'(b);
    assign release_slot[b] = s3_valid_q && w_release && set_bank(s3_op_q.set) == TAG_BANK_W'(b);
    assign slot_open_resp[b] = ctx_pop && ctx_head.kind == CTX_SIDE && ctx_head.bank == b;
    assign slot_ptrs_valid[b] = s4_park_q && s4_bank_q == TAG_BANK_W'(b);

    // Node write from the write stage, then the walker, then the locate read
    always_comb begin
      link_en[b] = 1'b0;
      link_we[b] = 1'b0;
      link_addr[b] = walk_rd_row[b];
      walk_rd_grant[b] = 1'b0;
      if (s3_valid_q && w_node_write && w_node.bank == TAG_BANK_W'(b)) begin
        link_en[b]   = 1'b1;
        link_we[b]   = 1'b1;
        link_addr[b] = w_node.row;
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
        .wdata       (w_node_data),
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
        .walk_head         (walk_head),
        .walk_stop         (walk_stop),
        .walk_early        (walk_early),
        .park              (park[b]),
        .park_op           (w_park_op),
        .park_wait_open    (w_park_open),
        .open_resp_valid   (slot_open_resp[b]),
        .open_resp_accepted(miss.open_resp.accepted),
        .park_ptrs_valid   (slot_ptrs_valid[b]),
        .park_ptrs         (ptr_rdata),
        .park_ptrs_bad     (ptr_double),
        .link_rd_req       (walk_rd_req[b]),
        .link_rd_row       (walk_rd_row[b]),
        .link_rd_grant     (walk_rd_grant[b]),
        .link_rdata        (link_rdata[b]),
        .link_entry_single (link_entry_single[b]),
        .link_entry_double (link_entry_double[b]),
        .link_single       (link_single[b]),
        .link_double       (link_double[b]),
        .reenter_valid     (reenter_valid[b]),
        .reenter_ready     (reenter_ready[b]),
        .reenter_op        (reenter_op[b]),
        .release_slot      (release_slot[b]),
        .busy              (walker_busy[b]),
        .walk              (walker_walk[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Write stage

  assign w_walk = walker_walk[set_bank(s3_op_q.set)];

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
      .op              (s3_op_q),
      .row             (s3_row_q),
      .entry_double    (s3_entry_double_q),
      .header_double   (s3_header_double_q),
      .row_single      (s3_single_q),
      .walk            (w_walk),
      .query_hit       (miss.query_resp.hit),
      .query_mshr      (miss.query_resp.mshr),
      .query_wb        (miss.query_resp.write_back_pending),
      .pending         (repl.pending),
      .slot_valid      (slot_valid_q),
      .slot_id         (slot_id_q),
      .hold_valid      (hold_valid_q),
      .hold_id         (hold_id_q),
      .free_slot_valid (free_slot_valid),
      .spare_valid     (spare_valid_q[set_bank(s3_op_q.set)]),
      .spare           (spare_q[set_bank(s3_op_q.set)]),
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
      .count           (w_count)
  );

  // Busy marks, holds, recompression state and spare nodes
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      slot_valid_q <= '0;
      hold_valid_q <= '0;
      recomp_active_q <= 1'b0;
      recomp_abort_q <= 1'b0;
      spare_valid_q <= '0;
      node_wait_q <= 1'b0;
    end else begin
      if (slot_done) slot_valid_q[slot_done_index] <= 1'b0;
      if (s4_slot_free) slot_valid_q[s4_job_q.hit_slot] <= 1'b0;
      if (ctx_slot_free) slot_valid_q[ctx_head.job.hit_slot] <= 1'b0;
      if (s3_valid_q && w_hit) slot_valid_q[free_slot] <= 1'b1;
      if (ctx_pop && ctx_accept && ctx_head.kind inside {CTX_STORE_BACK, CTX_GROWTH}) begin
        hold_valid_q[miss.open_resp.mshr] <= 1'b1;
      end
      if (s3_valid_q && w_hold_clear) hold_valid_q[s3_op_q.mshr] <= 1'b0;
      if (s3_valid_q && w_recomp_set) begin
        recomp_active_q <= 1'b1;
        recomp_abort_q  <= 1'b0;
      end
      if (s3_valid_q && w_recomp_abort) recomp_abort_q <= 1'b1;
      if (s3_valid_q && w_recomp_clear) recomp_active_q <= 1'b0;
      if (s3_valid_q && spare_take) spare_valid_q[set_bank(s3_op_q.set)] <= 1'b0;
      if (node.node_req_valid && node.node_req_ready) node_wait_q <= 1'b1;
      if (node.node_grant_valid) begin
        node_wait_q <= 1'b0;
        spare_valid_q[node_bank_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q && w_hit) slot_id_q[free_slot] <= w_hit_id;
    if (ctx_pop && ctx_accept && ctx_head.kind inside {CTX_STORE_BACK, CTX_GROWTH}) begin
      hold_id_q[miss.open_resp.mshr] <= ctx_head.tag_id;
    end
    if (s3_valid_q && w_recomp_set) recomp_id_q <= s3_op_q.tag_id;
    if (node.node_req_valid && node.node_req_ready) node_bank_q <= node.node_req.bank;
    if (node.node_grant_valid) spare_q[node_bank_q] <= node.node_grant.node;
  end

  // Keep one spare node per bank that has free nodes
  always_comb begin
    node.node_req_valid = 1'b0;
    node.node_req.bank  = '0;
    for (int b = TAG_BANKS - 1; b >= 0; b--) begin
      if (!spare_valid_q[b] && node.node_avail[b] && !node_wait_q && !init_busy_q) begin
        node.node_req_valid = 1'b1;
        node.node_req.bank  = TAG_BANK_W'(b);
      end
    end
  end

  assign node.node_grant_ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Pointer stage: hit jobs, victim pointers and pointer errors

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      s4_hit_q  <= 1'b0;
      s4_park_q <= 1'b0;
    end else begin
      s4_hit_q  <= s3_valid_q && w_hit;
      s4_park_q <= s3_valid_q && w_park;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_job_q <= w_job;
      s4_job_q.hit_slot <= free_slot;
      s4_job_open_q <= w_job_open;
      s4_id_q <= w_hit_id;
      s4_op_q <= s3_op_q;
      s4_entry_q <= w_hit_entry;
      s4_park_open_q <= w_park_open;
      s4_bank_q <= set_bank(s3_op_q.set);
    end
  end

  assign s4_bad = ptr_double & ptr_mask(s4_entry_q.size);
  assign s4_drop = s4_hit_q && s4_bad != '0;
  assign s4_slot_free = s4_drop;
  assign s4_job = s4_hit_q && !s4_drop && !s4_job_open_q;

  always_comb begin
    s4_complete = 1'b0;
    s4_complete_data = '0;
    s4_complete_data.req = s4_job_q.req;
    s4_complete_data.outcome = OUTCOME_DONE;
    s4_complete_data.resp = RESP_OKAY;
    if (s4_drop) begin
      s4_complete = 1'b1;
      s4_complete_data.resp = RESP_SLVERR;
    end else if (s4_hit_q && s4_job_q.kind inside {JOB_RAW_READ, JOB_COMP_READ}) begin
      s4_complete = 1'b1;
    end
  end

  always_comb begin
    s4_drop_op = s4_op_q;
    s4_drop_op.kind = OPK_DROP;
    s4_drop_op.tag_id = s4_id_q;
    s4_drop_op.id_ptrs = ptr_rdata;
    s4_drop_op.id_ptr_bad = s4_bad;
    s4_drop_op.walked = 1'b0;
    s4_drop_op.second = 1'b0;
  end

  // Store-back, growth and write-back opens carry the pointers just read
  always_comb begin
    s4_open = 1'b0;
    s4_open_data = '0;
    s4_ctx = '0;
    s4_ctx.tag_id = s4_id_q;
    s4_ctx.bank = s4_bank_q;
    s4_ctx.job = s4_job_q;
    s4_ctx.job.ptrs = ptr_rdata;
    s4_open_data.block = block_of(s4_entry_q.tag, s4_op_q.set);
    s4_open_data.req = s4_op_q.req;
    s4_open_data.req_kind = s4_op_q.req_kind;
    s4_open_data.sector = s4_op_q.sector;
    s4_open_data.tag_id = s4_id_q;
    s4_open_data.entry = s4_entry_q;
    s4_open_data.ptrs = ptr_rdata;
    if (s4_hit_q && !s4_drop && s4_job_open_q) begin
      s4_open = 1'b1;
      s4_open_data.kind = (s4_job_q.kind == JOB_GROWTH) ? OPEN_GROWTH : OPEN_STORE_BACK;
      s4_ctx.kind = (s4_job_q.kind == JOB_GROWTH) ? CTX_GROWTH : CTX_STORE_BACK;
    end else if (s4_park_q && s4_park_open_q) begin
      s4_open = 1'b1;
      s4_open_data.kind = OPEN_WRITE_BACK;
      s4_ctx.kind = CTX_SIDE;
    end
  end

  always_comb begin
    job_push = {s4_job, ctx_job};
    job_push_data = {s4_ctx.job, ctx_job_data};
  end

  // ---------------------------------------------------------------------------
  // Opens and their answers, in order

  always_comb begin
    open_push = {s4_open, s3_valid_q && w_open};
    open_push_data = {s4_open_data, w_open_data};
    ctx_push_data = {s4_ctx, w_ctx};
  end

  zf_tag_pipe_fifo #(
      .T     (zf_mshr_open_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(2)
  ) u_open_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (open_push),
      .push_data(open_push_data),
      .pop_valid(miss.open_valid),
      .pop_ready(miss.open_ready),
      .pop_data (miss.open),
      .space    (open_space)
  );

  zf_tag_pipe_fifo #(
      .T     (zf_tp_ctx_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(2)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (open_push),
      .push_data(ctx_push_data),
      .pop_valid(ctx_valid),
      .pop_ready(ctx_pop),
      .pop_data (ctx_head),
      .space    (ctx_space)
  );

  assign miss.open_resp_ready = 1'b1;
  assign ctx_pop = miss.open_resp_valid && ctx_valid;
  assign ctx_accept = miss.open_resp.accepted;

  always_comb begin
    ctx_complete = 1'b0;
    ctx_complete_data = '0;
    ctx_complete_data.req = ctx_head.job.req;
    ctx_complete_data.mshr = miss.open_resp.mshr;
    ctx_complete_data.retry = miss.open_resp.retry;
    ctx_complete_data.resp = RESP_OKAY;
    ctx_job = 1'b0;
    ctx_job_data = ctx_head.job;
    ctx_job_data.mshr = miss.open_resp.mshr;
    ctx_job_data.store_back = ctx_head.kind == CTX_STORE_BACK && ctx_accept;
    ctx_slot_free = 1'b0;
    if (ctx_pop) begin
      unique case (ctx_head.kind)
        CTX_LOOKUP: begin
          ctx_complete = 1'b1;
          ctx_complete_data.outcome = ctx_accept ? OUTCOME_PARKED : OUTCOME_RETRY;
        end
        CTX_STORE_BACK: ctx_job = 1'b1;
        CTX_GROWTH: begin
          ctx_complete = 1'b1;
          ctx_complete_data.outcome = ctx_accept ? OUTCOME_PARKED : OUTCOME_RETRY;
          ctx_job = ctx_accept;
          ctx_slot_free = !ctx_accept;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Output queues

  always_comb begin
    complete_push = {write_done, ctx_complete, s4_complete, s3_valid_q && w_complete};
    complete_push_data[0] = w_complete_data;
    complete_push_data[1] = s4_complete_data;
    complete_push_data[2] = ctx_complete_data;
    complete_push_data[3] = '0;
    complete_push_data[3].req = write_done_req;
    complete_push_data[3].outcome = OUTCOME_DONE;
    complete_push_data[3].resp = write_done_error ? RESP_SLVERR : RESP_OKAY;
  end

  zf_tag_pipe_fifo #(
      .T     (zf_complete_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(4)
  ) u_complete_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (complete_push),
      .push_data(complete_push_data),
      .pop_valid(complete.complete_valid),
      .pop_ready(complete.complete_ready),
      .pop_data (complete.complete),
      .space    (complete_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_repl_op_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_repl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s3_valid_q && w_repl),
      .push_data(w_repl_op),
      .pop_valid(repl.op_valid),
      .pop_ready(repl.op_ready),
      .pop_data (repl.op),
      .space    (repl_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_install_resp_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_install_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s3_valid_q && w_install_resp),
      .push_data(w_install_resp_data),
      .pop_valid(miss.install_resp_valid),
      .pop_ready(miss.install_resp_ready),
      .pop_data (miss.install_resp),
      .space    (install_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_recomp_started_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_start_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s3_valid_q && w_start_resp),
      .push_data(w_start_resp_data),
      .pop_valid(recomp.start_resp_valid),
      .pop_ready(recomp.start_resp_ready),
      .pop_data (recomp.start_resp),
      .space    (start_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_recomp_done_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_commit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s3_valid_q && w_commit_resp),
      .push_data(w_commit_resp_data),
      .pop_valid(recomp.commit_resp_valid),
      .pop_ready(recomp.commit_resp_ready),
      .pop_data (recomp.commit_resp),
      .space    (commit_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_node_free_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_node_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s3_valid_q && w_node_free),
      .push_data(w_node_free_data),
      .pop_valid(node.node_free_valid),
      .pop_ready(node.node_free_ready),
      .pop_data (node.node_free),
      .space    (node_free_space)
  );

  // Pointer errors release the undamaged pointers
  always_comb begin
    free_push = {s4_drop, s3_valid_q && w_free};
    free_push_data[0] = w_free_data;
    free_push_data[1].mask = ptr_mask(s4_entry_q.size) & ~s4_bad;
    free_push_data[1].ptrs = ptr_rdata;
  end

  zf_tag_pipe_fifo #(
      .T     (zf_seg_free_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(2)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (free_push),
      .push_data(free_push_data),
      .pop_valid(alloc.free_valid),
      .pop_ready(alloc.free_ready),
      .pop_data (alloc.free),
      .space    (free_space)
  );

  assign alloc.reserve_valid = 1'b0;
  assign alloc.reserve = '0;
  assign alloc.grant_ready = 1'b1;

  always_comb begin
    err_push = {s4_drop, s3_valid_q && w_err};
    err_push_data[0] = w_err_data;
    err_push_data[1] = '0;
    err_push_data[1].kind = ERR_POINTER_UNCORRECTABLE;
    err_push_data[1].source = UNIT_TAG_PIPE;
    err_push_data[1].detail = ERR_DETAIL_W'(s4_id_q);
    err_push_data[1].addr = block_base(block_of(s4_entry_q.tag, s4_op_q.set));
  end

  zf_tag_pipe_fifo #(
      .T     (zf_err_event_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(2)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (err_push),
      .push_data(err_push_data),
      .pop_valid(ctrl.errlog_valid),
      .pop_ready(ctrl.errlog_ready),
      .pop_data (ctrl.errlog),
      .space    (err_space)
  );

  always_comb begin
    replay_push = {s4_drop, s3_valid_q && w_replay};
    replay_push_data = {s4_drop_op, w_replay_op};
  end

  zf_tag_pipe_fifo #(
      .T     (zf_tp_op_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(2)
  ) u_replay_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl.cmd.reinit),
      .push     (replay_push),
      .push_data(replay_push_data),
      .pop_valid(replay_valid),
      .pop_ready(pick == SRC_REPLAY),
      .pop_data (replay_head),
      .space    (replay_space)
  );

  zf_tag_pipe_fifo #(
      .T     (zf_tp_job_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(2)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (job_push),
      .push_data(job_push_data),
      .pop_valid(job_valid),
      .pop_ready(job_ready),
      .pop_data (job_head),
      .space    (job_space)
  );

  // ---------------------------------------------------------------------------
  // Hit data on port A

  zf_tag_pipe_data u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job_head),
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
      .slot_done_index (slot_done_index),
      .idle            (data_idle)
  );

  // ---------------------------------------------------------------------------
  // Status and counters

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else count_q <= s3_valid_q ? w_count : '0;
  end

  assign ctrl.count = count_q;

  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = !init_busy_q;
    ctrl.status.drained = !s1_valid_q && !s2_valid_q && !s3_valid_q && walker_busy == '0 &&
        !replay_valid && data_idle && !ctx_valid && slot_valid_q == '0;
  end

  // Unused parts of the interfaces
  logic unused;
  assign unused = ^{ptr_single, alloc.reserve_ready, alloc.grant_valid, alloc.grant,
                    ctrl.cfg, ctrl.cmd.pause, ctrl.cmd.drain, miss.query_resp_valid,
                    repl.victim.pool, repl.victim.pending, ctx_space};

endmodule
