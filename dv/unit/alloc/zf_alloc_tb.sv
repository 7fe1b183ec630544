// Allocator unit testbench

module zf_alloc_tb;
  import zf_pkg::*;

  localparam int unsigned CLIENTS = 3;
  localparam int unsigned BANK_NODES = NUM_NODES / TAG_BANKS;
  localparam int unsigned WATERMARK = 128;

  typedef enum int {
    SEG_FREE,
    SEG_HELD,
    SEG_FENCE
  } seg_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  zf_alloc_if u_client[CLIENTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_node_if u_node (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_fence_if u_fence (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_reclaim_if u_reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar index = 0; index < CLIENTS; index++) begin : g_client_checker
    zf_alloc_if_checker u_checker (.bus(u_client[index]));
  end
  zf_node_if_checker u_node_checker (.bus(u_node));
  zf_fence_if_checker u_fence_checker (.bus(u_fence));
  zf_reclaim_if_checker u_reclaim_checker (.bus(u_reclaim));
  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  logic [$clog2(NUM_SEGS+1)-1:0] free_segs;
  logic [6:0] fence_segs;

  zf_alloc #(
      .CLIENTS(CLIENTS)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .client    (u_client),
      .node      (u_node),
      .fence     (u_fence),
      .reclaim   (u_reclaim),
      .ctrl      (u_ctrl),
      .free_segs (free_segs),
      .fence_segs(fence_segs)
  );

  // Reference state
  seg_state_e state[NUM_SEGS];
  int unsigned snap[NUM_SEGS][DATA_PORTS];
  int unsigned issued_total[DATA_PORTS];
  int unsigned done_total[DATA_PORTS];
  int unsigned outstanding[DATA_PORTS];
  int unsigned bank_out[DATA_BANKS];
  int unsigned held_count;
  int unsigned fence_count;
  int unsigned held[$];
  int unsigned errors[string];
  int unsigned passed;
  int unsigned failed;
  bit reads_on;
  int unsigned quiet_cycles;
  int unsigned clients_done;
  int unsigned rel_step;
  int unsigned low_run;
  int unsigned high_run;
  int unsigned hold_wait_cycles;
  bit hold_pending;
  bit hold_pending_q;
  int unsigned reclaims;
  longint unsigned cycle;

  function automatic void error(string name);
    if (!errors.exists(name)) errors[name] = 0;
    errors[name]++;
    if (errors[name] <= 3) $display("alloc: error in %s at cycle %0d", name, cycle);
  endfunction

  function automatic void finish_case(string name);
    if (errors.exists(name) && errors[name] != 0) begin
      $display("FAIL: %s (%0d errors)", name, errors[name]);
      failed++;
    end else begin
      $display("alloc: %s passed", name);
      passed++;
    end
  endfunction

  // Client drives
  logic         reserve_valid[CLIENTS] = '{default: 1'b0};
  zf_reserve_t  reserve_req  [CLIENTS] = '{default: '0};
  logic         grant_ready  [CLIENTS] = '{default: 1'b0};
  logic         free_valid   [CLIENTS] = '{default: 1'b0};
  zf_seg_free_t free_req     [CLIENTS] = '{default: '0};

  for (genvar index = 0; index < CLIENTS; index++) begin : g_drive
    assign u_client[index].reserve_valid = reserve_valid[index];
    assign u_client[index].reserve = reserve_req[index];
    assign u_client[index].grant_ready = grant_ready[index];
    assign u_client[index].free_valid = free_valid[index];
    assign u_client[index].free = free_req[index];
  end

  // Release through the tag-pipeline client
  task automatic release_group(input zf_seg_ptrs_t ptrs, input logic [3:0] mask);
    @(negedge clk);
    free_valid[2] = 1'b1;
    free_req[2].ptrs = ptrs;
    free_req[2].mask = mask;
    do @(posedge clk); while (!u_client[2].free_ready);
    @(negedge clk);
    free_valid[2] = 1'b0;
  endtask

  // Release up to four random held segments
  task automatic release_random();
    zf_seg_ptrs_t ptrs;
    logic [3:0] mask;
    ptrs = '0;
    mask = '0;
    for (int unsigned index = 0; index < 4; index++) begin
      if (held.size() != 0 && $urandom_range(3, 0) != 0) begin
        int unsigned pick;
        pick = $urandom_range(held.size() - 1, 0);
        ptrs[index] = zf_seg_ptr_t'(held[pick]);
        mask[index] = 1'b1;
        held.delete(pick);
      end
    end
    release_group(ptrs, mask);
  endtask

  task automatic release_all();
    while (held.size() != 0) release_random();
  endtask

  // Client outputs by index
  logic      [CLIENTS-1:0] reserve_ready_seen;
  logic      [CLIENTS-1:0] grant_valid_seen;
  zf_grant_t [CLIENTS-1:0] grant_seen;

  for (genvar index = 0; index < CLIENTS; index++) begin : g_seen
    assign reserve_ready_seen[index] = u_client[index].reserve_ready;
    assign grant_valid_seen[index] = u_client[index].grant_valid;
    assign grant_seen[index] = u_client[index].grant;
  end

  function automatic logic u_client_reserve_ready(int client);
    return reserve_ready_seen[client];
  endfunction

  function automatic logic u_client_grant_valid(int client);
    return grant_valid_seen[client];
  endfunction

  function automatic zf_grant_t u_client_grant(int client);
    return grant_seen[client];
  endfunction

  // Client 0 holds, client 1 does not wait
  task automatic reserve(input int client, input int unsigned count, input bit hold,
                         output zf_grant_t result);
    @(negedge clk);
    reserve_valid[client] = 1'b1;
    reserve_req[client].count = SEG_COUNT_W'(count);
    reserve_req[client].hold = hold;
    do @(posedge clk); while (!u_client_reserve_ready(client));
    @(negedge clk);
    reserve_valid[client] = 1'b0;
    grant_ready[client]   = 1'b1;
    do @(posedge clk); while (!u_client_grant_valid(client));
    result = u_client_grant(client);
    @(negedge clk);
    grant_ready[client] = 1'b0;
    if (result.granted) begin
      for (int unsigned index = 0; index < result.count; index++)
      held.push_back(result.ptrs[index]);
    end
  endtask

  // Random data-array reads
  always @(posedge clk) begin
    for (int unsigned port = 0; port < DATA_PORTS; port++) begin
      logic issue;
      logic done;
      issue = reads_on && $urandom_range(2, 0) == 0 && outstanding[port] < 40;
      done  = outstanding[port] != 0 && $urandom_range(3, 0) == 0;
      u_fence.read_issued[port] <= issue;
      u_fence.read_done[port]   <= done;
      outstanding[port] = outstanding[port] + int'(issue) - int'(done);
    end
  end

  // Reclaim answers
  always @(posedge clk) u_reclaim.reclaim_ready <= $urandom_range(3, 0) == 0;

  // Monitor against the reference
  always @(posedge clk) begin
    if (!rst_n || u_ctrl.cmd.reinit) begin
      for (int unsigned seg = 0; seg < NUM_SEGS; seg++) state[seg] = SEG_FREE;
      for (int unsigned bank = 0; bank < DATA_BANKS; bank++) bank_out[bank] = 0;
      held_count  = 0;
      fence_count = 0;
    end else begin
      cycle++;
      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        issued_total[port] += int'(u_fence.read_issued[port]);
      end

      // Grants
      for (int client = 0; client < 2; client++) begin
        zf_grant_t grant;
        logic handshake;
        if (client == 0) begin
          handshake = u_client[0].grant_valid && u_client[0].grant_ready;
          grant = u_client[0].grant;
        end else begin
          handshake = u_client[1].grant_valid && u_client[1].grant_ready;
          grant = u_client[1].grant;
        end
        if (handshake && grant.granted) begin
          for (int unsigned index = 0; index < grant.count; index++) begin
            if (state[grant.ptrs[index]] != SEG_FREE) error("no_double_grant");
            state[grant.ptrs[index]] = SEG_HELD;
            held_count++;
          end
        end
      end

      // Releases
      if (u_client[2].free_valid && u_client[2].free_ready) begin
        for (int unsigned index = 0; index < 4; index++) begin
          if (u_client[2].free.mask[index]) begin
            zf_seg_ptr_t ptr;
            ptr = u_client[2].free.ptrs[index];
            if (state[ptr] != SEG_HELD) error("release_held");
            state[ptr] = SEG_FENCE;
            held_count--;
            fence_count++;
            for (int unsigned port = 0; port < DATA_PORTS; port++)
            snap[ptr][port] = issued_total[port];
          end
        end
      end

      // Returns to the lists must follow every earlier read
      if (u_alloc.return_valid) begin
        zf_seg_ptr_t ptr;
        ptr = u_alloc.return_ptr;
        if (state[ptr] != SEG_FENCE) error("fence_return");
        for (int unsigned port = 0; port < DATA_PORTS; port++) begin
          if (done_total[port] < snap[ptr][port]) error("fence_order");
        end
        state[ptr] = SEG_FREE;
        fence_count--;
        bank_out[ptr.bank]--;
      end

      // Open a closed bank only when no open bank has a free row
      if (u_alloc.u_segs.pick_valid) begin
        zf_seg_ptr_t ptr;
        ptr = u_alloc.u_segs.pick_ptr;
        if (bank_out[ptr.bank] == 0) begin
          for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
            if (bank_out[bank] != 0 && bank_out[bank] < BANK_ROWS) error("bank_preference");
          end
        end
        bank_out[ptr.bank]++;
      end

      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        done_total[port] += int'(u_fence.read_done[port]);
      end

      // Watermark requests
      if (NUM_SEGS - held_count < WATERMARK - 16) low_run++;
      else low_run = 0;
      if (NUM_SEGS - held_count > WATERMARK + 32) high_run++;
      else high_run = 0;
      if (u_reclaim.reclaim_valid) begin
        quiet_cycles = 0;
        if (high_run > 12) error("watermark_quiet");
      end else begin
        quiet_cycles++;
      end
      if (low_run > 24 && quiet_cycles > 24 && !u_ctrl.cmd.pause) error("watermark_request");
      if (u_reclaim.reclaim_valid && u_reclaim.reclaim_ready) begin
        reclaims++;
        if (hold_wait_cycles > 20 && !u_reclaim.reclaim.urgent) error("watermark_urgent");
      end

      // No-wait requests are refused while a hold request waits
      if (u_client[0].reserve_valid && u_client[0].reserve_ready && u_client[0].reserve.hold) begin
        hold_pending = 1'b1;
      end
      if (u_client[0].grant_valid) hold_pending = 1'b0;
      if (hold_pending) hold_wait_cycles++;
      else hold_wait_cycles = 0;
      if (u_client[1].grant_valid && u_client[1].grant_ready && u_client[1].grant.granted
          && hold_wait_cycles > 3) begin
        error("no_wait_refused");
      end
    end
  end

  initial begin
    zf_grant_t   grant;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reads_on = 1'b0;
    u_ctrl.cfg = '0;
    u_ctrl.cmd = '0;
    u_ctrl.errlog_ready = 1'b1;
    u_node.node_req_valid = 1'b0;
    u_node.node_req = '0;
    u_node.node_grant_ready = 1'b0;
    u_node.node_free_valid = 1'b0;
    u_node.node_free = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("alloc: reset done, %0d segments, %0d nodes", NUM_SEGS, NUM_NODES);

    // Never-used rows come in order from bank 0, then bank 1
    for (int unsigned step = 0; step < BANK_ROWS / 4 + 2; step++) begin
      reserve(0, 4, 1'b1, grant);
      for (int unsigned index = 0; index < 4; index++) begin
        int unsigned expect_seg;
        expect_seg = 4 * step + index;
        if (!grant.granted || grant.ptrs[index].bank != BANK_W'(expect_seg / BANK_ROWS)
            || grant.ptrs[index].row != BANK_ROW_W'(expect_seg % BANK_ROWS)) begin
          error("fresh_order");
        end
      end
    end
    finish_case("fresh_order");

    // Random traffic with fence reads
    $display("alloc: random traffic");
    reads_on = 1'b1;
    fork
      begin
        for (int unsigned step = 0; step < 3000; step++) begin
          reserve(0, $urandom_range(4, 1), 1'b1, grant);
          if (!grant.granted) error("hold_granted");
        end
        clients_done++;
      end
      begin
        for (int unsigned step = 0; step < 2500; step++) begin
          reserve(1, $urandom_range(3, 1), 1'b0, grant);
          repeat ($urandom_range(4, 0)) @(posedge clk);
        end
        clients_done++;
      end
      begin
        for (int unsigned step = 0; clients_done < 2; step++) begin
          if (held.size() > NUM_SEGS - 40 || (held.size() > 200 && $urandom_range(2, 0) == 0)) begin
            release_random();
          end else begin
            @(posedge clk);
          end
          rel_step = step;
          if (step % 2000 == 0) $display("alloc: traffic step %0d, %0d held", step, held.size());
        end
      end
    join
    finish_case("no_double_grant");
    finish_case("release_held");
    finish_case("fence_return");
    finish_case("fence_order");
    finish_case("bank_preference");
    finish_case("hold_granted");
    finish_case("no_wait_refused");
    finish_case("watermark_quiet");
    finish_case("watermark_request");
    finish_case("watermark_urgent");
    if (reclaims == 0) error("watermark_seen");
    finish_case("watermark_seen");

    // Every segment comes back
    $display("alloc: releasing everything");
    release_all();
    reads_on = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle < 4000 && fence_count != 0; wait_cycle++) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    if (free_segs != NUM_SEGS || fence_segs != 0 || fence_count != 0) begin
      $display(
          "alloc: free %0d fence %0d/%0d level %0d done %p snap %p mask %b sent %b clear %0d out %0d ready %0d",
          free_segs, fence_segs, fence_count, u_alloc.u_fence.level_q, u_alloc.u_fence.done_q,
          u_alloc.u_fence.snap_q[u_alloc.u_fence.head_q],
          u_alloc.u_fence.group_q[u_alloc.u_fence.head_q].mask, u_alloc.u_fence.sent_q,
          u_alloc.u_fence.head_clear, u_alloc.u_fence.out_valid, u_alloc.u_fence.out_ready);
      error("all_come_back");
    end
    for (int unsigned step = 0; step < NUM_SEGS / 4; step++) begin
      reserve(0, 4, 1'b1, grant);
    end
    reserve(1, 1, 1'b0, grant);
    if (grant.granted) error("all_come_back");
    release_all();
    repeat (100) @(posedge clk);
    if (free_segs != NUM_SEGS) begin
      $display("alloc: free %0d after the second release", free_segs);
      error("all_come_back");
    end
    finish_case("all_come_back");

    // Node lists hold exactly their own nodes
    $display("alloc: node lists");
    for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
      bit seen[int unsigned];
      zf_node_t nodes[$];
      while (u_node.node_avail[bank]) begin
        u_node.node_req_valid <= 1'b1;
        u_node.node_req.bank  <= TAG_BANK_W'(bank);
        do @(posedge clk); while (!u_node.node_req_ready);
        u_node.node_req_valid   <= 1'b0;
        u_node.node_grant_ready <= 1'b1;
        do @(posedge clk); while (!u_node.node_grant_valid);
        u_node.node_grant_ready <= 1'b0;
        if (u_node.node_grant.node.bank != TAG_BANK_W'(bank) || seen.exists(
                u_node.node_grant.node.row
            )) begin
          if (errors.exists("node_lists") && errors["node_lists"] < 3)
            $display(
                "alloc: node %p in bank %0d, %0d taken", u_node.node_grant.node, bank, nodes.size()
            );
          error("node_lists");
        end
        seen[u_node.node_grant.node.row] = 1'b1;
        nodes.push_back(u_node.node_grant.node);
        @(posedge clk);
      end
      if (nodes.size() != BANK_NODES) error("node_lists");
      foreach (nodes[index]) begin
        u_node.node_free_valid <= 1'b1;
        u_node.node_free.node  <= nodes[index];
        do @(posedge clk); while (!u_node.node_free_ready);
        u_node.node_free_valid <= 1'b0;
      end
      repeat (4) @(posedge clk);
      if (!u_node.node_avail[bank]) error("node_lists");
    end
    finish_case("node_lists");

    // Reinitialization starts over from never-used rows
    u_ctrl.cmd.reinit <= 1'b1;
    @(posedge clk);
    u_ctrl.cmd.reinit <= 1'b0;
    repeat (4) @(posedge clk);
    reserve(0, 4, 1'b1, grant);
    for (int unsigned index = 0; index < 4; index++) begin
      if (grant.ptrs[index] != zf_seg_ptr_t'({BANK_ROW_W'(index), BANK_W'(0)})) error("reinit");
    end
    release_all();
    finish_case("reinit");

    $display("alloc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #4000000;
    $display("FAIL: timeout");
    $display("alloc: held %0d free %0d fence %0d staged %0d states %p %p", held.size(), free_segs,
             fence_segs, u_alloc.stage_count, u_alloc.u_resv.state_q, u_alloc.u_resv.order_level_q);
    $display("alloc: rel_step %0d clients_done %0d", rel_step, clients_done);
    $display("alloc: fence level %0d clear %0d free valid %0d ready %0d issued %p done %p",
             u_alloc.u_fence.level_q, u_alloc.u_fence.head_clear, u_client[2].free_valid,
             u_client[2].free_ready, u_alloc.u_fence.issued_q, u_alloc.u_fence.done_q);
    $display("alloc: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
