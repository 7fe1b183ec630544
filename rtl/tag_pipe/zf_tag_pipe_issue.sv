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
    input logic                    init_busy,
    input logic                    s1_valid,
    input zf_set_t                 s1_set,
    input logic                    s2_valid,
    input zf_set_t                 s2_set,
    input logic                    s3_valid,
    input zf_set_t                 s3_set,
    input logic    [TAG_BANKS-1:0] walker_busy,
    input logic                    credit_ok,
    input logic                    ptr_port_free,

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
  logic    [ TAG_BANKS-1:0] bank_busy;
  logic                     victim_known;
  logic                     commit_known;
  logic                     start_known;
  zf_set_t                  victim_set;
  zf_set_t                  commit_set;
  zf_set_t                  start_set;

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

  // One operation per link bank from set read to write stage, walks included. Register the
  // banks that can be occupied in the next cycle, so that the pick does not wait for the stage
  // sets and the walkers. The flags are a superset of the occupancy: a bank stays blocked for
  // one more cycle after an operation without a RAM write leaves the write stage, or after its
  // walker frees.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy <= '0;
    end else begin
      for (int unsigned b = 0; b < TAG_BANKS; b++) begin
        bank_busy[b] <= walker_busy[b] || (issue && set_bank(pick_op.set) == TAG_BANK_W'(b)) ||
            (s1_valid && set_bank(s1_set) == TAG_BANK_W'(b)) ||
            (s2_valid && set_bank(s2_set) == TAG_BANK_W'(b)) ||
            (s3_valid && set_bank(s3_set) == TAG_BANK_W'(b));
      end
    end
  end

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

  // Sources in priority order
  always_comb begin
    pick = SRC_NONE;
    pick_op = '0;
    if (init_busy || walker_wait) begin
      pick = SRC_NONE;
    end else if (replay_valid && !bank_busy[set_bank(replay_head.set)]) begin
      pick = SRC_REPLAY;
      pick_op = replay_head;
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
        )]) begin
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

  assign issue = pick != SRC_NONE;
  assign miss.install_ready = pick == SRC_INSTALL;
  assign repl.victim_ready = pick == SRC_VICTIM;
  assign recomp.commit_ready = pick == SRC_COMMIT;
  assign recomp.start_ready = pick == SRC_START;
  assign lookup.lookup_ready = pick == SRC_LOOKUP;

  // Lookups ask the MSHR file, which answers at the write stage
  assign miss.query_valid = issue && pick_op.kind == OPK_LOOKUP;
  assign miss.query.block = block_of(pick_op.tag, pick_op.set);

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
      (pick == SRC_INSTALL && pick_op.install_kind != INSTALL_FILL);
  assign pick_ptr_read = issue && pick_ptr;
  assign replay_pop = pick == SRC_REPLAY;

  // Unused parts of the interfaces
  logic unused;
  assign unused = ^{miss.query_resp_valid, repl.victim.pool, repl.victim.pending};

endmodule
