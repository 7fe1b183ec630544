// Recompression job table

module zf_recomp_jobs
  import zf_pkg::*;
#(
    localparam int unsigned JOBS    = RECOMP_JOBS,
    localparam int unsigned COUNT_W = $clog2(JOBS + 1),
    localparam int unsigned HANDS   = 2,
    localparam int unsigned HAND_W  = $clog2(HANDS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Queue head and control
    input  logic       comp_enable,
    input  logic       hold,
    input  logic       queue_empty,
    input  zf_tag_id_t queue_tag_id,
    input  zf_tag_t    queue_tag,
    output logic       pop,
    output logic       start_load,
    output logic       idle,

    zf_recomp_if.recomp recomp,

    // Read order, oldest accepted job first
    output logic            read_valid,
    output zf_recomp_slot_t read_job,
    output zf_seg_ptrs_t    read_ptrs,
    input  logic            read_taken,
    input  logic            read_skipped,

    // Damaged raw segment
    input logic            damage_valid,
    input zf_recomp_slot_t damage_job,
    input zf_seg_idx_t     damage_seg,

    // Compressor result of one job
    input  zf_recomp_slot_t result_job,
    output logic            result_damaged,
    output zf_block_addr_t  result_block,
    output zf_seg_ptr_t     result_damaged_ptr,
    input  logic            result_grant,
    input  zf_seg_ptrs_t    result_ptrs,
    input  logic            result_close,
    input  zf_size_t        result_size,
    input  logic            result_cancel,

    // Image write answers
    input logic            write_done,
    input zf_recomp_slot_t write_job,

    // Result unit holds or handles a result
    input logic result_active,

    // Events
    output logic started,
    output logic skipped,
    output logic committed,
    output logic aborted
);

  typedef enum logic [2:0] {
    JOB_FREE,
    JOB_START,
    JOB_READ,
    JOB_WRITE,
    JOB_COMMIT,
    JOB_CLOSE
  } job_state_e;

  // Job records
  job_state_e         [   JOBS-1:0]                  state_q;
  zf_tag_id_t         [   JOBS-1:0]                  tag_id_q;
  zf_block_addr_t     [   JOBS-1:0]                  block_q;
  zf_seg_ptrs_t       [   JOBS-1:0]                  old_ptrs_q;
  zf_seg_ptrs_t       [   JOBS-1:0]                  new_ptrs_q;
  zf_size_t           [   JOBS-1:0]                  size_q;
  logic               [   JOBS-1:0]                  cancel_q;
  logic               [   JOBS-1:0]                  damaged_q;
  zf_seg_ptr_t        [   JOBS-1:0]                  damaged_ptr_q;
  logic               [   JOBS-1:0][SEG_COUNT_W-1:0] writes_left_q;

  // Start and commit queues of two entries, and their answers
  logic                                              start_answer_valid_q;
  zf_recomp_started_t                                start_answer_q;
  logic                                              commit_answer_valid_q;
  zf_recomp_done_t                                   commit_answer_q;
  zf_recomp_slot_t    [  HANDS-1:0]                  start_job_q;
  zf_tag_id_t         [  HANDS-1:0]                  start_tag_id_q;
  zf_tag_t            [  HANDS-1:0]                  start_tag_q;
  logic                                              start_write_q;
  logic                                              start_read_q;
  logic               [ HAND_W-1:0]                  start_count_q;
  logic                                              start_valid_q;
  zf_recomp_slot_t    [  HANDS-1:0]                  commit_job_q;
  logic                                              commit_write_q;
  logic                                              commit_read_q;
  logic               [ HAND_W-1:0]                  commit_count_q;
  logic                                              commit_valid_q;
  zf_recomp_slot_t                                   commit_head_q;

  // Gated clocks of the datapath registers
  logic                                              answer_clk;
  logic                                              start_clk;
  logic                                              record_clk;

  // Read order
  zf_recomp_slot_t    [   JOBS-1:0]                  order_q;
  zf_recomp_slot_t                                   order_head_q;
  zf_recomp_slot_t                                   order_tail_q;
  logic               [COUNT_W-1:0]                  order_count_q;

  // Handshakes and picks of this cycle
  logic                                              start_fire;
  logic                                              start_resp_fire;
  logic                                              start_accepted;
  zf_recomp_slot_t                                   start_resp_job;
  logic                                              commit_fire;
  logic                                              commit_resp_fire;
  zf_recomp_slot_t                                   commit_resp_job;
  logic                                              discard;
  logic               [   JOBS-1:0]                  free_jobs;
  logic               [   JOBS-1:0]                  ready_jobs;
  zf_recomp_slot_t                                   free_pick;
  zf_recomp_slot_t                                   ready_pick;
  logic                                              commit_load;

  assign start_fire = recomp.start_valid && recomp.start_ready;
  assign commit_fire = recomp.commit_valid && recomp.commit_ready;

  // Register both answers, because the tag pipeline can pass them on in the cycle of its
  // write stage
  assign recomp.start_resp_ready = 1'b1;
  assign recomp.commit_resp_ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_answer_valid_q  <= 1'b0;
      commit_answer_valid_q <= 1'b0;
    end else begin
      start_answer_valid_q  <= recomp.start_resp_valid;
      commit_answer_valid_q <= recomp.commit_resp_valid;
    end
  end

  // Gate the answer registers, which load only with an answer
  zf_clock_gate u_answer_gate (
      .clk_i        (clk),
      .enable_i     (recomp.start_resp_valid || recomp.commit_resp_valid),
      .test_enable_i(1'b0),
      .clk_o        (answer_clk)
  );

  always_ff @(posedge answer_clk) begin
    if (recomp.start_resp_valid) start_answer_q <= recomp.start_resp;
    if (recomp.commit_resp_valid) commit_answer_q <= recomp.commit_resp;
  end

  assign start_resp_fire  = start_answer_valid_q;
  assign start_accepted   = start_resp_fire && start_answer_q.status == START_ACCEPTED;
  assign start_resp_job   = start_answer_q.slot;
  assign commit_resp_fire = commit_answer_valid_q;
  assign commit_resp_job  = commit_answer_q.slot;

  // Pick the lowest free job and the lowest job ready to commit
  always_comb begin
    free_pick  = '0;
    ready_pick = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      free_jobs[job]  = state_q[job] == JOB_FREE;
      ready_jobs[job] = state_q[job] == JOB_COMMIT;
      if (free_jobs[job]) free_pick = RECOMP_SLOT_W'(job);
      if (ready_jobs[job]) ready_pick = RECOMP_SLOT_W'(job);
    end
  end

  // Load a start from the queue head, or drop the entry while compression is off. The
  // start and commit queues load their entries on local decisions alone, so the tag
  // pipeline's ready steers only their read pointers and counts.
  assign start_load = !queue_empty && !hold && comp_enable && free_jobs != '0 &&
      start_count_q != HAND_W'(HANDS);
  assign discard = !queue_empty && !hold && !comp_enable;
  assign pop = start_load || discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_write_q <= 1'b0;
      start_read_q  <= 1'b0;
      start_count_q <= '0;
      start_valid_q <= 1'b0;
    end else begin
      logic [HAND_W-1:0] count;
      count = start_count_q + HAND_W'(start_load) - HAND_W'(start_fire);
      if (start_load) start_write_q <= !start_write_q;
      if (start_fire) start_read_q <= !start_read_q;
      start_count_q <= count;
      start_valid_q <= count != '0;
    end
  end

  // Clock the start entries only as one loads
  zf_clock_gate u_start_gate (
      .clk_i        (clk),
      .enable_i     (start_load),
      .test_enable_i(1'b0),
      .clk_o        (start_clk)
  );

  always_ff @(posedge start_clk) begin
    if (start_load) begin
      start_job_q[start_write_q]    <= free_pick;
      start_tag_id_q[start_write_q] <= queue_tag_id;
      start_tag_q[start_write_q]    <= queue_tag;
    end
  end

  assign recomp.start_valid = start_valid_q;
  assign recomp.start.slot = start_job_q[start_read_q];
  assign recomp.start.tag_id = start_tag_id_q[start_read_q];
  assign recomp.start.tag = start_tag_q[start_read_q];

  // Load the commit of a job whose writes have all been answered, through a queue as
  // for the starts
  assign commit_load = ready_jobs != '0 && commit_count_q != HAND_W'(HANDS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_write_q <= 1'b0;
      commit_read_q  <= 1'b0;
      commit_count_q <= '0;
      commit_valid_q <= 1'b0;
    end else begin
      logic [HAND_W-1:0] count;
      count = commit_count_q + HAND_W'(commit_load) - HAND_W'(commit_fire);
      if (commit_load) commit_write_q <= !commit_write_q;
      if (commit_fire) commit_read_q <= !commit_read_q;
      commit_count_q <= count;
      commit_valid_q <= count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_load) commit_job_q[commit_write_q] <= ready_pick;
  end

  // Keep the job at the read side in a register of its own, so the commit's
  // fields leave through one read of the job table
  always_ff @(posedge clk) begin
    if (commit_fire && commit_count_q == HAND_W'(HANDS)) begin
      commit_head_q <= commit_job_q[!commit_read_q];
    end else if (commit_load && (commit_fire || commit_count_q == '0)) begin
      commit_head_q <= ready_pick;
    end
  end

  assign recomp.commit_valid = commit_valid_q;
  assign recomp.commit.slot = commit_head_q;
  assign recomp.commit.tag_id = tag_id_q[commit_head_q];
  assign recomp.commit.tag = block_tag(block_q[commit_head_q]);
  assign recomp.commit.cancel = cancel_q[commit_head_q];
  assign recomp.commit.size = size_q[commit_head_q];
  assign recomp.commit.ptrs = new_ptrs_q[commit_head_q];
  assign recomp.commit.old_ptrs = old_ptrs_q[commit_head_q];

  // Step every job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '{default: JOB_FREE};
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        unique case (state_q[job])
          JOB_FREE: if (start_load && free_pick == RECOMP_SLOT_W'(job)) state_q[job] <= JOB_START;
          JOB_START: begin
            if (start_resp_fire && start_resp_job == RECOMP_SLOT_W'(job)) begin
              state_q[job] <= start_accepted ? JOB_READ : JOB_FREE;
            end
          end
          JOB_READ: begin
            if (read_skipped && read_job == RECOMP_SLOT_W'(job)) state_q[job] <= JOB_COMMIT;
            else if (result_close && result_job == RECOMP_SLOT_W'(job)) state_q[job] <= JOB_WRITE;
          end
          JOB_WRITE: if (writes_left_q[job] == '0) state_q[job] <= JOB_COMMIT;
          JOB_COMMIT:
          if (commit_load && ready_pick == RECOMP_SLOT_W'(job)) state_q[job] <= JOB_CLOSE;
          JOB_CLOSE: begin
            if (commit_resp_fire && commit_resp_job == RECOMP_SLOT_W'(job))
              state_q[job] <= JOB_FREE;
          end
          default: state_q[job] <= JOB_FREE;
        endcase
      end
    end
  end

  // Record the job as it advances. The gate opens from registered state, for a start
  // answer and while the result unit works, and not from the late grant and write
  // handshakes behind the result's loads.
  zf_clock_gate u_record_gate (
      .clk_i        (clk),
      .enable_i     (start_load || start_answer_valid_q || damage_valid || result_active ||
                     read_skipped),
      .test_enable_i(1'b0),
      .clk_o        (record_clk)
  );

  always_ff @(posedge record_clk) begin
    for (int job = 0; job < JOBS; job++) begin
      if (start_load && free_pick == RECOMP_SLOT_W'(job)) begin
        tag_id_q[job]   <= queue_tag_id;
        new_ptrs_q[job] <= '0;
      end
      if (start_accepted && start_resp_job == RECOMP_SLOT_W'(job)) begin
        block_q[job]    <= start_answer_q.block;
        old_ptrs_q[job] <= start_answer_q.ptrs;
      end
      if (damage_valid && damage_job == RECOMP_SLOT_W'(job) && !damaged_q[job]) begin
        damaged_ptr_q[job] <= old_ptrs_q[job][damage_seg];
      end
      if (result_grant && result_job == RECOMP_SLOT_W'(job)) new_ptrs_q[job] <= result_ptrs;
      if (result_close && result_job == RECOMP_SLOT_W'(job)) begin
        size_q[job]   <= result_size;
        cancel_q[job] <= result_cancel;
      end
      if (read_skipped && read_job == RECOMP_SLOT_W'(job)) begin
        size_q[job]   <= '0;
        cancel_q[job] <= 1'b1;
      end
    end
  end

  // Track damage and image writes, both cleared by a new start
  always_ff @(posedge clk) begin
    for (int job = 0; job < JOBS; job++) begin
      if (!rst_n || (start_load && free_pick == RECOMP_SLOT_W'(job))) begin
        damaged_q[job] <= 1'b0;
        writes_left_q[job] <= '0;
      end else begin
        if (damage_valid && damage_job == RECOMP_SLOT_W'(job)) damaged_q[job] <= 1'b1;
        if (result_grant && result_job == RECOMP_SLOT_W'(job)) begin
          writes_left_q[job] <= SEG_COUNT_W'(result_size);
        end else if (write_done && write_job == RECOMP_SLOT_W'(job)) begin
          writes_left_q[job] <= writes_left_q[job] - 1'b1;
        end
      end
    end
  end

  // Keep accepted jobs in start order for the reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (start_accepted) order_tail_q <= order_tail_q + 1'b1;
      if (read_taken) order_head_q <= order_head_q + 1'b1;
      order_count_q <= order_count_q + COUNT_W'(start_accepted) - COUNT_W'(read_taken);
    end
  end

  always_ff @(posedge record_clk) begin
    if (start_accepted) order_q[order_tail_q] <= start_resp_job;
  end

  assign read_valid = order_count_q != '0;
  assign read_job = order_q[order_head_q];
  assign read_ptrs = old_ptrs_q[read_job];

  // Result lookups
  assign result_damaged = damaged_q[result_job];
  assign result_block = block_q[result_job];
  assign result_damaged_ptr = damaged_ptr_q[result_job];

  // Events
  assign started = start_accepted;
  // A block dropped by its start for damaged pointers is no skip
  assign skipped = start_resp_fire && start_answer_q.status == START_SKIPPED;
  assign committed = commit_resp_fire && !cancel_q[commit_resp_job] &&
      commit_answer_q.status == COMMIT_DONE;
  assign aborted = commit_resp_fire && (cancel_q[commit_resp_job] ||
      commit_answer_q.status != COMMIT_DONE);
  assign idle = free_jobs == '1;

endmodule
