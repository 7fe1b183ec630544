// Allocator unit testbench

module zf_alloc_tb;
  import zf_pkg::*;

  localparam int unsigned CLIENTS = 2;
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
  zf_release_if u_release[1] (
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
  zf_release_if_checker u_release_checker (.bus(u_release[0]));
  zf_node_if_checker u_node_checker (.bus(u_node));
  zf_fence_if_checker u_fence_checker (.bus(u_fence));
  zf_reclaim_if_checker u_reclaim_checker (.bus(u_reclaim));
  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_seg_level_t free_segs;
  zf_seg_level_t fence_segs;

  assign free_segs  = u_ctrl.status.free_segs;
  assign fence_segs = u_ctrl.status.fenced_segs;

  zf_alloc #(
      .RESERVE_CLIENTS(CLIENTS),
      .RELEASE_CLIENTS(1)
  ) u_alloc (
      .clk     (clk),
      .rst_n   (rst_n),
      .client  (u_client),
      .releaser(u_release),
      .node    (u_node),
      .fence   (u_fence),
      .reclaim (u_reclaim),
      .ctrl    (u_ctrl)
  );

  // Reference state
  seg_state_e state[NUM_SEGS];
  int unsigned snap[NUM_SEGS][DATA_PORTS];
  int unsigned issued_total[DATA_PORTS];
  int unsigned done_total[DATA_PORTS];
  int unsigned outstanding[DATA_PORTS];
  int unsigned bank_out[DATA_BANKS];
  int unsigned bank_leaked[DATA_BANKS];
  int unsigned rr_bank;
  int unsigned held_count;
  int unsigned fence_count;
  int unsigned held[$];
  int unsigned errors[string];
  int unsigned reported[string];
  int unsigned passed;
  int unsigned failed;
  bit reads_on;
  int unsigned quiet_cycles;
  int unsigned clients_done;
  int unsigned rel_step;
  int unsigned low_run;
  int unsigned high_run;
  int          model_free;
  int unsigned hold_wait_cycles;
  bit hold_pending;
  bit hold_pending_q;
  int unsigned reclaims;
  longint unsigned cycle;

  // Node reference: nodes out of their lists, free count per bank
  bit node_out[TAG_BANKS][BANK_NODES];
  int unsigned node_free_ref[TAG_BANKS];
  int unsigned node_req_bank;
  bit node_req_pending;
  zf_node_t node_held[$];
  string node_case = "node_lists";
  bit node_random_on;
  bit node_random_stop;
  bit node_req_fire;
  bit node_free_fire;
  int unsigned node_grants;
  int unsigned node_frees;
  int unsigned node_both;
  bit node_take_mode;

  // Error-log events and counter sums
  zf_err_event_t errlog_seen[$];
  int unsigned corrected_sum;
  int unsigned uncorrectable_sum;
  int unsigned leaked_sum;
  int unsigned reclaim_rises;
  bit reclaim_valid_d;

  function automatic void error(string name);
    if (!errors.exists(name)) errors[name] = 0;
    errors[name]++;
    if (errors[name] <= 3) $display("alloc: error in %s at cycle %0d", name, cycle);
  endfunction

  function automatic void finish_case(string name);
    reported[name] = errors.exists(name) ? errors[name] : 0;
    if (errors.exists(name) && errors[name] != 0) begin
      $display("FAIL: %s (%0d errors)", name, errors[name]);
      failed++;
    end else begin
      $display("alloc: %s passed", name);
      passed++;
    end
  endfunction

  // Client drives
  logic         reserve_valid        [CLIENTS] = '{default: 1'b0};
  zf_reserve_t  reserve_req          [CLIENTS] = '{default: '0};
  logic         grant_ready          [CLIENTS] = '{default: 1'b0};
  logic         free_valid           [CLIENTS] = '{default: 1'b0};
  zf_seg_free_t free_req             [CLIENTS] = '{default: '0};
  logic         release_valid = 1'b0;
  zf_seg_free_t release_req = '0;

  for (genvar index = 0; index < CLIENTS; index++) begin : g_drive
    assign u_client[index].reserve_valid = reserve_valid[index];
    assign u_client[index].reserve = reserve_req[index];
    assign u_client[index].grant_ready = grant_ready[index];
    assign u_client[index].free_valid = free_valid[index];
    assign u_client[index].free = free_req[index];
  end
  assign u_release[0].free_valid = release_valid;
  assign u_release[0].free = release_req;

  // Release through the release-only client, as the tag pipeline does
  task automatic release_group(input zf_seg_ptrs_t ptrs, input logic [3:0] mask);
    @(negedge clk);
    release_valid = 1'b1;
    release_req.ptrs = ptrs;
    release_req.mask = mask;
    do @(posedge clk); while (!u_release[0].free_ready);
    @(negedge clk);
    release_valid = 1'b0;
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

  // Wait until every released segment is back in its list
  task automatic wait_idle();
    for (int unsigned wait_cycle = 0; wait_cycle < 4000 && fence_count != 0; wait_cycle++) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
  endtask

  // Bit of a segment stack codeword in the bank 0 macros; the paths hold for 128 sets only
  function automatic logic stack_bit(int unsigned addr, int unsigned bit_index);
    if (bit_index < 8) begin
      return u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
          .g_fakeram_512x8.u_macro.u_model.mem[addr][bit_index];
    end
    return u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.u_model.mem[addr][bit_index-8];
  endfunction

  // Forced macro write values
  logic [ 8:0] inject_addr;
  logic [15:0] inject_word;

  // Write one stack codeword back with bits flipped through the macro pins, so that
  // the macro model stays the only writer of its array. The stack must be idle then.
  task automatic flip_stack_bits(input string name, input int unsigned addr,
                                 input logic [15:0] flips);
    inject_addr = 9'(addr);
    for (int unsigned index = 0; index < 16; index++) inject_word[index] = stack_bit(addr, index);
    inject_word ^= flips;
    @(negedge clk);
    if (u_alloc.u_segs.g_bank[0].u_stack.ram_en) begin
      $display("alloc: bank 0 stack RAM busy while an error is written");
      error(name);
    end
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.ce_in = 1'b1;
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.we_in = 1'b1;
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.addr_in = inject_addr;
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.wd_in = inject_word[7:0];
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.ce_in = 1'b1;
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.we_in = 1'b1;
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.addr_in = inject_addr;
    force u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.wd_in = inject_word[15:8];
    @(negedge clk);
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.ce_in;
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.we_in;
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.addr_in;
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[0].u_tile
        .g_fakeram_512x8.u_macro.wd_in;
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.ce_in;
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.we_in;
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.addr_in;
    release u_alloc.u_segs.g_bank[0].u_stack.u_ram.g_macros.g_row[0].g_col[1].u_tile
        .g_fakeram_512x8.u_macro.wd_in;
    for (int unsigned index = 0; index < 16; index++) begin
      if (stack_bit(addr, index) !== inject_word[index]) begin
        $display("alloc: stack entry %0d not written", addr);
        error(name);
        break;
      end
    end
  endtask

  // Flip bits of one stacked row of bank 0, then take every segment
  task automatic inject_stack_error(input int unsigned flips, output zf_grant_t grant);
    string name;
    int unsigned depth;
    int unsigned addr;
    int unsigned free_before;
    int unsigned corrected_before;
    int unsigned uncorrectable_before;
    int unsigned leaked_before;
    int unsigned events_before;
    int unsigned expect_free;
    zf_seg_ptr_t lost;
    bit granted[int unsigned];
    name = flips == 1 ? "stack_single_error" : "stack_double_error";
    wait_idle();
    free_before = free_segs;
    expect_free = flips == 1 ? free_before : free_before - 1;

    @(negedge clk);
    depth = u_alloc.u_segs.g_bank[0].u_stack.depth_q;
    if (depth < 8) begin
      $display("alloc: bank 0 stack holds only %0d rows in its RAM", depth);
      error(name);
      return;
    end
    addr = depth / 2 + flips;
    lost.bank = '0;
    for (int unsigned index = 0; index < BANK_ROW_W; index++) begin
      lost.row[index] = stack_bit(addr, index);
    end
    flip_stack_bits(name, addr, flips == 1 ? 16'h0008 : 16'h0808);
    corrected_before = corrected_sum;
    uncorrectable_before = uncorrectable_sum;
    leaked_before = leaked_sum;
    events_before = errlog_seen.size();
    $display("alloc: %0d bits flipped in stack entry %0d of %0d (row %0d)", flips, addr, depth,
             lost.row);

    // Take every segment that is left
    for (int unsigned step = 0; step < expect_free / 4; step++) reserve(0, 4, 1'b1, grant);
    if (expect_free % 4 != 0) reserve(0, expect_free % 4, 1'b1, grant);
    reserve(1, 1, 1'b0, grant);
    if (grant.granted) error(name);
    foreach (held[index]) begin
      if (granted.exists(held[index])) error(name);
      granted[held[index]] = 1'b1;
    end
    if (held.size() != expect_free || granted.exists(lost) != (flips == 1)) begin
      $display("alloc: %0d segments taken, row %0d of bank 0 taken %b", held.size(), lost.row,
               granted.exists(lost));
      error(name);
    end

    // Corrected, or dropped, logged and leaked
    repeat (4) @(posedge clk);
    if (corrected_sum - corrected_before != (flips == 1 ? 1 : 0)
        || uncorrectable_sum - uncorrectable_before != (flips == 1 ? 0 : 1)
        || leaked_sum - leaked_before != (flips == 1 ? 0 : 1)
        || errlog_seen.size() - events_before != (flips == 1 ? 0 : 1)) begin
      $display("alloc: counted %0d corrected, %0d uncorrectable, %0d leaked, %0d logged",
               corrected_sum - corrected_before, uncorrectable_sum - uncorrectable_before,
               leaked_sum - leaked_before, errlog_seen.size() - events_before);
      error(name);
    end
    if (flips == 2 && errlog_seen.size() > events_before) begin
      zf_err_event_t logged;
      logged = errlog_seen[events_before];
      if (logged.kind != ERR_FREE_LIST_UNCORRECTABLE || logged.source != UNIT_ALLOC
          || logged.detail != '0) begin
        $display("alloc: logged kind %0d source %0d detail %0d", logged.kind, logged.source,
                 logged.detail);
        error(name);
      end
    end

    // Everything but the dropped row comes back
    release_all();
    wait_idle();
    if (free_segs != expect_free) begin
      $display("alloc: %0d segments free, expected %0d", free_segs, expect_free);
      error(name);
    end
  endtask

  // Damage reports in bursts, forced on the report inputs alone: lists 0 and 1
  // in one cycle and list 1 again in the next, then all 16 segment lists in
  // one cycle. Every report makes an entry with its list, and every count
  // arrives.
  task automatic check_report_bursts();
    int unsigned uncorrectable_before;
    int unsigned leaked_before;
    int unsigned events_before;
    int unsigned expected[$];
    wait_idle();
    repeat (4) @(posedge clk);
    uncorrectable_before = uncorrectable_sum;
    leaked_before = leaked_sum;
    events_before = errlog_seen.size();
    @(negedge clk);
    force u_alloc.u_errlog.dropped = 20'h00003;
    @(negedge clk);
    force u_alloc.u_errlog.dropped = 20'h00002;
    @(negedge clk);
    force u_alloc.u_errlog.dropped = 20'h0FFFF;
    @(negedge clk);
    release u_alloc.u_errlog.dropped;
    repeat (40) @(posedge clk);
    expected = {0, 1, 1};
    for (int unsigned list = 0; list < DATA_BANKS; list++) expected.push_back(list);
    $display("alloc: %0d entries logged, %0d uncorrectable and %0d leaked counted (%0d each expected)",
             errlog_seen.size() - events_before, uncorrectable_sum - uncorrectable_before,
             leaked_sum - leaked_before, expected.size());
    if (uncorrectable_sum - uncorrectable_before != expected.size()) error("report_burst_counted");
    if (leaked_sum - leaked_before != expected.size()) error("report_burst_counted");
    if (errlog_seen.size() - events_before != expected.size()) begin
      error("report_burst_logged");
    end else begin
      // Every list named as often as it dropped
      int unsigned lists[$];
      for (int unsigned i = events_before; i < errlog_seen.size(); i++) begin
        if (errlog_seen[i].kind != ERR_FREE_LIST_UNCORRECTABLE || errlog_seen[i].source != UNIT_ALLOC) begin
          error("report_burst_logged");
        end
        lists.push_back(int'(errlog_seen[i].detail));
      end
      lists.sort();
      expected.sort();
      if (lists != expected) error("report_burst_logged");
    end
  endtask

  // Hold the free count below the watermark while paused
  task automatic check_pause(output zf_grant_t grant);
    int unsigned rises_before;
    int unsigned wait_cycle;
    wait_idle();
    for (wait_cycle = 0; wait_cycle < 200 && u_reclaim.reclaim_valid; wait_cycle++) begin
      @(posedge clk);
    end
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b1;
    rises_before = reclaim_rises;
    while (free_segs >= WATERMARK - 32) reserve(0, 4, 1'b1, grant);
    repeat (100) @(posedge clk);
    if (reclaim_rises != rises_before || u_reclaim.reclaim_valid) begin
      $display("alloc: %0d reclaim requests while paused", reclaim_rises - rises_before);
      error("pause");
    end
    if (!u_ctrl.status.paused) error("pause_acknowledge");
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b0;
    @(posedge clk);
    if (u_ctrl.status.paused) error("pause_acknowledge");
    for (wait_cycle = 0; wait_cycle < 16 && !u_reclaim.reclaim_valid; wait_cycle++) begin
      @(posedge clk);
    end
    if (!u_reclaim.reclaim_valid) error("pause");
    release_all();
    wait_idle();
  endtask

  // Hold the refill while quiet, but ask for a waiting reservation
  task automatic check_quiet(output zf_grant_t grant);
    int unsigned rises_before;
    int unsigned wait_cycle;
    zf_grant_t waited;
    wait_idle();
    for (wait_cycle = 0; wait_cycle < 200 && u_reclaim.reclaim_valid; wait_cycle++) begin
      @(posedge clk);
    end
    @(negedge clk);
    u_ctrl.cmd.quiet = 1'b1;
    rises_before = reclaim_rises;
    while (free_segs >= WATERMARK - 32) reserve(0, 4, 1'b1, grant);
    repeat (100) @(posedge clk);
    if (reclaim_rises != rises_before || u_reclaim.reclaim_valid) begin
      $display("alloc: %0d reclaim requests while quiet", reclaim_rises - rises_before);
      error("quiet_refill");
    end

    // Take the rest, then make a reservation wait
    while (free_segs >= 4) begin
      reserve(0, 4, 1'b1, grant);
      repeat (4) @(posedge clk);
    end
    fork
      reserve(0, 4, 1'b1, waited);
    join_none
    for (wait_cycle = 0; wait_cycle < 32 && !u_reclaim.reclaim_valid; wait_cycle++) begin
      @(posedge clk);
    end
    if (!u_reclaim.reclaim_valid || !u_reclaim.reclaim.urgent) error("quiet_urgent");
    release_all();
    wait fork;
    if (!waited.granted) error("quiet_urgent");
    release_all();

    // The refill resumes once requests arrive again
    while (free_segs >= WATERMARK - 32) reserve(0, 4, 1'b1, grant);
    @(negedge clk);
    u_ctrl.cmd.quiet = 1'b0;
    for (wait_cycle = 0; wait_cycle < 16 && !u_reclaim.reclaim_valid; wait_cycle++) begin
      @(posedge clk);
    end
    if (!u_reclaim.reclaim_valid) error("quiet_refill");
    release_all();
    wait_idle();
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

  // End a reclaim search only while it is asked for, as the replacement engine does
  always @(posedge clk) begin
    bit draw;
    draw = $urandom_range(3, 0) == 0;
    u_reclaim.reclaim_ready <= draw && u_reclaim.reclaim_valid && !u_reclaim.reclaim_ready;
  end

  // Monitor against the reference
  always @(posedge clk) begin
    if (!rst_n || u_ctrl.cmd.reinit) begin
      for (int unsigned seg = 0; seg < NUM_SEGS; seg++) state[seg] = SEG_FREE;
      for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
        bank_out[bank] = 0;
        bank_leaked[bank] = 0;
      end
      rr_bank = 0;
      held_count = 0;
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
      if (u_release[0].free_valid && u_release[0].free_ready) begin
        for (int unsigned index = 0; index < 4; index++) begin
          if (u_release[0].free.mask[index]) begin
            zf_seg_ptr_t ptr;
            ptr = u_release[0].free.ptrs[index];
            if (state[ptr] != SEG_HELD) error("release_held");
            state[ptr] = SEG_FENCE;
            held_count--;
            fence_count++;
            for (int unsigned port = 0; port < DATA_PORTS; port++)
            snap[ptr][port] = issued_total[port];
          end
        end
      end

      // Take from the open banks round-robin, open the lowest closed bank only when
      // no open bank has a free row. Judge the pick by the lists as they stood in its
      // cycle, because a row returned in the same cycle reaches its list at the edge.
      if (u_alloc.u_segs.pick_valid) begin
        zf_seg_ptr_t ptr;
        int expect_bank;
        int lowest_closed;
        ptr = u_alloc.u_segs.pick_ptr;
        expect_bank = -1;
        lowest_closed = -1;
        for (int unsigned step = 0; step < DATA_BANKS; step++) begin
          int unsigned bank;
          bank = (rr_bank + step) % DATA_BANKS;
          if (expect_bank < 0 && bank_out[bank] != 0
              && bank_out[bank] + bank_leaked[bank] < BANK_ROWS) begin
            expect_bank = int'(bank);
          end
        end
        for (int bank = DATA_BANKS - 1; bank >= 0; bank--) begin
          if (bank_out[bank] == 0 && bank_leaked[bank] < BANK_ROWS) lowest_closed = bank;
        end
        if (expect_bank < 0) expect_bank = lowest_closed;
        if (int'(ptr.bank) != expect_bank) begin
          if (!errors.exists("bank_preference") || errors["bank_preference"] < 3) begin
            $display("alloc: bank %0d picked, bank %0d expected after bank %0d, out %p", ptr.bank,
                     expect_bank, (rr_bank + DATA_BANKS - 1) % DATA_BANKS, bank_out);
          end
          error("bank_preference");
        end
        bank_out[ptr.bank]++;
        rr_bank = (int'(ptr.bank) + 1) % DATA_BANKS;
      end

      // A dropped stack entry leaves its list for good
      for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
        if (u_alloc.u_segs.bank_dropped[bank]) bank_leaked[bank]++;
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


      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        done_total[port] += int'(u_fence.read_done[port]);
      end

      // Watermark requests. The forced damage reports count leaks that took no
      // segment, so the difference can go below zero once nearly every segment
      // is held.
      model_free = int'(NUM_SEGS) - int'(leaked_sum) - int'(held_count);
      if (model_free < int'(WATERMARK) - 16) low_run++;
      else low_run = 0;
      if (model_free > int'(WATERMARK) + 32) high_run++;
      else high_run = 0;
      if (u_reclaim.reclaim_valid) begin
        quiet_cycles = 0;
        if (high_run > 12) error("watermark_quiet");
      end else if (u_ctrl.cmd.pause || (u_ctrl.cmd.quiet && !u_ctrl.status.reservation_waiting))
          begin
        // Requests are due only while not paused, and while quiet only for a waiting reservation
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
      end
      if (low_run > 24 && quiet_cycles > 24) error("watermark_request");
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
      if (hold_wait_cycles > 3 && !u_ctrl.status.reservation_waiting) error("reservation_waiting");
      if (u_client[1].grant_valid && u_client[1].grant_ready && u_client[1].grant.granted
          && hold_wait_cycles > 3) begin
        error("no_wait_refused");
      end
    end
  end

  // Pop one node from a link bank
  task automatic node_take(input int unsigned bank, output zf_node_t node);
    @(negedge clk);
    u_node.node_req_valid = 1'b1;
    u_node.node_req.bank  = TAG_BANK_W'(bank);
    do @(posedge clk); while (!u_node.node_req_ready);
    @(negedge clk);
    u_node.node_req_valid   = 1'b0;
    u_node.node_grant_ready = 1'b1;
    do @(posedge clk); while (!u_node.node_grant_valid);
    node = u_node.node_grant.node;
    @(negedge clk);
    u_node.node_grant_ready = 1'b0;
  endtask

  // Push one node back
  task automatic node_give(input zf_node_t node);
    @(negedge clk);
    u_node.node_free_valid = 1'b1;
    u_node.node_free.node  = node;
    do @(posedge clk); while (!u_node.node_free_ready);
    @(negedge clk);
    u_node.node_free_valid = 1'b0;
  endtask

  // Take every node of a bank until node_avail falls
  task automatic node_drain(input int unsigned bank, input int unsigned limit,
                            output zf_node_t nodes[$]);
    nodes = {};
    while (u_node.node_avail[bank] && nodes.size() < limit) begin
      zf_node_t node;
      node_take(bank, node);
      nodes.push_back(node);
    end
  endtask

  task automatic node_release_all();
    while (node_held.size() != 0) begin
      zf_node_t node;
      node = node_held.pop_front();
      node_give(node);
    end
  endtask

  // Random node traffic, driven between clock edges
  always @(negedge clk) begin
    if (node_random_on) begin
      int unsigned bank;
      if (!u_node.node_req_valid || node_req_fire) begin
        u_node.node_req_valid = 1'b0;
        bank = $urandom_range(TAG_BANKS - 1, 0);
        if (!node_random_stop && node_free_ref[bank] != 0 && $urandom_range(
                7, 0
            ) < (node_take_mode ? 8 : 2)) begin
          u_node.node_req_valid = 1'b1;
          u_node.node_req.bank  = TAG_BANK_W'(bank);
        end
      end
      u_node.node_grant_ready = node_random_stop || $urandom_range(3, 0) != 0;
      if (!u_node.node_free_valid || node_free_fire) begin
        u_node.node_free_valid = 1'b0;
        if (!node_random_stop && node_held.size() != 0 && $urandom_range(
                7, 0
            ) < (node_take_mode ? 1 : 6)) begin
          int unsigned pick;
          pick = $urandom_range(node_held.size() - 1, 0);
          u_node.node_free_valid = 1'b1;
          u_node.node_free.node = node_held[pick];
          node_held.delete(pick);
        end
      end
    end
  end

  // Check the node lists against the reference
  always @(posedge clk) begin
    node_req_fire  = 1'b0;
    node_free_fire = 1'b0;
    if (!rst_n || u_ctrl.cmd.reinit) begin
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        node_free_ref[bank] = BANK_NODES;
        for (int unsigned row = 0; row < BANK_NODES; row++) node_out[bank][row] = 1'b0;
      end
      node_req_pending = 1'b0;
      node_held = {};
    end else begin
      // node_avail follows every earlier handshake
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        if (u_node.node_avail[bank] != (node_free_ref[bank] != 0)) begin
          if (errors.exists(node_case) && errors[node_case] < 3)
            $display(
                "alloc: bank %0d node_avail %b with %0d free",
                bank,
                u_node.node_avail[bank],
                node_free_ref[bank]
            );
          error(node_case);
        end
      end

      // Grant register hands out the popped node
      if (u_node.node_grant_valid && u_node.node_grant_ready) begin
        zf_node_t node;
        node = u_node.node_grant.node;
        if (!node_req_pending || node.bank != TAG_BANK_W'(node_req_bank)
            || node_out[node.bank][node.row]) begin
          if (errors.exists(node_case) && errors[node_case] < 3)
            $display(
                "alloc: node row %0d bank %0d granted for bank %0d, out %b",
                node.row,
                node.bank,
                node_req_bank,
                node_out[node.bank][node.row]
            );
          error(node_case);
        end
        node_out[node.bank][node.row] = 1'b1;
        node_req_pending = 1'b0;
        node_grants++;
        node_held.push_back(node);
      end

      // Pops need a node in the list
      if (u_node.node_req_valid && u_node.node_req_ready) begin
        if (node_free_ref[u_node.node_req.bank] == 0) error(node_case);
        else node_free_ref[u_node.node_req.bank]--;
        node_req_bank    = u_node.node_req.bank;
        node_req_pending = 1'b1;
        node_req_fire    = 1'b1;
      end

      // Pushes return held nodes only
      if (u_node.node_free_valid && u_node.node_free_ready) begin
        zf_node_t node;
        node = u_node.node_free.node;
        if (!node_out[node.bank][node.row]) error(node_case);
        node_out[node.bank][node.row] = 1'b0;
        node_free_ref[node.bank]++;
        node_free_fire = 1'b1;
        node_frees++;
        if (node_req_fire && u_node.node_req.bank == node.bank) node_both++;
      end
    end
  end

  // Collect error-log events, counter steps and reclaim requests
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_ctrl.errlog_valid && u_ctrl.errlog_ready) errlog_seen.push_back(u_ctrl.errlog);
      corrected_sum += u_ctrl.count[CNT_CORRECTED_ERRORS];
      uncorrectable_sum += u_ctrl.count[CNT_UNCORRECTABLE_ERRORS];
      leaked_sum += u_ctrl.count[CNT_LEAKED_SEGMENTS];
      if (u_reclaim.reclaim_valid && !reclaim_valid_d) reclaim_rises++;
      reclaim_valid_d = u_reclaim.reclaim_valid;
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
    finish_case("reservation_waiting");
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

    // Node lists hand out every node of a bank once, then refill from releases
    $display("alloc: node lists");
    node_case = "node_lists";
    for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
      automatic bit seen[int unsigned];
      automatic zf_node_t nodes[$];
      automatic zf_node_t again[$];
      node_drain(bank, BANK_NODES + 8, nodes);
      foreach (nodes[index]) begin
        if (nodes[index].bank != TAG_BANK_W'(bank) || seen.exists(nodes[index].row)) begin
          $display("alloc: node row %0d bank %0d in bank %0d, %0d taken", nodes[index].row,
                   nodes[index].bank, bank, index);
          error("node_lists");
        end
        seen[nodes[index].row] = 1'b1;
      end
      if (nodes.size() != BANK_NODES || u_node.node_avail[bank]) begin
        $display("alloc: bank %0d gave %0d nodes, node_avail %b", bank, nodes.size(),
                 u_node.node_avail[bank]);
        error("node_lists");
      end
      foreach (nodes[index]) node_give(nodes[index]);
      repeat (4) @(posedge clk);
      if (!u_node.node_avail[bank]) error("node_lists");

      // Fresh nodes are used up, so every grant now is a released one
      node_drain(bank, BANK_NODES + 8, again);
      foreach (again[index]) begin
        if (!seen.exists(again[index].row) || again[index].bank != TAG_BANK_W'(bank)) begin
          error("node_lists");
        end
        seen.delete(again[index].row);
      end
      if (again.size() != BANK_NODES || seen.size() != 0 || u_node.node_avail[bank]) begin
        $display("alloc: bank %0d gave back %0d nodes, %0d missing", bank, again.size(),
                 seen.size());
        error("node_lists");
      end
      foreach (again[index]) node_give(again[index]);
      node_held = {};
      repeat (4) @(posedge clk);
    end
    finish_case("node_lists");

    // Random pops and pushes on all link banks, filling and emptying the stacks
    $display("alloc: node random traffic");
    node_case   = "node_random";
    node_grants = 0;
    node_frees  = 0;
    node_both   = 0;
    @(negedge clk);
    node_random_on = 1'b1;
    for (int unsigned phase = 0; phase < 8; phase++) begin
      node_take_mode = phase % 2 == 0;
      repeat (1500) @(posedge clk);
      $display("alloc: node phase %0d, %0d held, free %p", phase, node_held.size(), node_free_ref);
    end
    // Let the driver finish its open handshakes before it stops
    node_random_stop = 1'b1;
    do
    @(posedge clk);
    while (u_node.node_req_valid || u_node.node_free_valid || u_node.node_grant_valid);
    node_random_on   = 1'b0;
    node_random_stop = 1'b0;
    node_release_all();
    repeat (4) @(posedge clk);
    for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
      if (node_free_ref[bank] != BANK_NODES) error("node_random");
    end
    $display("alloc: %0d node grants, %0d releases, %0d same-bank pop and push", node_grants,
             node_frees, node_both);
    if (node_grants < 2000 || node_both == 0) error("node_random");
    finish_case("node_random");

    // Every bank returns only its own released nodes
    $display("alloc: node banks");
    node_case = "node_bank_only";
    begin
      automatic zf_node_t all[TAG_BANKS][$];
      automatic int unsigned released[TAG_BANKS];
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        node_drain(bank, BANK_NODES + 8, all[bank]);
        if (all[bank].size() != BANK_NODES) error("node_bank_only");
      end
      node_held = {};

      // Release a different quarter of the rows in each bank, interleaving the banks
      for (int unsigned index = 0; index < BANK_NODES; index++) begin
        for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
          if (all[bank][index].row % TAG_BANKS == bank) begin
            node_give(all[bank][index]);
            released[bank]++;
          end
        end
      end
      repeat (4) @(posedge clk);
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        automatic zf_node_t nodes[$];
        node_drain(bank, BANK_NODES, nodes);
        foreach (nodes[index]) begin
          if (nodes[index].bank != TAG_BANK_W'(bank) || nodes[index].row % TAG_BANKS != bank) begin
            if (errors.exists("node_bank_only") && errors["node_bank_only"] < 3)
              $display(
                  "alloc: bank %0d handed out row %0d bank %0d",
                  bank,
                  nodes[index].row,
                  nodes[index].bank
              );
            error("node_bank_only");
          end
        end
        if (nodes.size() != released[bank]) error("node_bank_only");
      end

      // Return every node
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        for (int unsigned index = 0; index < all[bank].size(); index++) node_give(all[bank][index]);
      end
      node_held = {};
      repeat (4) @(posedge clk);
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        if (node_free_ref[bank] != BANK_NODES || !u_node.node_avail[bank]) error("node_bank_only");
      end
    end
    finish_case("node_bank_only");

    // A single error in a stacked segment row is corrected and counted
    $display("alloc: segment stack errors");
    inject_stack_error(1, grant);
    finish_case("stack_single_error");

    // A double error drops the row, logs it and counts it leaked
    inject_stack_error(2, grant);
    finish_case("stack_double_error");

    // Reports of several lists at once, and of one list twice
    $display("alloc: damage report bursts");
    check_report_bursts();
    finish_case("report_burst_counted");
    finish_case("report_burst_logged");

    // No reclaim request while paused, one as soon as the pause ends
    $display("alloc: pause");
    check_pause(grant);
    finish_case("pause");
    finish_case("pause_acknowledge");

    // No refill while quiet, but victims for a waiting reservation
    $display("alloc: quiet");
    check_quiet(grant);
    finish_case("quiet_refill");
    finish_case("quiet_urgent");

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

    // Monitor errors after their case was reported fail the case again
    foreach (errors[name]) begin
      if (!reported.exists(name) || errors[name] != reported[name]) begin
        $display("FAIL: %s (%0d errors after its report)", name, errors[name] - (reported.exists(
                 name) ? reported[name] : 0));
        failed++;
      end
    end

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
             u_alloc.u_fence.level_q, u_alloc.u_fence.head_clear, u_release[0].free_valid,
             u_release[0].free_ready, u_alloc.u_fence.issued_q, u_alloc.u_fence.done_q);
    $display("alloc: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
