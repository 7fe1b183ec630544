// Tag pipeline unit testbench

module zf_tag_pipe_tb;
  import zf_pkg::*;

  localparam int unsigned DATA_LATENCY = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  zf_lookup_if u_lookup (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_complete_if u_complete (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_tag_miss_if u_miss (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_release_if u_alloc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_node_if u_node (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_repl_if u_repl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_recomp_if u_recomp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_data_port_if u_data (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_tag_pipe u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (u_lookup),
      .complete       (u_complete),
      .miss           (u_miss),
      .alloc          (u_alloc),
      .node           (u_node),
      .repl           (u_repl),
      .recomp         (u_recomp),
      .data           (u_data),
      .ctrl           (u_ctrl)
  );

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string name);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", name);
    end
  endtask

  // Miss engine stand-in: MSHR file of blocks, answers at a fixed three cycles after a query
  localparam int unsigned QUERY_LATENCY = 3;
  zf_block_addr_t mshr_block[$];
  logic [QUERY_LATENCY-1:0] q_valid_q;
  zf_block_addr_t q_block_q[QUERY_LATENCY];
  always @(posedge clk) begin
    q_valid_q <= {q_valid_q[QUERY_LATENCY-2:0], u_miss.query_valid};
    q_block_q[0] <= u_miss.query.block;
    for (int i = 1; i < QUERY_LATENCY; i++) q_block_q[i] <= q_block_q[i-1];
  end
  zf_block_addr_t wb_block[$];
  always_comb begin
    u_miss.query_resp_valid = q_valid_q[QUERY_LATENCY-1];
    u_miss.query_resp = '0;
    foreach (mshr_block[i])
      if (mshr_block[i] == q_block_q[QUERY_LATENCY-1]) u_miss.query_resp.hit = 1'b1;
    foreach (wb_block[i])
      if (wb_block[i] == q_block_q[QUERY_LATENCY-1]) u_miss.query_resp.write_back_pending = 1'b1;
  end

  zf_mshr_open_t opens[$];
  logic open_resp_q;
  bit accept_opens = 1'b1;
  bit open_ready = 1'b1;
  assign u_miss.open_ready = open_ready;
  always @(posedge clk) begin
    open_resp_q <= u_miss.open_valid && open_ready;
    if (rst_n && u_miss.open_valid && open_ready) begin
      opens.push_back(u_miss.open);
      u_miss.open_resp.accepted <= accept_opens;
      u_miss.open_resp.retry <= RETRY_NO_MSHR;
      u_miss.open_resp.mshr <= zf_mshr_idx_t'(opens.size());
      u_miss.open_resp.wb_entry <= '0;
    end
  end
  assign u_miss.open_resp_valid = open_resp_q;
  assign u_miss.block_data_ready = 1'b1;

  // MSHR free strobe, pulsed by the cases that free a stand-in MSHR
  logic free_strobe = 1'b0;
  zf_mshr_idx_t free_index = '0;
  assign u_miss.mshr_free_valid = free_strobe;
  assign u_miss.mshr_free = free_index;
  zf_fill_beat_t fill_beats[$];
  always @(posedge clk)
    if (rst_n && u_miss.block_data_valid) fill_beats.push_back(u_miss.block_data);
  assign u_miss.install_resp_ready = 1'b1;

  zf_install_resp_t install_resps[$];
  always @(posedge clk)
    if (rst_n && u_miss.install_resp_valid)
      install_resps.push_back(u_miss.install_resp);

  // Completions and read-buffer beats
  zf_complete_t completes[$];
  zf_rbuf_beat_t beats[$];
  assign u_complete.complete_ready = 1'b1;
  assign u_complete.hit_data_ready = 1'b1;
  longint first_beat_cycle = -1;
  always @(posedge clk) begin
    if (rst_n && u_complete.complete_valid) completes.push_back(u_complete.complete);
    if (rst_n && u_complete.hit_data_valid) beats.push_back(u_complete.hit_data);
    if (rst_n && u_complete.hit_data_valid && first_beat_cycle < 0) first_beat_cycle = cycle;
  end

  function automatic zf_seg_data_t write_pattern(zf_req_idx_t req, logic [SECTOR_SEG_W-1:0] beat);
    return {8{32'hC0DE_0000 | (32'(req) << 8) | 32'(beat)}};
  endfunction

  // Lookup handshakes by cycle
  longint handshakes[$];
  always @(posedge clk)
    if (rst_n && u_lookup.lookup_valid && u_lookup.lookup_ready)
      handshakes.push_back(cycle);

  // Data array stand-in: segment contents by pointer, fixed latency
  zf_seg_data_t seg_mem[zf_seg_ptr_t];
  longint first_cmd_cycle = -1;
  zf_data_cmd_t cmd_pipe[DATA_LATENCY];
  logic [DATA_LATENCY-1:0] cmd_pipe_valid;
  bit data_ready = 1'b1;
  bit bad_ptr_valid = 1'b0;
  zf_seg_ptr_t bad_ptr;
  zf_data_cmd_t writes[$];
  assign u_data.cmd_ready = data_ready;
  always @(posedge clk) begin
    if (!rst_n) cmd_pipe_valid <= '0;
    else begin
      cmd_pipe_valid <= {cmd_pipe_valid[DATA_LATENCY-2:0], u_data.cmd_valid && data_ready};
      for (int i = DATA_LATENCY - 1; i > 0; i--) cmd_pipe[i] <= cmd_pipe[i-1];
      cmd_pipe[0] <= u_data.cmd;
      if (u_data.cmd_valid && data_ready) begin
        if (first_cmd_cycle < 0) first_cmd_cycle = cycle;
        if (u_data.cmd.write) begin
          seg_mem[u_data.cmd.ptr] = u_data.cmd.data;
          writes.push_back(u_data.cmd);
        end
      end
    end
  end
  always_comb begin
    u_data.rsp_valid = cmd_pipe_valid[DATA_LATENCY-1];
    u_data.rsp = '0;
    u_data.rsp.write = cmd_pipe[DATA_LATENCY-1].write;
    u_data.rsp.id = cmd_pipe[DATA_LATENCY-1].id;
    if (bad_ptr_valid && cmd_pipe[DATA_LATENCY-1].ptr == bad_ptr) u_data.rsp.uncorrectable = '1;
    if (seg_mem.exists(cmd_pipe[DATA_LATENCY-1].ptr)) begin
      u_data.rsp.data = seg_mem[cmd_pipe[DATA_LATENCY-1].ptr];
    end
  end

  // Write buffer stand-in: each fetched beat follows one cycle later
  zf_wbuf_req_t wbuf_fetch[$];
  logic wbuf_valid_q;
  zf_wbuf_data_t wbuf_data_q;
  assign u_lookup.wbuf_req_ready = 1'b1;
  assign u_lookup.wbuf_data_valid = wbuf_valid_q;
  assign u_lookup.wbuf_data = wbuf_data_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      wbuf_fetch.delete();
      wbuf_valid_q <= 1'b0;
    end else begin
      if (wbuf_valid_q && u_lookup.wbuf_data_ready) void'(wbuf_fetch.pop_front());
      if (u_lookup.wbuf_req_valid) wbuf_fetch.push_back(u_lookup.wbuf_req);
      wbuf_valid_q <= wbuf_fetch.size() != 0;
      if (wbuf_fetch.size() != 0) begin
        wbuf_data_q.req  <= wbuf_fetch[0].req;
        wbuf_data_q.beat <= wbuf_fetch[0].beat;
        wbuf_data_q.data <= write_pattern(wbuf_fetch[0].req, wbuf_fetch[0].beat);
        wbuf_data_q.strb <= '1;
      end
    end
  end

  // Allocator and node stacks
  bit free_ready = 1'b1;
  assign u_alloc.free_ready = free_ready;
  zf_seg_free_t frees[$];
  always @(posedge clk) if (rst_n && u_alloc.free_valid && free_ready) frees.push_back(u_alloc.free);

  int node_next[TAG_BANKS];
  logic node_grant_q;
  logic [TAG_BANK_W-1:0] node_bank_q;
  assign u_node.node_req_ready = !node_grant_q;
  logic [TAG_BANKS-1:0] node_avail = '1;
  assign u_node.node_avail = node_avail;
  assign u_node.node_free_ready = 1'b1;
  always @(posedge clk) begin
    if (!rst_n) begin
      node_grant_q <= 1'b0;
      foreach (node_next[b]) node_next[b] = 0;
    end else begin
      node_grant_q <= u_node.node_req_valid && !node_grant_q;
      if (u_node.node_req_valid && !node_grant_q) begin
        node_bank_q <= u_node.node_req.bank;
        u_node.node_grant.node.row <= LINK_ROW_W'(node_next[u_node.node_req.bank]);
        u_node.node_grant.node.bank <= u_node.node_req.bank;
        node_next[u_node.node_req.bank]++;
      end
    end
  end
  assign u_node.node_grant_valid = node_grant_q;

  // Replacement engine stand-in
  zf_repl_op_t repl_ops[$];
  assign u_repl.op_ready = 1'b1;
  always @(posedge clk) if (rst_n && u_repl.op_valid) repl_ops.push_back(u_repl.op);
  logic victim_valid = 1'b0;
  zf_victim_t victim = '0;
  zf_tag_id_t busy_id = '0;
  assign u_repl.victim_valid = victim_valid;
  assign u_repl.victim = victim;
  zf_pending_t repl_pending = '0;
  assign u_repl.pending = repl_pending;
  assign u_repl.busy_id = busy_id;
  assign u_repl.busy_live = 1'b1;

  // Install wake-ups and dropped orphans as they happen
  int wakes = 0;
  int orphans = 0;
  int read_misses = 0;
  int uncorrectable = 0;
  int leaked = 0;
  int comp_read_hits = 0;
  always @(posedge clk) begin
    if (rst_n && u_miss.install_wake) wakes++;
    if (rst_n) orphans += int'(u_ctrl.count[CNT_DROPPED_ORPHANS]);
    if (rst_n) read_misses += int'(u_ctrl.count[CNT_READ_MISSES]);
    if (rst_n) uncorrectable += int'(u_ctrl.count[CNT_UNCORRECTABLE_ERRORS]);
    if (rst_n) leaked += int'(u_ctrl.count[CNT_LEAKED_SEGMENTS]);
    if (rst_n) comp_read_hits += int'(u_ctrl.count[CNT_COMPRESSED_READ_HITS]);
  end

  // Recompression idle, control
  logic start_valid = 1'b0;
  zf_recomp_start_t start_cmd = '0;
  logic commit_valid = 1'b0;
  zf_recomp_commit_t commit_cmd = '0;
  zf_recomp_started_t start_resps[$];
  zf_recomp_done_t commit_resps[$];
  assign u_recomp.start_valid = start_valid;
  assign u_recomp.start = start_cmd;
  assign u_recomp.start_resp_ready = 1'b1;
  assign u_recomp.commit_valid = commit_valid;
  assign u_recomp.commit = commit_cmd;
  assign u_recomp.commit_resp_ready = 1'b1;
  always @(posedge clk) begin
    if (rst_n && u_recomp.start_resp_valid) start_resps.push_back(u_recomp.start_resp);
    if (rst_n && u_recomp.commit_resp_valid) commit_resps.push_back(u_recomp.commit_resp);
  end
  assign u_ctrl.cfg = '0;
  zf_ctrl_cmd_t ctrl_cmd = '0;
  assign u_ctrl.cmd = ctrl_cmd;
  assign u_ctrl.errlog_ready = 1'b1;
  zf_err_event_t errors[$];
  always @(posedge clk) if (rst_n && u_ctrl.errlog_valid) errors.push_back(u_ctrl.errlog);

  // Drivers
  longint lookup_cycle;

  // With keep the valid stays up for a lookup that follows in the next cycle
  task automatic do_lookup(input zf_block_addr_t block, input zf_req_kind_e kind,
                           input zf_req_idx_t req, input bit keep = 1'b0);
    u_lookup.lookup_valid <= 1'b1;
    u_lookup.lookup.block <= block;
    u_lookup.lookup.kind <= kind;
    u_lookup.lookup.req <= req;
    u_lookup.lookup.sector <= 1'b0;
    @(posedge clk);
    while (!u_lookup.lookup_ready) @(posedge clk);
    lookup_cycle = cycle - 1;
    if (!keep) u_lookup.lookup_valid <= 1'b0;
  endtask

  int unsigned next_row = 0;
  zf_tag_id_t chain_ids[CHAIN_SLOTS];
  zf_seg_ptrs_t last_ptrs;
  zf_seg_ptrs_t block_ptrs[zf_block_addr_t];

  task automatic do_install(input zf_block_addr_t block, output zf_install_resp_t resp);
    zf_install_t ins;
    ins = '0;
    ins.kind = INSTALL_FILL;
    ins.block = block;
    ins.entry.valid = 1'b1;
    ins.entry.size = SIZE_RAW;
    for (int k = 0; k < SEGS_PER_BLOCK; k++) begin
      ins.ptrs[k].row = BANK_ROW_W'(next_row);
      ins.ptrs[k].bank = BANK_W'(k);
      seg_mem[ins.ptrs[k]] = {8{block[31:0]}} ^ SEG_W'(k);
    end
    last_ptrs = ins.ptrs;
    block_ptrs[block] = ins.ptrs;
    next_row++;
    install_resps.delete();
    u_miss.install_valid <= 1'b1;
    u_miss.install <= ins;
    @(posedge clk);
    while (!u_miss.install_ready) @(posedge clk);
    u_miss.install_valid <= 1'b0;
    for (int i = 0; i < 40 && install_resps.size() == 0; i++) @(posedge clk);
    resp = install_resps.size() ? install_resps[0] : '0;
    if (install_resps.size() == 0) resp.result = INSTALL_REPLAY;
  endtask

  task automatic wait_complete(input int limit, output zf_complete_t c, output bit got);
    got = 1'b0;
    for (int i = 0; i < limit && completes.size() == 0; i++) @(posedge clk);
    if (completes.size()) begin
      c   = completes.pop_front();
      got = 1'b1;
    end
  endtask

  // Read a resident block and check both beats and the command latency
  task automatic read_hit(input zf_block_addr_t block, input string name, output longint latency);
    zf_complete_t c;
    bit got;
    beats.delete();
    first_cmd_cycle = -1;
    do_lookup(block, REQ_READ, 6'd1);
    wait_complete(40, c, got);
    for (int i = 0; i < 20 && beats.size() < 2; i++) @(posedge clk);
    check(got && c.outcome == OUTCOME_DONE && c.resp == RESP_OKAY, {name, "_complete"});
    check(
        beats.size() == 2 && beats[0].data == ({8{block[31:0]}} ^ SEG_W'(beats[0].beat)) &&
          beats[1].data == ({8{block[31:0]}} ^ SEG_W'(beats[1].beat)),
        {name, "_data"});
    latency = first_cmd_cycle - lookup_cycle;
  endtask

  // Lookup and wait for its completion
  task automatic lookup_wait(input zf_block_addr_t block, input zf_req_kind_e kind,
                             input zf_req_idx_t req, output zf_complete_t c, output bit got);
    completes.delete();
    do_lookup(block, kind, req);
    wait_complete(60, c, got);
  endtask

  // Read sector 0 of a block and compare both beats
  task automatic read_check(input zf_block_addr_t block, input zf_req_idx_t req,
                            input zf_seg_data_t expect0, input zf_seg_data_t expect1,
                            output bit ok);
    zf_complete_t c;
    bit got;
    beats.delete();
    lookup_wait(block, REQ_READ, req, c, got);
    for (int i = 0; i < 40 && beats.size() < 2; i++) @(posedge clk);
    ok = got && c.outcome == OUTCOME_DONE && c.resp == RESP_OKAY && beats.size() == 2;
    foreach (beats[i]) begin
      if (beats[i].req != req) ok = 1'b0;
      if (beats[i].data != (beats[i].beat ? expect1 : expect0)) ok = 1'b0;
    end
  endtask

  function automatic zf_seg_data_t fill_pattern(zf_block_addr_t block, int unsigned seg);
    return {8{block[31:0]}} ^ SEG_W'(seg);
  endfunction

  // Resident blocks still hit, evicted ones miss
  task automatic is_resident(input zf_block_addr_t block, output bit resident);
    zf_complete_t c;
    bit got;
    lookup_wait(block, REQ_READ, 6'd20, c, got);
    resident = got && c.outcome == OUTCOME_DONE;
    repeat (12) @(posedge clk);
  endtask

  // Fill all 32 positions of a set: the 16 ways, then eight chain nodes
  task automatic fill_set(input int unsigned set, input int unsigned base, output bit ok);
    zf_install_resp_t r;
    ok = 1'b1;
    for (int p = 0; p < WAYS + CHAIN_SLOTS; p++) begin
      do_install(blk(base + p, set), r);
      if (r.result != INSTALL_DONE) ok = 1'b0;
    end
  endtask

  // Recompress a resident raw block to one segment, or to none, through a start and a commit
  task automatic compress(input zf_block_addr_t block, input zf_tag_id_t tag_id, output bit ok,
                          input bit zero = 1'b0);
    zf_recomp_commit_t cmd;
    start_resps.delete();
    commit_resps.delete();
    start_cmd.slot <= '0;
    start_cmd.tag_id <= tag_id;
    start_cmd.tag <= block_tag(block);
    start_valid <= 1'b1;
    @(posedge clk);
    while (!u_recomp.start_ready) @(posedge clk);
    start_valid <= 1'b0;
    for (int i = 0; i < 40 && start_resps.size() == 0; i++) @(posedge clk);
    ok = start_resps.size() == 1 && start_resps[0].status == START_ACCEPTED;
    cmd = '0;
    cmd.tag_id = tag_id;
    cmd.tag = block_tag(block);
    cmd.size = zero ? zf_size_t'(0) : zf_size_t'(1);
    if (!zero) begin
      cmd.ptrs[0].row = BANK_ROW_W'(next_row);
      cmd.ptrs[0].bank = '0;
      seg_mem[cmd.ptrs[0]] = '0;
      next_row++;
    end
    cmd.old_ptrs = block_ptrs[block];
    commit_cmd   <= cmd;
    commit_valid <= 1'b1;
    @(posedge clk);
    while (!u_recomp.commit_ready) @(posedge clk);
    commit_valid <= 1'b0;
    for (int i = 0; i < 40 && commit_resps.size() == 0; i++) @(posedge clk);
    if (commit_resps.size() != 1 || commit_resps[0].status != COMMIT_DONE) ok = 1'b0;
  endtask

  function automatic zf_block_addr_t blk(int unsigned tag, int unsigned set);
    return block_of(zf_tag_t'(tag), zf_set_t'(set));
  endfunction

  // One pass of a maintenance step, by address or for a whole set
  task automatic maint_pass(input zf_block_addr_t block, input zf_req_kind_e kind, input bit whole,
                            input zf_req_idx_t req, output zf_complete_t c, output bit got);
    completes.delete();
    u_lookup.lookup_whole <= whole;
    do_lookup(block, kind, req);
    u_lookup.lookup_whole <= 1'b0;
    wait_complete(80, c, got);
  endtask

  // Reissue a step on every retry until it is done, as the upstream port does
  task automatic maint_run(input zf_block_addr_t block, input zf_req_kind_e kind, input bit whole,
                           output int passes, output zf_retry_e retries[$], output bit done);
    zf_complete_t c;
    bit got;
    done = 1'b0;
    passes = 0;
    retries.delete();
    while (!done && passes < 40) begin
      maint_pass(block, kind, whole, 6'd50, c, got);
      passes++;
      if (!got || c.req != 6'd50) break;
      if (c.outcome == OUTCOME_DONE) done = c.resp == RESP_OKAY;
      else if (c.outcome == OUTCOME_RETRY) retries.push_back(c.retry);
      else break;
      repeat (4) @(posedge clk);
    end
  endtask

  // Offer a victim to the write stage as the replacement engine does
  task automatic offer_victim(input zf_tag_id_t id, input zf_block_addr_t block);
    victim.tag_id <= id;
    victim.tag <= block_tag(block);
    victim_valid <= 1'b1;
    @(posedge clk);
    while (!u_repl.victim_ready) @(posedge clk);
    victim_valid <= 1'b0;
  endtask

  // Hold the pointer RAM's double-error flags for a number of cycles
  task automatic damage_pointers(input logic [SEGS_PER_BLOCK-1:0] bad, input int cycles);
    force u_dut.ptr_double = bad;
    repeat (cycles) @(posedge clk);
    release u_dut.ptr_double;
  endtask

  // One kind-3 entry of the tag pipeline for each damaged pointer, in ascending index order
  function automatic bit pointers_logged(zf_block_addr_t block, logic [SEGS_PER_BLOCK-1:0] bad);
    int n;
    if (errors.size() != $countones(bad)) return 1'b0;
    n = 0;
    for (int k = 0; k < SEGS_PER_BLOCK; k++) begin
      if (bad[k]) begin
        if (errors[n].kind != ERR_POINTER_UNCORRECTABLE || errors[n].source != UNIT_TAG_PIPE ||
            errors[n].addr != block_base(block) || errors[n].detail != ERR_DETAIL_W'(k))
          return 1'b0;
        n++;
      end
    end
    return 1'b1;
  endfunction

  // One kind-3 entry of the tag pipeline with the block and the pointer index
  function automatic bit pointer_logged(zf_block_addr_t block, int unsigned index);
    return pointers_logged(block, SEGS_PER_BLOCK'(1) << index);
  endfunction

  // Pointers released for a block, each at most once, and none of the damaged ones
  function automatic bit released_undamaged(zf_seg_ptrs_t ptrs, logic [SEGS_PER_BLOCK-1:0] bad);
    logic [SEGS_PER_BLOCK-1:0] seen;
    seen = '0;
    foreach (frees[i]) begin
      for (int k = 0; k < SEGS_PER_BLOCK; k++) begin
        if (frees[i].mask[k]) begin
          if (bad[k] || seen[k] || frees[i].ptrs[k] != ptrs[k]) return 1'b0;
          seen[k] = 1'b1;
        end
      end
    end
    return seen == ~bad;
  endfunction

  function automatic bit write_back_opened();
    foreach (opens[i]) if (opens[i].kind == OPEN_WRITE_BACK) return 1'b1;
    return 1'b0;
  endfunction

  task automatic show_errors();
    foreach (errors[i])
      $display("tag_pipe: logged kind %0d source %0d addr %h detail %h", errors[i].kind,
               errors[i].source, errors[i].addr, errors[i].detail);
  endtask

  function automatic bit has_repl_op(zf_repl_op_e kind, zf_tag_id_t id);
    foreach (repl_ops[i]) if (repl_ops[i].kind == kind && repl_ops[i].tag_id == id) return 1'b1;
    return 1'b0;
  endfunction

  // Any insert or replacement sent to the replacement engine
  function automatic bit tag_added();
    foreach (repl_ops[i]) if (repl_ops[i].kind inside {REPL_INSERT, REPL_REPLACE}) return 1'b1;
    return 1'b0;
  endfunction

  // Send a recompression start and wait for its answer
  task automatic send_start(input zf_block_addr_t block, input zf_tag_id_t tag_id, output bit got,
                            output zf_recomp_started_t resp);
    start_resps.delete();
    start_cmd.slot <= '0;
    start_cmd.tag_id <= tag_id;
    start_cmd.tag <= block_tag(block);
    start_valid <= 1'b1;
    @(posedge clk);
    while (!u_recomp.start_ready) @(posedge clk);
    start_valid <= 1'b0;
    for (int i = 0; i < 40 && start_resps.size() == 0; i++) @(posedge clk);
    got = start_resps.size() == 1;
    resp = got ? start_resps[0] : '0;
  endtask

  // Send a recompression commit of the given size and wait for its answer
  task automatic send_commit(input zf_block_addr_t block, input zf_tag_id_t tag_id,
                             input zf_size_t size, output bit got, output zf_recomp_done_t resp);
    zf_recomp_commit_t cmd;
    commit_resps.delete();
    cmd = '0;
    cmd.tag_id = tag_id;
    cmd.tag = block_tag(block);
    cmd.size = size;
    if (size < SIZE_RAW) begin
      cmd.ptrs[0].row = BANK_ROW_W'(next_row);
      cmd.ptrs[0].bank = '0;
      seg_mem[cmd.ptrs[0]] = '0;
      next_row++;
    end
    cmd.old_ptrs = block_ptrs[block];
    commit_cmd   <= cmd;
    commit_valid <= 1'b1;
    @(posedge clk);
    while (!u_recomp.commit_ready) @(posedge clk);
    commit_valid <= 1'b0;
    for (int i = 0; i < 40 && commit_resps.size() == 0; i++) @(posedge clk);
    got = commit_resps.size() == 1;
    resp = got ? commit_resps[0] : '0;
  endtask

  // Send a store-back or growth install of new raw data for a resident block
  task automatic send_raw_install(input zf_block_addr_t block, input zf_install_e kind,
                                  input zf_tag_id_t tag_id, output zf_install_resp_t resp);
    zf_install_t ins;
    ins = '0;
    ins.kind = kind;
    ins.block = block;
    ins.entry.valid = 1'b1;
    ins.entry.size = SIZE_RAW;
    ins.tag_id = tag_id;
    ins.old_ptrs = block_ptrs[block];
    for (int k = 0; k < SEGS_PER_BLOCK; k++) begin
      ins.ptrs[k].row = BANK_ROW_W'(next_row);
      ins.ptrs[k].bank = BANK_W'(k);
      seg_mem[ins.ptrs[k]] = ~({8{block[31:0]}} ^ SEG_W'(k));
    end
    block_ptrs[block] = ins.ptrs;
    next_row++;
    install_resps.delete();
    u_miss.install_valid <= 1'b1;
    u_miss.install <= ins;
    @(posedge clk);
    while (!u_miss.install_ready) @(posedge clk);
    u_miss.install_valid <= 1'b0;
    for (int i = 0; i < 40 && install_resps.size() == 0; i++) @(posedge clk);
    resp = install_resps.size() ? install_resps[0] : '0;
    if (install_resps.size() == 0) resp.result = INSTALL_REPLAY;
  endtask

  initial begin
    zf_complete_t c;
    zf_install_resp_t r;
    bit got;
    longint lat;
    longint base_lat;
    u_lookup.lookup_valid = 1'b0;
    u_lookup.lookup = '0;
    u_lookup.lookup_whole = 1'b0;
    u_lookup.lookup_critical = 1'b0;
    u_miss.install_valid = 1'b0;
    u_miss.install = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("tag_pipe: waiting for the set RAM clear");
    while (!u_ctrl.status.init_done) @(posedge clk);

    // Miss on an empty set opens an MSHR
    $display("tag_pipe: miss and install");
    opens.delete();
    do_lookup(blk(5, 3), REQ_READ, 6'd2);
    wait_complete(40, c, got);
    check(
        got && c.outcome == OUTCOME_PARKED && opens.size() == 1 &&
          opens[0].kind == OPEN_MISS && opens[0].block == blk(
        5, 3), "miss_opens_mshr");

    // Install into the lowest invalid way
    do_install(blk(5, 3), r);
    check(r.result == INSTALL_DONE && r.tag_id == tag_id_primary(zf_set_t'(3), '0),
          "install_invalid_way");

    // Raw read hit in a primary way
    $display("tag_pipe: hit in a primary way");
    read_hit(blk(5, 3), "hit_primary", base_lat);
    $display("tag_pipe: lookup handshake to first port A command: %0d cycles", base_lat);
    check(base_lat == 5, "hit_primary_latency");

    // Fill the 16 primary ways, then grow the chain to eight nodes
    $display("tag_pipe: chain growth");
    for (int t = 1; t < WAYS; t++) begin
      do_install(blk(5 + 256 * t, 3), r);
      check(r.result == INSTALL_DONE && !tag_id_is_chained(r.tag_id), $sformatf("fill_way_%0d", t));
    end
    // A new node is linked at the head, and its empty slot 1 takes the next block
    for (int n = 0; n < CHAIN_SLOTS; n++) begin
      do_install(blk(7 + 256 * n, 3), r);
      chain_ids[n] = r.tag_id;
      check(r.result == INSTALL_DONE && tag_id_is_chained(r.tag_id
            ) && r.tag_id.chained.slot == SLOT_W'(n % 2), $sformatf("chain_install_%0d", n));
    end

    // Hits at each chain position; the first node installed is at the tail
    for (int n = 0; n < CHAIN_SLOTS; n += 2) begin
      read_hit(blk(7 + 256 * n, 3), $sformatf("hit_chain_%0d", n / 2), lat);
      $display("tag_pipe: hit at chain node %0d: %0d cycles", MAX_NODES_PER_SET - 1 - n / 2, lat);
      check(lat == base_lat + (MAX_NODES_PER_SET - n / 2), $sformatf("hit_chain_%0d_latency", n / 2
            ));
    end

    // Set-local victim once the set holds 32 blocks
    $display("tag_pipe: set-local victim");
    do_install(blk(11, 3), r);
    check(r.result == INSTALL_DONE, "victim_install");
    read_hit(blk(11, 3), "victim_installed_hit", lat);


    // Raw write hit: both sector beats go through port A, then read back
    $display("tag_pipe: raw write hit");
    begin
      zf_seg_ptrs_t ptrs;
      bit ok;
      do_install(blk(40, 5), r);
      ptrs = last_ptrs;
      writes.delete();
      lookup_wait(blk(40, 5), REQ_WRITE, 6'd3, c, got);
      for (int i = 0; i < 20 && writes.size() < 2; i++) @(posedge clk);
      check(got && c.outcome == OUTCOME_DONE && c.resp == RESP_OKAY && c.req == 6'd3,
            "write_hit_complete");
      ok = writes.size() == 2;
      foreach (writes[i]) begin
        if (writes[i].ptr != ptrs[writes[i].data[0]] || writes[i].mask != '1 ||
            writes[i].data != write_pattern(
                6'd3, writes[i].data[0]
            ))
          ok = 1'b0;
      end
      if (ok && writes[0].ptr == writes[1].ptr) ok = 1'b0;
      check(ok, "write_hit_port_a_data");
      repeat (8) @(posedge clk);
      read_check(blk(40, 5), 6'd4, write_pattern(6'd3, 1'b0), write_pattern(6'd3, 1'b1), ok);
      check(ok, "write_hit_read_back");
    end

    // Two lookups to one set back to back: the second issues after the first leaves the write stage
    $display("tag_pipe: back-to-back lookups");
    begin
      bit ok;
      do_install(blk(50, 6), r);
      do_install(blk(51, 6), r);
      repeat (4) @(posedge clk);
      completes.delete();
      beats.delete();
      handshakes.delete();
      do_lookup(blk(50, 6), REQ_READ, 6'd10, 1'b1);
      do_lookup(blk(51, 6), REQ_READ, 6'd11);
      for (int i = 0; i < 60 && (completes.size() < 2 || beats.size() < 4); i++) @(posedge clk);
      check(handshakes.size() == 2 && handshakes[1] - handshakes[0] >= 4,
            "back_to_back_serialized");
      ok = completes.size() == 2 && beats.size() == 4;
      foreach (completes[i]) if (completes[i].outcome != OUTCOME_DONE) ok = 1'b0;
      foreach (beats[i]) begin
        if (beats[i].data != fill_pattern(
                beats[i].req == 6'd10 ? blk(50, 6) : blk(51, 6), beats[i].beat
            ))
          ok = 1'b0;
      end
      check(ok, "back_to_back_one_set_data");

      // Two sets in different banks, issued in consecutive cycles
      do_install(blk(60, 7), r);
      repeat (4) @(posedge clk);
      completes.delete();
      beats.delete();
      do_lookup(blk(50, 6), REQ_READ, 6'd12, 1'b1);
      do_lookup(blk(60, 7), REQ_READ, 6'd13);
      for (int i = 0; i < 60 && (completes.size() < 2 || beats.size() < 4); i++) @(posedge clk);
      ok = completes.size() == 2 && beats.size() == 4;
      foreach (completes[i]) if (completes[i].outcome != OUTCOME_DONE) ok = 1'b0;
      foreach (beats[i]) begin
        if (beats[i].data != fill_pattern(
                beats[i].req == 6'd12 ? blk(50, 6) : blk(60, 7), beats[i].beat
            ))
          ok = 1'b0;
      end
      check(ok, "back_to_back_two_banks_data");
    end

    // Set-local victim skips a pending victim at the pointer and a busy entry after it
    $display("tag_pipe: victim skips busy and pending entries");
    begin
      bit ok;
      bit resident;
      fill_set(9, 100, ok);
      check(ok, "victim_skip_fill_set");
      data_ready = 1'b0;
      completes.delete();
      do_lookup(blk(101, 9), REQ_READ, 6'd14);
      repeat (8) @(posedge clk);
      repl_pending.valid[0]  = 1'b1;
      repl_pending.tag_id[0] = tag_id_primary(zf_set_t'(9), WAY_W'(0));
      do_install(blk(200, 9), r);
      check(r.result == INSTALL_DONE && r.tag_id == tag_id_primary(zf_set_t'(9), WAY_W'(2)),
            "victim_skip_busy_pending");
      repl_pending = '0;
      data_ready   = 1'b1;
      repeat (20) @(posedge clk);
      is_resident(blk(102, 9), resident);
      check(!resident, "victim_skip_evicted_block_misses");
      is_resident(blk(100, 9), resident);
      ok = resident;
      is_resident(blk(101, 9), resident);
      check(ok && resident, "victim_skip_skipped_blocks_stay");
    end

    // Two new blocks in turn in a full set take consecutive positions and both stay
    $display("tag_pipe: pointer advance with two alternating blocks");
    begin
      bit ok;
      bit resident;
      zf_tag_id_t first_id;
      do_install(blk(300, 9), r);
      first_id = r.tag_id;
      ok = r.result == INSTALL_DONE && r.tag_id == tag_id_primary(zf_set_t'(9), WAY_W'(3));
      do_install(blk(301, 9), r);
      check(ok && r.result == INSTALL_DONE && r.tag_id == tag_id_primary(zf_set_t'(9), WAY_W'(4)),
            "pointer_advance_positions");
      ok = 1'b1;
      for (int round = 0; round < 3; round++) begin
        is_resident(blk(300, 9), resident);
        if (!resident) ok = 1'b0;
        is_resident(blk(301, 9), resident);
        if (!resident) ok = 1'b0;
      end
      check(ok && first_id != r.tag_id, "pointer_advance_both_stay");
      is_resident(blk(105, 9), resident);
      check(resident, "pointer_advance_dead_block_next");
    end


    // Every way of a full set busy, held or a pending victim: the install replays
    $display("tag_pipe: install replay with every entry excluded");
    begin
      bit ok;
      bit step_ok;
      // Use up the spare node of bank 1 so that set 13 cannot grow a chain
      node_avail[1] = 1'b0;
      repeat (4) @(posedge clk);
      ok = 1'b1;
      for (int p = 0; p <= WAYS; p++) begin
        do_install(blk(400 + p, 17), r);
        if (r.result != INSTALL_DONE) ok = 1'b0;
      end
      for (int w = 0; w < WAYS; w++) begin
        do_install(blk(500 + w, 13), r);
        if (r.result != INSTALL_DONE || r.tag_id != tag_id_primary(zf_set_t'(13), WAY_W'(w)))
          ok = 1'b0;
      end
      check(ok, "replay_excluded_setup_fill");

      // Ways 4 to 7: compressed, then held by growth opens of write hits
      ok = 1'b1;
      for (int w = 4; w < 8; w++) begin
        compress(blk(500 + w, 13), tag_id_primary(zf_set_t'(13), WAY_W'(w)), step_ok);
        if (!step_ok) ok = 1'b0;
      end
      check(ok, "replay_excluded_setup_compress");
      opens.delete();
      ok = 1'b1;
      for (int w = 4; w < 8; w++) begin
        lookup_wait(blk(500 + w, 13), REQ_WRITE, zf_req_idx_t'(30 + w), c, got);
        if (!got || c.outcome != OUTCOME_PARKED) ok = 1'b0;
        repeat (16) @(posedge clk);
      end
      check(ok && opens.size() == 4, "replay_excluded_setup_growth_holds");

      // Ways 0 to 3: read hits whose data commands stall; ways 8 to 15: pending victims
      data_ready = 1'b0;
      for (int w = 0; w < 4; w++) begin
        do_lookup(blk(500 + w, 13), REQ_READ, zf_req_idx_t'(40 + w));
        @(posedge clk);
      end
      for (int i = 0; i < PENDING_VICTIMS; i++) begin
        repl_pending.valid[i]  = 1'b1;
        repl_pending.tag_id[i] = tag_id_primary(zf_set_t'(13), WAY_W'(8 + i));
      end
      repeat (8) @(posedge clk);
      do_install(blk(600, 13), r);
      check(install_resps.size() == 1 && r.result == INSTALL_REPLAY, "replay_all_excluded");

      // One pending victim released: the retried install takes it
      repl_pending.valid[0] = 1'b0;
      begin
        int wakes_before;
        wakes_before = wakes;
        repeat (3) @(posedge clk);
        check(wakes > wakes_before, "install_wake_pending_returned");
      end
      do_install(blk(600, 13), r);
      check(install_resps.size() == 1 && r.result == INSTALL_DONE && r.tag_id == tag_id_primary(
            zf_set_t'(13), WAY_W'(8)), "replay_excluded_retry_done");
      repl_pending = '0;
      data_ready   = 1'b1;
      node_avail   = '1;
      repeat (40) @(posedge clk);
    end

    // A dirty set-local victim stays busy while its install waits for a write-back slot
    $display("tag_pipe: set-local victim held while its install waits");
    begin
      bit ok;
      zf_tag_id_t victim_id;
      zf_complete_t wc;
      fill_set(22, 700, ok);
      check(ok, "victim_hold_fill_set");
      lookup_wait(blk(700, 22), REQ_WRITE, 6'd22, wc, got);
      check(got && wc.outcome == OUTCOME_DONE, "victim_hold_write_hit");
      repeat (12) @(posedge clk);
      victim_id = tag_id_primary(zf_set_t'(22), WAY_W'(0));
      open_ready = 1'b0;
      opens.delete();
      install_resps.delete();
      u_miss.install_valid <= 1'b1;
      u_miss.install.kind <= INSTALL_FILL;
      u_miss.install.block <= blk(800, 22);
      u_miss.install.entry <= '0;
      u_miss.install.entry.valid <= 1'b1;
      u_miss.install.entry.size <= SIZE_RAW;
      @(posedge clk);
      while (!u_miss.install_ready) @(posedge clk);
      u_miss.install_valid <= 1'b0;
      repeat (24) @(posedge clk);
      busy_id = victim_id;
      #0;
      ok = u_repl.busy && install_resps.size() == 0 && u_miss.open_valid &&
          u_miss.open.kind == OPEN_WRITE_BACK && u_miss.open.tag_id == victim_id;
      check(ok, "victim_hold_busy_while_waiting");
      accept_opens = 1'b0;
      open_ready = 1'b1;
      for (int i = 0; i < 40 && install_resps.size() == 0; i++) @(posedge clk);
      check(install_resps.size() == 1 && install_resps[0].result == INSTALL_REPLAY,
            "victim_hold_refused_slot_replays");
      repeat (4) @(posedge clk);
      #0;
      check(!u_repl.busy, "victim_hold_released_after_replay");
      accept_opens = 1'b1;
      busy_id = '0;
    end

    // A chain cut by a link error leaves orphans, and a victim found off the chain is released
    $display("tag_pipe: orphaned chained tag released");
    begin
      bit ok;
      zf_complete_t oc;
      errors.delete();
      force u_dut.link_double = '1;
      lookup_wait(blk(7 + 256 * 2, 3), REQ_READ, 6'd23, oc, got);
      release u_dut.link_double;
      check(got && oc.outcome == OUTCOME_PARKED, "orphan_cut_lookup_misses");
      ok = errors.size() == 1 && errors[0].kind == ERR_LINK_UNCORRECTABLE &&
          errors[0].addr == block_base(blk(0, 3)) && errors[0].source == UNIT_TAG_PIPE;
      check(ok, "link_error_logged_at_set");
      repeat (8) @(posedge clk);
      frees.delete();
      repl_ops.delete();
      orphans = 0;
      repl_pending.valid[0] = 1'b1;
      repl_pending.tag_id[0] = chain_ids[2];
      victim.tag_id <= chain_ids[2];
      victim.tag <= block_tag(blk(7 + 256 * 2, 3));
      victim_valid <= 1'b1;
      @(posedge clk);
      while (!u_repl.victim_ready) @(posedge clk);
      victim_valid <= 1'b0;
      for (int i = 0; i < 40 && frees.size() == 0; i++) @(posedge clk);
      repeat (4) @(posedge clk);
      ok = frees.size() == 1 && frees[0].mask == '1 &&
          frees[0].ptrs == block_ptrs[blk(7 + 256 * 2, 3)];
      check(ok, "orphan_storage_released");
      ok = orphans == 1;
      foreach (repl_ops[i]) if (repl_ops[i].kind != REPL_VICTIM_DROPPED) ok = 1'b0;
      check(ok && repl_ops.size() == 1, "orphan_counted_and_dropped");
      repl_pending = '0;
    end

    // A damaged primary entry is logged with its set in place and its tag ID
    $display("tag_pipe: damaged primary entry logged at its set");
    begin
      bit ok;
      errors.delete();
      fork
        lookup_wait(blk(40, 5), REQ_READ, 6'd26, c, got);
        begin
          @(negedge clk);
          while (!(u_dut.s1_valid_q && u_dut.s1_op_q.set == zf_set_t'(5))) @(negedge clk);
          force u_dut.rd_entry_double = WAYS'(1);
          @(negedge clk);
          release u_dut.rd_entry_double;
        end
      join
      repeat (8) @(posedge clk);
      ok = errors.size() == 1 && errors[0].kind == ERR_TAG_UNCORRECTABLE &&
          errors[0].addr == block_base(blk(0, 5)) &&
          errors[0].detail == ERR_DETAIL_W'(tag_id_primary(zf_set_t'(5), '0));
      check(ok && got && c.outcome == OUTCOME_PARKED, "tag_entry_error_logged_at_set");
    end

    // A read hit references its block in the replacement engine
    $display("tag_pipe: read hit references its block");
    begin
      bit ok = 1'b0;
      do_install(blk(1100, 22), r);
      repeat (20) @(posedge clk);
      repl_ops.delete();
      lookup_wait(blk(1100, 22), REQ_READ, 6'd23, c, got);
      repeat (10) @(posedge clk);
      foreach (repl_ops[i]) if (repl_ops[i].kind == REPL_REFERENCE && repl_ops[i].tag_id == r.tag_id) ok = 1'b1;
      check(got && c.outcome == OUTCOME_DONE && ok, "hit_references_block");
    end

    // A raw write hit marks its block dirty, so its eviction opens a write-back
    $display("tag_pipe: dirty victim opens a write-back");
    begin
      bit ok;
      fill_set(21, 900, ok);
      lookup_wait(blk(900, 21), REQ_WRITE, 6'd22, c, got);
      ok = ok && got && c.outcome == OUTCOME_DONE;
      repeat (20) @(posedge clk);
      opens.delete();
      do_install(blk(1000, 21), r);
      repeat (20) @(posedge clk);
      check(ok && opens.size() >= 1 && opens[0].kind == OPEN_WRITE_BACK,
            "dirty_victim_write_back");
    end

    // Clean by address: the dirty block is written back and stays, clean
    $display("tag_pipe: clean by address");
    begin
      bit ok;
      bit resident;
      zf_tag_id_t id;
      zf_seg_ptrs_t ptrs;
      do_install(blk(1200, 30), r);
      id = r.tag_id;
      ptrs = last_ptrs;
      lookup_wait(blk(1200, 30), REQ_WRITE, 6'd26, c, got);
      repeat (12) @(posedge clk);
      opens.delete();
      frees.delete();
      repl_ops.delete();

      // No write-back slot: the step waits for one and the block stays dirty
      accept_opens = 1'b0;
      maint_pass(blk(1200, 30), REQ_CLEAN, 1'b0, 6'd27, c, got);
      accept_opens = 1'b1;
      check(got && c.outcome == OUTCOME_RETRY && c.retry == RETRY_WRITE_BACK && opens.size() == 1,
            "maint_clean_no_slot_retries");
      maint_pass(blk(1200, 30), REQ_CLEAN, 1'b0, 6'd27, c, got);
      ok = got && c.outcome == OUTCOME_RETRY && c.retry == RETRY_WRITE_BACK && opens.size() == 2;
      if (ok) begin
        ok = opens[1].kind == OPEN_WRITE_BACK && opens[1].req_kind == REQ_CLEAN &&
            opens[1].tag_id == id && opens[1].ptrs == ptrs && opens[1].entry.dirty &&
            opens[1].block == blk(1200, 30);
      end
      check(ok, "maint_clean_opens_write_back");
      check(frees.size() == 0 && repl_ops.size() == 0, "maint_clean_keeps_storage_and_pool");

      // Done only once the write-back has its response
      wb_block.push_back(blk(1200, 30));
      maint_pass(blk(1200, 30), REQ_CLEAN, 1'b0, 6'd27, c, got);
      check(got && c.outcome == OUTCOME_RETRY && c.retry == RETRY_WRITE_BACK && opens.size() == 2,
            "maint_clean_waits_for_response");
      wb_block.delete();
      maint_pass(blk(1200, 30), REQ_CLEAN, 1'b0, 6'd27, c, got);
      check(got && c.outcome == OUTCOME_DONE && c.resp == RESP_OKAY && opens.size() == 2,
            "maint_clean_done_after_response");
      repeat (8) @(posedge clk);
      is_resident(blk(1200, 30), resident);
      check(resident && frees.size() == 0, "maint_clean_block_stays");
    end

    // A block held by an MSHR waits for it; an absent block is done at once
    $display("tag_pipe: maintenance on an absent block");
    begin
      opens.delete();
      mshr_block.push_back(blk(1210, 30));
      maint_pass(blk(1210, 30), REQ_CLEAN_INVALIDATE, 1'b0, 6'd28, c, got);
      check(got && c.outcome == OUTCOME_RETRY && c.retry == RETRY_NO_MSHR && opens.size() == 0,
            "maint_open_miss_waits");
      mshr_block.delete();
      maint_pass(blk(1210, 30), REQ_CLEAN_INVALIDATE, 1'b0, 6'd28, c, got);
      check(got && c.outcome == OUTCOME_DONE && opens.size() == 0, "maint_absent_done");
    end

    // Invalidate by address: the dirty block leaves without a write-back
    $display("tag_pipe: invalidate by address");
    begin
      bit ok;
      bit resident;
      int passes;
      zf_retry_e retries[$];
      zf_tag_id_t id;
      zf_seg_ptrs_t ptrs;
      do_install(blk(1201, 30), r);
      id = r.tag_id;
      ptrs = last_ptrs;
      lookup_wait(blk(1201, 30), REQ_WRITE, 6'd29, c, got);
      repeat (12) @(posedge clk);
      opens.delete();
      frees.delete();
      repl_ops.delete();
      maint_run(blk(1201, 30), REQ_INVALIDATE, 1'b0, passes, retries, ok);
      check(ok && passes == 2 && opens.size() == 0, "maint_invalidate_done_without_write_back");
      check(frees.size() == 1 && frees[0].mask == '1 && frees[0].ptrs == ptrs &&
            has_repl_op(REPL_REMOVE, id), "maint_invalidate_releases_block");
      is_resident(blk(1201, 30), resident);
      check(!resident, "maint_invalidate_block_misses");
    end

    // Whole-slice steps on a set with dirty primary and chained blocks
    $display("tag_pipe: whole-slice clean of one set");
    begin
      bit ok;
      bit resident;
      int passes;
      zf_retry_e retries[$];
      fill_set(33, 1300, ok);
      check(ok, "maint_whole_fill_set");
      lookup_wait(blk(1303, 33), REQ_WRITE, 6'd30, c, got);
      ok = got && c.outcome == OUTCOME_DONE;
      lookup_wait(blk(1318, 33), REQ_WRITE, 6'd31, c, got);
      ok = ok && got && c.outcome == OUTCOME_DONE;
      lookup_wait(blk(1331, 33), REQ_WRITE, 6'd32, c, got);
      ok = ok && got && c.outcome == OUTCOME_DONE;
      check(ok, "maint_whole_dirty_setup");
      repeat (12) @(posedge clk);
      opens.delete();
      frees.delete();
      repl_ops.delete();

      // The invalidate form writes nothing back in its walk
      maint_run(blk(0, 33), REQ_INVALIDATE, 1'b1, passes, retries, ok);
      check(ok && passes == 1 && opens.size() == 0, "maint_whole_invalidate_walk_quiet");

      maint_run(blk(0, 33), REQ_CLEAN, 1'b1, passes, retries, ok);
      ok = ok && passes == 4 && opens.size() == 3;
      foreach (retries[i]) if (retries[i] != RETRY_REPLAY) ok = 1'b0;
      check(ok, "maint_whole_clean_one_write_back_per_pass");
      ok = opens.size() == 3;
      if (ok) begin
        ok = opens[0].block == blk(1303, 33) && opens[1].block == blk(1331, 33) &&
            opens[2].block == blk(1318, 33);
      end
      foreach (opens[i]) begin
        if (opens[i].kind != OPEN_WRITE_BACK || opens[i].req_kind != REQ_CLEAN ||
            opens[i].ptrs != block_ptrs[opens[i].block])
          ok = 1'b0;
      end
      check(ok, "maint_whole_clean_visits_ways_then_chain");
      check(frees.size() == 0 && repl_ops.size() == 0, "maint_whole_clean_keeps_blocks");

      // The clean-invalidate walk also only cleans, and a clean set is done at once
      maint_run(blk(0, 33), REQ_CLEAN_INVALIDATE, 1'b1, passes, retries, ok);
      check(ok && passes == 1 && opens.size() == 3, "maint_whole_clean_set_done");
      ok = 1'b1;
      is_resident(blk(1303, 33), resident);
      ok = ok && resident;
      is_resident(blk(1318, 33), resident);
      ok = ok && resident;
      is_resident(blk(1331, 33), resident);
      ok = ok && resident;
      check(ok, "maint_whole_clean_blocks_stay");
    end

    // Clean-invalidate of a dirty chained block: written back, unlinked, storage left to the slot
    $display("tag_pipe: clean-invalidate of a chained block");
    begin
      bit ok;
      bit resident;
      int passes;
      zf_retry_e retries[$];
      lookup_wait(blk(1320, 33), REQ_WRITE, 6'd33, c, got);
      check(got && c.outcome == OUTCOME_DONE, "maint_chain_dirty_setup");
      repeat (12) @(posedge clk);
      opens.delete();
      frees.delete();
      repl_ops.delete();
      maint_run(blk(1320, 33), REQ_CLEAN_INVALIDATE, 1'b0, passes, retries, ok);
      ok = ok && passes == 2 && retries.size() == 1 && retries[0] == RETRY_WRITE_BACK &&
          opens.size() == 1;
      if (ok) begin
        ok = opens[0].kind == OPEN_WRITE_BACK && opens[0].req_kind == REQ_CLEAN_INVALIDATE &&
            tag_id_is_chained(opens[0].tag_id) && opens[0].ptrs == block_ptrs[blk(1320, 33)];
      end
      check(ok, "maint_chain_clean_invalidate_writes_back");
      check(frees.size() == 0 && repl_ops.size() == 1 && repl_ops[0].kind == REPL_REMOVE &&
            repl_ops[0].tag_id == opens[0].tag_id, "maint_chain_clean_invalidate_removes");
      is_resident(blk(1320, 33), resident);
      ok = !resident;
      is_resident(blk(1321, 33), resident);
      ok = ok && resident;
      is_resident(blk(1319, 33), resident);
      check(ok && resident, "maint_chain_clean_invalidate_neighbours_stay");
    end

    // A release still queued for the allocator keeps the unit from reporting drained
    $display("tag_pipe: drained only with every queue empty");
    begin
      bit ok;
      bit resident;
      int passes;
      zf_retry_e retries[$];
      do_install(blk(1203, 30), r);
      repeat (20) @(posedge clk);
      ok = u_ctrl.status.drained;
      free_ready <= 1'b0;
      frees.delete();
      maint_run(blk(1203, 30), REQ_INVALIDATE, 1'b0, passes, retries, resident);
      repeat (20) @(posedge clk);
      ok = ok && resident && !u_ctrl.status.drained;
      free_ready <= 1'b1;
      repeat (4) @(posedge clk);
      check(ok && u_ctrl.status.drained && frees.size() == 1, "drained_waits_for_release");
    end

    // Work already handed to the pipeline finishes while background work is paused
    $display("tag_pipe: paused background work in flight finishes");
    begin
      bit ok;
      zf_tag_id_t id;
      do_install(blk(1204, 30), r);
      id = r.tag_id;
      repeat (8) @(posedge clk);
      ctrl_cmd.pause <= 1'b1;
      ctrl_cmd.drain <= 1'b1;
      compress(blk(1204, 30), id, ok);
      repl_ops.delete();
      repl_pending.valid[0] = 1'b1;
      repl_pending.tag_id[0] = id;
      victim.tag_id <= id;
      victim.tag <= block_tag(blk(1204, 30));
      victim_valid <= 1'b1;
      @(posedge clk);
      while (!u_repl.victim_ready) @(posedge clk);
      victim_valid <= 1'b0;
      repeat (20) @(posedge clk);
      repl_pending = '0;
      check(ok && has_repl_op(REPL_REMOVE, id), "pause_finishes_started_work");
      ctrl_cmd <= '0;
    end

    // A step parked for its write-back slot keeps the block out of the victim search
    $display("tag_pipe: parked step holds its block");
    begin
      bit ok;
      zf_tag_id_t id;
      do_install(blk(1202, 30), r);
      id = r.tag_id;
      lookup_wait(blk(1202, 30), REQ_WRITE, 6'd34, c, got);
      repeat (12) @(posedge clk);
      open_ready = 1'b0;
      completes.delete();
      do_lookup(blk(1202, 30), REQ_CLEAN, 6'd35);
      repeat (12) @(posedge clk);
      busy_id = id;
      #0;
      ok = u_repl.busy && completes.size() == 0;
      open_ready = 1'b1;
      wait_complete(40, c, got);
      repeat (4) @(posedge clk);
      #0;
      check(ok && got && c.outcome == OUTCOME_RETRY && !u_repl.busy, "maint_park_holds_block");
      busy_id = '0;
    end

    // A set-local victim is never the head that the victim search examines in the same cycle
    $display("tag_pipe: set-local victim skips the searched head");
    begin
      bit ok;
      fill_set(34, 1500, ok);
      check(ok, "searched_head_fill_set");
      repeat (4) @(posedge clk);
      busy_id = tag_id_primary(zf_set_t'(34), WAY_W'(0));
      do_install(blk(1600, 34), r);
      busy_id = '0;
      check(r.result == INSTALL_DONE && r.tag_id == tag_id_primary(zf_set_t'(34), WAY_W'(1)),
            "victim_skips_searched_head");
    end

    // A compressed block with a damaged segment is answered with errors and dropped
    $display("tag_pipe: compressed block with a damaged segment");
    begin
      bit ok;
      bit resident;
      zf_tag_id_t comp_id;
      zf_seg_ptr_t comp_ptr;
      do_install(blk(900, 25), r);
      comp_id = r.tag_id;
      compress(blk(900, 25), comp_id, ok);
      comp_ptr = block_ptrs[blk(900, 25)][0];
      comp_ptr.row = BANK_ROW_W'(next_row - 1);
      comp_ptr.bank = '0;
      check(ok, "damaged_setup_compress");
      repeat (8) @(posedge clk);
      beats.delete();
      frees.delete();
      errors.delete();
      repl_ops.delete();
      lookup_wait(blk(900, 25), REQ_READ, 6'd24, c, got);
      repeat (40) @(posedge clk);
      ok = got && beats.size() == 2 && frees.size() == 0 && errors.size() == 0;
      foreach (beats[i]) if (beats[i].error) ok = 1'b0;
      check(ok, "damaged_clean_read_keeps_block");
      bad_ptr = comp_ptr;
      bad_ptr_valid = 1'b1;
      beats.delete();
      lookup_wait(blk(900, 25), REQ_READ, 6'd25, c, got);
      repeat (60) @(posedge clk);
      bad_ptr_valid = 1'b0;
      ok = got && beats.size() == 2;
      foreach (beats[i]) if (!beats[i].error) ok = 1'b0;
      check(ok, "damaged_read_beats_flagged");
      ok = frees.size() == 1 && frees[0].mask == 4'b0001 && frees[0].ptrs[0] == comp_ptr;
      check(ok, "damaged_segments_released");
      ok = errors.size() == 1 && errors[0].kind == ERR_DATA_UNCORRECTABLE &&
          errors[0].detail == ERR_DETAIL_W'(comp_ptr);
      check(ok, "damaged_error_logged");
      ok = 1'b0;
      foreach (repl_ops[i]) if (repl_ops[i].kind == REPL_REMOVE && repl_ops[i].tag_id == comp_id) ok = 1'b1;
      check(ok, "damaged_block_leaves_pool");
      is_resident(blk(900, 25), resident);
      check(!resident, "damaged_block_misses");
    end

    // Two compressed read hits back to back, the second with a damaged segment: only the second
    // is flagged on every beat and dropped, although its segment arrives while the first one's
    // beats leave the decompressor
    $display("tag_pipe: damaged compressed hit behind a clean one");
    begin
      bit ok;
      bit resident;
      zf_tag_id_t clean_id;
      zf_tag_id_t bad_id;
      zf_seg_ptr_t bad_seg;
      do_install(blk(920, 27), r);
      clean_id = r.tag_id;
      compress(blk(920, 27), clean_id, ok);
      check(ok, "overlap_setup_clean");
      do_install(blk(921, 28), r);
      bad_id = r.tag_id;
      compress(blk(921, 28), bad_id, ok);
      check(ok, "overlap_setup_damaged");
      bad_seg.row = BANK_ROW_W'(next_row - 1);
      bad_seg.bank = '0;
      repeat (8) @(posedge clk);
      beats.delete();
      frees.delete();
      errors.delete();
      repl_ops.delete();
      completes.delete();
      bad_ptr = bad_seg;
      bad_ptr_valid = 1'b1;
      do_lookup(blk(920, 27), REQ_READ, 6'd40, 1'b1);
      do_lookup(blk(921, 28), REQ_READ, 6'd41);
      repeat (80) @(posedge clk);
      bad_ptr_valid = 1'b0;
      ok = beats.size() == 4;
      foreach (beats[i]) begin
        if (beats[i].req == 6'd40 && beats[i].error) ok = 1'b0;
        if (beats[i].req == 6'd41 && !beats[i].error) ok = 1'b0;
      end
      if (!ok) begin
        foreach (beats[i])
          $display("tag_pipe: beat of request %0d, error %0d", beats[i].req, beats[i].error);
      end
      check(ok, "overlap_only_damaged_beats_flagged");
      ok = frees.size() == 1 && frees[0].mask == 4'b0001 && frees[0].ptrs[0] == bad_seg;
      check(ok, "overlap_damaged_segments_released");
      ok = errors.size() == 1 && errors[0].kind == ERR_DATA_UNCORRECTABLE &&
          errors[0].source == UNIT_TAG_PIPE && errors[0].addr == block_base(blk(921, 28)) &&
          errors[0].detail == ERR_DETAIL_W'(bad_seg);
      check(ok, "overlap_damaged_logged");
      ok = 1'b1;
      foreach (repl_ops[i]) if (repl_ops[i].kind == REPL_REMOVE && repl_ops[i].tag_id == clean_id) ok = 1'b0;
      check(ok, "overlap_clean_block_kept");
      is_resident(blk(920, 27), resident);
      check(resident, "overlap_clean_block_hits");
      is_resident(blk(921, 28), resident);
      check(!resident, "overlap_damaged_block_misses");
    end

    // A damaged segment pointer found by a read hit: SLVERR, kind 3 with the pointer index, one
    // leaked segment, and the three undamaged pointers released exactly once when the block is
    // dropped
    $display("tag_pipe: read hit meets a damaged segment pointer");
    begin
      bit ok;
      bit resident;
      int leaked_before;
      int released;
      zf_seg_ptrs_t ptrs;
      do_install(blk(930, 29), r);
      check(r.result == INSTALL_DONE, "pointer_error_setup_install");
      ptrs = block_ptrs[blk(930, 29)];
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      leaked_before = leaked;
      fork
        lookup_wait(blk(930, 29), REQ_READ, 6'd29, c, got);
        begin
          force u_dut.ptr_double = 4'b0010;
          repeat (12) @(posedge clk);
          release u_dut.ptr_double;
        end
      join
      repeat (40) @(posedge clk);
      check(got && c.req == 6'd29 && c.resp == RESP_SLVERR, "pointer_error_slverr");
      ok = errors.size() == 1 && errors[0].kind == ERR_POINTER_UNCORRECTABLE &&
          errors[0].source == UNIT_TAG_PIPE && errors[0].addr == block_base(blk(930, 29)) &&
          errors[0].detail == ERR_DETAIL_W'(1);
      if (!ok) begin
        foreach (errors[i])
          $display("tag_pipe: logged kind %0d source %0d addr %h detail %h", errors[i].kind,
                   errors[i].source, errors[i].addr, errors[i].detail);
      end
      check(ok, "pointer_error_logged_with_index");
      check(leaked - leaked_before == 1, "pointer_error_one_segment_leaked");
      released = 0;
      ok = 1'b1;
      foreach (frees[i]) begin
        for (int k = 0; k < SEGS_PER_BLOCK; k++) begin
          if (frees[i].mask[k]) begin
            released++;
            if (k == 1 || frees[i].ptrs[k] != ptrs[k]) ok = 1'b0;
          end
        end
      end
      if (!ok || released != 3) begin
        foreach (frees[i]) $display("tag_pipe: release mask %b", frees[i].mask);
      end
      check(ok && released == 3, "pointer_error_undamaged_released_once");
      is_resident(blk(930, 29), resident);
      check(!resident, "pointer_error_block_dropped");
    end

    // A read hit with two damaged pointers leaks both and logs each of them
    $display("tag_pipe: read hit meets two damaged segment pointers");
    begin
      bit ok;
      int leaked_before;
      int uncorrectable_before;
      zf_seg_ptrs_t ptrs;
      do_install(blk(931, 60), r);
      check(r.result == INSTALL_DONE, "two_pointers_setup_install");
      ptrs = block_ptrs[blk(931, 60)];
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        lookup_wait(blk(931, 60), REQ_READ, 6'd30, c, got);
        damage_pointers(4'b1010, 12);
      join
      repeat (40) @(posedge clk);
      check(got && c.req == 6'd30 && c.resp == RESP_SLVERR, "two_pointers_slverr");
      ok = pointers_logged(blk(931, 60), 4'b1010);
      if (!ok) show_errors();
      check(ok, "two_pointers_logged_each");
      check(uncorrectable - uncorrectable_before == 2, "two_pointers_two_uncorrectable");
      $display("tag_pipe: two damaged pointers leaked %0d segments", leaked - leaked_before);
      check(leaked - leaked_before == 2, "two_pointers_two_segments_leaked");
      check(released_undamaged(ptrs, 4'b1010), "two_pointers_undamaged_released");
    end

    // An eviction whose pointers read at issue are damaged logs kind 3 and counts as a lookup does
    $display("tag_pipe: eviction meets damaged segment pointers");
    begin
      bit ok;
      bit resident;
      int leaked_before;
      int uncorrectable_before;
      zf_tag_id_t id;
      zf_seg_ptrs_t ptrs;
      do_install(blk(932, 61), r);
      check(r.result == INSTALL_DONE, "evict_pointer_setup_install");
      id = r.tag_id;
      ptrs = block_ptrs[blk(932, 61)];
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      repl_ops.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        offer_victim(id, blk(932, 61));
        damage_pointers(4'b0101, 12);
      join
      repeat (40) @(posedge clk);
      ok = pointers_logged(blk(932, 61), 4'b0101);
      if (!ok) show_errors();
      check(ok, "evict_pointer_logged_with_indices");
      check(uncorrectable - uncorrectable_before == 2, "evict_pointer_counted");
      check(leaked - leaked_before == 2, "evict_pointer_segments_leaked");
      check(released_undamaged(ptrs, 4'b0101), "evict_pointer_undamaged_released");
      check(has_repl_op(REPL_REMOVE, id), "evict_pointer_block_removed");
      is_resident(blk(932, 61), resident);
      check(!resident, "evict_pointer_block_gone");
    end

    // Four damaged pointers of an evicted block make four entries and four counts
    $display("tag_pipe: eviction meets four damaged segment pointers");
    begin
      bit ok;
      bit resident;
      int leaked_before;
      int uncorrectable_before;
      zf_tag_id_t id;
      zf_seg_ptrs_t ptrs;
      do_install(blk(936, 67), r);
      check(r.result == INSTALL_DONE, "evict_four_pointers_setup_install");
      id = r.tag_id;
      ptrs = block_ptrs[blk(936, 67)];
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        offer_victim(id, blk(936, 67));
        damage_pointers(4'b1111, 12);
      join
      repeat (40) @(posedge clk);
      ok = pointers_logged(blk(936, 67), 4'b1111);
      if (!ok) show_errors();
      check(ok, "evict_four_pointers_logged");
      $display("tag_pipe: four damaged pointers counted %0d uncorrectable, %0d leaked",
               uncorrectable - uncorrectable_before, leaked - leaked_before);
      check(uncorrectable - uncorrectable_before == 4, "evict_four_pointers_uncorrectable");
      check(leaked - leaked_before == 4, "evict_four_pointers_leaked");
      check(released_undamaged(ptrs, 4'b1111), "evict_four_pointers_none_released");
      is_resident(blk(936, 67), resident);
      check(!resident, "evict_four_pointers_block_gone");
    end

    // A read hit with four damaged pointers, right behind a second one on another block, logs
    // every pointer of both in order
    $display("tag_pipe: two read hits meet four damaged segment pointers each");
    begin
      bit ok;
      bit got_second;
      int leaked_before;
      int uncorrectable_before;
      zf_complete_t c_second;
      do_install(blk(937, 68), r);
      check(r.result == INSTALL_DONE, "read_four_pointers_setup_first");
      do_install(blk(938, 69), r);
      check(r.result == INSTALL_DONE, "read_four_pointers_setup_second");
      repeat (8) @(posedge clk);
      errors.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      completes.delete();
      fork
        begin
          do_lookup(blk(937, 68), REQ_READ, 6'd36, 1'b1);
          do_lookup(blk(938, 69), REQ_READ, 6'd37);
          wait_complete(60, c, got);
          wait_complete(60, c_second, got_second);
        end
        damage_pointers(4'b1111, 16);
      join
      repeat (60) @(posedge clk);
      check(got && c.resp == RESP_SLVERR && got_second && c_second.resp == RESP_SLVERR &&
            c.req != c_second.req, "read_four_pointers_slverr");
      ok = errors.size() == 8;
      for (int k = 0; k < 8 && ok; k++) begin
        ok = errors[k].kind == ERR_POINTER_UNCORRECTABLE && errors[k].source == UNIT_TAG_PIPE &&
            errors[k].detail == ERR_DETAIL_W'(k % 4) &&
            errors[k].addr == errors[k - k % 4].addr;
      end
      ok = ok && (errors[0].addr == block_base(blk(937, 68)) &&
                  errors[4].addr == block_base(blk(938, 69)) ||
                  errors[0].addr == block_base(blk(938, 69)) &&
                  errors[4].addr == block_base(blk(937, 68)));
      if (!ok) show_errors();
      check(ok, "read_four_pointers_logged");
      $display("tag_pipe: two reads on four damaged pointers counted %0d uncorrectable, %0d leaked",
               uncorrectable - uncorrectable_before, leaked - leaked_before);
      check(uncorrectable - uncorrectable_before == 8, "read_four_pointers_uncorrectable");
      check(leaked - leaked_before == 8, "read_four_pointers_leaked");
    end

    // A dirty eviction with a damaged pointer is dropped without a write-back
    $display("tag_pipe: dirty eviction meets a damaged segment pointer");
    begin
      bit ok;
      bit resident;
      int leaked_before;
      int uncorrectable_before;
      zf_tag_id_t id;
      zf_seg_ptrs_t ptrs;
      do_install(blk(933, 62), r);
      id = r.tag_id;
      ptrs = block_ptrs[blk(933, 62)];
      lookup_wait(blk(933, 62), REQ_WRITE, 6'd31, c, got);
      check(r.result == INSTALL_DONE && got && c.resp == RESP_OKAY, "dirty_evict_pointer_setup");
      repeat (40) @(posedge clk);
      frees.delete();
      errors.delete();
      opens.delete();
      repl_ops.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        offer_victim(id, blk(933, 62));
        damage_pointers(4'b1000, 12);
      join
      repeat (40) @(posedge clk);
      check(!write_back_opened(), "dirty_evict_pointer_no_write_back");
      ok = pointer_logged(blk(933, 62), 3);
      if (!ok) show_errors();
      check(ok, "dirty_evict_pointer_logged");
      check(uncorrectable - uncorrectable_before == 1 && leaked - leaked_before == 1,
            "dirty_evict_pointer_counted");
      check(released_undamaged(ptrs, 4'b1000), "dirty_evict_pointer_undamaged_released");
      is_resident(blk(933, 62), resident);
      check(!resident, "dirty_evict_pointer_block_gone");
    end

    // A clean set-local victim whose pointers are damaged is replaced, logged and counted
    $display("tag_pipe: replaced clean victim with a damaged segment pointer");
    begin
      bit ok;
      int leaked_before;
      int uncorrectable_before;
      zf_block_addr_t victim_block;
      bit victim_known;
      fill_set(63, 2000, ok);
      check(ok, "replace_pointer_fill_set");
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        do_install(blk(2100, 63), r);
        damage_pointers(4'b0010, 25);
      join
      repeat (20) @(posedge clk);
      check(r.result == INSTALL_DONE, "replace_pointer_install_done");
      victim_known = 1'b0;
      for (int p = 0; p < WAYS + CHAIN_SLOTS; p++) begin
        if (frees.size() == 1 && frees[0].ptrs[0] == block_ptrs[blk(2000 + p, 63)][0]) begin
          victim_block = blk(2000 + p, 63);
          victim_known = 1'b1;
        end
      end
      check(victim_known && released_undamaged(block_ptrs[victim_block], 4'b0010),
            "replace_pointer_undamaged_released");
      ok = victim_known && pointer_logged(victim_block, 1);
      if (!ok) show_errors();
      check(ok, "replace_pointer_logged");
      check(uncorrectable - uncorrectable_before == 1 && leaked - leaked_before == 1,
            "replace_pointer_counted");
    end

    // A dirty set-local victim whose pointers are damaged is dropped, not written back
    $display("tag_pipe: replaced dirty victim with a damaged segment pointer");
    begin
      bit ok;
      int leaked_before;
      int uncorrectable_before;
      fill_set(64, 2200, ok);
      lookup_wait(blk(2200, 64), REQ_WRITE, 6'd32, c, got);
      check(ok && got && c.outcome == OUTCOME_DONE, "replace_dirty_pointer_setup");
      repeat (20) @(posedge clk);
      frees.delete();
      errors.delete();
      opens.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        do_install(blk(2300, 64), r);
        damage_pointers(4'b0100, 25);
      join
      repeat (20) @(posedge clk);
      check(r.result == INSTALL_DONE && r.tag_id == tag_id_primary(zf_set_t'(64), '0),
            "replace_dirty_pointer_install_done");
      check(!write_back_opened(), "replace_dirty_pointer_no_write_back");
      ok = pointer_logged(blk(2200, 64), 2);
      if (!ok) show_errors();
      check(ok, "replace_dirty_pointer_logged");
      check(uncorrectable - uncorrectable_before == 1 && leaked - leaked_before == 1,
            "replace_dirty_pointer_counted");
      check(released_undamaged(block_ptrs[blk(2200, 64)], 4'b0100),
            "replace_dirty_pointer_undamaged_released");
    end

    // Clean-invalidate of a dirty block with a damaged pointer drops it without a write-back
    $display("tag_pipe: clean-invalidate meets a damaged segment pointer");
    begin
      bit ok;
      bit resident;
      int passes;
      zf_retry_e retries[$];
      int leaked_before;
      int uncorrectable_before;
      do_install(blk(934, 65), r);
      lookup_wait(blk(934, 65), REQ_WRITE, 6'd33, c, got);
      check(r.result == INSTALL_DONE && got && c.resp == RESP_OKAY, "maint_pointer_setup");
      repeat (12) @(posedge clk);
      frees.delete();
      errors.delete();
      opens.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        maint_run(blk(934, 65), REQ_CLEAN_INVALIDATE, 1'b0, passes, retries, ok);
        damage_pointers(4'b0001, 30);
      join
      repeat (20) @(posedge clk);
      check(ok, "maint_pointer_done");
      check(!write_back_opened(), "maint_pointer_no_write_back");
      ok = pointer_logged(blk(934, 65), 0);
      if (!ok) show_errors();
      check(ok, "maint_pointer_logged");
      check(uncorrectable - uncorrectable_before == 1 && leaked - leaked_before == 1,
            "maint_pointer_counted");
      check(released_undamaged(block_ptrs[blk(934, 65)], 4'b0001), "maint_pointer_undamaged_released");
      is_resident(blk(934, 65), resident);
      check(!resident, "maint_pointer_block_gone");
    end

    // A recompression start that finds damaged pointers drops the block as an eviction does
    $display("tag_pipe: recompression start meets damaged segment pointers");
    begin
      bit ok;
      bit resident;
      int leaked_before;
      int uncorrectable_before;
      zf_tag_id_t id;
      zf_recomp_started_t sr;
      do_install(blk(940, 70), r);
      check(r.result == INSTALL_DONE, "start_pointer_setup_install");
      id = r.tag_id;
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      repl_ops.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        send_start(blk(940, 70), id, got, sr);
        damage_pointers(4'b0110, 12);
      join
      repeat (40) @(posedge clk);
      $display("tag_pipe: damaged start answered with status %0d", sr.status);
      check(got && sr.status == START_DROPPED, "start_pointer_answered_dropped");
      ok = pointers_logged(blk(940, 70), 4'b0110);
      if (!ok) show_errors();
      check(ok, "start_pointer_logged");
      check(uncorrectable - uncorrectable_before == 2 && leaked - leaked_before == 2,
            "start_pointer_counted");
      check(released_undamaged(block_ptrs[blk(940, 70)], 4'b0110),
            "start_pointer_undamaged_released");
      check(has_repl_op(REPL_REMOVE, id), "start_pointer_block_removed");
      is_resident(blk(940, 70), resident);
      check(!resident, "start_pointer_block_gone");
    end

    // A store-back or growth install that finds damaged pointers in its tag drops the old image
    // and puts the new block in its place, so the block stays in one tag
    for (int round = 0; round < 2; round++) begin
      bit ok;
      bit resident;
      int leaked_before;
      int uncorrectable_before;
      string name;
      string label;
      zf_install_e kind;
      zf_tag_id_t id;
      zf_seg_ptrs_t old_ptrs;
      zf_block_addr_t block;
      kind = round == 0 ? INSTALL_STORE_BACK : INSTALL_GROWTH;
      name = round == 0 ? "store_back_pointer" : "growth_pointer";
      block = blk(941 + round, 71 + round);
      label = round == 0 ? "store-back" : "growth";
      $display("tag_pipe: %s install meets a damaged segment pointer", label);
      do_install(block, r);
      check(r.result == INSTALL_DONE, {name, "_setup_install"});
      id = r.tag_id;
      old_ptrs = block_ptrs[block];
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      repl_ops.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        send_raw_install(block, kind, id, r);
        damage_pointers(4'b0010, 12);
      join
      repeat (40) @(posedge clk);
      $display("tag_pipe: damaged %s install result %0d in tag ID %h (old %h)", name, r.result,
               r.tag_id, id);
      check(r.result == INSTALL_DONE && r.tag_id == id && !tag_added(), {name, "_in_place"});
      ok = pointer_logged(block, 1);
      if (!ok) show_errors();
      check(ok, {name, "_logged"});
      check(uncorrectable - uncorrectable_before == 1 && leaked - leaked_before == 1,
            {name, "_counted"});
      check(released_undamaged(old_ptrs, 4'b0010), {name, "_undamaged_released"});
      read_check(block, 6'd36, ~fill_pattern(block, 0), ~fill_pattern(block, 1), ok);
      check(ok, {name, "_new_data_read"});
      repeat (12) @(posedge clk);
      offer_victim(id, block);
      repeat (30) @(posedge clk);
      is_resident(block, resident);
      check(!resident, {name, "_one_tag"});
    end

    // A commit whose pointer read finds damage installs the compressed image and drops the
    // damaged pointers, and an incompressible result drops the block
    $display("tag_pipe: recompression commits meet a damaged segment pointer");
    for (int round = 0; round < 2; round++) begin
      bit ok;
      bit resident;
      int leaked_before;
      int uncorrectable_before;
      string name;
      zf_tag_id_t id;
      zf_block_addr_t block;
      zf_recomp_started_t sr;
      zf_recomp_done_t cr;
      name = round == 0 ? "commit_pointer" : "commit_raw_pointer";
      block = blk(943 + round, 73 + round);
      do_install(block, r);
      id = r.tag_id;
      repeat (8) @(posedge clk);
      send_start(block, id, got, sr);
      check(r.result == INSTALL_DONE && got && sr.status == START_ACCEPTED, {name, "_setup"});
      frees.delete();
      errors.delete();
      repl_ops.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        send_commit(block, id, round == 0 ? zf_size_t'(1) : SIZE_RAW, got, cr);
        damage_pointers(4'b1000, 12);
      join
      repeat (40) @(posedge clk);
      $display("tag_pipe: damaged %s answered with status %0d", name, cr.status);
      check(got && cr.status == (round == 0 ? COMMIT_DONE : COMMIT_ABORTED), {name, "_answer"});
      ok = pointer_logged(block, 3);
      if (!ok) show_errors();
      check(ok, {name, "_logged"});
      check(uncorrectable - uncorrectable_before == 1 && leaked - leaked_before == 1,
            {name, "_counted"});
      check(released_undamaged(block_ptrs[block], 4'b1000), {name, "_undamaged_released"});
      is_resident(block, resident);
      check(resident == (round == 0), {name, round == 0 ? "_block_kept" : "_block_gone"});
    end

    // A damaged pointer found by a read and again by an eviction before the read's drop is
    // logged and counted once
    $display("tag_pipe: read and eviction meet the same damaged segment pointer");
    begin
      bit ok;
      bit resident;
      int leaked_before;
      int uncorrectable_before;
      zf_tag_id_t id;
      do_install(blk(945, 75), r);
      check(r.result == INSTALL_DONE, "read_evict_pointer_setup");
      id = r.tag_id;
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      repl_ops.delete();
      completes.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        begin
          do_lookup(blk(945, 75), REQ_READ, 6'd37);
          offer_victim(id, blk(945, 75));
        end
        damage_pointers(4'b0011, 16);
      join
      wait_complete(40, c, got);
      repeat (40) @(posedge clk);
      check(got && c.req == 6'd37 && c.resp == RESP_SLVERR, "read_evict_pointer_slverr");
      ok = pointers_logged(blk(945, 75), 4'b0011);
      if (!ok) show_errors();
      check(ok, "read_evict_pointer_logged_once");
      $display("tag_pipe: read and eviction counted %0d uncorrectable, %0d leaked",
               uncorrectable - uncorrectable_before, leaked - leaked_before);
      check(uncorrectable - uncorrectable_before == 2 && leaked - leaked_before == 2,
            "read_evict_pointer_counted_once");
      check(released_undamaged(block_ptrs[blk(945, 75)], 4'b0011),
            "read_evict_pointer_undamaged_released");
      is_resident(blk(945, 75), resident);
      check(!resident, "read_evict_pointer_block_gone");
    end

    // Two reads that meet the same damaged pointer before the first drop log it once
    $display("tag_pipe: two reads meet the same damaged segment pointer");
    begin
      bit ok;
      int leaked_before;
      int uncorrectable_before;
      do_install(blk(946, 76), r);
      check(r.result == INSTALL_DONE, "read_read_pointer_setup");
      repeat (8) @(posedge clk);
      frees.delete();
      errors.delete();
      completes.delete();
      leaked_before = leaked;
      uncorrectable_before = uncorrectable;
      fork
        begin
          do_lookup(blk(946, 76), REQ_READ, 6'd38, 1'b1);
          do_lookup(blk(946, 76), REQ_READ, 6'd39);
        end
        damage_pointers(4'b0100, 16);
      join
      repeat (60) @(posedge clk);
      ok = completes.size() == 2;
      foreach (completes[i]) if (completes[i].resp != RESP_SLVERR) ok = 1'b0;
      check(ok, "read_read_pointer_both_slverr");
      ok = pointer_logged(blk(946, 76), 2);
      if (!ok) show_errors();
      check(ok, "read_read_pointer_logged_once");
      check(uncorrectable - uncorrectable_before == 1 && leaked - leaked_before == 1,
            "read_read_pointer_counted_once");
      check(released_undamaged(block_ptrs[blk(946, 76)], 4'b0100),
            "read_read_pointer_undamaged_released");
    end

    // A compressed read hit counts as served through the decompressor only when its pointers are
    // whole
    $display("tag_pipe: compressed read hits dropped on a damaged pointer are not counted");
    begin
      bit ok;
      int counted_before;
      zf_tag_id_t comp_id;
      do_install(blk(935, 66), r);
      comp_id = r.tag_id;
      compress(blk(935, 66), comp_id, ok);
      check(ok, "comp_count_setup_compress");
      repeat (8) @(posedge clk);
      counted_before = comp_read_hits;
      lookup_wait(blk(935, 66), REQ_READ, 6'd34, c, got);
      repeat (40) @(posedge clk);
      check(got && c.resp == RESP_OKAY && comp_read_hits - counted_before == 1,
            "comp_count_clean_read_counted");
      counted_before = comp_read_hits;
      fork
        lookup_wait(blk(935, 66), REQ_READ, 6'd35, c, got);
        damage_pointers(4'b0001, 12);
      join
      repeat (40) @(posedge clk);
      check(got && c.req == 6'd35 && c.resp == RESP_SLVERR, "comp_count_pointer_slverr");
      $display("tag_pipe: dropped compressed read counted %0d times", comp_read_hits - counted_before);
      check(comp_read_hits == counted_before, "comp_count_dropped_read_not_counted");
    end

    // A masked write that leaves a damaged word poisoned is answered with SLVERR, logged with
    // its block and segment pointer, and counted
    $display("tag_pipe: masked write meets a damaged word");
    begin
      bit ok;
      zf_seg_ptr_t word_ptr;
      int uncorrectable_before;
      do_install(blk(910, 26), r);
      check(r.result == INSTALL_DONE, "masked_write_setup_install");
      word_ptr = block_ptrs[blk(910, 26)][1];
      repeat (8) @(posedge clk);
      errors.delete();
      uncorrectable_before = uncorrectable;
      bad_ptr = word_ptr;
      bad_ptr_valid = 1'b1;
      lookup_wait(blk(910, 26), REQ_WRITE, 6'd27, c, got);
      repeat (20) @(posedge clk);
      bad_ptr_valid = 1'b0;
      check(got && c.req == 6'd27 && c.outcome == OUTCOME_DONE && c.resp == RESP_SLVERR,
            "masked_write_slverr");
      ok = errors.size() == 1 && errors[0].kind == ERR_DATA_UNCORRECTABLE &&
          errors[0].source == UNIT_TAG_PIPE && errors[0].addr == block_base(blk(910, 26)) &&
          errors[0].detail == ERR_DETAIL_W'(word_ptr);
      if (!ok) begin
        foreach (errors[i])
          $display("tag_pipe: logged kind %0d source %0d addr %h detail %h", errors[i].kind,
                   errors[i].source, errors[i].addr, errors[i].detail);
      end
      check(ok, "masked_write_logged");
      check(uncorrectable - uncorrectable_before == 1, "masked_write_counted");
      errors.delete();
      lookup_wait(blk(910, 26), REQ_WRITE, 6'd28, c, got);
      repeat (20) @(posedge clk);
      check(got && c.resp == RESP_OKAY && errors.size() == 0, "masked_write_clean_after");
    end

    // A compressed read hit answers at most 6 cycles later than a raw hit in the same set
    $display("tag_pipe: compressed read hit latency");
    begin
      bit ok;
      longint raw_latency;
      longint comp_latency;
      zf_tag_id_t comp_id;
      do_install(blk(1710, 46), r);
      do_install(blk(1711, 46), r);
      comp_id = r.tag_id;
      compress(blk(1711, 46), comp_id, ok);
      check(ok, "comp_latency_setup_compress");
      repeat (8) @(posedge clk);
      beats.delete();
      first_beat_cycle = -1;
      lookup_wait(blk(1710, 46), REQ_READ, 6'd42, c, got);
      repeat (20) @(posedge clk);
      raw_latency = first_beat_cycle - lookup_cycle;
      beats.delete();
      first_beat_cycle = -1;
      lookup_wait(blk(1711, 46), REQ_READ, 6'd43, c, got);
      repeat (30) @(posedge clk);
      comp_latency = first_beat_cycle - lookup_cycle;
      $display("tag_pipe: lookup handshake to first beat: raw %0d, compressed %0d cycles",
               raw_latency, comp_latency);
      check(got && beats.size() == 2 && raw_latency > 0 && comp_latency > 0 &&
            comp_latency <= raw_latency + 6, "comp_hit_latency");

      // The store-back answer may come after the block is read, or refuse the MSHR
      for (int round = 0; round < 3; round++) begin
        zf_mshr_idx_t mshr;
        bit late;
        late = round == 1;
        accept_opens = round != 2;
        opens.delete();
        beats.delete();
        fill_beats.delete();
        completes.delete();
        @(negedge clk);
        open_ready = !late;
        do_lookup(blk(1711, 46), REQ_READ, zf_req_idx_t'(44 + round));
        repeat (30) @(posedge clk);
        ok = !late || (beats.size() == 0 && fill_beats.size() == 0);
        @(negedge clk);
        open_ready = 1'b1;
        repeat (30) @(posedge clk);
        mshr = zf_mshr_idx_t'(opens.size());
        ok = ok && opens.size() == 1 && opens[0].kind == OPEN_STORE_BACK &&
            opens[0].tag_id == comp_id && beats.size() == 2 && completes.size() == 1;
        foreach (beats[i]) if (beats[i].req != zf_req_idx_t'(44 + round)) ok = 1'b0;
        if (round == 2) begin
          ok = ok && fill_beats.size() == 0;
        end else begin
          ok = ok && fill_beats.size() == 4;
          foreach (fill_beats[i]) begin
            if (fill_beats[i].mshr != mshr || fill_beats[i].seg != 2'(i)) ok = 1'b0;
          end
        end
        if (!ok) begin
          $display("tag_pipe: store-back round %0d: %0d opens, %0d beats, %0d fill beats", round,
                   opens.size(), beats.size(), fill_beats.size());
        end
        check(ok, $sformatf("comp_hit_store_back_round_%0d", round));

        // Free the MSHR without an install, as a store-back refused its
        // segments does. Its hold must end, or the block stays busy.
        if (round != 2) begin
          bit held;
          held = u_dut.hold_valid_q[mshr];
          @(negedge clk);
          free_strobe = 1'b1;
          free_index = mshr;
          @(negedge clk);
          free_strobe = 1'b0;
          @(posedge clk);
          #0.1;
          check(held && !u_dut.hold_valid_q[mshr],
                $sformatf("comp_hit_store_back_hold_ends_%0d", round));
        end
      end
      accept_opens = 1'b1;
    end

    // A read miss refused an MSHR is counted only on the pass whose open is taken
    $display("tag_pipe: read miss counted once over a retry");
    begin
      bit ok;
      read_misses = 0;
      accept_opens = 1'b0;
      lookup_wait(blk(1720, 47), REQ_READ, 6'd48, c, got);
      ok = got && c.outcome == OUTCOME_RETRY && read_misses == 0;
      accept_opens = 1'b1;
      repeat (4) @(posedge clk);
      lookup_wait(blk(1720, 47), REQ_READ, 6'd48, c, got);
      repeat (4) @(posedge clk);
      check(ok && got && c.outcome == OUTCOME_PARKED && read_misses == 1,
            "read_miss_counted_once");
    end

    // A lookup sent round again for want of an MSHR ticks the pools on its first pass only, and
    // the next request on the same index ticks again
    $display("tag_pipe: one tick per primary miss over retries");
    begin
      bit ok;
      int first_ticks;
      int next_ticks;
      accept_opens = 1'b0;
      repl_ops.delete();
      lookup_wait(blk(1730, 49), REQ_READ, 6'd50, c, got);
      ok = got && c.outcome == OUTCOME_RETRY;
      lookup_wait(blk(1730, 49), REQ_READ, 6'd50, c, got);
      ok = ok && got && c.outcome == OUTCOME_RETRY;
      accept_opens = 1'b1;
      repeat (4) @(posedge clk);
      lookup_wait(blk(1730, 49), REQ_READ, 6'd50, c, got);
      ok = ok && got && c.outcome == OUTCOME_PARKED;
      repeat (4) @(posedge clk);
      first_ticks = 0;
      foreach (repl_ops[i]) if (repl_ops[i].kind == REPL_TICK) first_ticks++;
      repl_ops.delete();
      lookup_wait(blk(1731, 49), REQ_READ, 6'd50, c, got);
      ok = ok && got && c.outcome == OUTCOME_PARKED;
      repeat (4) @(posedge clk);
      next_ticks = 0;
      foreach (repl_ops[i]) if (repl_ops[i].kind == REPL_TICK) next_ticks++;
      $display("tag_pipe: %0d tick(s) over three passes, %0d for the next request", first_ticks,
               next_ticks);
      check(ok && first_ticks == 1 && next_ticks == 1, "one_tick_per_primary_miss");
    end

    // A size-0 read hit can end its slot in the cycle in which a raw read hit in another bank
    // ends its own, so the two are sent at every spacing
    $display("tag_pipe: size-0 read hit next to a raw read hit");
    begin
      bit ok;
      bit all_ok;
      zf_tag_id_t zero_id;
      int spacing_beats;
      do_install(blk(1700, 44), r);
      do_install(blk(1701, 45), r);
      zero_id = r.tag_id;
      compress(blk(1701, 45), zero_id, ok, 1'b1);
      check(ok, "size_zero_setup_compress");
      repeat (8) @(posedge clk);
      all_ok = 1'b1;
      for (int spacing = 0; spacing <= 8; spacing++) begin
        beats.delete();
        completes.delete();
        do_lookup(blk(1700, 44), REQ_READ, 6'd40, spacing == 0);
        repeat (spacing) @(posedge clk);
        do_lookup(blk(1701, 45), REQ_READ, 6'd41);
        repeat (40) @(posedge clk);
        spacing_beats = 0;
        foreach (beats[i]) begin
          if (beats[i].req == 6'd41) begin
            spacing_beats++;
            if (beats[i].data != '0 || beats[i].error) all_ok = 1'b0;
          end
        end
        ok = completes.size() == 2 && beats.size() == 4 && spacing_beats == 2 &&
            u_dut.slot_valid_q == '0 && u_ctrl.status.drained;
        if (!ok) $display("tag_pipe: spacing %0d: %0d completions, %0d beats, slots %b",
                          spacing, completes.size(), beats.size(), u_dut.slot_valid_q);
        all_ok = all_ok && ok;
      end
      check(all_ok, "size_zero_next_to_raw_frees_slots");
    end

    // Two sets of one bank are looked up in consecutive cycles
    $display("tag_pipe: lookups to two sets of one bank");
    begin
      bit ok;
      do_install(blk(70, 10), r);
      repeat (4) @(posedge clk);
      completes.delete();
      beats.delete();
      handshakes.delete();
      do_lookup(blk(50, 6), REQ_READ, 6'd14, 1'b1);
      do_lookup(blk(70, 10), REQ_READ, 6'd15);
      for (int i = 0; i < 60 && (completes.size() < 2 || beats.size() < 4); i++) @(posedge clk);
      $display("tag_pipe: handshakes %0d cycle(s) apart", handshakes.size() == 2 ?
               handshakes[1] - handshakes[0] : -1);
      check(handshakes.size() == 2 && handshakes[1] - handshakes[0] == 1, "same_bank_back_to_back");
      ok = completes.size() == 2 && beats.size() == 4;
      foreach (completes[i]) if (completes[i].outcome != OUTCOME_DONE) ok = 1'b0;
      foreach (beats[i]) begin
        if (beats[i].data != fill_pattern(
                beats[i].req == 6'd14 ? blk(50, 6) : blk(70, 10), beats[i].beat
            ))
          ok = 1'b0;
      end
      check(ok, "same_bank_back_to_back_data");
    end

    // A chain walk whose walker is taken by another set of the bank is sent round again
    $display("tag_pipe: walk with its walker taken");
    begin
      bit ok;
      int bounces;
      fill_set(31, 4000, ok);
      check(ok, "walker_taken_fill_first_set");
      fill_set(35, 5000, ok);
      check(ok, "walker_taken_fill_second_set");
      repeat (4) @(posedge clk);
      completes.delete();
      beats.delete();
      bounces = 0;
      fork
        begin
          do_lookup(blk(4016, 31), REQ_READ, 6'd16, 1'b1);
          do_lookup(blk(5016, 35), REQ_READ, 6'd17);
        end
        begin
          for (int i = 0; i < 80; i++) begin
            @(posedge clk);
            if (u_dut.s3_valid_q && u_dut.s3_bounce_q) bounces++;
          end
        end
      join
      $display("tag_pipe: %0d walk(s) sent round again", bounces);
      ok = completes.size() == 2 && beats.size() == 4 && bounces > 0;
      foreach (completes[i]) if (completes[i].outcome != OUTCOME_DONE) ok = 1'b0;
      foreach (beats[i]) begin
        if (beats[i].data != fill_pattern(
                beats[i].req == 6'd16 ? blk(4016, 31) : blk(5016, 35), beats[i].beat
            ))
          ok = 1'b0;
      end
      check(ok, "walker_taken_lookup_replayed");
    end

    // Fills into full chains of four sets, one per bank, take at most four cycles each, the
    // rate at which the miss engine needs them for 32 bytes per cycle
    $display("tag_pipe: fill install rate into full chains");
    begin
      bit ok;
      bit all_ok;
      zf_install_t ins;
      longint first;
      real per_install;
      int unsigned rate_installs = 64;
      all_ok = 1'b1;
      for (int unsigned set = 40; set < 44; set++) begin
        fill_set(set, 6000 + 100 * (set - 40), ok);
        all_ok = all_ok && ok;
      end
      check(all_ok, "full_chain_rate_fill_sets");
      repeat (4) @(posedge clk);
      install_resps.delete();
      first = -1;
      for (int unsigned i = 0; i < rate_installs; i++) begin
        ins = '0;
        ins.kind = INSTALL_FILL;
        ins.block = blk(7000 + i, 40 + i % 4);
        ins.entry.valid = 1'b1;
        ins.entry.size = SIZE_RAW;
        for (int k = 0; k < SEGS_PER_BLOCK; k++) begin
          ins.ptrs[k].row = BANK_ROW_W'(next_row);
          ins.ptrs[k].bank = BANK_W'(k);
        end
        next_row++;
        u_miss.install_valid <= 1'b1;
        u_miss.install <= ins;
        @(posedge clk);
        while (!u_miss.install_ready) @(posedge clk);
        if (first < 0) first = cycle - 1;
      end
      u_miss.install_valid <= 1'b0;
      for (int i = 0; i < 4000 && install_resps.size() < rate_installs; i++) @(posedge clk);
      per_install = real'(cycle - first) / real'(rate_installs);
      $display("tag_pipe: %0d fills into full chains in %0d cycles, %0.2f cycles each",
               install_resps.size(), cycle - first, per_install);
      ok = install_resps.size() == rate_installs;
      foreach (install_resps[i]) if (install_resps[i].result != INSTALL_DONE) ok = 1'b0;
      check(ok, "full_chain_fills_done");
      check(ok && per_install <= 4.0, "full_chain_fill_rate");
    end

    repeat (20) @(posedge clk);

    // Idle: from cycle 64 on, no tag, pointer or link RAM is enabled
    begin
      bit quiet = 1'b1;
      repeat (64) @(posedge clk);
      repeat (64) begin
        @(posedge clk);
        if (u_dut.issue || u_dut.row_wr_en || u_dut.ptr_en || u_dut.link_en != '0) quiet = 1'b0;
      end
      check(quiet, "idle_rams_disabled");
    end

    $display("tag_pipe: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #400000;
    $display("FAIL: tag_pipe_timeout");
    $display("tag_pipe: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
