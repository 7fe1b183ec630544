// Tag pipeline pointer stage and output queues

module zf_tag_pipe_queues
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit interfaces served from the queues
    zf_complete_if.tag_pipe complete,
    zf_tag_miss_if.tag_pipe miss,
    zf_release_if.client    alloc,
    zf_node_if.tag_pipe     node,
    zf_repl_if.tag_pipe     repl,
    zf_recomp_if.tag_pipe   recomp,
    zf_ctrl_if.unit         ctrl,

    // Write stage results
    input logic                                s4_valid,
    input zf_tp_op_t                           s4_op,
    input logic                                w_hit,
    input logic                                early_hit,
    input logic                                fast_taken,
    input zf_tp_job_t                          w_job,
    input logic                                w_job_open,
    input zf_tag_id_t                          w_hit_id,
    input zf_tag_entry_t                       w_hit_entry,
    input logic                                w_park,
    input logic                                w_park_open,
    input logic                                w_complete,
    input zf_complete_t                        w_complete_data,
    input logic                                w_open,
    input zf_mshr_open_t                       w_open_data,
    input zf_tp_ctx_t                          w_ctx,
    input logic                                w_repl,
    input zf_repl_op_t                         w_repl_op,
    input logic                                w_install_resp,
    input zf_install_resp_t                    w_install_resp_data,
    input logic                                w_start_resp,
    input zf_recomp_started_t                  w_start_resp_data,
    input logic                                w_commit_resp,
    input zf_recomp_done_t                     w_commit_resp_data,
    input logic                                w_node_free,
    input zf_node_t                            w_node_free_data,
    input logic                                node_return_valid,
    input zf_node_t                            node_return,
    output logic                               node_free_empty,
    input logic                                w_free,
    input zf_seg_free_t                        w_free_data,
    input logic                                w_err,
    input zf_err_event_t                       w_err_data,
    input logic                                w_pointer_error,
    input logic               [SEGS_PER_BLOCK-1:0] w_leak,
    input logic                                w_replay,
    input zf_tp_op_t                           w_replay_op,
    input logic               [HIT_SLOT_W-1:0] free_slot,

    // Pointer RAM read data
    input zf_seg_ptrs_t                      ptr_rdata,
    input logic         [SEGS_PER_BLOCK-1:0] ptr_double,

    // Write hits done by the data unit
    input logic        write_done,
    input zf_req_idx_t write_done_req,
    input logic        write_done_error,

    // Damaged words left by masked writes, logged beside the write stage's errors
    input  logic          write_err_valid,
    output logic          write_err_ready,
    input  zf_err_event_t write_err,

    // Compressed blocks with damaged data, dropped through the replay queue
    input  logic      drop_valid,
    output logic      drop_ready,
    input  zf_tp_op_t drop_op,

    // Replays and hit jobs
    output logic       replay_valid,
    input  logic       replay_pop,
    output zf_tp_op_t  replay_head,
    output logic       job_valid,
    input  logic       job_ready,
    output zf_tp_job_t job_head,
    output logic       job_queue_empty,
    output logic       ctx_job_push,

    // Store-back answers for the data unit
    output logic          answer_push,
    output zf_tp_answer_t answer,

    // Store-back and growth MSHRs, and the misses and merges counted as their opens are taken
    input  logic            [MSHRS-1:0] hold_valid,
    output zf_count_steps_t             ctx_count,

    // Room for every operation still in the pipeline
    output logic credit_ok,

    // Parked walks: pointers read and open answers
    output logic                  park_ptrs_valid,
    output logic                  park_ptrs_dropped,
    output logic [TAG_BANK_W-1:0] park_bank,
    output logic                  side_resp,
    output logic [TAG_BANK_W-1:0] side_bank,

    // Hit slots released, MSHR holds taken
    output logic                          ptr_slot_free,
    output logic         [HIT_SLOT_W-1:0] ptr_slot_index,
    output logic                          open_slot_free,
    output logic         [HIT_SLOT_W-1:0] open_slot_index,
    output logic                          hold_set,
    output zf_mshr_idx_t                  hold_mshr,
    output zf_tag_id_t                    hold_id,

    output logic open_pending,
    output logic jobs_pending,
    output logic queues_empty
);

  localparam int unsigned CREDITS = 11;
  localparam int unsigned SPACE_W = $clog2(2 * OUT_DEPTH + 1);

  // Pointer stage, fed by the write stage when its pointers were read early
  logic                               p_hit;
  zf_tp_job_t                         p_job;
  zf_tp_job_t                         p_job_named;
  logic                               late_job;
  zf_tp_job_t                         late_job_data;
  logic                               p_job_open;
  zf_tag_id_t                         p_id;
  zf_tp_op_t                          p_op;
  zf_tag_entry_t                      p_entry;
  logic          [    TAG_BANK_W-1:0] p_bank;
  logic                               t_hit_q;
  zf_tp_job_t                         t_job_q;
  logic                               t_job_open_q;
  zf_tag_id_t                         t_id_q;
  zf_tp_op_t                          t_op_q;
  zf_tag_entry_t                      t_entry_q;
  logic                               t_park_q;
  logic                               t_park_open_q;
  logic                               s4_hit_q;
  zf_tp_job_t                         s4_job_q;
  logic                               s4_job_open_q;
  zf_tag_id_t                         s4_id_q;
  zf_tp_op_t                          s4_op_q;
  zf_tag_entry_t                      s4_entry_q;
  logic                               s4_park_q;
  logic                               s4_park_open_q;
  logic          [    TAG_BANK_W-1:0] s4_bank_q;
  logic          [SEGS_PER_BLOCK-1:0] s4_bad;
  logic                               s4_drop;
  logic                               s4_job;
  logic                               s4_complete;
  zf_complete_t                       s4_complete_data;
  logic                               s4_open;
  zf_mshr_open_t                      s4_open_data;
  zf_tp_ctx_t                         s4_ctx;
  zf_tp_op_t                          s4_drop_op;
  logic                               s4_slot_free;
  logic                               t_open;
  zf_mshr_open_t                      t_open_data;
  zf_tp_ctx_t                         t_ctx;

  // Queues
  logic          [               2:0] open_push;
  zf_mshr_open_t [               2:0] open_push_data;
  zf_tp_ctx_t    [               2:0] ctx_push_data;
  logic          [       SPACE_W-1:0] open_space;
  logic                               ctx_valid;
  zf_tp_ctx_t                         ctx_head;
  logic                               ctx_pop;
  logic          [       SPACE_W-1:0] ctx_space;
  logic          [               3:0] complete_push;
  zf_complete_t  [               3:0] complete_push_data;
  logic          [       SPACE_W-1:0] complete_space;
  logic          [       SPACE_W-1:0] repl_space;
  logic          [       SPACE_W-1:0] install_space;
  logic          [       SPACE_W-1:0] start_space;
  logic          [       SPACE_W-1:0] commit_space;
  logic          [       SPACE_W-1:0] node_free_space;
  logic                               node_fifo_valid;
  logic                               node_fifo_ready;
  zf_node_free_t                      node_fifo_head;
  logic          [       SPACE_W-1:0] free_space;
  logic          [               1:0] err_push;
  zf_tp_err_t    [               1:0] err_push_data;
  logic          [       SPACE_W-1:0] err_space;
  logic                               err_head_valid;
  logic                               err_head_pop;
  zf_tp_err_t                         err_head;
  logic          [SEGS_PER_BLOCK-1:0] err_sent_q;
  logic          [SEGS_PER_BLOCK-1:0] err_left;
  logic          [SEGS_PER_BLOCK-1:0] err_next;
  logic                               pointer_sent_q;
  logic          [               2:0] replay_push;
  zf_tp_op_t     [               2:0] replay_push_data;
  logic          [       SPACE_W-1:0] replay_space;
  logic          [               2:0] job_push;
  zf_tp_job_t    [               2:0] job_push_data;
  logic          [       SPACE_W-1:0] job_space;

  // Open answers
  logic                               ctx_accept;
  logic                               ctx_complete;
  zf_complete_t                       ctx_complete_data;
  logic                               ctx_job;
  zf_tp_job_t                         ctx_job_data;
  logic                               ctx_slot_free;
  logic                               growth_drop_q;
  logic                               comp_read_q;
  logic                               park_bad;

  // Completions of the write stage and the pointer stage, one cycle late
  logic                               w_complete_q;
  zf_complete_t                       w_complete_data_q;
  logic                               s4_complete_q;
  zf_complete_t                       s4_complete_data_q;
  logic                               w_replay_q;
  zf_tp_op_t                          w_replay_op_q;
  logic                               w_err_q;
  zf_err_event_t                      w_err_data_q;
  logic                               w_pointer_error_q;
  logic          [SEGS_PER_BLOCK-1:0] w_leak_q;

  // Every queue keeps room for all operations that can still push, the registered completion
  // included
  assign credit_ok =
      complete_space >= SPACE_W'(CREDITS) + SPACE_W'(w_complete_q) + SPACE_W'(s4_complete_q) &&
      repl_space >= SPACE_W'(CREDITS) &&
      install_space >= SPACE_W'(CREDITS) && start_space >= SPACE_W'(CREDITS) &&
      commit_space >= SPACE_W'(CREDITS) && node_free_space >= SPACE_W'(CREDITS) &&
      free_space >= SPACE_W'(CREDITS) && err_space >= SPACE_W'(CREDITS) + SPACE_W'(w_err_q) &&
      replay_space >= SPACE_W'(CREDITS) + SPACE_W'(w_replay_q) &&
      open_space >= SPACE_W'(CREDITS) && job_space >= SPACE_W'(CREDITS);

  // Pointer stage: hit jobs, victim pointers and pointer errors

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) begin
      t_hit_q   <= 1'b0;
      t_park_q  <= 1'b0;
      s4_hit_q  <= 1'b0;
      s4_park_q <= 1'b0;
    end else begin
      t_hit_q   <= s4_valid && w_hit && !early_hit;
      t_park_q  <= s4_valid && w_park;
      s4_hit_q  <= t_hit_q;
      s4_park_q <= t_park_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      t_job_q <= w_job;
      t_job_q.hit_slot <= free_slot;
      t_job_open_q <= w_job_open;
      t_id_q <= w_hit_id;
      t_op_q <= s4_op;
      t_entry_q <= w_hit_entry;
      t_park_open_q <= w_park_open;
    end
    // The write stage's pointer read is issued one cycle later, so its result waits a cycle here
    if (t_hit_q || t_park_q) begin
      s4_job_q <= t_job_q;
      s4_job_open_q <= t_job_open_q;
      s4_id_q <= t_id_q;
      s4_op_q <= t_op_q;
      s4_entry_q <= t_entry_q;
      s4_park_open_q <= t_park_open_q;
      s4_bank_q <= set_bank(t_op_q.set);
    end
  end

  always_comb begin
    p_hit = s4_hit_q;
    p_job = s4_job_q;
    p_job_open = s4_job_open_q;
    p_id = s4_id_q;
    p_op = s4_op_q;
    p_entry = s4_entry_q;
    p_bank = s4_bank_q;
    if (early_hit) begin
      p_hit = 1'b1;
      p_job = w_job;
      p_job.hit_slot = free_slot;
      p_job_open = w_job_open;
      p_id = w_hit_id;
      p_op = s4_op;
      p_entry = w_hit_entry;
      p_bank = set_bank(s4_op.set);
    end
  end

  // Name the block in the job, so that a damaged compressed block can be dropped later
  always_comb begin
    p_job_named = p_job;
    p_job_named.tag_id = p_id;
    p_job_named.block = block_of(p_entry.tag, p_op.set);
  end

  // A compressed read starts at once and learns the answer to its store-back open later. The
  // late job is built from the pointer stage's own flops only.
  assign late_job = s4_hit_q && (ptr_double & ptr_mask(s4_entry_q.size)) == '0 &&
      (!s4_job_open_q || s4_job_q.kind == JOB_COMP_READ);
  always_comb begin
    late_job_data = s4_job_q;
    late_job_data.ptrs = ptr_rdata;
    late_job_data.tag_id = s4_id_q;
    late_job_data.block = block_of(s4_entry_q.tag, s4_op_q.set);
  end

  assign s4_bad = ptr_double & ptr_mask(p_entry.size);
  assign s4_drop = p_hit && s4_bad != '0;

  // A victim or maintenance block whose pointers are damaged gets no write-back. The write stage
  // drops it on its second pass, so its walker waits for no open answer.
  assign park_bad = s4_park_q && s4_op_q.kind != OPK_EVICT &&
      (ptr_double & ptr_mask(s4_entry_q.size)) != '0;
  assign s4_slot_free = s4_drop;
  assign s4_job = p_hit && !s4_drop && (!p_job_open || p_job.kind == JOB_COMP_READ);

  always_comb begin
    s4_complete = 1'b0;
    s4_complete_data = '0;
    s4_complete_data.req = p_job.req;
    s4_complete_data.outcome = OUTCOME_DONE;
    s4_complete_data.resp = RESP_OKAY;
    if (s4_drop) begin
      s4_complete = 1'b1;
      s4_complete_data.resp = RESP_SLVERR;
    end else if (p_hit && p_job.kind inside {JOB_RAW_READ, JOB_COMP_READ}) begin
      s4_complete = 1'b1;
    end
  end

  always_comb begin
    s4_drop_op = p_op;
    s4_drop_op.kind = OPK_DROP;
    s4_drop_op.tag_id = p_id;
    s4_drop_op.id_ptrs = ptr_rdata;
    s4_drop_op.id_ptr_bad = s4_bad;
    s4_drop_op.walked = 1'b0;
    s4_drop_op.second = 1'b0;
  end

  // Store-back, growth and write-back opens carry the pointers just read
  always_comb begin
    s4_open = 1'b0;
    s4_open_data = '0;
    s4_ctx = '0;
    s4_ctx.tag_id = p_id;
    s4_ctx.bank = p_bank;
    s4_ctx.job = p_job_named;
    s4_ctx.job.ptrs = ptr_rdata;
    s4_open_data.block = block_of(p_entry.tag, p_op.set);
    s4_open_data.req = p_op.req;
    s4_open_data.req_kind = p_op.req_kind;
    s4_open_data.sector = p_op.sector;
    s4_open_data.tag_id = p_id;
    s4_open_data.entry = p_entry;
    s4_open_data.ptrs = ptr_rdata;
    if (p_hit && !s4_drop && p_job_open) begin
      s4_open = 1'b1;
      s4_open_data.kind = (p_job.kind == JOB_GROWTH) ? OPEN_GROWTH : OPEN_STORE_BACK;
      s4_ctx.kind = (p_job.kind == JOB_GROWTH) ? CTX_GROWTH : CTX_STORE_BACK;
    end else if (s4_park_q && s4_park_open_q && s4_op_q.kind != OPK_EVICT && !park_bad) begin
      s4_open = 1'b1;
      s4_open_data.kind = OPEN_WRITE_BACK;
      s4_ctx.kind = CTX_SIDE;
      // A whole-slice step keeps the block, so its slot releases nothing
      if (p_op.whole) s4_open_data.req_kind = REQ_CLEAN;
    end
  end

  // An eviction carries the pointers read at its issue, so its write-back slot is asked for one
  // cycle after its write stage
  always_comb begin
    t_open = t_park_q && t_park_open_q && t_op_q.kind == OPK_EVICT;
    t_open_data = '0;
    t_open_data.kind = OPEN_WRITE_BACK;
    t_open_data.block = block_of(t_entry_q.tag, t_op_q.set);
    t_open_data.req = t_op_q.req;
    t_open_data.req_kind = t_op_q.req_kind;
    t_open_data.sector = t_op_q.sector;
    t_open_data.tag_id = t_id_q;
    t_open_data.entry = t_entry_q;
    t_open_data.ptrs = t_op_q.id_ptrs;
    t_ctx = '0;
    t_ctx.kind = CTX_SIDE;
    t_ctx.tag_id = t_id_q;
    t_ctx.bank = set_bank(t_op_q.set);
    t_ctx.job.req = t_op_q.req;
  end

  // Only a job from an open answer passes an empty queue in its own cycle. A job of the write
  // stage or of a late pointer read waits a cycle in the queue, to keep the pointer RAM's error
  // flags off port A's command valid.
  always_comb begin
    job_push = {s4_job && early_hit && !fast_taken, late_job, ctx_job};
    job_push_data = {s4_ctx.job, late_job_data, ctx_job_data};
  end

  // Opens and their answers, in order

  // Opens from flops pass an empty queue in their own cycle. Those of the write stage and of the
  // pointer stage do not, because the pointer stage takes an early hit straight from the write
  // stage.
  always_comb begin
    open_push = {s4_valid && w_open, s4_open, t_open};
    open_push_data = {w_open_data, s4_open_data, t_open_data};
    ctx_push_data = {w_ctx, s4_ctx, t_ctx};
  end

  zf_tag_pipe_fifo #(
      .T           (zf_mshr_open_t),
      .DEPTH       (2 * OUT_DEPTH),
      .PUSHES      (3),
      .BYPASS      (1'b1),
      .BYPASS_PORTS(3'b001)
  ) u_open_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (open_push),
      .push_data(open_push_data),
      .pop_valid(miss.open_valid),
      .pop_ready(miss.open_ready),
      .pop_data (miss.open),
      .space    (open_space)
  );

  zf_tag_pipe_fifo #(
      .T     (zf_tp_ctx_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(3)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (open_push),
      .push_data(ctx_push_data),
      .pop_valid(ctx_valid),
      .pop_ready(ctx_pop),
      .pop_data (ctx_head),
      .space    (ctx_space)
  );

  assign miss.open_resp_ready = 1'b1;

  // Count a miss or merge once its open is taken, so that a lookup replayed for want of an MSHR
  // counts once. A merge into a store-back or growth MSHR counts as a hit, and so does a write
  // whose growth open is taken or whose pointers were found damaged. Every kind-3 entry sent to
  // the log counts as uncorrectable, and every damaged pointer of a dropped block as leaked. A
  // compressed read counts once its job leaves for the decompressor.
  always_comb begin
    ctx_count = '0;
    if (ctx_pop && ctx_head.kind == CTX_LOOKUP && miss.open_resp.accepted) begin
      if (ctx_head.merge && hold_valid[miss.open_resp.mshr]) begin
        ctx_count[ctx_head.write ? CNT_WRITE_HITS : CNT_READ_HITS] = COUNT_STEP_W'(1);
      end else begin
        ctx_count[ctx_head.write ? CNT_WRITE_MISSES : CNT_READ_MISSES] = COUNT_STEP_W'(1);
      end
    end
    ctx_count[CNT_WRITE_HITS] = ctx_count[CNT_WRITE_HITS] +
        COUNT_STEP_W'(ctx_pop && ctx_head.kind == CTX_GROWTH && miss.open_resp.accepted) +
        COUNT_STEP_W'(growth_drop_q);
    ctx_count[CNT_UNCORRECTABLE_ERRORS] = COUNT_STEP_W'(pointer_sent_q);
    ctx_count[CNT_LEAKED_SEGMENTS] = COUNT_STEP_W'($countones(w_leak_q));
    ctx_count[CNT_COMPRESSED_READ_HITS] = COUNT_STEP_W'(comp_read_q);
  end

  assign ctx_pop = miss.open_resp_valid && ctx_valid;
  assign ctx_accept = miss.open_resp.accepted;

  always_comb begin
    ctx_complete = 1'b0;
    ctx_complete_data = '0;
    ctx_complete_data.req = ctx_head.job.req;
    ctx_complete_data.mshr = miss.open_resp.mshr;
    ctx_complete_data.retry = miss.open_resp.retry;
    ctx_complete_data.resp = RESP_OKAY;
    ctx_job = 1'b0;
    ctx_job_data = ctx_head.job;
    ctx_job_data.mshr = miss.open_resp.mshr;
    ctx_slot_free = 1'b0;
    if (ctx_pop) begin
      unique case (ctx_head.kind)
        CTX_LOOKUP: begin
          ctx_complete = 1'b1;
          ctx_complete_data.outcome = ctx_accept ? OUTCOME_PARKED : OUTCOME_RETRY;
        end
        CTX_GROWTH: begin
          ctx_complete = 1'b1;
          ctx_complete_data.outcome = ctx_accept ? OUTCOME_PARKED : OUTCOME_RETRY;
          ctx_job = ctx_accept;
          ctx_slot_free = !ctx_accept;
        end
        default: ;
      endcase
    end
  end

  // Output queues

  // Register the completions of the write stage and of an early hit before they are steered
  // into the queue, because both are decided late in the cycle. Completions of one request
  // never overtake each other, since a request makes its next pass only after its completion
  // has left.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_complete_q  <= 1'b0;
      s4_complete_q <= 1'b0;
    end else begin
      w_complete_q  <= s4_valid && w_complete;
      s4_complete_q <= s4_complete;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid && w_complete) w_complete_data_q <= w_complete_data;
    if (s4_complete) s4_complete_data_q <= s4_complete_data;
  end

  // Flag a growth write dropped on damaged pointers, counted a cycle later off the pointer stage
  always_ff @(posedge clk) begin
    if (!rst_n) growth_drop_q <= 1'b0;
    else growth_drop_q <= s4_drop && p_job.kind == JOB_GROWTH;
  end

  // Flag a compressed read job sent on with clean pointers
  always_ff @(posedge clk) begin
    if (!rst_n) comp_read_q <= 1'b0;
    else comp_read_q <= s4_job && p_job.kind == JOB_COMP_READ;
  end

  // Register the pointer errors and leaked segments of the write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_pointer_error_q <= 1'b0;
      w_leak_q <= '0;
    end else begin
      w_pointer_error_q <= s4_valid && w_pointer_error;
      w_leak_q <= s4_valid ? w_leak : '0;
    end
  end

  // Register the replays and error events of the write stage as well, which need no early start
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.cmd.reinit) w_replay_q <= 1'b0;
    else w_replay_q <= s4_valid && w_replay;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) w_err_q <= 1'b0;
    else w_err_q <= s4_valid && w_err;
  end

  always_ff @(posedge clk) begin
    if (s4_valid && w_replay) w_replay_op_q <= w_replay_op;
    if (s4_valid && w_err) w_err_data_q <= w_err_data;
  end

  always_comb begin
    complete_push = {write_done, ctx_complete, s4_complete_q, w_complete_q};
    complete_push_data[0] = w_complete_data_q;
    complete_push_data[1] = s4_complete_data_q;
    complete_push_data[2] = ctx_complete_data;
    complete_push_data[3] = '0;
    complete_push_data[3].req = write_done_req;
    complete_push_data[3].outcome = OUTCOME_DONE;
    complete_push_data[3].resp = write_done_error ? RESP_SLVERR : RESP_OKAY;
  end

  zf_tag_pipe_fifo #(
      .T     (zf_complete_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(4)
  ) u_complete_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (complete_push),
      .push_data(complete_push_data),
      .pop_valid(complete.complete_valid),
      .pop_ready(complete.complete_ready),
      .pop_data (complete.complete),
      .space    (complete_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_repl_op_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_repl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s4_valid && w_repl),
      .push_data(w_repl_op),
      .pop_valid(repl.op_valid),
      .pop_ready(repl.op_ready),
      .pop_data (repl.op),
      .space    (repl_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_install_resp_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_install_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s4_valid && w_install_resp),
      .push_data(w_install_resp_data),
      .pop_valid(miss.install_resp_valid),
      .pop_ready(miss.install_resp_ready),
      .pop_data (miss.install_resp),
      .space    (install_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_recomp_started_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_start_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s4_valid && w_start_resp),
      .push_data(w_start_resp_data),
      .pop_valid(recomp.start_resp_valid),
      .pop_ready(recomp.start_resp_ready),
      .pop_data (recomp.start_resp),
      .space    (start_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_recomp_done_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_commit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s4_valid && w_commit_resp),
      .push_data(w_commit_resp_data),
      .pop_valid(recomp.commit_resp_valid),
      .pop_ready(recomp.commit_resp_ready),
      .pop_data (recomp.commit_resp),
      .space    (commit_space)
  );

  zf_tag_pipe_fifo #(
      .T    (zf_node_free_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_node_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s4_valid && w_node_free),
      .push_data(w_node_free_data),
      .pop_valid(node_fifo_valid),
      .pop_ready(node_fifo_ready),
      .pop_data (node_fifo_head),
      .space    (node_free_space)
  );

  // Send a returned spare ahead of the queued releases. It was taken from the
  // stack before any of them, so it goes back beneath them.
  assign node.node_free_valid = node_return_valid || node_fifo_valid;
  assign node.node_free.node = node_return_valid ? node_return : node_fifo_head.node;
  assign node_fifo_ready = node.node_free_ready && !node_return_valid;
  assign node_free_empty = node_free_space == SPACE_W'(2 * OUT_DEPTH);

  // A pointer error releases the undamaged pointers later, when its drop removes the tag, so
  // that no hit reads a released segment and nothing is released twice
  zf_tag_pipe_fifo #(
      .T    (zf_seg_free_t),
      .DEPTH(2 * OUT_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (s4_valid && w_free),
      .push_data(w_free_data),
      .pop_valid(alloc.free_valid),
      .pop_ready(alloc.free_ready),
      .pop_data (alloc.free),
      .space    (free_space)
  );

  // Masked-write reports take only the room left over by the operations in flight
  assign write_err_ready = err_space > SPACE_W'(CREDITS) + SPACE_W'(w_err_q);

  // Queue a pointer error with its damaged pointers, which leave one entry each. A hit that finds
  // damaged pointers logs nothing here, because its drop reports them when it removes the block.
  always_comb begin
    err_push = {write_err_valid && write_err_ready, w_err_q};
    err_push_data[0].report = w_err_data_q;
    err_push_data[0].bad = w_pointer_error_q ? w_leak_q : '0;
    err_push_data[1].report = write_err;
    err_push_data[1].bad = '0;
  end

  zf_tag_pipe_fifo #(
      .T     (zf_tp_err_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(2)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (err_push),
      .push_data(err_push_data),
      .pop_valid(err_head_valid),
      .pop_ready(err_head_pop),
      .pop_data (err_head),
      .space    (err_space)
  );

  // Send the lowest damaged pointer not yet logged, and pop after the last one
  assign err_left = err_head.bad & ~err_sent_q;
  assign err_next = err_left & (err_left - SEGS_PER_BLOCK'(1));
  assign err_head_pop = ctrl.errlog_ready && err_next == '0;

  always_comb begin
    ctrl.errlog = err_head.report;
    for (int i = SEGS_PER_BLOCK - 1; i >= 0; i--) begin
      if (err_left[i]) ctrl.errlog.detail = ERR_DETAIL_W'(i);
    end
  end
  assign ctrl.errlog_valid = err_head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) err_sent_q <= '0;
    else if (err_head_valid && ctrl.errlog_ready) begin
      err_sent_q <= (err_next == '0) ? '0 : err_head.bad & ~err_next;
    end
  end

  // Count every pointer entry as it leaves, one a cycle. The flop keeps the log's output off the
  // counter adder.
  always_ff @(posedge clk) begin
    if (!rst_n) pointer_sent_q <= 1'b0;
    else pointer_sent_q <= err_head_valid && ctrl.errlog_ready && err_left != '0;
  end

  always_comb begin
    replay_push = {drop_valid && drop_ready, s4_drop, w_replay_q};
    replay_push_data = {drop_op, s4_drop_op, w_replay_op_q};
  end

  // Drops take only the room left over by the operations in flight
  assign drop_ready = replay_space > SPACE_W'(CREDITS) + SPACE_W'(w_replay_q);

  zf_tag_pipe_fifo #(
      .T     (zf_tp_op_t),
      .DEPTH (2 * OUT_DEPTH),
      .PUSHES(3)
  ) u_replay_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl.cmd.reinit),
      .push     (replay_push),
      .push_data(replay_push_data),
      .pop_valid(replay_valid),
      .pop_ready(replay_pop),
      .pop_data (replay_head),
      .space    (replay_space)
  );

  zf_tag_pipe_fifo #(
      .T           (zf_tp_job_t),
      .DEPTH       (2 * OUT_DEPTH),
      .PUSHES      (3),
      .BYPASS      (1'b1),
      .BYPASS_PORTS(3'b001)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (job_push),
      .push_data(job_push_data),
      .pop_valid(job_valid),
      .pop_ready(job_ready),
      .pop_data (job_head),
      .space    (job_space)
  );


  assign job_queue_empty = job_space == SPACE_W'(2 * OUT_DEPTH);
  assign ctx_job_push = ctx_job;
  assign answer_push = ctx_pop && ctx_head.kind == CTX_STORE_BACK;
  assign answer.accepted = ctx_accept;
  assign answer.mshr = miss.open_resp.mshr;

  // Walker, hit slot and hold updates
  assign park_ptrs_valid = s4_park_q;
  assign park_ptrs_dropped = park_bad;
  assign park_bank = s4_bank_q;
  assign side_resp = ctx_pop && ctx_head.kind == CTX_SIDE;
  assign side_bank = ctx_head.bank;
  assign ptr_slot_free = s4_slot_free;
  assign ptr_slot_index = p_job.hit_slot;
  assign open_slot_free = ctx_slot_free;
  assign open_slot_index = ctx_head.job.hit_slot;
  assign hold_set = ctx_pop && ctx_accept && ctx_head.kind inside {CTX_STORE_BACK, CTX_GROWTH};
  assign hold_mshr = miss.open_resp.mshr;
  assign hold_id = ctx_head.tag_id;
  assign open_pending = ctx_valid;

  // Hit jobs still on their way to the data unit
  assign jobs_pending = t_hit_q || s4_hit_q || ctx_space != SPACE_W'(2 * OUT_DEPTH) ||
      job_space != SPACE_W'(2 * OUT_DEPTH);

  // Nothing waits to leave, so a whole-slice reinitialization loses no release
  assign queues_empty = open_space == SPACE_W'(2 * OUT_DEPTH) &&
      complete_space == SPACE_W'(2 * OUT_DEPTH) && repl_space == SPACE_W'(2 * OUT_DEPTH) &&
      install_space == SPACE_W'(2 * OUT_DEPTH) && start_space == SPACE_W'(2 * OUT_DEPTH) &&
      commit_space == SPACE_W'(2 * OUT_DEPTH) && node_free_space == SPACE_W'(2 * OUT_DEPTH) &&
      free_space == SPACE_W'(2 * OUT_DEPTH) && err_space == SPACE_W'(2 * OUT_DEPTH) &&
      job_space == SPACE_W'(2 * OUT_DEPTH) && !t_hit_q && !t_park_q && !s4_hit_q && !s4_park_q &&
      !w_complete_q && !s4_complete_q && !w_replay_q && !w_err_q;

endmodule
