// Recompression controller unit testbench

module zf_recomp_tb;
  import zf_pkg::*;

  localparam int unsigned TAG_LATENCY = 3;
  localparam int unsigned DATA_LATENCY = 3;
  localparam int unsigned JOB_TIMEOUT = 400;
  localparam int unsigned PAUSE_LIMIT = 32;

  typedef logic [31:0] word_t;
  typedef word_t block_t[BLOCK_WORDS];
  typedef word_t image_t[IMAGE_WORDS];

  typedef struct {
    bit           write;
    logic [255:0] data;
    logic [3:0]   uncorrectable;
    logic [9:0]   id;
    longint       due;
  } data_rsp_t;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= (rst_n ? cycle + 1 : 0);

  // Interfaces, design and interface checks
  zf_offer_if u_offer (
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

  zf_alloc_if u_alloc (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_offer_if_checker u_offer_checker (.bus(u_offer));
  zf_recomp_if_checker u_recomp_checker (.bus(u_recomp));
  zf_data_port_if_checker u_data_checker (.bus(u_data));
  zf_alloc_if_checker u_alloc_checker (.bus(u_alloc));
  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_recomp u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .offer (u_offer),
      .recomp(u_recomp),
      .data  (u_data),
      .alloc (u_alloc),
      .ctrl  (u_ctrl)
  );

  // Offer source
  initial begin
    u_offer.offer_valid = 1'b0;
    u_offer.offer = '0;
  end

  // Offer a block with the tag bits that the stand-in holds for its tag ID
  task automatic offer_block(input zf_tag_id_t tag_id);
    offer_tagged(tag_id, block_tag_of.exists(tag_id) ? block_tag_of[tag_id] : start_tag_cfg);
  endtask

  task automatic offer_tagged(input zf_tag_id_t tag_id, input zf_tag_t tag);
    @(negedge clk);
    u_offer.offer_valid  = 1'b1;
    u_offer.offer.tag_id = tag_id;
    u_offer.offer.tag    = tag;
    u_offer.offer.pool   = zf_pool_t'(1);
    @(posedge clk);
    if (!u_offer.offer_ready) $display("recomp: offer_ready low");
    @(negedge clk);
    u_offer.offer_valid = 1'b0;
  endtask

  // Tag pipeline stand-in: starts and commits decided on acceptance, answered in order
  typedef struct {
    zf_recomp_slot_t  slot;
    zf_start_status_e status;
    zf_tag_id_t       tag_id;
    longint           due;
  } start_item_t;

  typedef struct {
    zf_recomp_commit_t commit;
    zf_commit_status_e status;
    longint            due;
  } commit_item_t;

  zf_start_status_e start_status_cfg;
  zf_tag_t start_tag_cfg;
  zf_set_t chained_set_cfg = '0;
  zf_seg_ptrs_t start_ptrs_cfg;
  zf_commit_status_e commit_status_cfg;
  zf_tag_t block_tag_of[zf_tag_id_t];
  zf_seg_ptrs_t block_ptrs_of[zf_tag_id_t];
  bit tag_stall = 1'b1;
  int unsigned starts_seen;
  int unsigned commits_seen;
  int unsigned commit_answers;
  zf_recomp_start_t last_start;
  longint start_cycles[$];
  zf_recomp_commit_t last_commit;
  start_item_t start_items[$];
  commit_item_t commit_items[$];
  zf_tag_id_t start_log[$];
  commit_item_t commit_log[$];
  logic start_ready_q;
  logic commit_ready_q;

  // Jobs between accepted start and commit, with their abort flags
  bit active[RECOMP_JOBS];
  bit abort_flag[RECOMP_JOBS];
  zf_tag_id_t active_id[RECOMP_JOBS];
  int unsigned active_count;
  int unsigned active_peak;

  assign u_recomp.start_ready  = start_ready_q && start_items.size() < 4;
  assign u_recomp.commit_ready = commit_ready_q && commit_items.size() < 4;

  function automatic bit tag_id_active(input zf_tag_id_t tag_id);
    foreach (active[slot]) if (active[slot] && active_id[slot] == tag_id) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    start_item_t  start_item;
    commit_item_t commit_item;
    if (!rst_n) begin
      u_recomp.start_resp_valid <= 1'b0;
      u_recomp.commit_resp_valid <= 1'b0;
      start_ready_q <= 1'b0;
      commit_ready_q <= 1'b0;
      start_items.delete();
      commit_items.delete();
      foreach (active[slot]) active[slot] = 1'b0;
    end else begin
      start_ready_q  <= !tag_stall || ($urandom % 3) != 0;
      commit_ready_q <= !tag_stall || ($urandom % 3) != 0;

      // Decide a start as the write stage would
      if (u_recomp.start_valid && u_recomp.start_ready) begin
        last_start = u_recomp.start;
        starts_seen++;
        start_cycles.push_back(cycle);
        start_log.push_back(u_recomp.start.tag_id);
        start_item.slot   = u_recomp.start.slot;
        start_item.tag_id = u_recomp.start.tag_id;
        start_item.status = start_status_cfg;
        if (start_item.status == START_ACCEPTED && tag_id_active(u_recomp.start.tag_id)) begin
          start_item.status = START_SKIPPED;
        end
        // Skip a start whose entry now holds another block
        if (start_item.status == START_ACCEPTED && u_recomp.start.tag != (block_tag_of.exists(
                u_recomp.start.tag_id
            ) ? block_tag_of[u_recomp.start.tag_id] : start_tag_cfg)) begin
          start_item.status = START_SKIPPED;
        end
        if (start_item.status == START_ACCEPTED) begin
          active[u_recomp.start.slot] = 1'b1;
          abort_flag[u_recomp.start.slot] = 1'b0;
          active_id[u_recomp.start.slot] = u_recomp.start.tag_id;
        end
        start_item.due = cycle + TAG_LATENCY;
        start_items.push_back(start_item);
      end

      // Decide a commit as the write stage would
      if (u_recomp.commit_valid && u_recomp.commit_ready) begin
        last_commit = u_recomp.commit;
        commits_seen++;
        commit_item.commit = u_recomp.commit;
        if (commit_status_cfg == COMMIT_ABORTED || abort_flag[u_recomp.commit.slot] ||
            !active[u_recomp.commit.slot]) begin
          commit_item.status = COMMIT_ABORTED;
        end else if (u_recomp.commit.cancel) begin
          commit_item.status = COMMIT_CANCELLED;
        end else begin
          commit_item.status = COMMIT_DONE;
        end
        active[u_recomp.commit.slot] = 1'b0;
        commit_item.due = cycle + TAG_LATENCY;
        commit_items.push_back(commit_item);
        commit_log.push_back(commit_item);
      end

      active_count = 0;
      foreach (active[slot]) active_count += active[slot];
      if (active_count > active_peak) active_peak = active_count;

      // Answer in order
      if (u_recomp.start_resp_valid && u_recomp.start_resp_ready) begin
        u_recomp.start_resp_valid <= 1'b0;
      end
      if ((!u_recomp.start_resp_valid || u_recomp.start_resp_ready) && start_items.size() != 0 &&
          start_items[0].due <= cycle) begin
        start_item = start_items.pop_front();
        u_recomp.start_resp_valid <= 1'b1;
        u_recomp.start_resp.slot <= start_item.slot;
        u_recomp.start_resp.status <= start_item.status;
        u_recomp.start_resp.block <= block_of(
            block_tag_of.exists(
                start_item.tag_id
            ) ? block_tag_of[start_item.tag_id] : start_tag_cfg,
            tag_id_is_chained(
                start_item.tag_id) ? chained_set_cfg : start_item.tag_id.primary.set
        );
        u_recomp.start_resp.ptrs <= block_ptrs_of.exists(
            start_item.tag_id
        ) ? block_ptrs_of[start_item.tag_id] : start_ptrs_cfg;
      end
      if (u_recomp.commit_resp_valid && u_recomp.commit_resp_ready) begin
        u_recomp.commit_resp_valid <= 1'b0;
        commit_answers++;
      end
      if ((!u_recomp.commit_resp_valid || u_recomp.commit_resp_ready) &&
          commit_items.size() != 0 && commit_items[0].due <= cycle) begin
        commit_item = commit_items.pop_front();
        u_recomp.commit_resp_valid  <= 1'b1;
        u_recomp.commit_resp.slot   <= commit_item.commit.slot;
        u_recomp.commit_resp.status <= commit_item.status;
      end
    end
  end

  // Touch a block at the write stage, which aborts every job in flight on it
  task automatic touch_block(input zf_tag_id_t tag_id, output int unsigned hit);
    hit = 0;
    @(negedge clk);
    foreach (active[slot]) begin
      if (active[slot] && active_id[slot] == tag_id) begin
        abort_flag[slot] = 1'b1;
        hit++;
      end
    end
  endtask

  // Data port C stand-in: segment memory with damaged segments
  logic [255:0] memory[int];
  bit damaged_seg[int];
  data_rsp_t rsp_queue[$];
  int unsigned reads_seen;
  int unsigned writes_seen;
  logic cmd_ready_q;
  bit data_stall = 1'b1;

  assign u_data.cmd_ready = cmd_ready_q;

  always @(posedge clk) begin
    data_rsp_t entry;
    if (!rst_n) begin
      cmd_ready_q <= 1'b0;
      u_data.rsp_valid <= 1'b0;
      rsp_queue.delete();
    end else begin
      cmd_ready_q <= !data_stall || ($urandom % 4) != 0;
      if (u_data.rsp_valid && u_data.rsp_ready) void'(rsp_queue.pop_front());
      if (u_data.cmd_valid && u_data.cmd_ready) begin
        entry.write = u_data.cmd.write;
        entry.id = u_data.cmd.id;
        entry.due = cycle + DATA_LATENCY;
        entry.uncorrectable = '0;
        entry.data = '0;
        if (u_data.cmd.write) begin
          memory[int'(u_data.cmd.ptr)] = u_data.cmd.data;
          damaged_seg.delete(int'(u_data.cmd.ptr));
          writes_seen++;
        end else begin
          if (memory.exists(int'(u_data.cmd.ptr))) entry.data = memory[int'(u_data.cmd.ptr)];
          if (damaged_seg.exists(int'(u_data.cmd.ptr))) entry.uncorrectable = 4'b0100;
          reads_seen++;
        end
        rsp_queue.push_back(entry);
      end
      if (rsp_queue.size() != 0 && rsp_queue[0].due <= cycle) begin
        u_data.rsp_valid <= 1'b1;
        u_data.rsp.write <= rsp_queue[0].write;
        u_data.rsp.data <= rsp_queue[0].data;
        u_data.rsp.corrected <= '0;
        u_data.rsp.uncorrectable <= rsp_queue[0].uncorrectable;
        u_data.rsp.id <= rsp_queue[0].id;
      end else begin
        u_data.rsp_valid <= 1'b0;
      end
    end
  end

  // Allocator stand-in with a free count
  int unsigned free_count;
  int unsigned next_free;
  int unsigned reserves_seen;
  zf_grant_t   last_grant;

  assign u_alloc.reserve_ready = !u_alloc.grant_valid;
  assign u_alloc.free_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      u_alloc.grant_valid <= 1'b0;
    end else begin
      if (u_alloc.grant_valid && u_alloc.grant_ready) u_alloc.grant_valid <= 1'b0;
      if (u_alloc.reserve_valid && u_alloc.reserve_ready) begin
        reserves_seen++;
        last_grant = '0;
        last_grant.count = u_alloc.reserve.count;
        if (!u_alloc.reserve.hold && int'(u_alloc.reserve.count) <= free_count) begin
          last_grant.granted = 1'b1;
          for (int index = 0; index < int'(u_alloc.reserve.count); index++) begin
            last_grant.ptrs[index] = zf_seg_ptr_t'(next_free + index);
          end
          next_free += u_alloc.reserve.count;
          free_count -= u_alloc.reserve.count;
        end
        u_alloc.grant_valid <= 1'b1;
        u_alloc.grant <= last_grant;
      end
      if (u_alloc.free_valid) $display("recomp: unexpected segment release");
    end
  end

  // Control: configuration, counters and the error log
  int unsigned counters[NUM_COUNTERS];
  zf_err_event_t errlog_seen[$];

  initial begin
    u_ctrl.cfg = '0;
    u_ctrl.cfg.enable = 1'b1;
    u_ctrl.cfg.comp_enable = 1'b1;
    u_ctrl.cmd = '0;
    u_ctrl.errlog_ready = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        counters[counter] += u_ctrl.count[counter];
      end
      if (u_ctrl.errlog_valid && u_ctrl.errlog_ready) errlog_seen.push_back(u_ctrl.errlog);
    end
  end

  // Results
  int unsigned passed;
  int unsigned failed;
  bit case_ok;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      case_ok = 1'b0;
      $display("  check failed: %s", what);
    end
  endtask

  task automatic begin_case(input string name);
    case_ok = 1'b1;
    $display("recomp: case %s", name);
  endtask

  task automatic end_case(input string name);
    if (case_ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", name);
    end
  endtask

  // Worked examples of the codec format
  function automatic block_t example_block(input string name);
    block_t words;
    foreach (words[index]) words[index] = '0;
    case (name)
      "all_zero": ;
      "all_equal": foreach (words[index]) words[index] = 32'h1234_5678;
      "one_word": words[5] = 32'hDEAD_BEEF;
      "mixed": begin
        words[0] = 5;
        words[1] = 5;
        words[3] = 7;
        words[4] = 5;
        words[5] = 9;
        words[6] = 9;
        words[7] = 7;
      end
      "alternating": foreach (words[index]) words[index] = index[0] ? 32'hBBBB_0002 : 32'hAAAA_0001;
      "int64": for (int index = 0; index < 16; index++) words[2*index] = index;
      "largest": for (int index = 0; index < 22; index++) words[index] = index + 1;
      "raw": for (int index = 0; index < 23; index++) words[index] = index + 1;
      default: $display("recomp: unknown example %s", name);
    endcase
    return words;
  endfunction

  function automatic image_t example_image(input string name);
    image_t image;
    foreach (image[index]) image[index] = '0;
    case (name)
      "all_equal": begin
        image[0] = 32'h5555_5557;
        image[1] = 32'h5555_5555;
        image[2] = 32'h1234_5678;
      end
      "one_word": begin
        image[0] = 32'h0000_0C00;
        image[2] = 32'hDEAD_BEEF;
      end
      "mixed": begin
        image[0] = 32'h0000_9EC7;
        image[2] = 32'h0000_0005;
        image[3] = 32'h0000_0007;
        image[4] = 32'h0000_0009;
        image[5] = 32'h0000_0060;
      end
      "alternating": begin
        image[0] = 32'hAAAA_AAAF;
        image[1] = 32'hAAAA_AAAA;
        image[2] = 32'hAAAA_0001;
        image[3] = 32'hBBBB_0002;
        image[4] = 32'h0200_8020;
        image[5] = 32'h0080_2008;
        image[6] = 32'h8020_0802;
        image[7] = 32'h2008_0200;
        image[8] = 32'h0002_0080;
      end
      "int64": begin
        image[0] = 32'h3333_3330;
        image[1] = 32'h3333_3333;
        for (int index = 1; index <= 15; index++) image[index+1] = index;
      end
      "largest": begin
        image[0] = 32'hFFFF_FFFF;
        image[1] = 32'h0000_0FFF;
        for (int index = 1; index <= 22; index++) image[index+1] = index;
      end
      default: ;
    endcase
    return image;
  endfunction

  function automatic logic [255:0] words_segment(input word_t words[], input int seg);
    logic [255:0] segment;
    for (int index = 0; index < 8; index++) segment[32*index+:32] = words[8*seg+index];
    return segment;
  endfunction

  // Place a block in four raw segments and arm the start answer
  int unsigned next_raw;

  task automatic place_block(input block_t words, input zf_tag_t tag);
    word_t flat[];
    flat = new[BLOCK_WORDS];
    foreach (words[index]) flat[index] = words[index];
    for (int seg = 0; seg < SEGS_PER_BLOCK; seg++) begin
      start_ptrs_cfg[seg] = zf_seg_ptr_t'(next_raw + 3 * seg);
      memory[int'(start_ptrs_cfg[seg])] = words_segment(flat, seg);
    end
    next_raw += 16;
    start_tag_cfg = tag;
    start_status_cfg = START_ACCEPTED;
  endtask

  task automatic wait_answers(input int unsigned target, output bit timed_out);
    int unsigned waited;
    waited = 0;
    timed_out = 1'b0;
    while (commit_answers < target) begin
      @(posedge clk);
      waited++;
      if (waited > JOB_TIMEOUT) begin
        timed_out = 1'b1;
        return;
      end
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!u_ctrl.status.drained && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (3) @(posedge clk);
  endtask

  // One recompression of a worked example, with its expected outcome
  longint job_cycles[$];

  task automatic run_example(input string name, input string example, input int unsigned exp_size);
    block_t words;
    image_t image;
    word_t flat[];
    zf_tag_id_t tag_id;
    zf_tag_t tag;
    int unsigned prior[NUM_COUNTERS];
    int unsigned writes_before;
    int unsigned reserves_before;
    longint began;
    bit timed_out;

    begin_case(name);
    words = example_block(example);
    image = example_image(example);
    tag = zf_tag_t'($urandom);
    tag_id = zf_tag_id_t'($urandom);
    place_block(words, tag);
    commit_status_cfg = COMMIT_DONE;
    free_count = 8;
    prior = counters;
    writes_before = writes_seen;
    reserves_before = reserves_seen;
    began = cycle;
    offer_block(tag_id);
    wait_answers(commit_answers + 1, timed_out);
    expect_true(!timed_out, "commit answered");
    job_cycles.push_back(cycle - began);
    expect_true(last_start.tag_id == tag_id && last_start.tag == tag,
                "start carries the tag ID and tag");
    expect_true(last_commit.tag_id == tag_id && last_commit.tag == tag,
                "commit carries tag ID and tag");
    expect_true(!last_commit.cancel, "commit not cancelled");
    expect_true(last_commit.size == zf_size_t'(exp_size), $sformatf(
                "size %0d, expected %0d", last_commit.size, exp_size));
    expect_true(last_commit.old_ptrs == start_ptrs_cfg, "old pointers returned");
    if (exp_size >= 1 && exp_size <= 3) begin
      flat = new[IMAGE_WORDS];
      foreach (image[index]) flat[index] = image[index];
      expect_true(reserves_seen == reserves_before + 1, "one reservation");
      expect_true(writes_seen == writes_before + exp_size, "one write per image segment");
      for (int seg = 0; seg < int'(exp_size); seg++) begin
        expect_true(last_commit.ptrs[seg] == last_grant.ptrs[seg],
                    "commit names the granted segment");
        expect_true(memory.exists(int'(last_grant.ptrs[seg])
                    ) && memory[int'(last_grant.ptrs[seg])] == words_segment(flat, seg), $sformatf(
                    "image segment %0d", seg));
      end
    end else begin
      expect_true(reserves_seen == reserves_before, "no reservation");
      expect_true(writes_seen == writes_before, "no writes");
      expect_true(last_commit.ptrs == '0, "no new pointers");
    end
    expect_true(counters[CNT_RECOMP_STARTED] == prior[CNT_RECOMP_STARTED] + 1, "started counted");
    expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED] + 1,
                "committed counted");
    expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED], "no abort counted");
    end_case(name);
  endtask

  // Blocks of the overlap cases, one worked example per tag ID
  string example_of[zf_tag_id_t];
  int unsigned size_of[zf_tag_id_t];
  longint answer_cycles[$];

  always @(posedge clk) begin
    if (rst_n && u_recomp.commit_resp_valid && u_recomp.commit_resp_ready) begin
      answer_cycles.push_back(cycle);
    end
  end

  task automatic place_block_for(input zf_tag_id_t tag_id, input string example,
                                 input int unsigned size);
    block_t words;
    word_t flat[];
    zf_seg_ptrs_t ptrs;
    words = example_block(example);
    flat  = new[BLOCK_WORDS];
    foreach (words[index]) flat[index] = words[index];
    for (int seg = 0; seg < SEGS_PER_BLOCK; seg++) begin
      ptrs[seg] = zf_seg_ptr_t'(next_raw + 3 * seg);
      memory[int'(ptrs[seg])] = words_segment(flat, seg);
    end
    next_raw += 16;
    block_tag_of[tag_id] = zf_tag_t'($urandom);
    block_ptrs_of[tag_id] = ptrs;
    example_of[tag_id] = example;
    size_of[tag_id] = size;
  endtask

  // Place a batch of blocks from a rotation of worked examples
  task automatic place_batch(input zf_tag_id_t ids[$], input bit largest_only);
    string names[6] = '{"int64", "alternating", "mixed", "largest", "all_equal", "one_word"};
    int unsigned sizes[6] = '{3, 2, 1, 3, 1, 1};
    foreach (ids[index]) begin
      if (largest_only) place_block_for(ids[index], "largest", 3);
      else place_block_for(ids[index], names[index%6], sizes[index%6]);
    end
  endtask

  // Queue a batch while paused, then let it run
  task automatic offer_batch(input zf_tag_id_t ids[$]);
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b1;
    foreach (ids[index]) offer_block(ids[index]);
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b0;
  endtask

  // Check the last commit of a block: its job record, its image and its outcome
  task automatic check_commit(input zf_tag_id_t tag_id, input zf_commit_status_e status);
    image_t image;
    word_t flat[];
    int found;
    zf_recomp_commit_t commit;
    found = -1;
    foreach (commit_log[index]) if (commit_log[index].commit.tag_id == tag_id) found = index;
    expect_true(found >= 0, $sformatf("commit of tag ID %0d sent", tag_id));
    if (found < 0) return;
    commit = commit_log[found].commit;
    expect_true(
        commit_log[found].status == status, $sformatf(
        "tag ID %0d ends %s, expected %s", tag_id, commit_log[found].status.name(), status.name()));
    expect_true(commit.tag == block_tag_of[tag_id], $sformatf("tag ID %0d commit tag", tag_id));
    expect_true(commit.old_ptrs == block_ptrs_of[tag_id], $sformatf(
                "tag ID %0d old pointers", tag_id));
    if (status == COMMIT_CANCELLED) return;
    expect_true(commit.size == zf_size_t'(size_of[tag_id]), $sformatf(
                "tag ID %0d size %0d, expected %0d", tag_id, commit.size, size_of[tag_id]));
    image = example_image(example_of[tag_id]);
    flat  = new[IMAGE_WORDS];
    foreach (image[index]) flat[index] = image[index];
    for (int seg = 0; seg < int'(size_of[tag_id]) && seg < 3; seg++) begin
      expect_true(memory.exists(int'(commit.ptrs[seg])
                  ) && memory[int'(commit.ptrs[seg])] == words_segment(flat, seg), $sformatf(
                  "tag ID %0d image segment %0d at the committed pointer", tag_id, seg));
    end
  endtask

  // Wait until a block has a job in flight at the stand-in
  task automatic wait_active(input zf_tag_id_t tag_id, input int unsigned limit, output bit seen);
    int unsigned waited;
    waited = 0;
    seen   = 1'b0;
    while (waited < limit) begin
      @(negedge clk);
      if (tag_id_active(tag_id)) begin
        seen = 1'b1;
        return;
      end
      waited++;
    end
  endtask

  // Compressor beats, for the rate at its input
  longint beat_cycles[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.comp_in_valid && u_dut.comp_in_ready) beat_cycles.push_back(cycle);
  end

  // Every register of the controller outside the compressor, for the idle check
  wire [$bits(
{u_dut.u_queue.entry_q, u_dut.u_queue.write_q, u_dut.u_queue.read_q,
              u_dut.u_queue.count_q}
)-1:0] queue_state = {
    u_dut.u_queue.entry_q, u_dut.u_queue.write_q, u_dut.u_queue.read_q, u_dut.u_queue.count_q
  };
  wire [$bits(
{u_dut.u_jobs.state_q, u_dut.u_jobs.tag_id_q, u_dut.u_jobs.block_q,
              u_dut.u_jobs.old_ptrs_q, u_dut.u_jobs.new_ptrs_q, u_dut.u_jobs.size_q,
              u_dut.u_jobs.cancel_q, u_dut.u_jobs.damaged_q, u_dut.u_jobs.damaged_ptr_q,
              u_dut.u_jobs.writes_left_q, u_dut.u_jobs.start_job_q, u_dut.u_jobs.start_tag_id_q,
              u_dut.u_jobs.start_tag_q, u_dut.u_jobs.start_write_q, u_dut.u_jobs.start_read_q,
              u_dut.u_jobs.start_count_q, u_dut.u_jobs.start_valid_q, u_dut.u_jobs.commit_job_q,
              u_dut.u_jobs.commit_write_q, u_dut.u_jobs.commit_read_q,
              u_dut.u_jobs.commit_count_q, u_dut.u_jobs.commit_valid_q,
              u_dut.u_jobs.commit_head_q, u_dut.u_jobs.order_q,
              u_dut.u_jobs.order_head_q, u_dut.u_jobs.order_tail_q,
              u_dut.u_jobs.order_count_q}
)-1:0] jobs_state = {
    u_dut.u_jobs.state_q,
    u_dut.u_jobs.tag_id_q,
    u_dut.u_jobs.block_q,
    u_dut.u_jobs.old_ptrs_q,
    u_dut.u_jobs.new_ptrs_q,
    u_dut.u_jobs.size_q,
    u_dut.u_jobs.cancel_q,
    u_dut.u_jobs.damaged_q,
    u_dut.u_jobs.damaged_ptr_q,
    u_dut.u_jobs.writes_left_q,
    u_dut.u_jobs.start_job_q,
    u_dut.u_jobs.start_tag_id_q,
    u_dut.u_jobs.start_tag_q,
    u_dut.u_jobs.start_write_q,
    u_dut.u_jobs.start_read_q,
    u_dut.u_jobs.start_count_q,
    u_dut.u_jobs.start_valid_q,
    u_dut.u_jobs.commit_job_q,
    u_dut.u_jobs.commit_write_q,
    u_dut.u_jobs.commit_read_q,
    u_dut.u_jobs.commit_count_q,
    u_dut.u_jobs.commit_valid_q,
    u_dut.u_jobs.commit_head_q,
    u_dut.u_jobs.order_q,
    u_dut.u_jobs.order_head_q,
    u_dut.u_jobs.order_tail_q,
    u_dut.u_jobs.order_count_q
  };
  wire [$bits(
{u_dut.u_feed.read_seg_q, u_dut.u_feed.credits_used_q, u_dut.u_feed.owner_held_q,
              u_dut.u_feed.owner_write_q, u_dut.u_feed.buffer_data_q, u_dut.u_feed.buffer_job_q,
              u_dut.u_feed.buffer_head_q, u_dut.u_feed.buffer_tail_q, u_dut.u_feed.buffer_count_q,
              u_dut.u_feed.half_q}
)-1:0] feed_state = {
    u_dut.u_feed.read_seg_q,
    u_dut.u_feed.credits_used_q,
    u_dut.u_feed.owner_held_q,
    u_dut.u_feed.owner_write_q,
    u_dut.u_feed.buffer_data_q,
    u_dut.u_feed.buffer_job_q,
    u_dut.u_feed.buffer_head_q,
    u_dut.u_feed.buffer_tail_q,
    u_dut.u_feed.buffer_count_q,
    u_dut.u_feed.half_q
  };
  wire [$bits(
{u_dut.u_result.state_q, u_dut.u_result.held_q, u_dut.u_result.size_q,
              u_dut.u_result.image_q, u_dut.u_result.job_q, u_dut.u_result.ptrs_q,
              u_dut.u_result.seg_q, u_dut.errlog_valid_q, u_dut.errlog_q, u_dut.count_q,
              u_dut.init_done_q}
)-1:0] result_state = {
    u_dut.u_result.state_q,
    u_dut.u_result.held_q,
    u_dut.u_result.size_q,
    u_dut.u_result.image_q,
    u_dut.u_result.job_q,
    u_dut.u_result.ptrs_q,
    u_dut.u_result.seg_q,
    u_dut.errlog_valid_q,
    u_dut.errlog_q,
    u_dut.count_q,
    u_dut.init_done_q
  };

  // Main sequence
  initial begin
    block_t words;
    int unsigned prior[NUM_COUNTERS];
    int unsigned starts_before;
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned reserves_before;
    int unsigned answers_before;
    int unsigned errlog_before;
    bit timed_out;
    longint total;

    passed = 0;
    failed = 0;
    next_raw = 64;
    next_free = 32768;
    free_count = 8;
    start_status_cfg = START_ACCEPTED;
    commit_status_cfg = COMMIT_DONE;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Commits of every size
    run_example("commit_size0", "all_zero", 0);
    run_example("commit_size1_all_equal", "all_equal", 1);
    run_example("commit_size1_one_word", "one_word", 1);
    run_example("commit_size1_mixed", "mixed", 1);
    run_example("commit_size2", "alternating", 2);
    run_example("commit_size3_int64", "int64", 3);
    run_example("commit_size3_largest", "largest", 3);
    run_example("commit_size4", "raw", 4);

    // Skipped and dropped starts
    begin_case("start_skipped");
    prior = counters;
    reads_before = reads_seen;
    answers_before = commit_answers;
    start_status_cfg = START_SKIPPED;
    offer_block(zf_tag_id_t'(11));
    start_status_cfg = START_SKIPPED;
    repeat (20) @(posedge clk);
    start_status_cfg = START_DROPPED;
    offer_block(zf_tag_id_t'(12));
    wait_idle(100);
    expect_true(counters[CNT_RECOMP_SKIPPED] == prior[CNT_RECOMP_SKIPPED] + 1,
                "one skip counted, none for the dropped block");
    expect_true(counters[CNT_RECOMP_STARTED] == prior[CNT_RECOMP_STARTED], "nothing started");
    expect_true(reads_seen == reads_before, "no reads");
    expect_true(commit_answers == answers_before, "no commit");
    end_case("start_skipped");

    // Offer of a tag ID that now holds another block
    begin_case("start_other_block");
    prior = counters;
    reads_before = reads_seen;
    answers_before = commit_answers;
    words = example_block("alternating");
    place_block(words, zf_tag_t'(90));
    offer_tagged(zf_tag_id_t'(13), zf_tag_t'(91));
    wait_idle(100);
    expect_true(last_start.tag_id == zf_tag_id_t'(13) && last_start.tag == zf_tag_t'(91),
                "start carries the offered tag");
    expect_true(counters[CNT_RECOMP_SKIPPED] == prior[CNT_RECOMP_SKIPPED] + 1, "skip counted");
    expect_true(counters[CNT_RECOMP_STARTED] == prior[CNT_RECOMP_STARTED], "nothing started");
    expect_true(reads_seen == reads_before, "no reads");
    expect_true(commit_answers == answers_before, "no commit");
    end_case("start_other_block");

    // Block touched prior the commit
    begin_case("abort_touch");
    prior = counters;
    words = example_block("alternating");
    place_block(words, zf_tag_t'(77));
    commit_status_cfg = COMMIT_ABORTED;
    free_count = 8;
    offer_block(zf_tag_id_t'(21));
    wait_answers(commit_answers + 1, timed_out);
    expect_true(!timed_out, "commit answered");
    expect_true(!last_commit.cancel && last_commit.size == 3'd2, "commit of the image sent");
    expect_true(
        last_commit.ptrs[0] == last_grant.ptrs[0] && last_commit.ptrs[1] == last_grant.ptrs[1],
        "commit names the new segments for release");
    expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED] + 1, "abort counted");
    expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED], "no commit counted");
    expect_true(counters[CNT_RECOMP_STARTED] == prior[CNT_RECOMP_STARTED] + 1, "started counted");
    commit_status_cfg = COMMIT_DONE;
    end_case("abort_touch");

    // Uncorrectable word in a raw segment
    begin_case("abort_uncorrectable");
    prior = counters;
    words = example_block("all_equal");
    place_block(words, zf_tag_t'(99));
    damaged_seg[int'(start_ptrs_cfg[2])] = 1'b1;
    reserves_before = reserves_seen;
    writes_before = writes_seen;
    errlog_before = errlog_seen.size();
    offer_block(tag_id_primary(zf_set_t'(5), zf_way_t'(3)));
    wait_answers(commit_answers + 1, timed_out);
    expect_true(!timed_out, "commit answered");
    expect_true(last_commit.cancel, "job cancelled");
    expect_true(reserves_seen == reserves_before && writes_seen == writes_before,
                "no segments taken or written");
    expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED] + 1, "abort counted");
    expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED], "no commit counted");
    expect_true(counters[CNT_UNCORRECTABLE_ERRORS] == prior[CNT_UNCORRECTABLE_ERRORS] + 1,
                "uncorrectable error counted");
    expect_true(errlog_seen.size() == errlog_before + 1, "one error reported");
    if (errlog_seen.size() == errlog_before + 1) begin
      expect_true(errlog_seen[$].kind == ERR_DATA_UNCORRECTABLE, "error kind 1");
      expect_true(errlog_seen[$].source == UNIT_RECOMP, "source recompression");
      expect_true(errlog_seen[$].detail == ERR_DETAIL_W'(start_ptrs_cfg[2]),
                  "detail is the pointer");
      expect_true(errlog_seen[$].addr == block_base(block_of(zf_tag_t'(99), zf_set_t'(5))),
                  "address is the block");
    end
    damaged_seg.delete();
    end_case("abort_uncorrectable");

    // Uncorrectable word in a chained entry, whose set comes only with the start answer
    begin_case("abort_uncorrectable_chained");
    words = example_block("all_equal");
    place_block(words, zf_tag_t'(77));
    chained_set_cfg = zf_set_t'(9);
    damaged_seg[int'(start_ptrs_cfg[1])] = 1'b1;
    errlog_before = errlog_seen.size();
    offer_block(tag_id_chained(zf_node_t'(21), zf_slot_t'(1)));
    wait_answers(commit_answers + 1, timed_out);
    expect_true(!timed_out, "commit answered");
    expect_true(last_commit.cancel, "job cancelled");
    expect_true(last_commit.tag == zf_tag_t'(77), "commit carries the tag of the answer");
    expect_true(errlog_seen.size() == errlog_before + 1, "one error reported");
    if (errlog_seen.size() == errlog_before + 1) begin
      expect_true(errlog_seen[$].addr == block_base(block_of(zf_tag_t'(77), zf_set_t'(9))),
                  "address has the set of the answer");
    end
    damaged_seg.delete();
    end_case("abort_uncorrectable_chained");

    // No free segments
    begin_case("abort_no_segments");
    prior = counters;
    words = example_block("one_word");
    place_block(words, zf_tag_t'(5));
    free_count = 0;
    writes_before = writes_seen;
    offer_block(zf_tag_id_t'(31));
    wait_answers(commit_answers + 1, timed_out);
    expect_true(!timed_out, "commit answered");
    expect_true(last_commit.cancel, "job cancelled");
    expect_true(writes_seen == writes_before, "nothing written");
    expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED] + 1, "abort counted");
    free_count = 8;
    end_case("abort_no_segments");

    // Full queue drops the offer
    begin_case("queue_full_drop");
    prior = counters;
    starts_before = starts_seen;
    start_status_cfg = START_SKIPPED;
    u_ctrl.cmd.pause = 1'b1;
    for (int index = 0; index < RECOMP_QUEUE + 2; index++) offer_block(zf_tag_id_t'(100 + index));
    repeat (5) @(posedge clk);
    expect_true(counters[CNT_RECOMP_DROPPED] == prior[CNT_RECOMP_DROPPED] + 2, "two drops counted");
    expect_true(starts_seen == starts_before, "no start while paused");
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b0;
    wait_idle(400);
    expect_true(counters[CNT_RECOMP_SKIPPED] == prior[CNT_RECOMP_SKIPPED] + RECOMP_QUEUE,
                "sixteen queued entries served");
    expect_true(last_start.tag_id == zf_tag_id_t'(100 + RECOMP_QUEUE - 1),
                "last queued entry served last");
    end_case("queue_full_drop");

    // Compression off: nothing queued, queued entries discarded
    begin_case("comp_enable_off");
    prior = counters;
    starts_before = starts_seen;
    u_ctrl.cmd.pause = 1'b1;
    for (int index = 0; index < 3; index++) offer_block(zf_tag_id_t'(200 + index));
    @(negedge clk);
    u_ctrl.cfg.comp_enable = 1'b0;
    for (int index = 0; index < RECOMP_QUEUE; index++) offer_block(zf_tag_id_t'(300 + index));
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b0;
    wait_idle(100);
    expect_true(u_ctrl.status.drained, "queue emptied");
    expect_true(starts_seen == starts_before, "no start");
    expect_true(counters == prior, "nothing counted");
    @(negedge clk);
    u_ctrl.cfg.comp_enable = 1'b1;
    end_case("comp_enable_off");

    // Pause holds the queue and cancels the job in flight before its reads
    begin_case("pause");
    prior = counters;
    start_status_cfg = START_ACCEPTED;
    words = example_block("mixed");
    place_block(words, zf_tag_t'(3));
    answers_before = commit_answers;
    starts_before  = starts_seen;
    reads_before   = reads_seen;
    offer_block(zf_tag_id_t'(41));
    wait (starts_seen == starts_before + 1);
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b1;
    offer_block(zf_tag_id_t'(42));
    repeat (150) @(posedge clk);
    expect_true(commit_answers == answers_before + 1, "job in flight ended");
    expect_true(last_commit.tag_id == zf_tag_id_t'(41) && last_commit.cancel,
                "job in flight cancelled");
    expect_true(reads_seen == reads_before, "no segment read for the cancelled job");
    expect_true(starts_seen == starts_before + 1, "second entry held");
    expect_true(u_ctrl.status.paused, "paused reported");
    expect_true(!u_ctrl.status.drained, "queue kept");
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b0;
    wait_answers(answers_before + 2, timed_out);
    expect_true(!timed_out, "second entry served after the pause");
    expect_true(last_start.tag_id == zf_tag_id_t'(42), "second entry started");
    expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED] + 1, "one commit");
    expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED] + 1, "one abort");
    end_case("pause");

    // Queued starts leave one per cycle while the tag pipeline takes them
    begin_case("start_back_to_back");
    begin
      bit timed_out;
      int unsigned first;
      prior = counters;
      tag_stall = 1'b0;
      start_status_cfg = START_SKIPPED;
      @(negedge clk);
      u_ctrl.cmd.pause = 1'b1;
      for (int index = 0; index < 4; index++) offer_block(zf_tag_id_t'(300 + index));
      first = start_cycles.size();
      @(negedge clk);
      u_ctrl.cmd.pause = 1'b0;
      repeat (30) @(posedge clk);
      expect_true(start_cycles.size() == first + 4, "four starts sent");
      if (start_cycles.size() == first + 4) begin
        $display("recomp: four queued starts left in %0d cycles",
                 start_cycles[first+3] - start_cycles[first] + 1);
        expect_true(start_cycles[first+3] - start_cycles[first] == 3, "one start per cycle");
      end
      expect_true(counters[CNT_RECOMP_SKIPPED] == prior[CNT_RECOMP_SKIPPED] + 4, "four skips");
      tag_stall = 1'b1;
      start_status_cfg = START_ACCEPTED;
    end
    end_case("start_back_to_back");

    // Whole-slice drain empties the queue
    begin_case("drain");
    prior = counters;
    starts_before = starts_seen;
    u_ctrl.cmd.pause = 1'b1;
    for (int index = 0; index < 5; index++) offer_block(zf_tag_id_t'(400 + index));
    @(negedge clk);
    u_ctrl.cmd.drain = 1'b1;
    offer_block(zf_tag_id_t'(410));
    repeat (3) @(posedge clk);
    expect_true(u_ctrl.status.drained, "drained reported");
    @(negedge clk);
    u_ctrl.cmd.drain = 1'b0;
    u_ctrl.cmd.pause = 1'b0;
    repeat (30) @(posedge clk);
    expect_true(starts_seen == starts_before, "no start after the drain");
    expect_true(counters == prior, "nothing counted");
    end_case("drain");

    // Back-to-back jobs
    begin_case("back_to_back");
    prior = counters;
    words = example_block("int64");
    place_block(words, zf_tag_t'(8));
    free_count = 64;
    answers_before = commit_answers;
    total = cycle;
    for (int index = 0; index < 8; index++) offer_block(zf_tag_id_t'(500 + index));
    wait_answers(answers_before + 8, timed_out);
    total = cycle - total;
    expect_true(!timed_out, "eight jobs answered");
    expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED] + 8, "eight commits");
    $display("recomp: 8 back-to-back jobs of size 3 took %0d cycles", total);
    end_case("back_to_back");

    // Rate on a full queue of compressible blocks, without back-pressure
    begin_case("rate_full_queue");
    begin
      automatic zf_tag_id_t ids[$];
      real rate;
      tag_stall = 1'b0;
      data_stall = 1'b0;
      prior = counters;
      free_count = 1024;
      for (int index = 0; index < RECOMP_QUEUE; index++) ids.push_back(zf_tag_id_t'(600 + index));
      place_batch(ids, 1'b0);
      answer_cycles.delete();
      active_peak = 0;
      start_log.delete();
      beat_cycles.delete();
      offer_batch(ids);
      wait_answers(commit_answers + RECOMP_QUEUE, timed_out);
      expect_true(!timed_out, "sixteen jobs answered");
      if (answer_cycles.size() == RECOMP_QUEUE) begin
        rate = real'(answer_cycles[RECOMP_QUEUE-1] - answer_cycles[0]) / real'(RECOMP_QUEUE - 1);
        $display("recomp: rate on a full queue of compressible blocks: %0.2f cycles per block",
                 rate);
        expect_true(rate <= 8.0, $sformatf("%0.2f cycles per block, target 8", rate));
      end
      if (beat_cycles.size() == 8 * RECOMP_QUEUE) begin
        $display("recomp: compressor input took %0d cycles for %0d blocks",
                 beat_cycles[$] - beat_cycles[0] + 1, RECOMP_QUEUE);
      end
      $display("recomp: at most %0d jobs in flight", active_peak);
      expect_true(active_peak >= 2, "jobs overlap");
      expect_true(start_log.size() == RECOMP_QUEUE, "one start per entry");
      foreach (start_log[index]) begin
        expect_true(index < ids.size() && start_log[index] == ids[index], "starts in queue order");
      end
      foreach (ids[index]) check_commit(ids[index], COMMIT_DONE);
      expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED] + RECOMP_QUEUE,
                  "sixteen commits counted");
    end
    end_case("rate_full_queue");

    // Same rate with every block of size 3, the heaviest port C load
    begin_case("rate_full_queue_size3");
    begin
      automatic zf_tag_id_t ids[$];
      real rate;
      for (int index = 0; index < RECOMP_QUEUE; index++) ids.push_back(zf_tag_id_t'(700 + index));
      place_batch(ids, 1'b1);
      answer_cycles.delete();
      offer_batch(ids);
      wait_answers(commit_answers + RECOMP_QUEUE, timed_out);
      expect_true(!timed_out, "sixteen jobs answered");
      if (answer_cycles.size() == RECOMP_QUEUE) begin
        rate = real'(answer_cycles[RECOMP_QUEUE-1] - answer_cycles[0]) / real'(RECOMP_QUEUE - 1);
        $display("recomp: rate on a full queue of size-3 blocks: %0.2f cycles per block", rate);
        expect_true(rate <= 8.0, $sformatf("%0.2f cycles per block, target 8", rate));
      end
      foreach (ids[index]) check_commit(ids[index], COMMIT_DONE);
    end
    end_case("rate_full_queue_size3");
    tag_stall  = 1'b1;
    data_stall = 1'b1;

    // Order and results of overlapped jobs under back-pressure
    begin_case("overlap_order");
    begin
      automatic zf_tag_id_t ids[$];
      for (int index = 0; index < RECOMP_QUEUE; index++) ids.push_back(zf_tag_id_t'(800 + index));
      place_batch(ids, 1'b0);
      start_log.delete();
      active_peak = 0;
      offer_batch(ids);
      wait_answers(commit_answers + RECOMP_QUEUE, timed_out);
      expect_true(!timed_out, "sixteen jobs answered");
      expect_true(active_peak >= 2, "jobs overlap");
      foreach (start_log[index]) begin
        expect_true(index < ids.size() && start_log[index] == ids[index], "starts in queue order");
      end
      foreach (ids[index]) check_commit(ids[index], COMMIT_DONE);
    end
    end_case("overlap_order");

    // Abort of each job in flight, the others commit
    for (int target = 0; target < RECOMP_JOBS; target++) begin
      string name;
      name = $sformatf("abort_job_%0d_of_%0d", target, RECOMP_JOBS);
      begin_case(name);
      begin
        automatic zf_tag_id_t ids[$];
        int unsigned hit;
        bit seen;
        prior = counters;
        for (int index = 0; index < RECOMP_JOBS; index++) begin
          ids.push_back(zf_tag_id_t'(1000 + 16 * target + index));
        end
        place_batch(ids, 1'b0);
        answers_before = commit_answers;
        offer_batch(ids);
        wait_active(ids[target], 400, seen);
        expect_true(seen, "target job in flight");
        repeat (3 * target) @(posedge clk);
        hit = 0;
        if (tag_id_active(ids[target])) touch_block(ids[target], hit);
        expect_true(hit == 1, "touch reached the target job before its commit");
        wait_answers(answers_before + RECOMP_JOBS, timed_out);
        expect_true(!timed_out, "every job answered");
        foreach (ids[index]) begin
          check_commit(ids[index], (index == target && hit != 0) ? COMMIT_ABORTED : COMMIT_DONE);
        end
        expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED] + 1, "one abort");
        expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED] + RECOMP_JOBS - 1,
                    "the other jobs committed");
      end
      end_case(name);
    end

    // Touch every job in flight at once
    begin_case("abort_all_in_flight");
    begin
      automatic zf_tag_id_t ids[$];
      automatic bit touched[$];
      int unsigned hit;
      int unsigned aborts;
      prior = counters;
      for (int index = 0; index < RECOMP_JOBS; index++) ids.push_back(zf_tag_id_t'(1200 + index));
      place_batch(ids, 1'b0);
      answers_before = commit_answers;
      offer_batch(ids);
      while (active_count < 3) @(negedge clk);
      aborts = 0;
      foreach (ids[index]) begin
        touched.push_back(tag_id_active(ids[index]));
        aborts += touched[index];
      end
      foreach (active[slot]) if (active[slot]) abort_flag[slot] = 1'b1;
      $display("recomp: %0d jobs in flight touched at once", aborts);
      wait_answers(answers_before + RECOMP_JOBS, timed_out);
      expect_true(!timed_out, "every job answered");
      foreach (ids[index]) check_commit(ids[index], touched[index] ? COMMIT_ABORTED : COMMIT_DONE);
      expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED] + aborts,
                  "touched jobs aborted");
      expect_true(
          counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED] + RECOMP_JOBS - aborts,
          "untouched jobs committed");
    end
    end_case("abort_all_in_flight");

    // Touch after the commit leaves the job committed
    begin_case("touch_after_commit");
    begin
      automatic zf_tag_id_t ids[$];
      int unsigned hit;
      ids.push_back(zf_tag_id_t'(1300));
      place_batch(ids, 1'b0);
      answers_before = commit_answers;
      offer_batch(ids);
      wait (commits_seen != 0 && commit_log[$].commit.tag_id == ids[0]);
      touch_block(ids[0], hit);
      expect_true(hit == 0, "no job left to abort");
      wait_answers(answers_before + 1, timed_out);
      check_commit(ids[0], COMMIT_DONE);
    end
    end_case("touch_after_commit");

    // Uncorrectable word in one of several jobs in flight
    begin_case("damage_in_flight");
    begin
      automatic zf_tag_id_t ids[$];
      prior = counters;
      for (int index = 0; index < 5; index++) ids.push_back(zf_tag_id_t'(1400 + index));
      place_batch(ids, 1'b0);
      damaged_seg[int'(block_ptrs_of[ids[2]][3])] = 1'b1;
      errlog_before = errlog_seen.size();
      answers_before = commit_answers;
      offer_batch(ids);
      wait_answers(answers_before + 5, timed_out);
      expect_true(!timed_out, "every job answered");
      foreach (ids[index]) check_commit(ids[index], (index == 2) ? COMMIT_CANCELLED : COMMIT_DONE);
      expect_true(errlog_seen.size() == errlog_before + 1, "one error reported");
      if (errlog_seen.size() == errlog_before + 1) begin
        expect_true(errlog_seen[$].detail == ERR_DETAIL_W'(block_ptrs_of[ids[2]][3]),
                    "detail is the damaged pointer");
        expect_true(errlog_seen[$].addr == block_base(
                    block_of(block_tag_of[ids[2]], ids[2].primary.set)),
                    "address is the damaged block");
      end
      expect_true(counters[CNT_RECOMP_ABORTED] == prior[CNT_RECOMP_ABORTED] + 1, "one abort");
      damaged_seg.delete();
    end
    end_case("damage_in_flight");

    // Pause with several jobs in flight keeps the rest of the queue
    begin_case("pause_in_flight");
    begin
      automatic zf_tag_id_t ids[$];
      int unsigned in_flight;
      int unsigned log_before;
      bit started_early[zf_tag_id_t];
      prior = counters;
      for (int index = 0; index < 12; index++) ids.push_back(zf_tag_id_t'(1500 + index));
      place_batch(ids, 1'b0);
      answers_before = commit_answers;
      starts_before  = starts_seen;
      log_before     = start_log.size();
      offer_batch(ids);
      while (active_count < 3) @(negedge clk);
      u_ctrl.cmd.pause = 1'b1;
      @(negedge clk);
      while (u_recomp.start_valid) @(negedge clk);
      in_flight = starts_seen - starts_before;
      for (int index = log_before; index < start_log.size(); index++) begin
        started_early[start_log[index]] = 1'b1;
      end
      $display("recomp: paused with %0d starts out", in_flight);
      repeat (300) @(posedge clk);
      expect_true(u_ctrl.status.paused, "paused reported");
      expect_true(starts_seen == starts_before + in_flight, "no start while paused");
      expect_true(commit_answers == answers_before + in_flight, "jobs in flight ended");
      expect_true(!u_ctrl.status.drained, "queue kept");
      @(negedge clk);
      u_ctrl.cmd.pause = 1'b0;
      wait_answers(answers_before + 12, timed_out);
      expect_true(!timed_out, "queue served after the pause");
      foreach (ids[index]) begin
        int found;
        found = -1;
        foreach (commit_log[entry]) if (commit_log[entry].commit.tag_id == ids[index]) found = entry;
        if (started_early.exists(ids[index]) && found >= 0 &&
            commit_log[found].status == COMMIT_CANCELLED) begin
          check_commit(ids[index], COMMIT_CANCELLED);
        end else begin
          check_commit(ids[index], COMMIT_DONE);
        end
      end
    end
    end_case("pause_in_flight");

    // Pause with every job busy ends them all within the idle window
    begin_case("pause_ends_jobs");
    begin
      automatic zf_tag_id_t ids[$];
      int unsigned in_flight;
      int unsigned waited;
      prior = counters;
      for (int index = 0; index < 12; index++) ids.push_back(zf_tag_id_t'(1700 + index));
      place_batch(ids, 1'b1);
      free_count = 64;
      answers_before = commit_answers;
      starts_before  = starts_seen;
      offer_batch(ids);
      while (active_count < RECOMP_JOBS - 2) @(negedge clk);
      u_ctrl.cmd.pause = 1'b1;
      reserves_before = reserves_seen;
      waited = 0;
      while (!u_ctrl.status.paused && waited < 400) begin
        @(negedge clk);
        waited++;
      end
      in_flight = starts_seen - starts_before;
      $display("recomp: paused %0d cycles after the request, with %0d starts out", waited,
               in_flight);
      expect_true(u_ctrl.status.paused, "paused reported");
      expect_true(waited <= PAUSE_LIMIT, $sformatf(
                  "paused after %0d cycles, limit %0d", waited, PAUSE_LIMIT));
      expect_true(commit_answers == answers_before + in_flight, "every started job answered");
      expect_true(reserves_seen == reserves_before, "no reservation while paused");
      repeat (3) @(posedge clk);
      expect_true(counters[CNT_RECOMP_COMMITTED] + counters[CNT_RECOMP_ABORTED] ==
                  prior[CNT_RECOMP_COMMITTED] + prior[CNT_RECOMP_ABORTED] +
                  counters[CNT_RECOMP_STARTED] - prior[CNT_RECOMP_STARTED],
                  "every accepted job counted once");
      expect_true(counters[CNT_RECOMP_ABORTED] > prior[CNT_RECOMP_ABORTED],
                  "jobs cancelled by the pause");
      @(negedge clk);
      u_ctrl.cmd.pause = 1'b0;
      wait_answers(answers_before + 12, timed_out);
      expect_true(!timed_out, "queue served after the pause");
    end
    end_case("pause_ends_jobs");

    // Whole-slice drain with jobs in flight empties the queue and lets them end
    begin_case("drain_in_flight");
    begin
      automatic zf_tag_id_t ids[$];
      int unsigned in_flight;
      int unsigned waited;
      for (int index = 0; index < 12; index++) ids.push_back(zf_tag_id_t'(1600 + index));
      place_batch(ids, 1'b0);
      answers_before = commit_answers;
      starts_before  = starts_seen;
      offer_batch(ids);
      while (active_count < 3) @(negedge clk);
      u_ctrl.cmd.pause = 1'b1;
      u_ctrl.cmd.drain = 1'b1;
      @(negedge clk);
      while (u_recomp.start_valid) @(negedge clk);
      in_flight = starts_seen - starts_before;
      waited = 0;
      while (!u_ctrl.status.drained && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      expect_true(u_ctrl.status.drained, "drained reported");
      expect_true(commit_answers == answers_before + in_flight, "jobs in flight finished first");
      @(negedge clk);
      u_ctrl.cmd.drain = 1'b0;
      u_ctrl.cmd.pause = 1'b0;
      repeat (50) @(posedge clk);
      expect_true(starts_seen == starts_before + in_flight, "queue discarded");
    end
    end_case("drain_in_flight");

    // No register changes while idle
    begin_case("idle_still");
    begin
      logic [$bits(queue_state)-1:0] queue_before;
      logic [$bits(jobs_state)-1:0] jobs_before;
      logic [$bits(feed_state)-1:0] feed_before;
      logic [$bits(result_state)-1:0] result_before;
      int unsigned changes;
      wait_idle(400);
      expect_true(u_ctrl.status.drained, "drained before the idle check");
      repeat (64) @(posedge clk);
      @(negedge clk);
      queue_before = queue_state;
      jobs_before = jobs_state;
      feed_before = feed_state;
      result_before = result_state;
      changes = 0;
      repeat (64) begin
        @(negedge clk);
        if (queue_state !== queue_before || jobs_state !== jobs_before ||
            feed_state !== feed_before || result_state !== result_before) begin
          changes++;
        end
        queue_before  = queue_state;
        jobs_before   = jobs_state;
        feed_before   = feed_state;
        result_before = result_state;
      end
      $display("recomp: %0d idle cycles with a register change", changes);
      expect_true(changes == 0, "no register changes while idle");
    end
    end_case("idle_still");

    foreach (job_cycles[index])
    $display("recomp: job %0d took %0d cycles", index, job_cycles[index]);
    $display("recomp: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
