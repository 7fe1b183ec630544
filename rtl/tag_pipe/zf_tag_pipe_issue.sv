// Tag pipeline source arbiter

module zf_tag_pipe_issue
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources
          zf_lookup_if.tag_pipe                   lookup,
          zf_tag_miss_if.tag_pipe                 miss,
          zf_repl_if.tag_pipe                     repl,
          zf_recomp_if.tag_pipe                   recomp,
    input logic                                   replay_valid,
    input zf_tp_op_t                              replay_head,
    input logic                                   walker_wait,

    // Pipeline occupancy and resources
    input logic                      init_busy,
    input logic                      s1_valid,
    input zf_set_t                   s1_set,
    input logic                      s2_valid,
    input zf_tp_op_t                 s2_op,
    input logic                      s2_advance,
    input logic                      s3_valid,
    input zf_tp_op_t                 s3_op,
    input logic                      s4_valid,
    input zf_tp_op_t                 s4_op,
    input logic                      row_write,
    input zf_set_t                   row_set,
    input logic      [TAG_BANKS-1:0] walker_busy,
    input zf_set_t                   walker_set    [TAG_BANKS],
    input logic                      credit_ok,
    input logic                      ptr_port_free,

    // Link RAM use by the walkers and the write stage, node sets read back
    input logic    [ TAG_BANKS-1:0] walk_rd_req,
    input logic                                   node_write,
    input zf_node_t                               node_write_node,
    input zf_set_t                                link_set       [TAG_BANKS],
    input zf_link_node_t                          link_node      [TAG_BANKS],
    input logic          [SLOTS_PER_NODE-1:0]     link_entry_bad [TAG_BANKS],

    // Issued operation
    output logic                      issue,
    output zf_tp_op_t                 pick_op,
    output logic                      pick_ptr,
    output logic                      pick_ptr_read,
    output logic                      replay_pop,

    // Walker use by operations that hold no walker token
    output logic s2_walk_ok,
    output logic s4_park_ok,

    // Node read for the set of a chained tag ID
    output logic     locate_go,
    output zf_node_t locate_node
);

  typedef enum logic [2:0] {
    SRC_REPLAY = 3'd0,
    SRC_INSTALL = 3'd2,
    SRC_VICTIM = 3'd3,
    SRC_COMMIT = 3'd4,
    SRC_START = 3'd5,
    SRC_LOOKUP = 3'd6,
    SRC_NONE = 3'd7
  } src_e;

  src_e                     pick;
  logic                     pick_token;
  logic                     victim_known;
  logic                     commit_known;
  logic                     start_known;
  zf_set_t                  victim_set;
  zf_set_t                  commit_set;
  zf_set_t                  start_set;
  zf_set_t                  install_set;
  zf_set_t                  lookup_set;

  // Walker tokens of the operations in the set read, compare, search and write stages
  logic                     token1_q;
  logic                     token2_q;
  logic                     token3_q;
  logic                     token4_q;
  logic    [ TAG_BANKS-1:0] held1;
  logic    [ TAG_BANKS-1:0] held2;
  logic    [ TAG_BANKS-1:0] held3;
  logic    [ TAG_BANKS-1:0] held4;
  logic    [ TAG_BANKS-1:0] free_walk2;
  logic    [ TAG_BANKS-1:0] free_park3;
  logic    [ TAG_BANKS-1:0] free_park4;
  logic    [ TAG_BANKS-1:0] held1_q;
  logic    [ TAG_BANKS-1:0] held2_q;
  logic    [ TAG_BANKS-1:0] held3_q;
  logic    [ TAG_BANKS-1:0] held4_q;
  logic    [ TAG_BANKS-1:0] free_walk2_q;
  logic    [ TAG_BANKS-1:0] free_park3_q;
  logic    [ TAG_BANKS-1:0] free_park4_q;
  zf_set_t                  s2_set;
  logic    [ TAG_BANKS-1:0] token_free;
  logic    [ TAG_BANKS-1:0] reserved;
  logic    [ TAG_BANKS-1:0] replay_block;
  logic                     replay_ok;
  logic                     install_ok;
  logic                     victim_ok;
  logic                     commit_ok;
  logic                     start_ok;
  logic                     lookup_ok;
  logic                     lookup_plain;
  logic                     replay_ptr;
  logic                     install_go;
  logic                     victim_go;
  logic                     victim_turn_q;
  logic                     open_due_q;

  // Located sets of chained tag IDs
  logic    [           2:0] located_q;
  zf_set_t                  located_set_q  [3];
  logic                     locate_valid_q;
  logic    [           1:0] locate_src_q;
  logic    [TAG_BANK_W-1:0] locate_bank_q;
  logic    [           1:0] locate_src;
  zf_slot_t                 locate_slot_q;
  zf_tag_entry_t            located_entry_q;
  logic                     located_entry_ok_q;
  logic    [           2:0] located_stale;

  // One operation per set from set read to write stage, walks included, and no read of a set
  // RAM bank that the row write of the cycle takes
  function automatic logic set_free(zf_set_t set, logic v1, zf_set_t set1, logic v2,
                                    zf_set_t set2, logic v3, zf_set_t set3, logic v4,
                                    zf_set_t set4, logic wr, zf_set_t wr_set,
                                    logic [TAG_BANKS-1:0] walking, zf_set_t walked [TAG_BANKS]);
    logic clear;
    clear = !(v1 && set1 == set) && !(v2 && set2 == set) && !(v3 && set3 == set) &&
        !(v4 && set4 == set) && !(wr && set_bank(wr_set) == set_bank(set));
    for (int unsigned b = 0; b < TAG_BANKS; b++) begin
      if (walking[b] && walked[b] == set) clear = 1'b0;
    end
    return clear;
  endfunction

  // Track the walker token of every operation in the stages. A finished walk that enters the
  // search stage has its walker anyway.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token1_q <= 1'b0;
      token2_q <= 1'b0;
      token3_q <= 1'b0;
      token4_q <= 1'b0;
    end else begin
      token1_q <= issue && pick_token;
      token2_q <= token1_q;
      token3_q <= s2_advance && token2_q;
      token4_q <= s3_valid && token3_q;
    end
  end

  // Keep the banks of the token holders and of the operations that may take a walker without a
  // token in flops, decoded one stage ahead, so that the pick starts from them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held1_q <= '0;
      held2_q <= '0;
      held3_q <= '0;
      held4_q <= '0;
      free_walk2_q <= '0;
      free_park3_q <= '0;
      free_park4_q <= '0;
    end else begin
      for (int unsigned b = 0; b < TAG_BANKS; b++) begin
        held1_q[b] <= issue && pick_token && set_bank(pick_op.set) == TAG_BANK_W'(b);
        free_walk2_q[b] <= s1_valid && !token1_q && set_bank(s1_set) == TAG_BANK_W'(b);
        free_park3_q[b] <= s2_advance && !token2_q && may_park(s2_op) &&
            set_bank(s2_set) == TAG_BANK_W'(b);
      end
      held2_q <= held1_q;
      held3_q <= s2_advance ? held2_q : '0;
      held4_q <= held3_q;
      free_park4_q <= free_park3_q;
    end
  end

  // An operation that has not walked may park in its walker from the write stage
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic may_park(zf_tp_op_t stage_op);
    return !stage_op.walked && !stage_op.second &&
        (stage_op.kind inside {OPK_INSTALL, OPK_EVICT} ||
         (stage_op.kind == OPK_LOOKUP && (stage_op.whole || stage_op.req_kind[2])));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A token is handed out only while nothing else can take its walker before the holder needs
  // it: the walker is idle, no other holder is on its way, no operation without a token sits in
  // the compare stage, and none that may park sits in the search or write stage
  assign s2_set = s2_op.set;

  always_comb begin
    for (int unsigned b = 0; b < TAG_BANKS; b++) begin
      held1[b] = s1_valid && held1_q[b];
      held2[b] = s2_valid && held2_q[b];
      held3[b] = s3_valid && held3_q[b];
      held4[b] = s4_valid && held4_q[b];
      free_walk2[b] = s2_valid && free_walk2_q[b];
      free_park3[b] = s3_valid && free_park3_q[b];
      free_park4[b] = s4_valid && free_park4_q[b];
      token_free[b] = !walker_busy[b] && !held1[b] && !held2[b] && !held3[b] && !held4[b] &&
          !free_walk2[b] && !free_park3[b] && !free_park4[b];
      reserved[b] = replay_valid && set_bank(replay_head.set) == TAG_BANK_W'(b);
      replay_block[b] = reserved[b] && !walker_busy[b];
    end
  end

  // Without a token, a walk or a park takes an idle walker that no holder is about to need.
  // Otherwise the operation is sent round again through the replay queue.
  assign s2_walk_ok = token2_q || (!walker_busy[set_bank(s2_set)] &&
      !held1[set_bank(s2_set)] && !held3[set_bank(s2_set)] && !held4[set_bank(s2_set)] &&
      !free_park3[set_bank(s2_set)] && !free_park4[set_bank(s2_set)] &&
      !reserved[set_bank(s2_set)]);
  assign s4_park_ok = token4_q || s4_op.walked || s4_op.second ||
      (!walker_busy[set_bank(s4_op.set)] && !held1[set_bank(s4_op.set)] &&
       !held2[set_bank(s4_op.set)] && !held3[set_bank(s4_op.set)] &&
       !reserved[set_bank(s4_op.set)]);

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
  assign install_set = block_set(miss.install.block);
  assign lookup_set = block_set(lookup.lookup.block);
  assign lookup_plain = !lookup.lookup_whole && !lookup.lookup.kind[2];

  // Replays wait for a token, which no other operation takes meanwhile. Once the walker is idle,
  // other operations on the bank wait as well, so that the stages empty and the token frees.
  // Maintenance steps need a token too, other operations take one when free.
  // Operations by tag ID read their pointers again, as the tag may have changed meanwhile
  assign replay_ptr = replay_head.kind inside {OPK_EVICT, OPK_COMMIT, OPK_START} ||
      (replay_head.kind == OPK_INSTALL && replay_head.install_kind != INSTALL_FILL);
  assign replay_ok = replay_valid && token_free[set_bank(replay_head.set)] &&
      (ptr_port_free || !replay_ptr) &&
      set_free(replay_head.set, s1_valid, s1_set, s2_valid, s2_set, s3_valid, s3_op.set,
               s4_valid, s4_op.set, row_write, row_set, walker_busy, walker_set);
  assign install_ok = miss.install_valid && !replay_block[set_bank(install_set)] &&
      set_free(install_set, s1_valid, s1_set, s2_valid, s2_set, s3_valid, s3_op.set,
               s4_valid, s4_op.set, row_write, row_set, walker_busy, walker_set);
  assign victim_ok = repl.victim_valid && victim_known && !replay_block[set_bank(victim_set)] &&
      set_free(victim_set, s1_valid, s1_set, s2_valid, s2_set, s3_valid, s3_op.set,
               s4_valid, s4_op.set, row_write, row_set, walker_busy, walker_set);
  assign commit_ok = recomp.commit_valid && commit_known && !replay_block[set_bank(commit_set)] &&
      set_free(commit_set, s1_valid, s1_set, s2_valid, s2_set, s3_valid, s3_op.set,
               s4_valid, s4_op.set, row_write, row_set, walker_busy, walker_set);
  assign start_ok = recomp.start_valid && start_known && !replay_block[set_bank(start_set)] &&
      set_free(start_set, s1_valid, s1_set, s2_valid, s2_set, s3_valid, s3_op.set,
               s4_valid, s4_op.set, row_write, row_set, walker_busy, walker_set);
  assign lookup_ok = lookup.lookup_valid && !replay_block[set_bank(lookup_set)] &&
      (lookup_plain || (token_free[set_bank(lookup_set)] && !reserved[set_bank(lookup_set)])) &&
      set_free(lookup_set, s1_valid, s1_set, s2_valid, s2_set, s3_valid, s3_op.set,
               s4_valid, s4_op.set, row_write, row_set, walker_busy, walker_set);

  // The miss engine answers an open two cycles after taking it. Leave a gap one cycle after a
  // write-back open is taken, which reaches the compare stage in the cycle after the answer,
  // so that the parked operation enters then. The open is registered first, because it comes
  // from the miss engine late in the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) open_due_q <= 1'b0;
    else open_due_q <= miss.open_valid && miss.open_ready && miss.open.kind == OPEN_WRITE_BACK;
  end

  // Installs and victims take turns when both can go, so that reclaim keeps up with the fills
  assign install_go = install_ok && (ptr_port_free || miss.install.kind == INSTALL_FILL);
  assign victim_go = victim_ok && ptr_port_free;

  always_ff @(posedge clk) begin
    if (!rst_n) victim_turn_q <= 1'b0;
    else if (pick == SRC_INSTALL && victim_go) victim_turn_q <= 1'b1;
    else if (pick == SRC_VICTIM) victim_turn_q <= 1'b0;
  end

  // Sources in priority order
  always_comb begin
    pick = SRC_NONE;
    pick_op = '0;
    if (init_busy || (walker_wait && s1_valid && s2_valid) || open_due_q) begin
      // Leave a gap for a finished walk, which enters the search stage behind the compare stage,
      // and for a park whose write-back slot is asked for now
      pick = SRC_NONE;
    end else if (replay_ok) begin
      pick = SRC_REPLAY;
      pick_op = replay_head;
    end else if (!credit_ok) begin
      pick = SRC_NONE;
    end else if (install_go && !(victim_go && victim_turn_q)) begin
      pick = SRC_INSTALL;
    end else if (victim_go) begin
      pick = SRC_VICTIM;
    end else if (commit_ok && ptr_port_free) begin
      pick = SRC_COMMIT;
    end else if (start_ok && ptr_port_free) begin
      pick = SRC_START;
    end else if (lookup_ok) begin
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
        pick_op.id_entry = located_entry_q;
        pick_op.id_entry_ok = tag_id_is_chained(repl.victim.tag_id) && located_entry_ok_q;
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
        pick_op.tag = recomp.start.tag;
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
        pick_op.critical = lookup.lookup_critical;
        pick_op.whole = lookup.lookup_whole;
      end
      default: ;
    endcase
  end

  // Plain lookups walk only on a free walker, everything else takes the token when it is free
  always_comb begin
    pick_token = token_free[set_bank(pick_op.set)] &&
        (pick == SRC_REPLAY || !reserved[set_bank(pick_op.set)]);
    if (pick == SRC_LOOKUP && lookup_plain) pick_token = 1'b0;
  end

  assign issue = pick != SRC_NONE;
  assign miss.install_ready = pick == SRC_INSTALL;
  assign repl.victim_ready = pick == SRC_VICTIM;
  assign recomp.commit_ready = pick == SRC_COMMIT;
  assign recomp.start_ready = pick == SRC_START;
  assign lookup.lookup_ready = pick == SRC_LOOKUP;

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
                      (node_write && node_write_node.bank == locate_node.bank))) begin
      locate_go = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locate_valid_q <= 1'b0;
      located_q <= '0;
    end else begin
      locate_valid_q <= locate_go;
      // Read a located node again when the write stage has rewritten it
      for (int unsigned i = 0; i < 3; i++) if (located_stale[i]) located_q[i] <= 1'b0;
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
      locate_slot_q <= repl.victim.tag_id.chained.slot;
    end
    if (locate_valid_q) located_set_q[locate_src_q] <= link_set[locate_bank_q];
    if (locate_valid_q && locate_src_q == 2'd0) begin
      located_entry_q <= link_node[locate_bank_q].entry[locate_slot_q];
      located_entry_ok_q <= !link_entry_bad[locate_bank_q][locate_slot_q];
    end
  end


  assign located_stale[0] = node_write && node_write_node == repl.victim.tag_id.chained.node;
  assign located_stale[1] = node_write && node_write_node == recomp.commit.tag_id.chained.node;
  assign located_stale[2] = node_write && node_write_node == recomp.start.tag_id.chained.node;

  // Pointer reads at issue for the operations that carry a tag ID
  assign pick_ptr = pick inside {SRC_VICTIM, SRC_COMMIT, SRC_START} ||
      (pick == SRC_INSTALL && pick_op.install_kind != INSTALL_FILL) ||
      (pick == SRC_REPLAY && replay_ptr);
  assign pick_ptr_read = issue && pick_ptr;
  assign replay_pop = pick == SRC_REPLAY;

  // Unused parts of the interfaces
  logic unused;
  assign unused = ^{miss.query_resp_valid, repl.victim.pool, repl.victim.pending, s3_op, s4_op};

endmodule
