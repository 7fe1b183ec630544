// Recompression controller unit testbench

module zf_recomp_tb;
  import zf_pkg::*;

  localparam int unsigned TAG_LATENCY = 3;
  localparam int unsigned DATA_LATENCY = 3;
  localparam int unsigned JOB_TIMEOUT = 400;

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

  task automatic offer_block(input zf_tag_id_t tag_id);
    @(negedge clk);
    u_offer.offer_valid  = 1'b1;
    u_offer.offer.tag_id = tag_id;
    u_offer.offer.pool   = zf_pool_t'(1);
    @(posedge clk);
    if (!u_offer.offer_ready) $display("recomp: offer_ready low");
    @(negedge clk);
    u_offer.offer_valid = 1'b0;
  endtask

  // Tag pipeline stand-in, one start and one commit at a time
  zf_start_status_e start_status_cfg;
  zf_tag_t start_tag_cfg;
  zf_set_t chained_set_cfg = '0;
  zf_seg_ptrs_t start_ptrs_cfg;
  zf_commit_status_e commit_status_cfg;
  int unsigned starts_seen;
  int unsigned commits_seen;
  int unsigned commit_answers;
  zf_recomp_start_t last_start;
  zf_recomp_commit_t last_commit;
  longint start_due;
  longint commit_due;
  bit start_pending;
  bit commit_pending;
  logic commit_ready_q;

  assign u_recomp.start_ready  = !start_pending && !u_recomp.start_resp_valid;
  assign u_recomp.commit_ready = commit_ready_q && !commit_pending && !u_recomp.commit_resp_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      u_recomp.start_resp_valid <= 1'b0;
      u_recomp.commit_resp_valid <= 1'b0;
      start_pending <= 1'b0;
      commit_pending <= 1'b0;
      commit_ready_q <= 1'b0;
    end else begin
      commit_ready_q <= ($urandom % 3) != 0;
      if (u_recomp.start_valid && u_recomp.start_ready) begin
        last_start = u_recomp.start;
        starts_seen++;
        start_pending <= 1'b1;
        start_due = cycle + TAG_LATENCY;
      end
      if (start_pending && cycle >= start_due) begin
        start_pending <= 1'b0;
        u_recomp.start_resp_valid <= 1'b1;
        u_recomp.start_resp.slot <= last_start.slot;
        u_recomp.start_resp.status <= start_status_cfg;
        u_recomp.start_resp.block <= block_of(
            start_tag_cfg,
            tag_id_is_chained(
                last_start.tag_id) ? chained_set_cfg : last_start.tag_id.primary.set
        );
        u_recomp.start_resp.ptrs <= start_ptrs_cfg;
      end
      if (u_recomp.start_resp_valid && u_recomp.start_resp_ready) begin
        u_recomp.start_resp_valid <= 1'b0;
      end
      if (u_recomp.commit_valid && u_recomp.commit_ready) begin
        last_commit = u_recomp.commit;
        commits_seen++;
        commit_pending <= 1'b1;
        commit_due = cycle + TAG_LATENCY;
      end
      if (commit_pending && cycle >= commit_due) begin
        commit_pending <= 1'b0;
        u_recomp.commit_resp_valid <= 1'b1;
        u_recomp.commit_resp.slot <= last_commit.slot;
        if (commit_status_cfg == COMMIT_ABORTED) u_recomp.commit_resp.status <= COMMIT_ABORTED;
        else if (last_commit.cancel) u_recomp.commit_resp.status <= COMMIT_CANCELLED;
        else u_recomp.commit_resp.status <= COMMIT_DONE;
      end
      if (u_recomp.commit_resp_valid && u_recomp.commit_resp_ready) begin
        u_recomp.commit_resp_valid <= 1'b0;
        commit_answers++;
      end
    end
  end

  // Data port C stand-in: segment memory with damaged segments
  logic [255:0] memory[int];
  bit damaged_seg[int];
  data_rsp_t rsp_queue[$];
  int unsigned reads_seen;
  int unsigned writes_seen;
  logic cmd_ready_q;

  assign u_data.cmd_ready = cmd_ready_q;

  always @(posedge clk) begin
    data_rsp_t entry;
    if (!rst_n) begin
      cmd_ready_q <= 1'b0;
      u_data.rsp_valid <= 1'b0;
      rsp_queue.delete();
    end else begin
      cmd_ready_q <= ($urandom % 4) != 0;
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
    expect_true(last_start.tag_id == tag_id, "start carries the tag ID");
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
    next_free = 4096;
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
    expect_true(counters[CNT_RECOMP_SKIPPED] == prior[CNT_RECOMP_SKIPPED] + 2, "two skips counted");
    expect_true(counters[CNT_RECOMP_STARTED] == prior[CNT_RECOMP_STARTED], "nothing started");
    expect_true(reads_seen == reads_before, "no reads");
    expect_true(commit_answers == answers_before, "no commit");
    end_case("start_skipped");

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

    // Pause holds the queue and lets the job in flight finish
    begin_case("pause");
    prior = counters;
    start_status_cfg = START_ACCEPTED;
    words = example_block("mixed");
    place_block(words, zf_tag_t'(3));
    answers_before = commit_answers;
    starts_before  = starts_seen;
    offer_block(zf_tag_id_t'(41));
    offer_block(zf_tag_id_t'(42));
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b1;
    repeat (150) @(posedge clk);
    expect_true(commit_answers == answers_before + 1, "job in flight finished");
    expect_true(starts_seen == starts_before + 1, "second entry held");
    expect_true(!u_ctrl.status.drained, "queue kept");
    @(negedge clk);
    u_ctrl.cmd.pause = 1'b0;
    wait_answers(answers_before + 2, timed_out);
    expect_true(!timed_out, "second entry served after the pause");
    expect_true(last_start.tag_id == zf_tag_id_t'(42), "second entry started");
    expect_true(counters[CNT_RECOMP_COMMITTED] == prior[CNT_RECOMP_COMMITTED] + 2, "two commits");
    end_case("pause");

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

    foreach (job_cycles[index])
    $display("recomp: job %0d took %0d cycles", index, job_cycles[index]);
    $display("recomp: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
