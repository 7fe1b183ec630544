// Miss engine unit test cases

function automatic bit logged(input zf_err_kind_e kind, input zf_block_addr_t block);
  foreach (errors[i])
  if (errors[i].kind == kind && errors[i].addr == block_base(block)) return 1'b1;
  return 1'b0;
endfunction

// Downstream errors carry the response in detail [1:0] and the traffic class,
// block data here, in [3:2]
function automatic bit logged_response(input zf_err_kind_e kind, input zf_block_addr_t block,
                                       input zf_resp_e response);
  foreach (errors[i])
  if (errors[i].kind == kind && errors[i].addr == block_base(block) &&
      errors[i].source == UNIT_MISS && errors[i].detail == ERR_DETAIL_W'(response)) begin
    return 1'b1;
  end
  return 1'b0;
endfunction

task automatic query_block(input zf_block_addr_t block, output zf_mshr_match_t match);
  tag_query_valid = 1'b1;
  tag_query.block = block;
  @(posedge clk);
  #0.1 tag_query_valid = 1'b0;
  while (!tag_query_resp_valid) @(posedge clk);
  match = tag_query_resp;
  @(posedge clk);
  #0.1;
endtask

task automatic wait_install(input zf_block_addr_t block, input int unsigned limit,
                            output int index);
  int unsigned n = 0;
  index = find_install(block);
  while (index < 0 && n < limit) begin
    @(posedge clk);
    n++;
    index = find_install(block);
  end
  #0.1;
endtask

// Read a whole block back through a miss, sector 1 first
task automatic read_back(input zf_block_addr_t block, output block_data_t data);
  zf_mshr_open_resp_t resp;
  clear_done(60);
  clear_done(61);
  resp.accepted = 1'b0;
  while (!resp.accepted) open_mshr(OPEN_MISS, '0, block, 60, REQ_READ, 1'b1, '0, '0, resp);
  open_mshr(OPEN_MERGE, resp.mshr, block, 61, REQ_READ, 1'b0, '0, '0, resp);
  wait_done(60, 4000);
  wait_done(61, 4000);
  data = {read_result[60][1], read_result[60][0], read_result[61][1], read_result[61][0]};
  wait_idle(1000);
endtask

// Compare the memory copy of a block, read back through the engine in variant U
task automatic memory_holds(input zf_block_addr_t block, input block_data_t expected,
                            output bit same);
  block_data_t data;
  if (VARIANT == VARIANT_C) begin
    same = dram.exists(block) && dram[block] == expected;
  end else begin
    read_back(block, data);
    same = data == expected;
  end
endtask

// Read, write, read in one miss MSHR
task automatic case_miss_rwr();
  zf_block_addr_t block = 41'h100;
  block_data_t old_data = random_block();
  block_data_t merged;
  zf_mshr_open_resp_t resp;
  zf_mshr_match_t match;
  int index;
  $display("miss: case read, write, read in a miss MSHR");
  set_memory(block, old_data);
  set_write(2, 1'b1);
  clear_done(1);
  clear_done(2);
  clear_done(3);
  open_mshr(OPEN_MISS, '0, block, 1, REQ_READ, 1'b0, '0, '0, resp);
  check(resp.accepted, "miss_open");
  query_block(block, match);
  check(match.hit && match.mshr == resp.mshr && !match.write_back_pending, "miss_query_hit");
  open_mshr(OPEN_MERGE, resp.mshr, block, 2, REQ_WRITE, 1'b0, '0, '0, resp);
  check(resp.accepted, "miss_merge_write");
  open_mshr(OPEN_MERGE, resp.mshr, block, 3, REQ_READ, 1'b0, '0, '0, resp);
  check(resp.accepted, "miss_merge_read");
  merged = merge_write(old_data, 2, 1'b0);
  wait_done(2, 2000);
  check(
      done_seen[1] && done_resp[1] == RESP_OKAY &&
        {read_result[1][1], read_result[1][0]} == sector_of(
      old_data, 1'b0), "merged_write_hidden_from_older_read");
  check(done_seen[3] && {read_result[3][1], read_result[3][0]} == sector_of(merged, 1'b0),
        "miss_younger_read_sees_write");
  check(done_seen[2] && done_resp[2] == RESP_OKAY, "miss_write_answered");
  wait_install(block, 100, index);
  check(
      index >= 0 && installs[index].kind == INSTALL_FILL && installs[index].entry.dirty &&
        installs[index].entry.size == SIZE_RAW && seg_block(
      installs[index].ptrs) == merged, "miss_install_dirty_block");
  wait_idle(500);
  query_block(block, match);
  check(!match.hit, "miss_freed_after_install");
endtask

// Write, read, write in one growth MSHR
task automatic case_growth_wrw();
  zf_block_addr_t block = 41'h201;
  block_data_t old_data = random_block();
  block_data_t first;
  block_data_t second;
  zf_seg_ptrs_t old_ptrs = fresh_ptrs(4000);
  zf_mshr_open_resp_t resp;
  int index;
  $display("miss: case write, read, write in a growth MSHR");
  set_write(10, 1'b1);
  set_write(12, 1'b0);
  clear_done(10);
  clear_done(11);
  clear_done(12);
  open_mshr(OPEN_GROWTH, '0, block, 10, REQ_WRITE, 1'b1, entry_of(block, 3'd2, 1'b0), old_ptrs,
            resp);
  check(resp.accepted, "growth_open");
  open_mshr(OPEN_MERGE, resp.mshr, block, 11, REQ_READ, 1'b1, '0, '0, resp);
  open_mshr(OPEN_MERGE, resp.mshr, block, 12, REQ_WRITE, 1'b1, '0, '0, resp);
  check(resp.accepted, "growth_merges");
  send_block(resp.mshr, old_data, 1'b0);
  first  = merge_write(old_data, 10, 1'b1);
  second = merge_write(first, 12, 1'b1);
  wait_done(12, 2000);
  check(done_seen[11] && {read_result[11][1], read_result[11][0]} == sector_of(first, 1'b1),
        "growth_read_sees_older_write_only");
  check(done_seen[10] && done_seen[12] && done_resp[10] == RESP_OKAY && done_resp[12] == RESP_OKAY,
        "growth_writes_answered");
  wait_install(block, 100, index);
  check(
      index >= 0 && installs[index].kind == INSTALL_GROWTH && installs[index].old_ptrs ==
        old_ptrs && installs[index].entry.dirty && seg_block(
      installs[index].ptrs) == second, "growth_install_names_old_pointers");
  wait_idle(500);
endtask

// Store-back after a compressed read hit, with one install replay
task automatic case_store_back();
  zf_block_addr_t block = 41'h302;
  block_data_t old_data = random_block();
  zf_seg_ptrs_t old_ptrs = fresh_ptrs(4100);
  zf_mshr_open_resp_t resp;
  int index;
  int unsigned attempts;
  $display("miss: case store-back, install replayed and woken");
  replay_next = 1'b1;
  open_mshr(OPEN_STORE_BACK, '0, block, 20, REQ_READ, 1'b0, entry_of(block, 3'd1, 1'b1), old_ptrs,
            resp);
  check(resp.accepted, "store_back_open");
  send_block(resp.mshr, old_data, 1'b0);
  wait_cycles(300);
  attempts = install_attempts;
  wait_cycles(300);
  check(!replay_next && find_install(block) < 0 && install_attempts == attempts,
        "replayed_install_waits_for_wake");
  install_wake = 1'b1;
  wait_cycles(1);
  install_wake = 1'b0;
  wait_install(block, 2000, index);
  check(
      index >= 0 && installs[index].kind == INSTALL_STORE_BACK &&
        installs[index].old_ptrs == old_ptrs && installs[index].entry.dirty &&
        installs[index].tag_id == zf_tag_id_t'(21) && seg_block(
      installs[index].ptrs) == old_data, "store_back_installs_raw");
  check(!replay_next, "store_back_replayed_install");
  wait_idle(500);
endtask

// Work left seen high while a case runs
bit work_left_seen = 1'b0;

always @(posedge clk) if (rst_n && status.work_left) work_left_seen = 1'b1;

// Cycles until the MSHRs are empty, up to a limit
task automatic cycles_to_empty(input int unsigned limit, output int unsigned n);
  n = 0;
  while (!status.mshrs_empty && n < limit) begin
    @(posedge clk);
    n++;
  end
  #0.1;
endtask

// Store-back with segments at hand: it installs soon after its block is in,
// and never counts as work left, so the hit's answer is never held for it
task automatic case_store_back_bound();
  zf_block_addr_t block = 41'h312;
  block_data_t old_data = random_block();
  zf_mshr_open_resp_t resp;
  int unsigned n;
  int index;
  $display("miss: case store-back install time with segments at hand");
  wait_idle(500);
  fast_grants = 1'b1;
  work_left_seen = 1'b0;
  open_mshr(OPEN_STORE_BACK, '0, block, 20, REQ_READ, 1'b0, entry_of(block, 3'd2, 1'b0),
            fresh_ptrs(4150), resp);
  check(resp.accepted, "store_back_bound_open");
  send_block(resp.mshr, old_data, 1'b0);
  cycles_to_empty(300, n);
  $display("miss: store-back freed %0d cycles after its last block beat", n);
  wait_install(block, 10, index);
  check(index >= 0 && installs[index].kind == INSTALL_STORE_BACK &&
        seg_block(installs[index].ptrs) == old_data, "store_back_bound_installs");
  check(n < 64, "store_back_bound_within_idle_limit");
  check(!work_left_seen, "store_back_bound_no_work_left");
  fast_grants = 1'b0;
endtask

// Store-back refused its segments. It asks without a hold, gives up its
// install and frees once its block is in and its read is answered. A merge
// after the refusal is turned away. With a hold, the reservation would wait
// for reclaim, past the hit's answer and past the idle limit.
task automatic case_store_back_no_segments();
  zf_block_addr_t block = 41'h313;
  block_data_t old_data = random_block();
  zf_mshr_open_resp_t resp;
  zf_mshr_open_resp_t late;
  zf_mshr_match_t match;
  int unsigned refusals_before;
  int unsigned asks_before;
  int unsigned frees_before;
  int unsigned n;
  $display("miss: case store-back with no free segments");
  wait_idle(500);
  refusals_before = refusals;
  asks_before = no_hold_asks;
  frees_before = frees.size();
  set_write(22, 1'b1);
  clear_done(21);
  clear_done(22);
  work_left_seen = 1'b0;

  // Open with a read merged before the allocator decides
  no_segments = 1'b1;
  hold_grants = 1'b1;
  open_mshr(OPEN_STORE_BACK, '0, block, 20, REQ_READ, 1'b0, entry_of(block, 3'd1, 1'b1),
            fresh_ptrs(4160), resp);
  check(resp.accepted, "no_segments_store_back_open");
  open_mshr(OPEN_MERGE, resp.mshr, block, 21, REQ_READ, 1'b1, '0, '0, late);
  check(late.accepted, "no_segments_read_merged");
  hold_grants = 1'b0;
  wait_cycles(20);
  check(refusals == refusals_before + 1 && no_hold_asks == asks_before + 1,
        "no_segments_store_back_refused");

  // A write arriving after the refusal does not merge
  open_mshr(OPEN_MERGE, resp.mshr, block, 22, REQ_WRITE, 1'b0, '0, '0, late);
  check(!late.accepted && late.retry == RETRY_TARGETS_FULL, "no_segments_late_merge_refused");
  query_block(block, match);
  check(match.hit, "no_segments_held_until_block_in");

  // The MSHR frees once the block is in and the read is answered
  send_block(resp.mshr, old_data, 1'b0);
  cycles_to_empty(300, n);
  $display("miss: refused store-back freed %0d cycles after its last block beat", n);
  check(n < 64, "no_segments_store_back_frees");
  check(done_seen[21] && done_resp[21] == RESP_OKAY &&
        {read_result[21][1], read_result[21][0]} == sector_of(old_data, 1'b1),
        "no_segments_read_answered");
  check(find_install(block) < 0 && frees.size() == frees_before, "no_segments_nothing_installed");
  check(!work_left_seen, "no_segments_no_work_left");

  // Let a reservation left waiting by a store-back go, so later cases run
  no_segments = 1'b0;
  wait_idle(2000);
  check(status.mshrs_empty, "no_segments_drained");
endtask

// Store-back with a write merged before its refusal. The write needs the
// install, so the MSHR asks again with a hold and the write stays open
// until segments come.
task automatic case_store_back_write_no_segments();
  zf_block_addr_t block = 41'h314;
  block_data_t old_data = random_block();
  block_data_t merged;
  zf_mshr_open_resp_t resp;
  zf_mshr_open_resp_t late;
  int unsigned refusals_before;
  int index;
  $display("miss: case store-back with a merged write and no free segments");
  wait_idle(500);
  refusals_before = refusals;
  set_write(23, 1'b1);
  clear_done(23);

  no_segments = 1'b1;
  hold_grants = 1'b1;
  open_mshr(OPEN_STORE_BACK, '0, block, 20, REQ_READ, 1'b0, entry_of(block, 3'd3, 1'b0),
            fresh_ptrs(4170), resp);
  open_mshr(OPEN_MERGE, resp.mshr, block, 23, REQ_WRITE, 1'b0, '0, '0, late);
  check(resp.accepted && late.accepted, "write_no_segments_merged");
  hold_grants = 1'b0;
  send_block(resp.mshr, old_data, 1'b0);
  wait_cycles(200);
  check(refusals == refusals_before + 1 && resv_open && resv_hold,
        "write_no_segments_asks_again_with_hold");
  check(!done_seen[23] && find_install(block) < 0 && !status.mshrs_empty,
        "write_no_segments_write_open");

  // Segments come back, the block installs with the write and the write is answered
  no_segments = 1'b0;
  wait_done(23, 2000);
  wait_install(block, 200, index);
  merged = merge_write(old_data, 23, 1'b0);
  check(done_seen[23] && done_resp[23] == RESP_OKAY, "write_no_segments_answered");
  check(index >= 0 && installs[index].kind == INSTALL_STORE_BACK && installs[index].entry.dirty &&
        seg_block(installs[index].ptrs) == merged, "write_no_segments_installs_write");
  wait_idle(500);
  check(status.mshrs_empty, "write_no_segments_drained");
endtask

// Failed growth and store-back with no free segments. The growth's write
// is answered with SLVERR, and its reservation then waits with a hold, so
// the MSHR counts as work left until it has returned its segments. The
// failed store-back is refused and frees at once.
task automatic case_failed_no_segments();
  zf_block_addr_t block = 41'h315;
  zf_block_addr_t other = 41'h316;
  zf_mshr_open_resp_t resp;
  int unsigned frees_before;
  int unsigned n;
  $display("miss: case failed growth and store-back with no free segments");
  wait_idle(500);
  frees_before = frees.size();
  set_write(24, 1'b1);
  clear_done(24);

  no_segments = 1'b1;
  open_mshr(OPEN_GROWTH, '0, block, 24, REQ_WRITE, 1'b1, entry_of(block, 3'd2, 1'b1),
            fresh_ptrs(4180), resp);
  check(resp.accepted, "failed_growth_open");
  send_block(resp.mshr, random_block(), 1'b1);
  wait_done(24, 2000);
  wait_cycles(100);
  check(done_seen[24] && done_resp[24] == RESP_SLVERR && !status.mshrs_empty,
        "failed_growth_waits_for_segments");
  check(status.work_left, "failed_growth_work_left");
  no_segments = 1'b0;
  cycles_to_empty(200, n);
  check(status.mshrs_empty && !status.work_left && frees.size() == frees_before + 1 &&
        frees[frees_before].mask == 4'hf, "failed_growth_segments_returned");

  // A failed store-back needs no segments
  no_segments = 1'b1;
  frees_before = frees.size();
  open_mshr(OPEN_STORE_BACK, '0, other, 25, REQ_READ, 1'b0, entry_of(other, 3'd1, 1'b0),
            fresh_ptrs(4190), resp);
  send_block(resp.mshr, random_block(), 1'b1);
  cycles_to_empty(300, n);
  $display("miss: failed store-back freed %0d cycles after its last block beat", n);
  check(n < 64 && frees.size() == frees_before && find_install(other) < 0,
        "failed_store_back_frees");
  no_segments = 1'b0;
  wait_idle(2000);
  check(status.mshrs_empty, "failed_no_segments_drained");
endtask

// A miss waits for the write response of its block
task automatic case_table_wait();
  zf_block_addr_t block = 41'h403;
  block_data_t dirty_data = random_block();
  zf_seg_ptrs_t ptrs = fresh_ptrs(4200);
  zf_mshr_open_resp_t resp;
  zf_mshr_match_t match;
  int unsigned frees_before = frees.size();
  bit released = 1'b0;
  $display("miss: case miss behind a write-back");
  place_block(ptrs, dirty_data);
  set_memory(block, random_block());
  reads_seen[block] = 0;
  hold_b = 1'b1;
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(resp.accepted, "write_back_open");
  clear_done(30);
  open_mshr(OPEN_MISS, '0, block, 30, REQ_READ, 1'b1, '0, '0, resp);
  check(resp.accepted, "miss_behind_write_back_open");
  query_block(block, match);
  check(match.write_back_pending, "query_reports_write_back");
  wait_cycles(200);
  check(reads_seen[block] == 0 && !done_seen[30], "miss_waits_for_write_response");
  hold_b = 1'b0;
  wait_done(30, 2000);
  check(done_seen[30] && {read_result[30][1], read_result[30][0]} == sector_of(dirty_data, 1'b1),
        "miss_reads_written_back_data");
  for (int i = frees_before; i < frees.size(); i++) begin
    if (frees[i].ptrs == ptrs && frees[i].mask == 4'hf) released = 1'b1;
  end
  check(released, "write_back_releases_segments");
  wait_idle(500);
endtask

// A second write-back of a block in the table is refused
task automatic case_second_write_back();
  zf_block_addr_t block = 41'h504;
  zf_seg_ptrs_t ptrs = fresh_ptrs(4300);
  zf_mshr_open_resp_t resp;
  $display("miss: case second write-back refused");
  place_block(ptrs, random_block());
  hold_b = 1'b1;
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_CLEAN, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(resp.accepted, "first_write_back_accepted");
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_CLEAN, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(!resp.accepted && resp.retry == RETRY_WRITE_BACK, "second_write_back_refused");
  hold_b = 1'b0;
  wait_idle(1000);
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_CLEAN, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(resp.accepted, "write_back_after_response_accepted");
  wait_idle(1000);
endtask

// Failed fill answers every target with SLVERR and installs nothing
task automatic case_fill_error();
  zf_block_addr_t block = 41'h605;
  zf_mshr_open_resp_t resp;
  int unsigned frees_before = frees.size();
  int unsigned installs_before = installs.size();
  $display("miss: case failed fill");
  fail_block[block] = 1'b1;
  set_write(41, 1'b0);
  clear_done(40);
  clear_done(41);
  open_mshr(OPEN_MISS, '0, block, 40, REQ_READ, 1'b0, '0, '0, resp);
  open_mshr(OPEN_MERGE, resp.mshr, block, 41, REQ_WRITE, 1'b0, '0, '0, resp);
  wait_done(41, 2000);
  wait_idle(500);
  check(
      done_seen[40] && done_resp[40] == RESP_SLVERR && done_seen[41] &&
        done_resp[41] == RESP_SLVERR,
      "fill_error_answers_slverr");
  check(installs.size() == installs_before, "fill_error_installs_nothing");
  check(frees.size() == frees_before + 1 && frees[frees_before].mask == 4'hf,
        "fill_error_returns_reservation");
  // Variant U leaves the log entry to the memory-side store
  if (VARIANT == VARIANT_C) begin
    check(logged_response(ERR_FILL_DOWNSTREAM, block, RESP_SLVERR), "fill_error_logged");
  end else begin
    check(!logged(ERR_FILL_DOWNSTREAM, block), "fill_error_left_to_store");
  end

  // A failed fill whose reservation is granted late keeps its MSHR until the
  // grant, so the segments come back
  frees_before = frees.size();
  hold_grants = 1'b1;
  clear_done(42);
  open_mshr(OPEN_MISS, '0, block, 42, REQ_READ, 1'b1, '0, '0, resp);
  wait_done(42, 2000);
  wait_cycles(20);
  check(done_seen[42] && done_resp[42] == RESP_SLVERR && !status.mshrs_empty,
        "fill_error_waits_for_grant");
  hold_grants = 1'b0;
  wait_idle(500);
  check(status.mshrs_empty && frees.size() == frees_before + 1 && frees[frees_before].mask == 4'hf,
        "fill_error_late_grant_returned");
  fail_block.delete(block);
endtask

// Failed fills whose grant comes only after their answer. The release moves
// by one cycle each round, so the grant meets the finish stage in both of
// its phases. Each round has its own block, so a round that keeps its MSHR
// does not disturb the next.
task automatic case_fill_error_late_grant();
  zf_mshr_open_resp_t resp;
  zf_mshr_match_t match;
  $display("miss: case failed fills granted after their answer, four release times");
  fast_grants = 1'b1;
  for (int unsigned round = 0; round < 4; round++) begin
    zf_block_addr_t block = 41'h610 + round;
    int unsigned frees_before;
    int unsigned first_seg;
    int unsigned n = 0;
    wait_idle(500);
    fail_block[block] = 1'b1;
    frees_before = frees.size();

    // Hold the grant past the answer
    hold_grants = 1'b1;
    clear_done(43);
    open_mshr(OPEN_MISS, '0, block, 43, REQ_READ, round % 2, '0, '0, resp);
    wait_done(43, 2000);
    wait_cycles(20 + round);
    query_block(block, match);
    check(resp.accepted && done_seen[43] && done_resp[43] == RESP_SLVERR && match.hit &&
          match.mshr == resp.mshr && frees.size() == frees_before,
          $sformatf("late_grant_mshr_held_%0d", round));
    check(status.work_left, $sformatf("late_grant_work_left_%0d", round));

    // Release the grant and expect its segments back
    first_seg = next_seg;
    hold_grants = 1'b0;
    while (frees.size() == frees_before && n < 100) begin
      @(posedge clk);
      n++;
    end
    #0.1;
    query_block(block, match);
    check(!match.hit && frees.size() == frees_before + 1 && frees[frees_before].mask == 4'hf &&
          frees[frees_before].ptrs == fresh_ptrs(first_seg),
          $sformatf("late_grant_segments_returned_%0d", round));
    check(!status.work_left, $sformatf("late_grant_work_left_ends_%0d", round));
    fail_block.delete(block);
  end
  fast_grants = 1'b0;
endtask

// Damaged word in a write-back discards the block
task automatic case_damaged_write_back();
  zf_block_addr_t block = 41'h706;
  block_data_t old_data = random_block();
  zf_seg_ptrs_t ptrs = fresh_ptrs(4400);
  zf_mshr_open_resp_t resp;
  int unsigned writes_before;
  $display("miss: case damaged write-back");
  set_memory(block, old_data);
  place_block(ptrs, random_block());
  seg_damaged[ptrs[2]] = 1'b1;
  writes_before = write_count(block);
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(resp.accepted, "damaged_write_back_open");
  wait_idle(1000);
  check(write_count(block) == writes_before, "damaged_write_back_not_written");
  check(logged(ERR_WRITE_BACK_DISCARDED, block), "damaged_write_back_logged");
  seg_damaged[ptrs[2]] = 1'b0;
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(resp.accepted, "damaged_write_back_frees_entry");
  wait_idle(1000);
endtask

// Write-back whose write response is SLVERR: variant C logs it with the
// response, variant U leaves it to the memory-side store. The table entry is
// freed in both, so the block can be written back again.
task automatic case_write_back_error();
  zf_block_addr_t block = 41'h707;
  zf_seg_ptrs_t ptrs = fresh_ptrs(4420);
  zf_mshr_open_resp_t resp;
  int unsigned errors_before = errors.size();
  $display("miss: case write-back answered with SLVERR");
  set_memory(block, random_block());
  place_block(ptrs, random_block());
  fail_write[block] = 1'b1;
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(resp.accepted, "write_back_error_open");
  wait_idle(1000);
  if (VARIANT == VARIANT_C) begin
    check(logged_response(ERR_WRITE_BACK_DOWNSTREAM, block, RESP_SLVERR) &&
          errors.size() == errors_before + 1, "write_back_error_logged_once");
  end else begin
    check(errors.size() == errors_before, "write_back_error_left_to_store");
  end
  fail_write.delete(block);
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  check(resp.accepted, "write_back_error_frees_entry");
  wait_idle(1000);
endtask

// Streaming write-backs whose segment releases are held back at random. Every
// release must come once with its own pointers, and the interface checker
// sees that a waiting release never changes.
task automatic case_release_hold();
  localparam int unsigned BLOCKS = 48;
  zf_block_addr_t base = 41'h76000;
  zf_seg_ptrs_t ptrs[BLOCKS];
  int unsigned frees_before;
  int unsigned found = 0;
  zf_mshr_open_resp_t resp;
  $display("miss: case write-back releases held back, %0d streaming write-backs", BLOCKS);
  wait_idle(2000);
  frees_before = frees.size();
  free_pressure = 70;
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    ptrs[k] = fresh_ptrs(5800 + SEGS_PER_BLOCK * k);
    place_block(ptrs[k], random_block());
    set_memory(base + k, random_block());
    resp.accepted = 1'b0;
    while (!resp.accepted) begin
      open_mshr(OPEN_WRITE_BACK, '0, base + k, 0, REQ_READ, 1'b0,
                entry_of(base + k, SIZE_RAW, 1'b1), ptrs[k], resp);
    end
  end
  wait_idle(4000);
  free_pressure = 0;
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    for (int unsigned f = frees_before; f < frees.size(); f++) begin
      if (frees[f].ptrs == ptrs[k] && frees[f].mask == 4'hf) begin
        found++;
        break;
      end
    end
  end
  check(frees.size() == frees_before + BLOCKS && found == BLOCKS, "release_hold_every_block_once");
endtask

// Random misses, merges and write-backs against a flat memory
typedef enum int {
  BLOCK_IN_MEMORY,
  BLOCK_IN_MSHR,
  BLOCK_CACHED
} block_state_e;

task automatic case_random(input int unsigned ops);
  localparam int unsigned BLOCKS = 24;
  block_state_e state[BLOCKS];
  block_data_t running[BLOCKS];
  block_data_t reference[BLOCKS];
  zf_mshr_idx_t mshr_of[BLOCKS];
  zf_seg_ptrs_t cached_ptrs[BLOCKS];
  bit req_busy[REQ_ENTRIES];
  logic [2*SEG_W-1:0] req_expect[REQ_ENTRIES];
  bit req_read[REQ_ENTRIES];
  int unsigned bad_reads = 0;
  int unsigned bad_resp = 0;
  int unsigned bad_installs = 0;
  int unsigned bad_memory = 0;
  int unsigned lost = 0;
  int unsigned done_count = 0;
  zf_mshr_open_resp_t resp;
  zf_mshr_match_t match;
  $display("miss: case random traffic, %0d operations with back-pressure", ops);
  pressure = 30;
  for (int b = 0; b < BLOCKS; b++) begin
    state[b] = BLOCK_IN_MEMORY;
    reference[b] = shaped_block(b);
    set_memory(41'h1000 + b, reference[b]);
  end
  for (int r = 0; r < REQ_ENTRIES; r++) req_busy[r] = 1'b0;
  installs.delete();

  for (int unsigned op = 0; op < ops || op < 100000; op++) begin
    int b = $urandom_range(BLOCKS - 1);
    zf_block_addr_t block = 41'h1000 + b;
    int req = -1;
    bit any_busy = 1'b0;

    // Retire answered targets
    for (int r = 0; r < REQ_ENTRIES; r++) begin
      if (req_busy[r] && done_seen[r]) begin
        if (done_resp[r] != RESP_OKAY) bad_resp++;
        if (req_read[r] && {read_result[r][1], read_result[r][0]} != req_expect[r]) bad_reads++;
        req_busy[r] = 1'b0;
        done_count++;
      end
      any_busy |= req_busy[r];
    end

    // Move installed blocks to the cache
    while (installs.size() != 0) begin
      int ib = int'(installs[0].block - 41'h1000);
      if (seg_block(installs[0].ptrs) != running[ib]) bad_installs++;
      state[ib] = BLOCK_CACHED;
      cached_ptrs[ib] = installs[0].ptrs;
      void'(installs.pop_front());
    end
    if (op >= ops) begin
      bit pending = any_busy;
      for (int x = 0; x < BLOCKS; x++) if (state[x] != BLOCK_IN_MEMORY) pending = 1'b1;
      if (!pending) break;
      if (op > ops + 20000) begin
        lost++;
        break;
      end
    end

    for (int r = 0; r < REQ_ENTRIES; r++) begin
      if (req < 0 && !req_busy[r]) req = r;
    end

    // Every lookup matches the MSHR file first, as the tag pipeline does
    query_block(block, match);

    if (state[b] == BLOCK_CACHED && match.hit) begin
      // A block held by an MSHR is busy and cannot be evicted
      wait_cycles(1);
    end else if (state[b] == BLOCK_CACHED) begin
      // Evict with write-back, refused while an older one waits
      open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1),
                cached_ptrs[b], resp);
      if (resp.accepted) begin
        reference[b] = running[b];
        state[b] = BLOCK_IN_MEMORY;
      end
    end else if (op < ops && req >= 0) begin
      bit write = $urandom_range(1);
      logic sector = $urandom_range(1);
      zf_open_e kind = match.hit ? OPEN_MERGE : OPEN_MISS;
      if (write) set_write(zf_req_idx_t'(req), $urandom_range(1));
      clear_done(zf_req_idx_t'(req));
      open_mshr(kind, match.mshr, block, zf_req_idx_t'(req), write ? REQ_WRITE : REQ_READ, sector,
                '0, '0, resp);
      if (resp.accepted) begin
        if (kind == OPEN_MISS) begin
          running[b] = reference[b];
          mshr_of[b] = resp.mshr;
          state[b]   = BLOCK_IN_MSHR;
        end
        req_busy[req]   = 1'b1;
        req_read[req]   = !write;
        req_expect[req] = sector_of(running[b], sector);
        if (write) running[b] = merge_write(running[b], zf_req_idx_t'(req), sector);
      end
    end else begin
      wait_cycles(4);
    end
    wait_cycles($urandom_range(3));
  end

  wait_idle(5000);
  pressure = 0;
  for (int b = 0; b < BLOCKS; b++) begin
    bit same;
    memory_holds(41'h1000 + b, reference[b], same);
    if (!same) bad_memory++;
  end
  $display("miss: random traffic answered %0d targets", done_count);
  check(bad_reads == 0, "random_read_data");
  check(bad_resp == 0, "random_responses_okay");
  check(bad_installs == 0, "random_install_data");
  check(bad_memory == 0, "random_flat_memory");
  check(lost == 0 && done_count > ops / 4, "random_progress");
  pressure = 0;
endtask

// Many MSHRs with four mixed targets each, walked while fills and installs overlap
task automatic case_overlap();
  localparam int unsigned BLOCKS = 12;
  block_data_t running[BLOCKS];
  zf_mshr_idx_t mshr_of[BLOCKS];
  bit written[BLOCKS];
  zf_req_idx_t order[BLOCKS][$];
  logic [2*SEG_W-1:0] req_expect[REQ_ENTRIES];
  bit req_read[REQ_ENTRIES];
  int next_req = 0;
  int unsigned bad_reads = 0;
  int unsigned bad_resp = 0;
  int unsigned bad_order = 0;
  int unsigned bad_installs = 0;
  int unsigned refused = 0;
  int index;
  zf_mshr_open_resp_t resp;
  $display("miss: case overlapping MSHRs, %0d blocks with four mixed targets each", BLOCKS);
  latency  = 200;
  pressure = 30;
  installs.delete();
  done_order.delete();
  for (int b = 0; b < BLOCKS; b++) begin
    running[b] = shaped_block(b);
    written[b] = 1'b0;
    mshr_of[b] = '0;
    set_memory(41'h2000 + b, running[b]);
  end

  // Open every MSHR, then merge round by round
  for (int round = 0; round < MSHR_TARGETS; round++) begin
    for (int b = 0; b < BLOCKS; b++) begin
      zf_req_idx_t req = zf_req_idx_t'(next_req++);
      bit write = (round == 0) ? b % 3 == 1 : $urandom_range(1);
      logic sector = $urandom_range(1);
      if (write) set_write(req, $urandom_range(1));
      clear_done(req);
      open_mshr(round == 0 ? OPEN_MISS : OPEN_MERGE, mshr_of[b], 41'h2000 + b, req,
                write ? REQ_WRITE : REQ_READ, sector, '0, '0, resp);
      if (!resp.accepted) refused++;
      if (round == 0) mshr_of[b] = resp.mshr;
      req_read[req]   = !write;
      req_expect[req] = sector_of(running[b], sector);
      order[b].push_back(req);
      if (write) begin
        running[b] = merge_write(running[b], req, sector);
        written[b] = 1'b1;
      end
    end
  end
  for (int r = 0; r < next_req; r++) wait_done(zf_req_idx_t'(r), 4000);
  wait_idle(4000);

  // Every read sees exactly the older writes, and reads leave in order
  for (int r = 0; r < next_req; r++) begin
    if (!done_seen[r] || done_resp[r] != RESP_OKAY) bad_resp++;
    if (req_read[r] && {read_result[r][1], read_result[r][0]} != req_expect[r]) bad_reads++;
  end
  for (int b = 0; b < BLOCKS; b++) begin
    int last = -1;
    foreach (order[b][t]) begin
      if (req_read[order[b][t]]) begin
        int position = -1;
        foreach (done_order[i]) if (done_order[i] == order[b][t]) position = i;
        if (position <= last) bad_order++;
        last = position;
      end
    end
    index = find_install(41'h2000 + b);
    if (index < 0 || seg_block(
            installs[index].ptrs
        ) != running[b] || installs[index].entry.dirty != written[b]) begin
      bad_installs++;
    end
  end
  check(refused == 0, "overlap_all_targets_accepted");
  check(bad_resp == 0, "overlap_all_answered_okay");
  check(bad_reads == 0, "overlap_read_data");
  check(bad_order == 0, "overlap_reads_in_acceptance_order");
  check(bad_installs == 0, "overlap_install_data");
  latency  = LATENCY;
  pressure = 0;
endtask

// Fills of read and write MSHRs arrive together, so reads and write merges
// want the fill buffer's read port in the same cycles. Neither may take every
// contested cycle, and every target must still be served correctly.
task automatic case_read_turn();
  localparam int unsigned BLOCKS = 16;
  zf_block_addr_t base = 41'h5600;
  block_data_t running[BLOCKS];
  logic [2*SEG_W-1:0] req_expect[REQ_ENTRIES];
  bit req_read[REQ_ENTRIES];
  zf_mshr_idx_t mshr_of[BLOCKS];
  int next_req = 0;
  int unsigned bad = 0;
  int unsigned refused = 0;
  zf_mshr_open_resp_t resp;

  $display("miss: case reads and write merges contending, %0d MSHRs with four targets each",
           BLOCKS);
  wait_idle(2000);
  installs.delete();
  for (int b = 0; b < BLOCKS; b++) begin
    running[b] = random_block();
    set_memory(base + b, running[b]);
  end

  // Open every MSHR with the memory side held, half of them with writes only
  hold_req = 1'b1;
  for (int round = 0; round < MSHR_TARGETS; round++) begin
    for (int b = 0; b < BLOCKS; b++) begin
      zf_req_idx_t req = zf_req_idx_t'(next_req++);
      bit write = b % 2 == 1;
      logic sector = $urandom_range(1);
      if (write) set_write(req, $urandom_range(1));
      clear_done(req);
      open_mshr(round == 0 ? OPEN_MISS : OPEN_MERGE, mshr_of[b], base + b, req,
                write ? REQ_WRITE : REQ_READ, sector, '0, '0, resp);
      if (!resp.accepted) refused++;
      if (round == 0) mshr_of[b] = resp.mshr;
      req_read[req] = !write;
      req_expect[req] = sector_of(running[b], sector);
      if (write) running[b] = merge_write(running[b], req, sector);
    end
  end
  contested_reads = 0;
  contested_writes = 0;
  watch_turns = 1'b1;
  hold_req = 1'b0;
  for (int r = 0; r < next_req; r++) wait_done(zf_req_idx_t'(r), 4000);
  wait_idle(4000);
  watch_turns = 1'b0;

  for (int r = 0; r < next_req; r++) begin
    if (!done_seen[r] || done_resp[r] != RESP_OKAY) bad++;
    else if (req_read[r] && {read_result[r][1], read_result[r][0]} != req_expect[r]) bad++;
  end
  for (int b = 0; b < BLOCKS; b++) begin
    int index = find_install(base + b);
    if (index < 0 || seg_block(installs[index].ptrs) != running[b]) bad++;
  end
  $display("miss: contested read port cycles %0d, won by reads %0d and by writes %0d",
           contested_reads + contested_writes, contested_reads, contested_writes);
  check(refused == 0 && bad == 0, "read_turn_targets_served");
  check(contested_reads + contested_writes >= 8, "read_turn_contended");
  check(3 * contested_reads >= contested_reads + contested_writes &&
        3 * contested_writes >= contested_reads + contested_writes, "read_turn_shared");
endtask

// Fills and write-backs wait for the memory side with their requests held
task automatic case_request_hold();
  localparam int unsigned MISSES = 6;
  localparam int unsigned WRITE_BACKS = 3;
  zf_block_addr_t miss_base = 41'h5100;
  zf_block_addr_t wb_base = 41'h5200;
  block_data_t miss_data[MISSES];
  block_data_t wb_data[WRITE_BACKS];
  zf_mshr_open_resp_t resp;
  int unsigned accepted = 0;
  int unsigned answered = 0;
  int unsigned waits_before;
  int unsigned both_before;
  bit same;
  $display("miss: case requests held while the memory side is not ready");
  wait_idle(1000);
  hold_req = 1'b1;
  waits_before = req_waits;
  both_before = both_waits;

  // Open the write-backs and the misses with every request held
  for (int unsigned k = 0; k < WRITE_BACKS; k++) begin
    zf_seg_ptrs_t ptrs = fresh_ptrs(4800 + 8 * k);
    wb_data[k] = random_block();
    place_block(ptrs, wb_data[k]);
    set_memory(wb_base + k, random_block());
    open_mshr(OPEN_WRITE_BACK, '0, wb_base + k, 0, REQ_READ, 1'b0,
              entry_of(wb_base + k, SIZE_RAW, 1'b1), ptrs, resp);
    accepted += resp.accepted;
  end
  for (int unsigned k = 0; k < MISSES; k++) begin
    miss_data[k] = random_block();
    set_memory(miss_base + k, miss_data[k]);
    clear_done(zf_req_idx_t'(40 + k));
    open_mshr(OPEN_MISS, '0, miss_base + k, zf_req_idx_t'(40 + k), REQ_READ, k % 2, '0, '0, resp);
    accepted += resp.accepted;
  end
  wait_cycles(300);
  check(accepted == MISSES + WRITE_BACKS, "hold_all_opens_accepted");
  check(req_waits - waits_before >= 250, "hold_requests_waited");
  check(both_waits - both_before > 0, "hold_fill_and_write_back_waited_together");

  // Release the memory side and check every answer and every write-back
  hold_req = 1'b0;
  for (int unsigned k = 0; k < MISSES; k++) begin
    wait_done(zf_req_idx_t'(40 + k), 4000);
    if (done_seen[40+k] && done_resp[40+k] == RESP_OKAY &&
        {read_result[40+k][1], read_result[40+k][0]} == sector_of(miss_data[k], k % 2)) begin
      answered++;
    end
  end
  check(answered == MISSES, "hold_misses_answered");
  wait_idle(4000);
  for (int unsigned k = 0; k < WRITE_BACKS; k++) begin
    memory_holds(wb_base + k, wb_data[k], same);
    check(same, $sformatf("hold_write_back_%0d_in_memory", k));
  end
endtask

// Write-backs while every slot is full: opens wait for a slot in open order,
// a full wait queue refuses, and every waiting block reaches memory and
// releases its own segments. The held request channel lets at most the first
// request through, so at most one more slot can free.
task automatic case_write_back_wait();
  localparam int unsigned WAIT_OPENS = 4;
  localparam int unsigned TAKEN = WB_DATA_SLOTS + WAIT_OPENS;
  localparam int unsigned BLOCKS = TAKEN + 3;
  zf_block_addr_t base = 41'h5600;
  block_data_t data[BLOCKS];
  zf_seg_ptrs_t ptrs[BLOCKS];
  zf_mshr_open_resp_t resp;
  int unsigned accepted = 0;
  int unsigned frees_before;
  int unsigned released = 0;
  bit same;
  $display("miss: case write-backs waiting for a slot, %0d slots and %0d waiting opens",
           WB_DATA_SLOTS, WAIT_OPENS);
  wait_idle(2000);
  hold_req = 1'b1;
  frees_before = frees.size();
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    ptrs[k] = fresh_ptrs(7000 + 8 * k);
    data[k] = random_block();
    place_block(ptrs[k], data[k]);
    set_memory(base + k, random_block());
  end

  // Fill every slot and the wait queue while the requests are held
  resp.accepted = 1'b1;
  while (resp.accepted && accepted < BLOCKS - 1) begin
    open_mshr(OPEN_WRITE_BACK, '0, base + accepted, 0, REQ_READ, 1'b0,
              entry_of(base + accepted, SIZE_RAW, 1'b1), ptrs[accepted], resp);
    if (resp.accepted) begin
      accepted++;
      wait_cycles(20);
    end
  end
  $display("miss: %0d write-backs taken before the first refusal", accepted);
  check(accepted >= TAKEN && accepted <= TAKEN + 1, "wait_slots_and_queue_accept");
  check(!resp.accepted && resp.retry == RETRY_WRITE_BACK, "wait_full_queue_refuses");

  // A waiting block is still in the table
  open_mshr(OPEN_WRITE_BACK, '0, base + accepted - 1, 0, REQ_READ, 1'b0,
            entry_of(base + accepted - 1, SIZE_RAW, 1'b1), ptrs[accepted-1], resp);
  check(!resp.accepted, "wait_queued_block_in_table");

  // Release the memory side, then the refused block goes through
  hold_req = 1'b0;
  wait_idle(4000);
  open_mshr(OPEN_WRITE_BACK, '0, base + accepted, 0, REQ_READ, 1'b0,
            entry_of(base + accepted, SIZE_RAW, 1'b1), ptrs[accepted], resp);
  check(resp.accepted, "wait_refused_block_accepted_later");
  wait_idle(4000);
  for (int unsigned k = 0; k <= accepted; k++) begin
    memory_holds(base + k, data[k], same);
    check(same, $sformatf("wait_write_back_%0d_in_memory", k));
  end
  for (int unsigned k = 0; k <= accepted; k++) begin
    int unsigned seen = 0;
    for (int i = frees_before; i < frees.size(); i++) begin
      if (frees[i].ptrs == ptrs[k] && frees[i].mask == '1) seen++;
    end
    if (seen == 1) released++;
  end
  check(released == accepted + 1, "wait_segments_released_once");
endtask

// Streaming read misses of distinct blocks, port B write rate in steady state.
// With images, variant U blocks arrive compressed and pass the fill decompressor.
task automatic case_fill_rate(input bit images);
  localparam int unsigned BLOCKS = 384;
  localparam int unsigned SHAPES = 2;
  zf_block_addr_t base = images ? 41'h60000 : 41'h40000;
  bit busy[REQ_ENTRIES];
  zf_block_addr_t req_block[REQ_ENTRIES];
  logic req_sector[REQ_ENTRIES];
  block_data_t shape_data[SHAPES];
  image_t shape_image[SHAPES];
  int unsigned image_segments = 0;
  int unsigned bad_reads = 0;
  int unsigned refused = 0;
  int unsigned answered = 0;
  int unsigned first;
  int unsigned last;
  longint cycles;
  int unsigned rate;
  zf_mshr_open_resp_t resp;
  string name = images ? "compressed_" : "";

  // Images of two compressible shapes, made by the engine's own write-backs
  if (images) begin
    for (int unsigned s = 0; s < SHAPES; s++) begin
      zf_block_addr_t block = 41'h5f00 + s;
      zf_seg_ptrs_t ptrs = fresh_ptrs(4700 + 8 * s);
      shape_data[s] = shaped_block(2 + s);
      place_block(ptrs, shape_data[s]);
      set_memory(block, random_block());
      open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1),
                ptrs, resp);
      wait_idle(2000);
      shape_image[s] = stored_image(block);
      image_segments += int'(shape_image[s].size);
    end
    check(shape_image[0].size < SIZE_RAW && shape_image[1].size < SIZE_RAW,
          "rate_images_compressed");
    for (int unsigned k = 0; k < BLOCKS; k++) begin
      dram[base+k] = shape_data[k%SHAPES];
      store[base+k] = shape_image[k%SHAPES];
    end
  end

  $display("miss: case fill install rate, %0d streaming read misses%s, DRAM latency %0d cycles",
           BLOCKS, images ? $sformatf(
           " of images with %0d segments per two blocks", image_segments) : "", RATE_LATENCY);
  latency = RATE_LATENCY;
  fast_grants = 1'b1;
  b_stamps.delete();
  stamp_b = 1'b1;
  for (int r = 0; r < REQ_ENTRIES; r++) busy[r] = 1'b0;

  for (int k = 0; k < BLOCKS || answered < BLOCKS;) begin
    int req = -1;
    for (int r = 0; r < REQ_ENTRIES; r++) begin
      if (busy[r] && done_seen[r]) begin
        if (done_resp[r] != RESP_OKAY || {read_result[r][1], read_result[r][0]} != sector_of(
                dram_read(req_block[r]), req_sector[r]
            )) begin
          bad_reads++;
        end
        busy[r] = 1'b0;
        answered++;
      end
      if (req < 0 && !busy[r]) req = r;
    end
    if (k < BLOCKS && req >= 0) begin
      req_block[req]  = base + k;
      req_sector[req] = k % 2;
      clear_done(zf_req_idx_t'(req));
      open_mshr(OPEN_MISS, '0, base + k, zf_req_idx_t'(req), REQ_READ, k % 2, '0, '0, resp);
      if (resp.accepted) begin
        busy[req] = 1'b1;
        k++;
      end else begin
        refused++;
      end
    end else begin
      wait_cycles(1);
    end
  end
  wait_idle(2000);
  stamp_b = 1'b0;

  // Rate over the middle half of the port B writes
  first = b_stamps.size() / 4;
  last = 3 * b_stamps.size() / 4;
  cycles = b_stamps[last] - b_stamps[first];
  rate = (last - first) * SEG_BYTES * 100 / int'(cycles);
  $display(
      "miss: fill install rate %0d.%02d B/cycle, %0d segments in %0d cycles, %0d opens refused",
      rate / 100, rate % 100, last - first, cycles, refused);
  check(b_stamps.size() == BLOCKS * SEGS_PER_BLOCK, {"rate_", name, "every_block_installed"});
  check(bad_reads == 0, {"rate_", name, "read_data"});
  check(rate >= 32 * 100, {"fill_install_rate_", name, "32"});
  latency = LATENCY;
  fast_grants = 1'b0;
endtask

// Streaming write-backs of raw dirty blocks, downstream write rate in steady
// state. Random data stays raw in variant U, so every block is four beats.
task automatic case_write_back_rate();
  localparam int unsigned BLOCKS = 256;
  localparam int unsigned PTR_SETS = 64;
  zf_block_addr_t base = 41'h70000;
  block_data_t data[BLOCKS];
  int unsigned refused = 0;
  int unsigned bad_memory = 0;
  int unsigned first;
  int unsigned last;
  longint cycles;
  int unsigned rate;
  zf_mshr_open_resp_t resp;

  $display("miss: case write-back rate, %0d streaming write-backs, DRAM latency %0d cycles",
           BLOCKS, RATE_LATENCY);
  wait_idle(2000);
  latency = RATE_LATENCY;
  w_stamps.delete();
  stamp_w = 1'b1;

  // Pointers are reused after 64 blocks, long after their slot has read them
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    zf_seg_ptrs_t ptrs = fresh_ptrs(6000 + SEGS_PER_BLOCK * (k % PTR_SETS));
    data[k] = random_block();
    place_block(ptrs, data[k]);
    set_memory(base + k, random_block());
    resp.accepted = 1'b0;
    while (!resp.accepted) begin
      open_mshr(OPEN_WRITE_BACK, '0, base + k, 0, REQ_READ, 1'b0,
                entry_of(base + k, SIZE_RAW, 1'b1), ptrs, resp);
      if (!resp.accepted) refused++;
    end
  end
  wait_idle(4000);
  stamp_w = 1'b0;

  // Rate over the middle half of the write beats
  first = w_stamps.size() / 4;
  last = 3 * w_stamps.size() / 4;
  cycles = w_stamps[last] - w_stamps[first];
  rate = (last - first) * SEG_BYTES * 100 / int'(cycles);
  $display("miss: write-back rate %0d.%02d B/cycle, %0d beats in %0d cycles, %0d opens refused",
           rate / 100, rate % 100, last - first, cycles, refused);
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    image_t image = stored_image(base + k);
    if (VARIANT == VARIANT_C ? dram[base+k] != data[k] :
        image.size != SIZE_RAW || image.image != data[k]) begin
      bad_memory++;
    end
  end
  check(w_stamps.size() == BLOCKS * SEGS_PER_BLOCK, "write_back_rate_every_beat");
  check(bad_memory == 0, "write_back_rate_memory");
  check(rate >= 32 * 100, "write_back_rate_32");
  latency = LATENCY;
endtask

// Variant U: streaming write-backs of raw blocks that compress to every size,
// so both compressors write images at once. Every image must equal the one the
// engine made for the same data alone, and blocks must leave at the raw rate.
task automatic case_write_back_images();
  localparam int unsigned SHAPES = 4;
  localparam int unsigned BLOCKS = 192;
  localparam int unsigned PTR_SETS = 64;
  localparam int unsigned CHECKED = 8;
  zf_block_addr_t base = 41'h74000;
  block_data_t shape_data[SHAPES];
  image_t shape_image[SHAPES];
  int unsigned shape_of[BLOCKS];
  longint open_stamps[$];
  bit sizes_seen[SIZE_RAW+1];
  int unsigned sizes = 0;
  int unsigned bad_images = 0;
  int unsigned bad_reads = 0;
  int unsigned first;
  int unsigned last;
  longint cycles;
  int unsigned rate;
  zf_mshr_open_resp_t resp;

  // Make one image of each shape, one write-back at a time
  $display("miss: case write-back images, %0d streaming write-backs of four shapes", BLOCKS);
  wait_idle(2000);
  for (int unsigned s = 0; s < SHAPES; s++) begin
    zf_block_addr_t block = 41'h73ff0 + s;
    zf_seg_ptrs_t ptrs = fresh_ptrs(5200 + 8 * s);
    shape_data[s] = shaped_block(s);
    place_block(ptrs, shape_data[s]);
    set_memory(block, random_block());
    open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
              resp);
    wait_idle(2000);
    shape_image[s] = stored_image(block);
    if (!sizes_seen[shape_image[s].size]) sizes++;
    sizes_seen[shape_image[s].size] = 1'b1;
  end
  check(sizes_seen[0] && sizes_seen[SIZE_RAW] && sizes >= 3, "images_of_three_sizes");

  // Stream the shapes in random order
  latency = RATE_LATENCY;
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    zf_seg_ptrs_t ptrs = fresh_ptrs(5400 + SEGS_PER_BLOCK * (k % PTR_SETS));
    shape_of[k] = $urandom_range(SHAPES - 1);
    place_block(ptrs, shape_data[shape_of[k]]);
    set_memory(base + k, random_block());
    resp.accepted = 1'b0;
    while (!resp.accepted) begin
      open_mshr(OPEN_WRITE_BACK, '0, base + k, 0, REQ_READ, 1'b0,
                entry_of(base + k, SIZE_RAW, 1'b1), ptrs, resp);
    end
    open_stamps.push_back(cycle);
  end
  wait_idle(4000);
  latency = LATENCY;

  // Raw bytes per cycle over the middle half of the opens
  first = open_stamps.size() / 4;
  last = 3 * open_stamps.size() / 4;
  cycles = open_stamps[last] - open_stamps[first];
  rate = (last - first) * BLOCK_BYTES * 100 / int'(cycles);
  $display("miss: image write-back rate %0d.%02d raw B/cycle, %0d blocks in %0d cycles",
           rate / 100, rate % 100, last - first, cycles);

  // Compare every image, and decode the first few through a fill
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    image_t image = stored_image(base + k);
    image_t expected = shape_image[shape_of[k]];
    bit same = image.size == expected.size;
    for (int unsigned segment = 0; segment < SEGS_PER_BLOCK; segment++) begin
      if (same && segment < int'(image.size) &&
          image.image[segment*SEG_W+:SEG_W] != expected.image[segment*SEG_W+:SEG_W]) begin
        same = 1'b0;
      end
    end
    if (!same) bad_images++;
  end
  for (int unsigned k = 0; k < CHECKED; k++) begin
    block_data_t back;
    read_back(base + k, back);
    if (back != shape_data[shape_of[k]]) bad_reads++;
  end
  check(bad_images == 0, "write_back_images_match");
  check(bad_reads == 0, "write_back_images_decode");
  check(store_errors == 0, "write_back_images_store_protocol");
  check(rate >= 32 * 100, "write_back_image_rate_32");
endtask

// Variant U: fills of every size arrive back to back while the fill
// decompressor is busy, so their commands wait at the transfer port
task automatic case_fill_commands();
  localparam int unsigned SHAPES = 4;
  localparam int unsigned BATCH = 24;
  localparam int unsigned BLOCKS = 5 * BATCH;
  zf_block_addr_t base = 41'h68000;
  zf_block_addr_t req_block[BATCH];
  logic req_sector[BATCH];
  block_data_t shape_data[SHAPES];
  image_t shape_image[SHAPES];
  bit sizes_seen[SIZE_RAW+1];
  int unsigned sizes = 0;
  int unsigned bad_reads = 0;
  int unsigned refused = 0;
  int unsigned waits_before;
  int unsigned changes_before;
  zf_mshr_open_resp_t resp;

  // Make one image of each shape with the engine's own write-backs
  for (int unsigned s = 0; s < SHAPES; s++) begin
    zf_block_addr_t block = 41'h67f0 + s;
    zf_seg_ptrs_t ptrs = fresh_ptrs(4900 + 8 * s);
    shape_data[s] = shaped_block(s);
    place_block(ptrs, shape_data[s]);
    set_memory(block, random_block());
    open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
              resp);
    wait_idle(2000);
    shape_image[s] = stored_image(block);
    if (!sizes_seen[shape_image[s].size]) sizes++;
    sizes_seen[shape_image[s].size] = 1'b1;
  end
  check(sizes_seen[0] && sizes_seen[SIZE_RAW] && sizes >= 3, "commands_images_of_three_sizes");

  // Shapes in random order, so every size follows every other
  for (int unsigned k = 0; k < BLOCKS; k++) begin
    int unsigned s = $urandom_range(SHAPES - 1);
    dram[base+k]  = shape_data[s];
    store[base+k] = shape_image[s];
  end

  $display("miss: case fill commands held, %0d fills of sizes 0 to 4 with back-pressure", BLOCKS);
  pressure = 30;
  waits_before = fill_cmd_waits;
  changes_before = fill_cmd_changes;

  // Open each batch with the memory side held, so its answers come back to back
  for (int unsigned batch = 0; batch < BLOCKS / BATCH; batch++) begin
    hold_req = 1'b1;
    for (int unsigned i = 0; i < BATCH; i++) begin
      int unsigned k = batch * BATCH + i;
      req_block[i]  = base + k;
      req_sector[i] = $urandom_range(1);
      clear_done(zf_req_idx_t'(i));
      open_mshr(OPEN_MISS, '0, base + k, zf_req_idx_t'(i), REQ_READ, req_sector[i], '0, '0, resp);
      if (!resp.accepted) refused++;
    end
    hold_req = 1'b0;
    for (int unsigned i = 0; i < BATCH; i++) begin
      wait_done(zf_req_idx_t'(i), 4000);
      if (!done_seen[i] || done_resp[i] != RESP_OKAY ||
          {read_result[i][1], read_result[i][0]} != sector_of(
          dram_read(req_block[i]), req_sector[i]
      )) begin
        bad_reads++;
      end
    end
  end
  wait_idle(4000);
  $display("miss: fill commands waited for the decompressor in %0d cycles",
           fill_cmd_waits - waits_before);
  check(refused == 0, "commands_opens_accepted");
  check(bad_reads == 0, "commands_read_data");
  check(fill_cmd_waits - waits_before >= BLOCKS / 10, "commands_waited");
  check(fill_cmd_changes == changes_before, "commands_held_until_taken");
  check(store_errors == 0, "commands_store_protocol");
  pressure = 0;
endtask

// Variant U images: raw dirty blocks are compressed, compressed ones go out as
// they are, and fills are decompressed
task automatic case_store_images();
  $display("miss: case write-back images and compressed fills");
  for (int unsigned shape = 1; shape < 4; shape++) begin
    zf_block_addr_t block = 41'h3000 + shape;
    block_data_t data = shaped_block(shape);
    block_data_t back;
    zf_seg_ptrs_t ptrs = fresh_ptrs(4500 + 8 * shape);
    zf_seg_ptrs_t image_ptrs = fresh_ptrs(4600 + 8 * shape);
    image_t image;
    zf_mshr_open_resp_t resp;
    bit same;

    // Write back the raw block
    place_block(ptrs, data);
    set_memory(block, random_block());
    open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
              resp);
    check(resp.accepted, $sformatf("image_open_%0d", shape));
    wait_idle(2000);
    check(store.exists(block
          ) && store[block].size < SIZE_RAW && (shape != 1 || store[block].size == '0), $sformatf(
          "raw_write_back_compressed_%0d", shape));
    read_back(block, back);
    check(back == data, $sformatf("compressed_fill_decompressed_%0d", shape));
    if (!store.exists(block)) continue;

    // Write back the image of a compressed block
    image = store[block];
    for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) begin
      if (k < image.size) seg_mem[image_ptrs[k]] = image.image[k*SEG_W+:SEG_W];
    end
    set_memory(block, random_block());
    open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, image.size, 1'b1),
              image_ptrs, resp);
    wait_idle(2000);
    same = store.exists(block) && store[block].size == image.size;
    for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) begin
      if (same && k < image.size && store[block].image[k*SEG_W+:SEG_W] != image.image[k*SEG_W+:SEG_W]) begin
        same = 1'b0;
      end
    end
    check(same, $sformatf("compressed_write_back_as_is_%0d", shape));
    read_back(block, back);
    check(back == data, $sformatf("compressed_write_back_read_%0d", shape));
  end
  check(store_errors == 0, "store_protocol");
endtask

// Idle unit: no RAM enabled and no datapath register changes
task automatic case_idle();
  int unsigned enables = 0;
  int unsigned changes = 0;
  logic [8191:0] previous;
  logic [8191:0] current;
  $display("miss: case idle after traffic, 64 cycles checked from idle cycle 64");
  wait_idle(2000);
  wait_cycles(64);
  previous = idle_state();
  gated_edges = 0;
  codec_edges = 0;
  image_enables = 0;
  watch_idle = 1'b1;
  repeat (64) begin
    @(posedge clk);
    #0.1;
    if (u_dut.u_miss.fb_rd_en || (|u_dut.u_miss.fb_wr_en) || u_dut.u_miss.u_wb.buf_wr_en ||
        u_dut.u_miss.u_wb.buf_rd_en) begin
      enables++;
    end
    current = idle_state();
    if (current !== previous) changes++;
    previous = current;
  end
  watch_idle = 1'b0;
  check(enables == 0 && image_enables == 0, "idle_no_ram_enabled");
  check(changes == 0, "idle_no_register_change");
  check(codec_edges == 0, "idle_hold_clock_stopped");
  check(gated_edges == 0, "idle_datapath_clocks_stopped");
endtask

// Datapath registers folded into one vector
function automatic logic [8191:0] idle_state();
  return {
    u_dut.u_miss.u_walk.answer_q,
    u_dut.u_miss.u_walk.merge_data_q[0],
    u_dut.u_miss.u_walk.merge_data_q[1],
    u_dut.u_miss.u_walk.merge_data_q[2],
    u_dut.u_miss.u_walk.merge_data_q[3],
    u_dut.u_miss.u_walk.merge_q,
    u_dut.u_miss.u_walk.issue_req_q,
    u_dut.u_miss.u_install.slot_q,
    u_dut.u_miss.u_cam.query_q,
    u_dut.u_miss.u_cam.compare_mshr_q,
    u_dut.u_miss.u_cam.compare_table_q,
    u_dut.u_miss.tag.query_resp,
    u_dut.u_miss.open_q,
    u_dut.u_miss.tag.open_resp
  };
endfunction

// Sector read misses whose grants are held cannot start their port B
// writes, so the walker answers none of them until the grants are let go
task automatic case_answer_pacing();
  localparam int unsigned BLOCKS = 16;
  localparam zf_req_idx_t FIRST_REQ = 20;
  zf_block_addr_t base = 41'h5a00;
  block_data_t data[BLOCKS];
  zf_mshr_open_resp_t resp;
  int unsigned refused = 0;
  int unsigned answered = 0;
  int unsigned bad_reads = 0;
  $display("miss: case answers paced to installs, %0d read misses with grants held", BLOCKS);
  wait_idle(1000);
  hold_grants = 1'b1;

  // Open every miss, sector 0 only
  for (int unsigned b = 0; b < BLOCKS; b++) begin
    data[b] = random_block();
    set_memory(base + b, data[b]);
    clear_done(FIRST_REQ + zf_req_idx_t'(b));
    open_mshr(OPEN_MISS, '0, base + b, FIRST_REQ + zf_req_idx_t'(b), REQ_READ, 1'b0, '0, '0,
              resp);
    if (!resp.accepted) refused++;
  end

  // Let every fill arrive and count the answers
  wait_cycles(latency + 400);
  for (int unsigned b = 0; b < BLOCKS; b++) answered += done_seen[FIRST_REQ+zf_req_idx_t'(b)];
  $display("miss: %0d of %0d read misses answered while no install can run", answered, BLOCKS);
  check(refused == 0, "pacing_all_opened");
  check(answered == 0, "pacing_answers_held_for_grants");

  // Release the grants, then every miss is answered and installed
  hold_grants = 1'b0;
  for (int unsigned b = 0; b < BLOCKS; b++) wait_done(FIRST_REQ + zf_req_idx_t'(b), 4000);
  wait_idle(4000);
  answered = 0;
  for (int unsigned b = 0; b < BLOCKS; b++) begin
    zf_req_idx_t req = FIRST_REQ + zf_req_idx_t'(b);
    answered += done_seen[req] && done_resp[req] == RESP_OKAY;
    if ({read_result[req][1], read_result[req][0]} != sector_of(data[b], 1'b0)) bad_reads++;
  end
  check(answered == BLOCKS, "pacing_all_answered_after_grants");
  check(bad_reads == 0, "pacing_read_data");
  check(status.mshrs_empty, "pacing_mshrs_freed");
endtask

// Fill MSHRs whose port B write has started but whose install is not yet
// answered. In variant C they no longer count against the pace limit.
function automatic int unsigned sealed_fills();
  int unsigned sealed = 0;
  for (int unsigned m = 0; m < MSHRS; m++) begin
    sealed += u_dut.u_miss.u_mshr.mshr_valid[m] && u_dut.u_miss.u_mshr.sealed_q[m] &&
        !u_dut.u_miss.u_mshr.installed_q[m] && !u_dut.u_miss.u_mshr.error_q[m];
  end
  return sealed;
endfunction

// Sector read misses whose installs replay while write-backs that cannot
// send their data hold some or all of the slots. Only as many misses as
// there are free slots beyond the waiting opens are answered ahead of their
// installs, and the pace limit once the slots drain.
task automatic case_answer_slots(input int unsigned taken);
  localparam int unsigned MISSES = PACE_LIMIT + 2;
  localparam int unsigned AHEAD = PACE_LIMIT;
  localparam zf_req_idx_t FIRST_REQ = 40;
  zf_block_addr_t wb_base = 41'h6100 + 41'(taken) * 41'h40;
  zf_block_addr_t base = wb_base + 41'h20;
  block_data_t data[MISSES];
  block_data_t victim[WB_DATA_SLOTS + 4];
  zf_seg_ptrs_t ptrs[WB_DATA_SLOTS + 4];
  zf_mshr_open_resp_t resp;
  int unsigned room;
  int unsigned refused = 0;
  int unsigned answered = 0;
  int unsigned bad_reads = 0;
  int unsigned bad_victims = 0;
  int unsigned sealed;
  int unsigned expected;
  bit same;
  room = (taken < WB_DATA_SLOTS) ? WB_DATA_SLOTS - taken : 0;
  if (room > AHEAD) room = AHEAD;
  $display("miss: case answers paced to free slots, %0d write-backs held, %0d read misses",
           taken, MISSES);
  wait_idle(2000);
  hold_w = 1'b1;
  replay_all = 1'b1;

  // Variant C counts a miss only until its port B write starts, so port B is
  // held to keep the count
  hold_port_b = VARIANT == VARIANT_C;

  // Take the slots with write-backs whose data cannot leave
  for (int unsigned k = 0; k < taken; k++) begin
    ptrs[k] = fresh_ptrs(9000 + 8 * k);
    victim[k] = random_block();
    place_block(ptrs[k], victim[k]);
    set_memory(wb_base + k, random_block());
    open_mshr(OPEN_WRITE_BACK, '0, wb_base + k, 0, REQ_READ, 1'b0,
              entry_of(wb_base + k, SIZE_RAW, 1'b1), ptrs[k], resp);
    if (!resp.accepted) refused++;
    wait_cycles(20);
  end
  wait_cycles(100);

  // Open the misses, sector 0 only, and let every fill arrive
  for (int unsigned b = 0; b < MISSES; b++) begin
    data[b] = random_block();
    set_memory(base + b, data[b]);
    clear_done(FIRST_REQ + zf_req_idx_t'(b));
    open_mshr(OPEN_MISS, '0, base + b, FIRST_REQ + zf_req_idx_t'(b), REQ_READ, 1'b0, '0, '0,
              resp);
    if (!resp.accepted) refused++;
  end
  wait_cycles(latency + 400);
  sealed = (VARIANT == VARIANT_C) ? sealed_fills() : 0;
  expected = (room + sealed < MISSES) ? room + sealed : MISSES;
  for (int unsigned b = 0; b < MISSES; b++) answered += done_seen[FIRST_REQ+zf_req_idx_t'(b)];
  $display("miss: %0d of %0d read misses answered ahead of their installs, %0d expected",
           answered, MISSES, expected);
  check(refused == 0, $sformatf("slots_%0d_all_opened", taken));
  check(VARIANT == VARIANT_U || sealed != 0, $sformatf("slots_%0d_port_b_started", taken));
  check(answered == expected, $sformatf("slots_%0d_answers_held_to_room", taken));
  check(status.work_left, $sformatf("slots_%0d_work_left", taken));

  // Let the write-backs leave while the installs still replay
  hold_w = 1'b0;
  wait_cycles(latency + 400);
  sealed = (VARIANT == VARIANT_C) ? sealed_fills() : 0;
  expected = (AHEAD + sealed < MISSES) ? AHEAD + sealed : MISSES;
  answered = 0;
  for (int unsigned b = 0; b < MISSES; b++) answered += done_seen[FIRST_REQ+zf_req_idx_t'(b)];
  $display("miss: %0d read misses answered ahead once the slots drained, %0d expected", answered,
           expected);
  check(answered == expected, $sformatf("slots_%0d_answers_at_limit", taken));

  // Variant C: once port B runs, every miss is answered ahead of its install
  if (VARIANT == VARIANT_C) begin
    hold_port_b = 1'b0;
    wait_cycles(200);
    answered = 0;
    for (int unsigned b = 0; b < MISSES; b++) answered += done_seen[FIRST_REQ+zf_req_idx_t'(b)];
    $display("miss: %0d read misses answered once their port B writes ran", answered);
    check(answered == MISSES, $sformatf("slots_%0d_answers_after_port_b", taken));
    check(status.work_left, $sformatf("slots_%0d_replayed_installs_work_left", taken));
  end

  // Let the installs through, with one retry event to resend them
  replay_all = 1'b0;
  install_wake = 1'b1;
  wait_cycles(1);
  install_wake = 1'b0;
  for (int unsigned b = 0; b < MISSES; b++) wait_done(FIRST_REQ + zf_req_idx_t'(b), 4000);
  wait_idle(4000);
  answered = 0;
  for (int unsigned b = 0; b < MISSES; b++) begin
    zf_req_idx_t req = FIRST_REQ + zf_req_idx_t'(b);
    answered += done_seen[req] && done_resp[req] == RESP_OKAY;
    if ({read_result[req][1], read_result[req][0]} != sector_of(data[b], 1'b0)) bad_reads++;
  end
  for (int unsigned k = 0; k < taken; k++) begin
    memory_holds(wb_base + k, victim[k], same);
    if (!same) bad_victims++;
  end
  check(answered == MISSES, $sformatf("slots_%0d_all_answered", taken));
  check(bad_reads == 0, $sformatf("slots_%0d_read_data", taken));
  check(bad_victims == 0, $sformatf("slots_%0d_write_backs_in_memory", taken));
  check(status.mshrs_empty && !status.work_left, $sformatf("slots_%0d_drained", taken));
endtask

// Read misses answered up to the pace limit keep their install answers held
// while three more fills wait with their grants. The held answers then come
// in consecutive cycles, so the count falls two below the limit, and the
// waiting misses must start their first reads in consecutive cycles.
task automatic case_answer_back_to_back();
  localparam int unsigned AHEAD = PACE_LIMIT;
  localparam int unsigned WAITING = 3;
  localparam int unsigned EXTRA_MAX = 4;
  localparam zf_req_idx_t FIRST_REQ = 30;
  zf_block_addr_t base = 41'h6e00;
  block_data_t data[AHEAD + EXTRA_MAX + WAITING];
  zf_mshr_idx_t waiting_mshr[WAITING];
  bit waiting[zf_mshr_idx_t];
  zf_mshr_open_resp_t resp;
  int unsigned refused = 0;
  int unsigned answered = 0;
  int unsigned early = 0;
  int unsigned ready = 0;
  int unsigned starts = 0;
  int unsigned back_to_back = 0;
  int unsigned bad_reads = 0;
  int unsigned bad_installs = 0;
  longint release_cycle;
  longint previous = -2;
  zf_mshr_idx_t previous_mshr = '0;
  string offsets = "";
  int unsigned extra = 0;
  int unsigned ahead;

  $display("miss: case first reads back to back, %0d misses answered ahead, %0d waiting", AHEAD,
           WAITING);
  wait_idle(2000);
  for (int unsigned b = 0; b < AHEAD + EXTRA_MAX + WAITING; b++) begin
    data[b] = random_block();
    set_memory(base + b, data[b]);
    clear_done(FIRST_REQ + zf_req_idx_t'(b));
  end
  first_read_stamps.delete();
  first_read_mshrs.delete();
  pace_overruns = 0;
  watch_first_reads = 1'b1;
  hold_install_answers = 1'b1;

  // Variant C counts a miss only until its port B write starts, so port B is
  // held, and as many misses as started their writes before it stalled are
  // opened on top
  hold_port_b = VARIANT == VARIANT_C;

  // Answer misses up to the limit
  for (int unsigned b = 0; b < AHEAD; b++) begin
    open_mshr(OPEN_MISS, '0, base + b, FIRST_REQ + zf_req_idx_t'(b), REQ_READ, 1'b0, '0, '0,
              resp);
    if (!resp.accepted) refused++;
  end
  wait_cycles(latency + 400);
  if (VARIANT == VARIANT_C) extra = sealed_fills();
  check(extra <= EXTRA_MAX, "back_to_back_port_b_stalled");
  if (extra > EXTRA_MAX) extra = EXTRA_MAX;
  for (int unsigned b = AHEAD; b < AHEAD + extra; b++) begin
    open_mshr(OPEN_MISS, '0, base + b, FIRST_REQ + zf_req_idx_t'(b), REQ_READ, 1'b0, '0, '0,
              resp);
    if (!resp.accepted) refused++;
  end
  wait_cycles(latency + 400);
  ahead = AHEAD + extra;

  // Open the waiting misses and let their fills and grants arrive
  for (int unsigned w = 0; w < WAITING; w++) begin
    open_mshr(OPEN_MISS, '0, base + ahead + w, FIRST_REQ + zf_req_idx_t'(ahead + w), REQ_READ,
              1'b0, '0, '0, resp);
    if (!resp.accepted) refused++;
    waiting_mshr[w] = resp.mshr;
    waiting[resp.mshr] = 1'b1;
  end
  wait_cycles(latency + 400);

  // Check the hold at the limit and the waiting misses
  for (int unsigned b = 0; b < ahead; b++) answered += done_seen[FIRST_REQ+zf_req_idx_t'(b)];
  for (int unsigned w = 0; w < WAITING; w++) begin
    zf_mshr_idx_t m = waiting_mshr[w];
    early += done_seen[FIRST_REQ+zf_req_idx_t'(ahead+w)];
    ready += u_dut.u_miss.walk_pending[m] && u_dut.u_miss.resv_granted[m] &&
        u_dut.u_miss.fill_counted[m];
  end
  foreach (first_read_mshrs[i]) if (waiting.exists(first_read_mshrs[i])) early++;
  $display("miss: %0d misses answered ahead (%0d past their port B write start), %0d of %0d waiting filled and granted, room %0d",
           answered, extra, ready, WAITING, u_dut.u_miss.slot_room);
  check(refused == 0, "back_to_back_all_opened");
  check(answered == ahead && early == 0, "back_to_back_held_at_limit");
  check(ready == WAITING && u_dut.u_miss.slot_room >= AHEAD, "back_to_back_waiting_ready");

  // Let the held install answers through, one per cycle
  release_cycle = cycle;
  hold_install_answers = 1'b0;
  hold_port_b = 1'b0;
  for (int unsigned b = 0; b < ahead + WAITING; b++) begin
    wait_done(FIRST_REQ + zf_req_idx_t'(b), 4000);
  end
  wait_idle(4000);
  watch_first_reads = 1'b0;

  // Find first reads of two waiting misses in consecutive cycles
  foreach (first_read_stamps[i]) begin
    if (waiting.exists(first_read_mshrs[i])) begin
      starts++;
      offsets = $sformatf("%s %0d", offsets, first_read_stamps[i] - release_cycle);
      if (first_read_stamps[i] == previous + 1 && first_read_mshrs[i] != previous_mshr) begin
        back_to_back++;
      end
      previous = first_read_stamps[i];
      previous_mshr = first_read_mshrs[i];
    end
  end
  $display("miss: waiting first reads started at cycles%s after the release, %0d back to back",
           offsets, back_to_back);

  for (int unsigned b = 0; b < ahead + WAITING; b++) begin
    zf_req_idx_t req = FIRST_REQ + zf_req_idx_t'(b);
    int index = find_install(base + b);
    if (!done_seen[req] || done_resp[req] != RESP_OKAY ||
        {read_result[req][1], read_result[req][0]} != sector_of(data[b], 1'b0)) begin
      bad_reads++;
    end
    if (index < 0 || seg_block(installs[index].ptrs) != data[b]) bad_installs++;
  end
  check(starts == WAITING, "back_to_back_all_started");
  // In variant C the counts end at port B write starts, which come a block's
  // four segment writes apart, so two counts never end in consecutive cycles
  check(VARIANT == VARIANT_C || back_to_back >= 1, "back_to_back_first_reads");
  check(pace_overruns == 0, "back_to_back_count_within_limit");
  check(bad_reads == 0, "back_to_back_read_data");
  check(bad_installs == 0, "back_to_back_install_data");
  check(status.mshrs_empty && !status.work_left, "back_to_back_drained");
endtask

// Read misses answered ahead of installs whose answers are held. Up to the
// installs that may be left behind the last answer, work left stays low,
// and one more raises it.
task automatic case_work_left_installs();
  localparam zf_req_idx_t FIRST_REQ = 60;
  zf_block_addr_t base = 41'h6700;
  zf_mshr_open_resp_t resp;
  int unsigned refused = 0;
  int unsigned left;
  bit low_at_window;
  $display("miss: case work left with %0d installs left behind, then one more", INSTALL_WINDOW);
  wait_idle(2000);
  hold_install_answers = 1'b1;
  for (int unsigned b = 0; b <= INSTALL_WINDOW; b++) begin
    set_memory(base + b, random_block());
    clear_done(FIRST_REQ + zf_req_idx_t'(b));
  end

  // Installs up to the window, all sent and unanswered
  for (int unsigned b = 0; b < INSTALL_WINDOW; b++) begin
    open_mshr(OPEN_MISS, '0, base + b, FIRST_REQ + zf_req_idx_t'(b), REQ_READ, 1'b0, '0, '0,
              resp);
    if (!resp.accepted) refused++;
  end
  wait_cycles(latency + 400);
  left = $countones(u_dut.u_miss.install_left);
  low_at_window = !status.work_left;
  $display("miss: %0d installs left, work left %0d", left, status.work_left);
  check(left == INSTALL_WINDOW, "installs_window_left");
  check(low_at_window, "installs_window_work_left_low");

  // One more install left raises work left
  open_mshr(OPEN_MISS, '0, base + INSTALL_WINDOW, FIRST_REQ + zf_req_idx_t'(INSTALL_WINDOW),
            REQ_READ, 1'b0, '0, '0, resp);
  if (!resp.accepted) refused++;
  wait_cycles(latency + 400);
  left = $countones(u_dut.u_miss.install_left);
  $display("miss: %0d installs left, work left %0d", left, status.work_left);
  check(left == INSTALL_WINDOW + 1 && status.work_left, "installs_window_passed_work_left");
  check(refused == 0, "installs_window_all_opened");

  // Let the installs through
  hold_install_answers = 1'b0;
  for (int unsigned b = 0; b <= INSTALL_WINDOW; b++) wait_done(FIRST_REQ + zf_req_idx_t'(b), 4000);
  wait_idle(4000);
  check(status.mshrs_empty && !status.work_left, "installs_window_drained");
endtask

// Read misses, a write miss and a failed fill with every answer held
// upstream. Work left must fall once the installs and write-backs are done,
// because the upstream port holds the last answer on it.
task automatic case_work_left_answers_held();
  localparam int unsigned MISSES = 6;
  localparam zf_req_idx_t FIRST_REQ = 50;
  localparam zf_req_idx_t WRITE_REQ = 58;
  localparam zf_req_idx_t FAIL_REQ = 59;
  zf_block_addr_t base = 41'h6600;
  zf_mshr_open_resp_t resp;
  int unsigned installed = 0;
  int unsigned answered = 0;
  int unsigned n = 0;
  $display("miss: case work left with every answer held, %0d read misses", MISSES);
  wait_idle(2000);
  hold_answers = 1'b1;
  for (int unsigned b = 0; b < MISSES; b++) begin
    set_memory(base + b, random_block());
    clear_done(FIRST_REQ + zf_req_idx_t'(b));
    open_mshr(OPEN_MISS, '0, base + b, FIRST_REQ + zf_req_idx_t'(b), REQ_READ, 1'b0, '0, '0,
              resp);
  end
  set_write(WRITE_REQ, 1'b1);
  set_memory(base + MISSES, random_block());
  clear_done(WRITE_REQ);
  open_mshr(OPEN_MISS, '0, base + MISSES, WRITE_REQ, REQ_WRITE, 1'b1, '0, '0, resp);
  fail_block[base+MISSES+1] = 1'b1;
  clear_done(FAIL_REQ);
  open_mshr(OPEN_MISS, '0, base + MISSES + 1, FAIL_REQ, REQ_READ, 1'b0, '0, '0, resp);

  // Work left falls with every answer still held
  while (status.work_left && n < latency + 2000) begin
    @(posedge clk);
    n++;
  end
  #0.1;
  for (int unsigned b = 0; b <= MISSES; b++) installed += find_install(base + b) >= 0;
  for (int unsigned b = 0; b < MISSES; b++) answered += done_seen[FIRST_REQ+zf_req_idx_t'(b)];
  $display("miss: work left fell after %0d cycles, %0d installs, %0d answers", n, installed,
           answered);
  check(!status.work_left, "answers_held_work_left_falls");
  check(installed + INSTALL_WINDOW >= MISSES + 1, "answers_held_installs_done");

  // Let the answers go
  hold_answers = 1'b0;
  for (int unsigned b = 0; b < MISSES; b++) wait_done(FIRST_REQ + zf_req_idx_t'(b), 4000);
  wait_done(WRITE_REQ, 4000);
  wait_done(FAIL_REQ, 4000);
  wait_idle(4000);
  answered = 0;
  for (int unsigned b = 0; b < MISSES; b++) answered += done_seen[FIRST_REQ+zf_req_idx_t'(b)];
  check(answered == MISSES && done_seen[WRITE_REQ] && done_seen[FAIL_REQ] &&
        done_resp[FAIL_REQ] == RESP_SLVERR, "answers_held_all_answered");
  check(status.mshrs_empty && !status.work_left, "answers_held_drained");
  fail_block.delete(base + MISSES + 1);
endtask

// Blocks of a given number of random words among zeros, whose images take
// the stated number of segments
function automatic block_data_t sparse_block(input int unsigned words);
  block_data_t data = '0;
  for (int unsigned w = 0; w < words; w++) data[w*32+:32] = $urandom() | 32'h1;
  return data;
endfunction

// Make the image of a block with the engine's own write-back
task automatic make_image(input zf_block_addr_t block, input block_data_t data,
                          input int unsigned ptr_base, output image_t image);
  zf_seg_ptrs_t ptrs = fresh_ptrs(ptr_base);
  zf_mshr_open_resp_t resp;
  place_block(ptrs, data);
  set_memory(block, random_block());
  open_mshr(OPEN_WRITE_BACK, '0, block, 0, REQ_READ, 1'b0, entry_of(block, SIZE_RAW, 1'b1), ptrs,
            resp);
  wait_idle(2000);
  image = stored_image(block);
endtask

// Single read misses of one-segment and three-segment images with their
// beats in order. Once its last beat is in, a three-segment fill must be
// answered and installed no later than a one-segment fill, which has no
// segments to wait for.
task automatic case_fill_stream();
  localparam int unsigned MISSES = 4;
  localparam int unsigned SIZES = 2;
  localparam zf_req_idx_t REQ = 40;
  int unsigned image_sizes[SIZES] = '{1, 3};
  int unsigned answer_min[SIZES];
  int unsigned answer_max[SIZES];
  int unsigned install_min[SIZES];
  int unsigned install_max[SIZES];
  int unsigned bad = 0;
  zf_block_addr_t base = 41'h6c000;
  $display("miss: case compressed fill latency, %0d single misses of %0d- and %0d-segment images",
           MISSES, image_sizes[0], image_sizes[1]);
  wait_idle(2000);

  for (int unsigned s = 0; s < SIZES; s++) begin
    block_data_t data = sparse_block(image_sizes[s] == 1 ? 4 : 18);
    image_t image;
    make_image(41'h6bf0 + s, data, 5000 + 8 * s, image);
    check(int'(image.size) == image_sizes[s], $sformatf("stream_image_of_%0d_segments",
                                                        image_sizes[s]));
    answer_min[s]  = '1;
    answer_max[s]  = 0;
    install_min[s] = '1;
    install_max[s] = 0;

    for (int unsigned m = 0; m < MISSES; m++) begin
      zf_block_addr_t block = base + s * MISSES + m;
      zf_mshr_open_resp_t resp;
      int unsigned answer;
      int unsigned install;
      int index;
      dram[block]  = data;
      store[block] = image;
      clear_done(REQ);
      open_mshr(OPEN_MISS, '0, block, REQ, REQ_READ, 1'b0, '0, '0, resp);
      wait_done(REQ, 4000);
      wait_install(block, 1000, index);
      wait_idle(2000);
      if (!resp.accepted || !done_seen[REQ] || index < 0 || !install_stamp.exists(block) ||
          {read_result[REQ][1], read_result[REQ][0]} != sector_of(data, 1'b0) ||
          seg_block(installs[index].ptrs) != data) begin
        bad++;
        continue;
      end
      answer  = int'(answer_stamp[REQ] - last_beat_stamp);
      install = int'(install_stamp[block] - last_beat_stamp);
      if (answer < answer_min[s]) answer_min[s] = answer;
      if (answer > answer_max[s]) answer_max[s] = answer;
      if (install < install_min[s]) install_min[s] = install;
      if (install > install_max[s]) install_max[s] = install;
    end
    $display("miss: %0d-segment images, last beat to answer %0d to %0d cycles, to install %0d to %0d",
             image_sizes[s], answer_min[s], answer_max[s], install_min[s], install_max[s]);
  end
  check(bad == 0, "stream_read_data_and_installs");
  check(answer_max[1] <= answer_min[0], "stream_answer_no_later_than_one_segment");
  check(install_max[1] <= install_min[0], "stream_install_no_later_than_one_segment");
  check(store_errors == 0, "stream_store_protocol");
endtask

// Pairs of read misses whose answers interleave beat by beat at random, with
// images of sizes 0 to 4, so that beats of another ID come in while a
// compressed fill is streamed or gathered. Every fill must still be
// assembled per ID.
task automatic case_fill_interleaved();
  localparam int unsigned SHAPES = 5;
  localparam int unsigned PAIRS = 24;
  zf_block_addr_t base = 41'h6d000;
  block_data_t shape_data[SHAPES];
  image_t shape_image[SHAPES];
  int unsigned bad_reads = 0;
  int unsigned bad_installs = 0;
  int unsigned refused = 0;
  int unsigned interleaved_before;
  int unsigned pairs_interleaved = 0;
  $display("miss: case interleaved compressed fills, %0d pairs of read misses", PAIRS);
  wait_idle(2000);

  // Images of sizes 0, 1, 3, raw and 2
  shape_data[0] = '0;
  shape_data[1] = sparse_block(4);
  shape_data[2] = sparse_block(18);
  shape_data[3] = random_block();
  shape_data[4] = sparse_block(12);
  for (int unsigned s = 0; s < SHAPES; s++) make_image(41'h6cf0 + s, shape_data[s], 5100 + 8 * s,
                                                       shape_image[s]);
  check(shape_image[0].size == '0 && shape_image[1].size == 1 && shape_image[2].size == 3 &&
        shape_image[3].size == SIZE_RAW && shape_image[4].size == 2,
        "interleave_images_of_each_size");

  interleaved_before = interleaved_beats;
  interleave_reads = 1'b1;
  for (int unsigned pair = 0; pair < PAIRS; pair++) begin
    zf_block_addr_t block[2];
    logic sector[2];
    int unsigned shape[2];
    zf_mshr_open_resp_t resp;

    // Open both with the memory side held, so their answers meet
    interleaved_before = interleaved_beats;
    hold_req = 1'b1;
    for (int unsigned i = 0; i < 2; i++) begin
      block[i]  = base + 2 * pair + i;
      shape[i]  = (i == 0) ? ((pair % 2 == 0) ? 2 : 4) : $urandom_range(SHAPES - 1);
      sector[i] = $urandom_range(1);
      dram[block[i]]  = shape_data[shape[i]];
      store[block[i]] = shape_image[shape[i]];
      clear_done(zf_req_idx_t'(44 + i));
      open_mshr(OPEN_MISS, '0, block[i], zf_req_idx_t'(44 + i), REQ_READ, sector[i], '0, '0,
                resp);
      if (!resp.accepted) refused++;
    end
    hold_req = 1'b0;

    for (int unsigned i = 0; i < 2; i++) begin
      int index;
      zf_req_idx_t req = zf_req_idx_t'(44 + i);
      wait_done(req, 4000);
      if (!done_seen[req] || done_resp[req] != RESP_OKAY ||
          {read_result[req][1], read_result[req][0]} != sector_of(
          shape_data[shape[i]], sector[i]
      )) begin
        bad_reads++;
      end
      wait_install(block[i], 1000, index);
      if (index < 0 || seg_block(installs[index].ptrs) != shape_data[shape[i]]) bad_installs++;
    end
    wait_idle(2000);
    if (interleaved_beats != interleaved_before) pairs_interleaved++;
  end
  interleave_reads = 1'b0;

  $display("miss: answers interleaved in %0d of %0d pairs", pairs_interleaved, PAIRS);
  check(refused == 0, "interleave_opens_accepted");
  check(pairs_interleaved >= PAIRS / 4, "interleave_answers_interleaved");
  check(bad_reads == 0, "interleave_read_data");
  check(bad_installs == 0, "interleave_installs");
  check(store_errors == 0, "interleave_store_protocol");
  check(status.mshrs_empty, "interleave_mshrs_freed");
endtask

task automatic run_cases();
  check(u_dut.u_miss.PACE_LIMIT == PACE_LIMIT, "pace_limit_as_in_walker");
  check(u_dut.u_miss.INSTALL_WINDOW == INSTALL_WINDOW, "install_window_as_in_engine");
  case_miss_rwr();
  case_growth_wrw();
  case_store_back();
  case_store_back_bound();
  case_store_back_no_segments();
  case_store_back_write_no_segments();
  case_failed_no_segments();
  case_table_wait();
  case_second_write_back();
  case_fill_error();
  case_fill_error_late_grant();
  case_damaged_write_back();
  case_write_back_error();
  case_release_hold();
  case_random(400);
  case_overlap();
  case_request_hold();
  case_write_back_wait();
  case_read_turn();
  case_answer_pacing();
  case_answer_slots(WB_DATA_SLOTS + 2);
  case_answer_slots(WB_DATA_SLOTS - 2);
  case_answer_back_to_back();
  case_work_left_answers_held();
  case_work_left_installs();
  if (VARIANT == VARIANT_U) case_store_images();
  if (VARIANT == VARIANT_U) case_fill_commands();
  if (VARIANT == VARIANT_U) case_fill_stream();
  if (VARIANT == VARIANT_U) case_fill_interleaved();
  case_fill_rate(1'b0);
  if (VARIANT == VARIANT_U) case_fill_rate(1'b1);
  case_write_back_rate();
  if (VARIANT == VARIANT_U) case_write_back_images();
  case_idle();
  $display("miss: %0d cycles with a port D answer or a release owed and no work left",
           unreported_work);
  check(unreported_work == 0, "work_left_covers_owed_work");
endtask
