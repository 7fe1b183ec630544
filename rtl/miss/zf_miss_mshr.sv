// Miss engine MSHR file

module zf_miss_mshr
  import zf_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Open stage, evaluated on the registered open
    input  logic          open_pending,
    input  logic          open_apply,
    input  zf_mshr_open_t open_q,
    output logic          open_accept,
    output zf_retry_e     open_retry,
    output zf_mshr_idx_t  open_mshr,

    // Write-back address table
    input logic           [WB_ADDR_ENTRIES-1:0] table_valid,
    input zf_block_addr_t [WB_ADDR_ENTRIES-1:0] table_block,
    input logic           [WB_ADDR_ENTRIES-1:0] table_free,

    // Downstream fill requests
    output logic         fill_req_valid,
    input  logic         fill_req_ready,
    output zf_xfer_req_t fill_req,

    // Fill buffer arrivals
    input logic         fill_beat_valid,
    input zf_mshr_idx_t fill_beat_mshr,
    input logic         fill_beat_last,
    input logic         fill_beat_error,
    input logic         fill_fail_valid,
    input zf_mshr_idx_t fill_fail_mshr,
    input logic         block_beat_valid,
    input zf_mshr_idx_t block_beat_mshr,
    input logic         block_beat_error,

    // Segment reservations
    output logic        reserve_valid,
    input  logic        reserve_ready,
    output zf_reserve_t reserve,
    input  logic        grant_valid,
    output logic        grant_ready,
    input  zf_grant_t   grant,

    // Port B writer
    output logic         [MSHRS-1:0] write_ready,
    input  logic                     write_start,
    input  zf_mshr_idx_t             write_start_mshr,
    input  logic                     write_done,
    input  zf_mshr_idx_t             write_done_mshr,
    output zf_seg_ptrs_t [MSHRS-1:0] new_ptrs,

    // Tag installs
    output logic             install_valid,
    input  logic             install_ready,
    output zf_install_t      install,
    input  logic             install_resp_valid,
    output logic             install_resp_ready,
    input  zf_install_resp_t install_resp,
    input  logic             install_retry,

    // Target walker
    output logic         [MSHRS-1:0]                   walk_pending,
    output logic                                       finish_valid,
    output logic                                       finish_answer,
    output zf_mshr_idx_t                               finish_mshr,
    output zf_req_idx_t  [MSHRS-1:0][MSHR_TARGETS-1:0] target_req,
    output logic         [MSHRS-1:0][MSHR_TARGETS-1:0] target_write,
    output logic         [MSHRS-1:0][MSHR_TARGETS-1:0] target_sector,
    output logic         [MSHRS-1:0][     COUNT_W-1:0] target_count,
    output logic         [MSHRS-1:0][     COUNT_W-1:0] target_walked,
    output logic         [MSHRS-1:0]                   resv_granted,
    output logic         [MSHRS-1:0]                   fill_failed,
    output logic         [MSHRS-1:0]                   fill_counted,
    output logic         [MSHRS-1:0]                   install_left,
    output logic         [MSHRS-1:0]                   release_left,
    input  logic         [MSHRS-1:0]                   walk_step,
    input  logic         [MSHRS-1:0]                   walk_dirty,
    input  logic                                       free_valid,
    input  zf_mshr_idx_t                               free_mshr,

    // Status
    output logic           [MSHRS-1:0] mshr_valid,
    output zf_block_addr_t [MSHRS-1:0] mshr_block
);

  // MSHR records
  zf_install_e [MSHRS-1:0] kind_q;
  zf_tag_id_t [MSHRS-1:0] tag_id_q;
  zf_seg_ptrs_t [MSHRS-1:0] old_ptrs_q;
  logic [MSHRS-1:0] dirty_q;
  logic [MSHRS-1:0] sealed_q;
  logic [MSHRS-1:0] data_ready_q;
  logic [MSHRS-1:0] error_q;
  logic [MSHRS-1:0] fill_sent_q;
  logic [MSHRS-1:0] wait_table_q;
  zf_wb_entry_t [MSHRS-1:0] wait_entry_q;
  logic [MSHRS-1:0] resv_pending_q;
  logic [MSHRS-1:0] written_q;
  logic [MSHRS-1:0] install_sent_q;
  logic [MSHRS-1:0] installed_q;
  logic [MSHRS-1:0] install_wait_q;
  logic [MSHRS-1:0] unwalked_write;
  logic [MSHRS-1:0] retry_seen_q;
  logic [MSHRS-1:0][SEG_IDX_W:0] block_beats_q;
  logic [MSHRS-1:0] error_pending;
  logic [MSHRS-1:0] answer_pending;
  logic [MSHRS-1:0] resv_hold_q;
  logic [MSHRS-1:0] abandoned_q;
  logic [MSHRS-1:0] write_target;

  // Open evaluation
  logic [MSHRS-1:0] free_vec;
  zf_mshr_idx_t free_index;
  logic open_merge;
  logic open_new;
  logic [WB_ADDR_ENTRIES-1:0] table_match;
  zf_wb_entry_t table_index;
  logic merge_ok;
  zf_mshr_idx_t merge_index;

  // Reservation queue
  zf_mshr_idx_t [MSHRS-1:0] resv_fifo_q;
  logic [MSHR_W-1:0] resv_head_q;
  logic [MSHR_W-1:0] resv_tail_q;
  logic [MSHR_W:0] resv_level_q;
  logic resv_push;
  logic resv_pop;
  logic resv_waiting_q;
  zf_mshr_idx_t resv_head;
  logic resv_refused;
  logic resv_again;
  logic merge_write;

  // Fill and install request selection
  logic [MSHRS-1:0] fill_candidates;
  zf_mshr_idx_t fill_pick;
  zf_mshr_idx_t fill_mshr_q;
  zf_block_addr_t fill_block_q;
  logic [MSHRS-1:0] install_candidates;
  logic install_load;
  logic fill_load;
  zf_mshr_idx_t install_pick;
  zf_mshr_idx_t install_mshr_q;
  logic install_fire_q;
  logic [MSHRS-1:0] install_fired;
  logic install_replay;

  function automatic zf_mshr_idx_t lowest(input logic [MSHRS-1:0] vec);
    zf_mshr_idx_t index;
    index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (vec[m]) index = zf_mshr_idx_t'(m);
    end
    return index;
  endfunction

  // Classify the open
  assign open_merge = open_q.kind == OPEN_MERGE;
  assign open_new = (open_q.kind == OPEN_MISS) || (open_q.kind == OPEN_STORE_BACK) ||
      (open_q.kind == OPEN_GROWTH);
  assign merge_index = open_q.mshr;
  assign free_vec = ~mshr_valid;
  assign free_index = lowest(free_vec);

  always_comb begin
    for (int unsigned e = 0; e < WB_ADDR_ENTRIES; e++) begin
      table_match[e] = table_valid[e] && !table_free[e] && (table_block[e] == open_q.block);
    end
    table_index = '0;
    for (int unsigned e = 0; e < WB_ADDR_ENTRIES; e++) begin
      if (table_match[e]) table_index = table_index | zf_wb_entry_t'(e);
    end
  end

  // A merge is refused once the block is sealed for its install, or once a
  // store-back has given up its install
  assign merge_ok = mshr_valid[merge_index] && (mshr_block[merge_index] == open_q.block) &&
      !sealed_q[merge_index] && !error_q[merge_index] && !abandoned_q[merge_index] &&
      (target_count[merge_index] < COUNT_W'(MSHR_TARGETS)) &&
      !(free_valid && (free_mshr == merge_index));

  always_comb begin
    open_accept = 1'b0;
    open_retry  = RETRY_NO_MSHR;
    open_mshr   = free_index;
    if (open_merge) begin
      open_accept = merge_ok;
      open_retry  = RETRY_TARGETS_FULL;
      open_mshr   = merge_index;
    end else if (open_new) begin
      open_accept = |free_vec;
    end
  end

  // A write target not yet merged holds the port B copy back. Read targets
  // do not change the block, so they may still be answered during the install.
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      unwalked_write[m] = 1'b0;
      write_target[m] = 1'b0;
      for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
        if (target_write[m][t] && COUNT_W'(t) >= target_walked[m] && COUNT_W'(t) < target_count[m]) begin
          unwalked_write[m] = 1'b1;
        end
        if (target_write[m][t] && COUNT_W'(t) < target_count[m]) write_target[m] = 1'b1;
      end
    end
  end

  // Port B writer may take a reserved block once its writes are merged
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      write_ready[m] = mshr_valid[m] && data_ready_q[m] && !error_q[m] && resv_granted[m] &&
          !sealed_q[m] && !unwalked_write[m] &&
          !(open_pending && open_merge && (merge_index == zf_mshr_idx_t'(m)));
      walk_pending[m] = mshr_valid[m] && data_ready_q[m] && !error_q[m] &&
          (target_walked[m] < target_count[m]);
      error_pending[m] = mshr_valid[m] && data_ready_q[m] && error_q[m] &&
          ((target_walked[m] < target_count[m]) || !resv_pending_q[m]);
      answer_pending[m] = mshr_valid[m] && (target_walked[m] == target_count[m]) &&
          (installed_q[m] || (abandoned_q[m] && data_ready_q[m]));
      fill_candidates[m] = mshr_valid[m] && (kind_q[m] == INSTALL_FILL) && !fill_sent_q[m] &&
          !wait_table_q[m];
      install_candidates[m] = mshr_valid[m] && written_q[m] && !install_sent_q[m] &&
          !install_wait_q[m] && !install_fired[m];
    end
  end

  // Fills that an answer ahead of the install counts against the pace limit.
  // In variant C the count ends at the port B write start, because the rest
  // of the install ends within the idle window or keeps the last answer held.
  // In variant U a dirty victim starts metadata work in the store at the
  // memory's latency, so the count runs until the install is answered.
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      fill_counted[m] = mshr_valid[m] && (kind_q[m] == INSTALL_FILL) && !error_q[m] &&
          !installed_q[m] && !(VARIANT == VARIANT_C && sealed_q[m]);
    end
  end

  // Fills not yet installed, and failed MSHRs whose targets are answered but
  // whose reservations are not yet released. A failed MSHR counts only then,
  // because its answers may themselves be held. Store-back and growth MSHRs that
  // have not failed are left out. Counted, a store-back would hold the answer
  // of the compressed hit that opened it for its whole install, and it never
  // waits for segments (see the reservations below). A growth answers its
  // write only after its install anyway.
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      install_left[m] = mshr_valid[m] && !installed_q[m] && kind_q[m] == INSTALL_FILL &&
          !error_q[m];
      release_left[m] = mshr_valid[m] && !installed_q[m] && error_q[m] &&
          target_walked[m] == target_count[m];
    end
  end

  // Next MSHR to finish, installed ones before failed ones
  assign finish_valid = |(answer_pending | error_pending);
  assign finish_answer = |answer_pending;
  assign finish_mshr = finish_answer ? lowest(answer_pending) : lowest(error_pending);

  assign fill_pick = lowest(fill_candidates);
  assign install_pick = lowest(install_candidates);
  assign resv_push = open_apply && open_new && open_accept;

  // MSHR state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_valid <= '0;
      sealed_q <= '0;
      data_ready_q <= '0;
      error_q <= '0;
      fill_sent_q <= '0;
      wait_table_q <= '0;
      resv_pending_q <= '0;
      resv_granted <= '0;
      written_q <= '0;
      install_sent_q <= '0;
      installed_q <= '0;
      install_wait_q <= '0;
      retry_seen_q <= '0;
      resv_hold_q <= '0;
      abandoned_q <= '0;
      fill_failed <= '0;
      dirty_q <= '0;
      target_count <= '0;
      target_walked <= '0;
      block_beats_q <= '0;
    end else begin
      // Open a new MSHR or merge a target
      if (open_apply && open_accept && open_new) begin
        mshr_valid[free_index] <= 1'b1;
        sealed_q[free_index] <= 1'b0;
        data_ready_q[free_index] <= 1'b0;
        error_q[free_index] <= 1'b0;
        fill_sent_q[free_index] <= 1'b0;
        wait_table_q[free_index] <= (open_q.kind == OPEN_MISS) && (|table_match);
        resv_pending_q[free_index] <= 1'b1;
        resv_granted[free_index] <= 1'b0;
        written_q[free_index] <= 1'b0;
        install_sent_q[free_index] <= 1'b0;
        installed_q[free_index] <= 1'b0;
        install_wait_q[free_index] <= 1'b0;
        fill_failed[free_index] <= 1'b0;
        resv_hold_q[free_index] <= open_q.kind != OPEN_STORE_BACK;
        abandoned_q[free_index] <= 1'b0;
        dirty_q[free_index] <= (open_q.kind != OPEN_MISS) && open_q.entry.dirty;
        target_count[free_index] <= (open_q.kind == OPEN_STORE_BACK) ? '0 : COUNT_W'(1);
        target_walked[free_index] <= '0;
        block_beats_q[free_index] <= '0;
      end
      if (open_apply && open_accept && open_merge) begin
        target_count[merge_index] <= target_count[merge_index] + COUNT_W'(1);
      end

      // Release held fills as write responses arrive
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (wait_table_q[m] && table_free[wait_entry_q[m]]) wait_table_q[m] <= 1'b0;
      end

      if (fill_load) fill_sent_q[fill_pick] <= 1'b1;

      // Fill data from downstream
      if (fill_beat_valid) begin
        if (fill_beat_error) begin
          error_q[fill_beat_mshr] <= 1'b1;
          fill_failed[fill_beat_mshr] <= 1'b1;
        end
        if (fill_beat_last) data_ready_q[fill_beat_mshr] <= 1'b1;
      end

      if (fill_fail_valid) begin
        error_q[fill_fail_mshr] <= 1'b1;
        fill_failed[fill_fail_mshr] <= 1'b1;
      end

      // Decompressed block from the tag pipeline
      if (block_beat_valid) begin
        if (block_beat_error) error_q[block_beat_mshr] <= 1'b1;
        block_beats_q[block_beat_mshr] <= block_beats_q[block_beat_mshr] + 1'b1;
        if (block_beats_q[block_beat_mshr] == (SEG_IDX_W + 1)'(SEGS_PER_BLOCK - 1)) begin
          data_ready_q[block_beat_mshr] <= 1'b1;
        end
      end

      // Reservation granted, or refused to a store-back
      if (grant_valid && grant_ready && grant.granted) begin
        resv_pending_q[resv_head] <= 1'b0;
        resv_granted[resv_head]   <= 1'b1;
      end
      if (resv_again) resv_hold_q[resv_head] <= 1'b1;
      if (resv_refused && !resv_again) abandoned_q[resv_head] <= 1'b1;

      // Walker progress
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (walk_step[m]) target_walked[m] <= target_walked[m] + COUNT_W'(1);
        if (walk_dirty[m]) dirty_q[m] <= 1'b1;
      end

      // Install sequence
      if (write_start) sealed_q[write_start_mshr] <= 1'b1;
      if (write_done) written_q[write_done_mshr] <= 1'b1;
      if (install_fire_q) install_sent_q[install_mshr_q] <= 1'b1;
      if (install_resp_valid) begin
        if (install_replay) begin
          install_sent_q[install_resp.mshr] <= 1'b0;
        end else begin
          installed_q[install_resp.mshr] <= 1'b1;
        end
      end

      // A replayed install waits for the next retry event. An event seen while
      // the install was in the pipeline counts, so no wake-up is lost.
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (install_fired[m]) begin
          retry_seen_q[m] <= install_retry;
        end else if (install_retry && install_sent_q[m]) begin
          retry_seen_q[m] <= 1'b1;
        end
        if (install_replay && install_resp.mshr == zf_mshr_idx_t'(m)) begin
          install_wait_q[m] <= !((retry_seen_q[m] && !install_fired[m]) || install_retry);
        end else if (install_retry) begin
          install_wait_q[m] <= 1'b0;
        end
      end

      if (free_valid) mshr_valid[free_mshr] <= 1'b0;
    end
  end

  // MSHR payload
  always_ff @(posedge clk) begin
    if (open_apply && open_accept && open_new) begin
      mshr_block[free_index] <= open_q.block;
      kind_q[free_index] <= (open_q.kind == OPEN_STORE_BACK) ? INSTALL_STORE_BACK :
          (open_q.kind == OPEN_GROWTH) ? INSTALL_GROWTH : INSTALL_FILL;
      tag_id_q[free_index] <= open_q.tag_id;
      old_ptrs_q[free_index] <= open_q.ptrs;
      wait_entry_q[free_index] <= table_index;
      target_req[free_index][0] <= open_q.req;
      target_write[free_index][0] <= open_q.req_kind == REQ_WRITE;
      target_sector[free_index][0] <= open_q.sector;
    end
    if (open_apply && open_accept && open_merge) begin
      target_req[merge_index][target_count[merge_index][TARGET_W-1:0]] <= open_q.req;
      target_write[merge_index][target_count[merge_index][TARGET_W-1:0]] <=
          open_q.req_kind == REQ_WRITE;
      target_sector[merge_index][target_count[merge_index][TARGET_W-1:0]] <= open_q.sector;
    end
    if (grant_valid && grant_ready && grant.granted) begin
      new_ptrs[resv_head] <= grant.ptrs;
    end
  end

  // Reservations in open order, one outstanding. A store-back asks without a
  // hold, so that it never waits for segments after the hit's answer has
  // left. Refused, it gives up its install and frees once its block is in
  // and its reads are answered, and the block stays compressed. A write that
  // merged before the refusal needs the install, so the MSHR then asks again
  // at the tail with a hold, as a growth does, and the write stays open.
  assign resv_head = resv_fifo_q[resv_head_q];
  assign resv_pop = grant_valid && grant_ready;
  assign resv_refused = grant_valid && grant_ready && !grant.granted;
  assign merge_write = open_apply && open_accept && open_merge && open_q.req_kind == REQ_WRITE;
  assign resv_again = resv_refused &&
      (write_target[resv_head] || (merge_write && merge_index == resv_head));
  assign reserve_valid = (resv_level_q != '0) && !resv_waiting_q;
  assign reserve.count = SEG_COUNT_W'(SEGS_PER_BLOCK);
  assign reserve.hold = resv_hold_q[resv_head];
  assign grant_ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resv_head_q <= '0;
      resv_tail_q <= '0;
      resv_level_q <= '0;
      resv_waiting_q <= 1'b0;
    end else begin
      resv_tail_q <= resv_tail_q + MSHR_W'(resv_push) + MSHR_W'(resv_again);
      if (resv_pop) resv_head_q <= resv_head_q + 1'b1;
      resv_level_q <= resv_level_q + (MSHR_W + 1)'(resv_push) + (MSHR_W + 1)'(resv_again) -
          (MSHR_W + 1)'(resv_pop);
      if (reserve_valid && reserve_ready) begin
        resv_waiting_q <= 1'b1;
      end else if (grant_valid && grant_ready) begin
        resv_waiting_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resv_push) resv_fifo_q[resv_tail_q] <= free_index;
    if (resv_again) resv_fifo_q[resv_tail_q+MSHR_W'(resv_push)] <= resv_head;
  end

  // Fill requests, held stable until taken. A pick marks its MSHR sent, so
  // the next one can load as the request is taken.
  assign fill_load = (!fill_req_valid || fill_req_ready) && (|fill_candidates);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_req_valid <= 1'b0;
    end else if (fill_load) begin
      fill_req_valid <= 1'b1;
    end else if (fill_req_ready) begin
      fill_req_valid <= 1'b0;
    end
  end

  // Register the block with the pick, so that the request leaves from flops
  always_ff @(posedge clk) begin
    if (fill_load) begin
      fill_mshr_q  <= fill_pick;
      fill_block_q <= mshr_block[fill_pick];
    end
  end

  assign fill_req.write = 1'b0;
  assign fill_req.block = fill_block_q;
  assign fill_req.size = SIZE_RAW;
  assign fill_req.id = zf_xfer_id_t'(fill_mshr_q);

  // Installs, one at a time to the tag pipeline. The cycle between two
  // installs leaves the issue stage to its lower sources, because an install
  // outranks them there and installs into full sets wait for their victims.
  assign install_replay = install_resp_valid && (install_resp.result == INSTALL_REPLAY);

  // Mark the install sent one cycle after its handshake, so that the tag
  // pipeline's late ready loads two flops rather than every MSHR's flags. An
  // answer in that cycle finds the install masked from the next pick and its
  // retry record not yet restarted, and both are taken into account.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_fire_q <= 1'b0;
    end else begin
      install_fire_q <= install_valid && install_ready;
    end
  end

  always_comb begin
    install_fired = '0;
    if (install_fire_q) install_fired[install_mshr_q] = 1'b1;
  end
  assign install_load = !install_valid && (|install_candidates);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_valid <= 1'b0;
    end else if (install_load) begin
      install_valid <= 1'b1;
    end else if (install_ready) begin
      install_valid <= 1'b0;
    end
  end

  // Load the whole install with the pick. Every field is fixed once the block
  // is written, so the register equals the MSHR while the install waits.
  always_ff @(posedge clk) begin
    if (install_load) begin
      install_mshr_q <= install_pick;
      install.mshr <= install_pick;
      install.kind <= kind_q[install_pick];
      install.block <= mshr_block[install_pick];
      install.entry.tag <= block_tag(mshr_block[install_pick]);
      install.entry.valid <= 1'b1;
      install.entry.dirty <= dirty_q[install_pick];
      install.entry.size <= SIZE_RAW;
      install.entry.incompressible <= 1'b0;
      install.ptrs <= new_ptrs[install_pick];
      install.tag_id <= tag_id_q[install_pick];
      install.old_ptrs <= old_ptrs_q[install_pick];
    end
  end

  assign install_resp_ready = 1'b1;

  // Grant count and install tag ID are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{grant.count, install_resp.tag_id};

endmodule
