// Recompression controller checks

module zf_recomp_checker
  import zf_pkg::*;
#(
    localparam int unsigned LEVEL_W = $clog2(RECOMP_QUEUE + 1),
    localparam int unsigned BEATS   = BLOCK_BYTES * 8 / CODEC_BEAT_W,
    localparam int unsigned BEAT_W  = $clog2(BEATS + 2)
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
    input logic               comp_enable,
    input logic               hold,
    input logic               drained,

    // Tag pipeline
    input logic            start_valid,
    input zf_recomp_slot_t start_slot,
    input logic            start_resp_valid,
    input logic            start_resp_ready,
    input zf_recomp_slot_t start_resp_slot,
    input logic            commit_valid,
    input zf_recomp_slot_t commit_slot,
    input logic            commit_cancel,
    input zf_size_t        commit_size,
    input logic            commit_resp_valid,
    input logic            commit_resp_ready,
    input zf_recomp_slot_t commit_resp_slot,

    // Data port and allocator
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input logic                          cmd_write,
    input logic                          rsp_valid,
    input logic                          rsp_ready,
    input logic                          rsp_write,
    input logic                          reserve_valid,
    input zf_reserve_t                   reserve,
    input logic                          grant_valid,
    input logic                          grant_ready,
    input logic                          grant_granted,
    input logic        [SEG_COUNT_W-1:0] grant_count,

    // Compressor
    input logic          comp_in_valid,
    input logic          comp_in_ready,
    input logic          comp_out_valid,
    input logic          comp_out_ready,
    input zf_size_t      comp_out_size,
    input zf_codec_job_t comp_out_job,

    // Events
    input logic         started,
    input logic         skipped,
    input logic         committed,
    input logic         aborted,
    input logic         errlog_valid,
    input zf_err_kind_e errlog_kind,
    input zf_unit_e     errlog_source
);

  logic                     job_q;
  logic                     granted_q;
  zf_size_t                 granted_size_q;
  zf_size_t                 result_size_q;
  logic                     result_q;
  logic     [   BEAT_W-1:0] beats_q;
  logic     [SEG_COUNT_W:0] cmds_q;

  // Follow the job in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q     <= 1'b0;
      granted_q <= 1'b0;
      result_q  <= 1'b0;
      beats_q   <= '0;
      cmds_q    <= '0;
    end else begin
      if (started) begin
        job_q     <= 1'b1;
        granted_q <= 1'b0;
        result_q  <= 1'b0;
        beats_q   <= '0;
      end
      if (committed || aborted) job_q <= 1'b0;
      if (comp_in_valid && comp_in_ready) beats_q <= beats_q + 1'b1;
      if (comp_out_valid && !result_q) begin
        result_q      <= 1'b1;
        result_size_q <= comp_out_size;
      end
      if (grant_valid && grant_ready && grant_granted) begin
        granted_q      <= 1'b1;
        granted_size_q <= zf_size_t'(grant_count);
      end
      cmds_q <= cmds_q + (SEG_COUNT_W + 1)'(cmd_valid && cmd_ready)
          - (SEG_COUNT_W + 1)'(rsp_valid && rsp_ready);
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
  assert property (@(posedge clk) disable iff (!rst_n) pop && !comp_enable |=> !start_valid)
  else $error("%m: start sent for an entry popped with compression off");

  drained_empty :
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> queue_empty && !job_q)
  else $error("%m: drained reported with work left");

  // One job at a time
  single_job :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> !job_q)
  else $error("%m: second job started");

  start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !job_q && !commit_valid)
  else $error("%m: start sent with a job in flight");

  commit_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> job_q && result_q)
  else $error("%m: commit without a started job and its result");

  start_answer_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_resp_valid && start_resp_ready |-> start_resp_slot == start_slot)
  else $error("%m: start answer for slot %0d, sent %0d", start_resp_slot, start_slot);

  commit_answer_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_resp_valid && commit_resp_ready |-> commit_resp_slot == commit_slot)
  else $error("%m: commit answer for slot %0d, sent %0d", commit_resp_slot, commit_slot);

  events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {started, skipped, committed, aborted}
  ))
  else $error("%m: more than one job event in a cycle");

  // Compressor feed
  eight_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_out_valid && job_q |-> beats_q == BEAT_W'(BEATS))
  else $error("%m: result after %0d beats", beats_q);

  beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) comp_in_valid |-> beats_q < BEAT_W'(BEATS))
  else $error("%m: more than eight beats for one block");

  result_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_out_valid |-> comp_out_job == zf_codec_job_t'(start_slot))
  else $error("%m: compressor result for another job");

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_out_valid && !comp_out_ready |=> comp_out_valid && $stable(
      comp_out_size
  ))
  else $error("%m: compressor result dropped");

  // Segments
  reserve_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> !reserve.hold && reserve.count >= 1 && reserve.count <= 3
      && zf_size_t'(reserve.count) == result_size_q)
  else $error("%m: reservation of %0d segments, hold %0b", reserve.count, reserve.hold);

  write_granted :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_write |-> granted_q)
  else $error("%m: image write without granted segments");

  commit_size_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_cancel |-> commit_size == result_size_q)
  else $error("%m: commit size %0d, compressor gave %0d", commit_size, result_size_q);

  commit_segments :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_cancel && commit_size != '0 && commit_size != SIZE_RAW
      |-> granted_q && granted_size_q == commit_size)
  else $error("%m: compressed commit without its segments");

  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cmds_q <= (SEG_COUNT_W + 1)'(SEGS_PER_BLOCK))
  else $error("%m: %0d segment commands outstanding", cmds_q);

  commit_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> cmds_q == '0)
  else $error("%m: commit with segment commands outstanding");

  rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready |-> rsp_write == granted_q)
  else $error("%m: response kind does not match the phase");

  // Error reports
  errlog_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      errlog_valid |-> errlog_kind == ERR_DATA_UNCORRECTABLE && errlog_source == UNIT_RECOMP)
  else $error("%m: error report of kind %0d", errlog_kind);

  abort_seen :
  cover property (@(posedge clk) disable iff (!rst_n) aborted);

  commit_seen :
  cover property (@(posedge clk) disable iff (!rst_n) committed);

  drop_seen :
  cover property (@(posedge clk) disable iff (!rst_n) accept_offer && queue_full);

endmodule
