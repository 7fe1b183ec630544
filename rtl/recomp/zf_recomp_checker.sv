// Recompression controller checks

module zf_recomp_checker
  import zf_pkg::*;
#(
    localparam int unsigned LEVEL_W = $clog2(RECOMP_QUEUE + 1),
    localparam int unsigned JOBS    = RECOMP_JOBS,
    localparam int unsigned BEATS   = BLOCK_BYTES * 8 / CODEC_BEAT_W,
    localparam int unsigned BEAT_W  = $clog2(BEATS + 2),
    localparam int unsigned OPEN_W  = $clog2(JOBS + 1),
    localparam int unsigned COMMANDS_W = SEG_COUNT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Queue
    input logic               offer_ready,
    input logic               accept_offer,
    input logic               queue_flush,
    input logic               queue_full,
    input logic               queue_empty,
    input logic [LEVEL_W-1:0] queue_level,
    input logic               pop,
    input logic               start_load,
    input logic               comp_enable,
    input logic               hold,
    input logic               drained,
    input logic               paused,
    input logic               cancel,

    // Tag pipeline
    input logic             start_valid,
    input logic             start_ready,
    input zf_recomp_slot_t  start_slot,
    input logic             start_resp_valid,
    input logic             start_resp_ready,
    input zf_recomp_slot_t  start_resp_slot,
    input zf_start_status_e start_resp_status,
    input logic             commit_valid,
    input logic             commit_ready,
    input zf_recomp_slot_t  commit_slot,
    input zf_recomp_slot_t  commit_queued,
    input logic             commit_cancel,
    input zf_size_t         commit_size,
    input zf_seg_ptrs_t     commit_ptrs,
    input logic             read_skipped,
    input zf_recomp_slot_t  read_job,
    input logic             commit_resp_valid,
    input logic             commit_resp_ready,
    input zf_recomp_slot_t  commit_resp_slot,

    // Data port and allocator
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input logic                           cmd_write,
    input zf_data_id_t                    cmd_id,
    input logic                           rsp_valid,
    input logic                           rsp_ready,
    input logic                           rsp_write,
    input zf_data_id_t                    rsp_id,
    input logic                           reserve_valid,
    input logic                           reserve_ready,
    input zf_reserve_t                    reserve,
    input logic                           grant_valid,
    input logic                           grant_ready,
    input logic                           grant_granted,
    input logic         [SEG_COUNT_W-1:0] grant_count,
    input zf_seg_ptrs_t                   grant_ptrs,

    // Compressor
    input logic            comp_in_valid,
    input logic            comp_in_ready,
    input zf_codec_job_t   comp_in_job,
    input logic            comp_out_valid,
    input logic            comp_out_ready,
    input zf_size_t        comp_out_size,
    input zf_codec_job_t   comp_out_job,
    input zf_recomp_slot_t result_job,

    // Events
    input logic         started,
    input logic         skipped,
    input logic         committed,
    input logic         aborted,
    input logic         errlog_valid,
    input zf_err_kind_e errlog_kind,
    input zf_unit_e     errlog_source
);

  typedef struct packed {
    zf_recomp_slot_t job;
    zf_seg_idx_t     seg;
  } port_id_t;

  // Per job: start sent, accepted, result taken, image granted, commit sent
  logic            [  JOBS-1:0]                 open_q;
  logic            [  JOBS-1:0]                 accepted_q;
  logic            [  JOBS-1:0]                 result_q;
  logic            [  JOBS-1:0]                 granted_q;
  logic            [  JOBS-1:0]                 commit_sent_q;
  logic            [  JOBS-1:0]                 skipped_q;
  zf_size_t        [  JOBS-1:0]                 result_size_q;
  zf_size_t        [  JOBS-1:0]                 granted_size_q;
  zf_seg_ptrs_t    [  JOBS-1:0]                 granted_ptrs_q;
  logic            [  JOBS-1:0][    BEAT_W-1:0] beats_q;
  logic            [  JOBS-1:0][COMMANDS_W-1:0] writes_q;
  logic            [  JOBS-1:0][COMMANDS_W-1:0] reads_q;

  zf_recomp_slot_t                              in_job;
  zf_recomp_slot_t                              out_job;
  port_id_t                                     cmd_port_id;
  port_id_t                                     rsp_port_id;
  logic            [OPEN_W-1:0]                 open_count;
  logic                                         start_fire;
  logic                                         start_resp_fire;
  logic                                         commit_fire;
  logic                                         commit_resp_fire;
  logic                                         grant_fire;
  logic                                         cmd_fire;
  logic                                         rsp_fire;
  int unsigned                                  cmd_job;
  int unsigned                                  rsp_job;

  assign in_job = RECOMP_SLOT_W'(comp_in_job);
  assign out_job = RECOMP_SLOT_W'(comp_out_job);
  assign cmd_port_id = port_id_t'(cmd_id[$bits(port_id_t)-1:0]);
  assign rsp_port_id = port_id_t'(rsp_id[$bits(port_id_t)-1:0]);
  assign start_fire = start_valid && start_ready;
  assign start_resp_fire = start_resp_valid && start_resp_ready;
  assign commit_fire = commit_valid && commit_ready;
  assign commit_resp_fire = commit_resp_valid && commit_resp_ready;
  assign grant_fire = grant_valid && grant_ready;
  assign cmd_fire = cmd_valid && cmd_ready;
  assign rsp_fire = rsp_valid && rsp_ready;
  assign cmd_job = 32'(cmd_port_id.job);
  assign rsp_job = 32'(rsp_port_id.job);

  logic unused;
  assign unused = ^{cmd_id, rsp_id, comp_in_job, comp_out_job, rsp_port_id.seg};

  always_comb begin
    open_count = '0;
    for (int job = 0; job < JOBS; job++) open_count += OPEN_W'(open_q[job]);
  end

  // Follow every job in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      accepted_q <= '0;
      result_q <= '0;
      granted_q <= '0;
      commit_sent_q <= '0;
      skipped_q <= '0;
      beats_q <= '0;
      writes_q <= '0;
      reads_q <= '0;
    end else begin
      if (start_fire) begin
        open_q[start_slot] <= 1'b1;
        accepted_q[start_slot] <= 1'b0;
        result_q[start_slot] <= 1'b0;
        granted_q[start_slot] <= 1'b0;
        commit_sent_q[start_slot] <= 1'b0;
        skipped_q[start_slot] <= 1'b0;
        beats_q[start_slot] <= '0;
      end
      if (start_resp_fire) begin
        if (start_resp_status == START_ACCEPTED) accepted_q[start_resp_slot] <= 1'b1;
        else open_q[start_resp_slot] <= 1'b0;
      end
      if (comp_in_valid && comp_in_ready) beats_q[in_job] <= beats_q[in_job] + 1'b1;
      if (comp_out_valid && comp_out_ready) begin
        result_q[out_job] <= 1'b1;
        result_size_q[out_job] <= comp_out_size;
      end
      if (read_skipped) skipped_q[read_job] <= 1'b1;
      if (grant_fire && grant_granted) begin
        granted_q[result_job] <= 1'b1;
        granted_size_q[result_job] <= zf_size_t'(grant_count);
        granted_ptrs_q[result_job] <= grant_ptrs;
      end
      for (int job = 0; job < JOBS; job++) begin
        writes_q[job] <= writes_q[job] + COMMANDS_W'(cmd_fire && cmd_write && cmd_job == job)
            - COMMANDS_W'(rsp_fire && rsp_write && rsp_job == job);
        reads_q[job] <= reads_q[job] + COMMANDS_W'(cmd_fire && !cmd_write && cmd_job == job)
            - COMMANDS_W'(rsp_fire && !rsp_write && rsp_job == job);
      end
      if (commit_fire) commit_sent_q[commit_slot] <= 1'b1;
      if (commit_resp_fire) open_q[commit_resp_slot] <= 1'b0;
    end
  end

  // Queue bounds and flow
  offer_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) offer_ready)
  else $error("%m: offer_ready low");

  level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= LEVEL_W'(RECOMP_QUEUE))
  else $error("%m: queue level %0d above depth", queue_level);

  full_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_full == (queue_level == LEVEL_W'(RECOMP_QUEUE)))
  else $error("%m: full flag disagrees with the level");

  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !queue_empty && !hold)
  else $error("%m: pop from an empty or held queue");

  push_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_offer && !queue_full && !pop && !queue_flush |=> queue_level == $past(
      queue_level
  ) + 1'b1)
  else $error("%m: accepted offer not queued");

  flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) queue_flush |=> queue_empty)
  else $error("%m: queue not empty after a flush");

  disabled_pop_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !comp_enable |-> !start_load)
  else $error("%m: start loaded for an entry popped with compression off");

  held_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !start_load)
  else $error("%m: start loaded while held");

  drained_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained |-> queue_empty && open_q == '0 && !start_valid)
  else $error("%m: drained reported with work left");

  paused_empty :
  assert property (@(posedge clk) disable iff (!rst_n) paused |-> open_q == '0 && !start_valid)
  else $error("%m: paused reported with work in flight");

  // Jobs in flight
  start_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> !open_q[start_slot])
  else $error("%m: start for job %0d, which is still open", start_slot);

  open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= OPEN_W'(JOBS))
  else $error("%m: %0d jobs open", open_count);

  start_answer_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_resp_fire |-> open_q[start_resp_slot] && !accepted_q[start_resp_slot])
  else $error("%m: start answer for job %0d, which has no start out", start_resp_slot);

  commit_ready_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> accepted_q[commit_slot] &&
      (result_q[commit_slot] || skipped_q[commit_slot]) &&
      !commit_sent_q[commit_slot] && writes_q[commit_slot] == '0 && reads_q[commit_slot] == '0)
  else $error("%m: commit of job %0d before its result and writes", commit_slot);

  // Send the commit of the job at the read side of the commit queue
  commit_slot_queued :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> commit_slot == commit_queued)
  else $error("%m: commit of job %0d while job %0d is queued", commit_slot, commit_queued);

  commit_answer_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_resp_fire |-> commit_sent_q[commit_resp_slot])
  else $error("%m: commit answer for job %0d, which sent no commit", commit_resp_slot);

  start_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(started && skipped))
  else $error("%m: start both accepted and skipped");

  commit_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(committed && aborted))
  else $error("%m: commit both done and aborted");

  // Compressor feed
  feed_accepted_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_in_valid |-> accepted_q[in_job] && beats_q[in_job] < BEAT_W'(BEATS))
  else $error("%m: beat for job %0d, not started or past eight beats", in_job);

  eight_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_out_valid |-> accepted_q[out_job] && !result_q[out_job] &&
      beats_q[out_job] == BEAT_W'(BEATS))
  else $error("%m: result of job %0d after %0d beats", out_job, beats_q[out_job]);

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_out_valid && !comp_out_ready |=> comp_out_valid && $stable(
      comp_out_size
  ) && $stable(
      comp_out_job
  ))
  else $error("%m: compressor result dropped");

  // Data port
  answers_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_ready)
  else $error("%m: data port answer held back");

  read_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_write |-> accepted_q[cmd_port_id.job] && !result_q[cmd_port_id.job])
  else $error("%m: segment read for job %0d out of its read phase", cmd_port_id.job);

  write_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_write |-> granted_q[cmd_port_id.job] &&
      cmd_port_id.seg < SEG_IDX_W'(granted_size_q[cmd_port_id.job]))
  else $error("%m: image write of job %0d without its granted segment", cmd_port_id.job);

  // Jobs passed over in a pause
  skip_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_skipped |-> cancel && accepted_q[read_job] && !skipped_q[read_job] &&
      reads_q[read_job] == '0 && beats_q[read_job] == '0 && !result_q[read_job])
  else $error("%m: job %0d passed over after its reads began", read_job);

  skip_read_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_skipped |-> !(cmd_valid && !cmd_write && cmd_port_id.job == read_job))
  else $error("%m: read of job %0d sent as it was passed over", read_job);

  skip_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && skipped_q[commit_slot] |-> commit_cancel)
  else $error("%m: job %0d passed over but committed", commit_slot);

  no_reserve_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid && cancel |-> $past(reserve_valid && !reserve_ready))
  else $error("%m: reservation offered during a pause");

  skip_seen :
  cover property (@(posedge clk) disable iff (!rst_n) read_skipped);

  // Segments
  reserve_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> result_q[result_job] && !reserve.hold && reserve.count >= 1 &&
      reserve.count <= 3 && zf_size_t'(reserve.count) == result_size_q[result_job])
  else $error("%m: reservation of %0d segments, hold %0b", reserve.count, reserve.hold);

  commit_size_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_cancel |-> commit_size == result_size_q[commit_slot])
  else $error("%m: commit size %0d, compressor gave %0d", commit_size, result_size_q[commit_slot]);

  commit_segments :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_cancel && commit_size != '0 && commit_size != SIZE_RAW
      |-> granted_q[commit_slot] && granted_size_q[commit_slot] == commit_size &&
      commit_ptrs == granted_ptrs_q[commit_slot])
  else $error("%m: compressed commit of job %0d without its segments", commit_slot);

  // Error reports
  errlog_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      errlog_valid |-> errlog_kind == ERR_DATA_UNCORRECTABLE && errlog_source == UNIT_RECOMP)
  else $error("%m: error report of kind %0d", errlog_kind);

  overlap_seen :
  cover property (@(posedge clk) disable iff (!rst_n) open_count >= OPEN_W'(4));

  abort_seen :
  cover property (@(posedge clk) disable iff (!rst_n) aborted);

  commit_seen :
  cover property (@(posedge clk) disable iff (!rst_n) committed);

  drop_seen :
  cover property (@(posedge clk) disable iff (!rst_n) accept_offer && queue_full);

endmodule
