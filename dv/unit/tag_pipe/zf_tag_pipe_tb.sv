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
  zf_alloc_if u_alloc (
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

  logic lookup_whole = 1'b0;
  logic lookup_critical = 1'b0;

  zf_tag_pipe u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (u_lookup),
      .lookup_whole   (lookup_whole),
      .lookup_critical(lookup_critical),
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

  // Miss engine stand-in: MSHR file of blocks, answers two cycles after a query
  zf_block_addr_t mshr_block[$];
  logic [1:0] q_valid_q;
  zf_block_addr_t q_block_q[2];
  assign u_miss.query_ready = 1'b1;
  always @(posedge clk) begin
    q_valid_q <= {q_valid_q[0], u_miss.query_valid};
    q_block_q[0] <= u_miss.query.block;
    q_block_q[1] <= q_block_q[0];
  end
  always_comb begin
    u_miss.query_resp_valid = q_valid_q[1];
    u_miss.query_resp = '0;
    foreach (mshr_block[i]) if (mshr_block[i] == q_block_q[1]) u_miss.query_resp.hit = 1'b1;
  end

  zf_mshr_open_t opens[$];
  logic open_resp_q;
  bit accept_opens = 1'b1;
  assign u_miss.open_ready = 1'b1;
  always @(posedge clk) begin
    open_resp_q <= u_miss.open_valid;
    if (rst_n && u_miss.open_valid) begin
      opens.push_back(u_miss.open);
      u_miss.open_resp.accepted <= accept_opens;
      u_miss.open_resp.retry <= RETRY_NO_MSHR;
      u_miss.open_resp.mshr <= zf_mshr_idx_t'(opens.size());
      u_miss.open_resp.wb_entry <= '0;
    end
  end
  assign u_miss.open_resp_valid = open_resp_q;
  assign u_miss.block_data_ready = 1'b1;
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
  always @(posedge clk) begin
    if (rst_n && u_complete.complete_valid) completes.push_back(u_complete.complete);
    if (rst_n && u_complete.hit_data_valid) beats.push_back(u_complete.hit_data);
  end

  // Data array stand-in: segment contents by pointer, fixed latency
  zf_seg_data_t seg_mem[zf_seg_ptr_t];
  longint first_cmd_cycle = -1;
  zf_data_cmd_t cmd_pipe[DATA_LATENCY];
  logic [DATA_LATENCY-1:0] cmd_pipe_valid;
  assign u_data.cmd_ready = 1'b1;
  always @(posedge clk) begin
    if (!rst_n) cmd_pipe_valid <= '0;
    else begin
      cmd_pipe_valid <= {cmd_pipe_valid[DATA_LATENCY-2:0], u_data.cmd_valid};
      for (int i = DATA_LATENCY - 1; i > 0; i--) cmd_pipe[i] <= cmd_pipe[i-1];
      cmd_pipe[0] <= u_data.cmd;
      if (u_data.cmd_valid) begin
        if (first_cmd_cycle < 0) first_cmd_cycle = cycle;
        if (u_data.cmd.write) seg_mem[u_data.cmd.ptr] = u_data.cmd.data;
      end
    end
  end
  always_comb begin
    u_data.rsp_valid = cmd_pipe_valid[DATA_LATENCY-1];
    u_data.rsp = '0;
    u_data.rsp.write = cmd_pipe[DATA_LATENCY-1].write;
    u_data.rsp.id = cmd_pipe[DATA_LATENCY-1].id;
    if (seg_mem.exists(cmd_pipe[DATA_LATENCY-1].ptr)) begin
      u_data.rsp.data = seg_mem[cmd_pipe[DATA_LATENCY-1].ptr];
    end
  end

  // Write buffer stand-in
  assign u_lookup.wbuf_req_ready = 1'b1;
  assign u_lookup.wbuf_data_valid = 1'b0;
  assign u_lookup.wbuf_data = '0;

  // Allocator and node stacks
  assign u_alloc.free_ready = 1'b1;
  assign u_alloc.reserve_ready = 1'b1;
  assign u_alloc.grant_valid = 1'b0;
  assign u_alloc.grant = '0;
  zf_seg_free_t frees[$];
  always @(posedge clk) if (rst_n && u_alloc.free_valid) frees.push_back(u_alloc.free);

  int node_next[TAG_BANKS];
  logic node_grant_q;
  logic [TAG_BANK_W-1:0] node_bank_q;
  assign u_node.node_req_ready = !node_grant_q;
  assign u_node.node_avail = '1;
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
  assign u_repl.victim_valid = 1'b0;
  assign u_repl.victim = '0;
  assign u_repl.pending = '0;
  assign u_repl.busy_id = '0;

  // Recompression idle, control
  assign u_recomp.start_valid = 1'b0;
  assign u_recomp.start = '0;
  assign u_recomp.start_resp_ready = 1'b1;
  assign u_recomp.commit_valid = 1'b0;
  assign u_recomp.commit = '0;
  assign u_recomp.commit_resp_ready = 1'b1;
  assign u_ctrl.cfg = '0;
  assign u_ctrl.cmd = '0;
  assign u_ctrl.errlog_ready = 1'b1;

  always @(posedge clk) begin
    if (u_dut.s3_valid_q && cycle < 0)
      $display(
          "s3 cyc %0d kind %0d set %0d hit %0d open %0d compl %0d walked %0d qhit %0d wb %0d",
          cycle,
          u_dut.s3_op_q.kind,
          u_dut.s3_op_q.set,
          u_dut.w_hit,
          u_dut.w_open,
          u_dut.w_complete,
          u_dut.s3_op_q.walked,
          u_miss.query_resp.hit,
          u_miss.query_resp.write_back_pending
      );
  end

  // Drivers
  longint lookup_cycle;

  task automatic do_lookup(input zf_block_addr_t block, input zf_req_kind_e kind,
                           input zf_req_idx_t req);
    u_lookup.lookup_valid <= 1'b1;
    u_lookup.lookup.block <= block;
    u_lookup.lookup.kind <= kind;
    u_lookup.lookup.req <= req;
    u_lookup.lookup.sector <= 1'b0;
    @(posedge clk);
    while (!u_lookup.lookup_ready) @(posedge clk);
    lookup_cycle = cycle - 1;
    u_lookup.lookup_valid <= 1'b0;
  endtask

  int unsigned next_row = 0;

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

  function automatic zf_block_addr_t blk(int unsigned tag, int unsigned set);
    return block_of(zf_tag_t'(tag), zf_set_t'(set));
  endfunction

  initial begin
    zf_complete_t c;
    zf_install_resp_t r;
    bit got;
    longint lat;
    longint base_lat;
    u_lookup.lookup_valid = 1'b0;
    u_lookup.lookup = '0;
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
    check(base_lat == 4, "hit_primary_latency");

    // Fill the 16 primary ways, then grow the chain to eight nodes
    $display("tag_pipe: chain growth");
    for (int t = 1; t < WAYS; t++) begin
      do_install(blk(5 + 256 * t, 3), r);
      check(r.result == INSTALL_DONE && !tag_id_is_chained(r.tag_id), $sformatf("fill_way_%0d", t));
    end
    // A new node is linked at the head, and its empty slot 1 takes the next block
    for (int n = 0; n < CHAIN_SLOTS; n++) begin
      do_install(blk(7 + 256 * n, 3), r);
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

    repeat (20) @(posedge clk);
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
