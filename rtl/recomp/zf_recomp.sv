// Recompression controller

module zf_recomp
  import zf_pkg::*;
#(
    localparam int unsigned LEVEL_W = $clog2(RECOMP_QUEUE + 1)
) (
    input logic clk,
    input logic rst_n,

    zf_offer_if.recomp     offer,
    zf_recomp_if.recomp    recomp,
    zf_data_port_if.client data,
    zf_alloc_if.client     alloc,
    zf_ctrl_if.unit        ctrl
);

  // Queue
  logic                                offer_fire;
  logic                                accept_offer;
  logic                                queue_full;
  logic                                queue_empty;
  logic                                queue_flush;
  zf_tag_id_t                          queue_tag_id;
  zf_tag_t                             queue_tag;
  logic            [      LEVEL_W-1:0] queue_level;
  logic                                pop;
  logic                                start_load;
  logic                                hold;
  logic                                cancel;

  // Job steps
  logic                                jobs_idle;
  logic                                feed_idle;
  logic                                result_idle;
  logic                                result_active;
  logic                                read_valid;
  zf_recomp_slot_t                     read_job;
  zf_seg_ptrs_t                        read_ptrs;
  logic                                read_taken;
  logic                                read_skipped;
  logic                                damage_valid;
  zf_recomp_slot_t                     damage_job;
  zf_seg_idx_t                         damage_seg;
  zf_recomp_slot_t                     result_job;
  logic                                result_damaged;
  zf_block_addr_t                      result_block;
  zf_seg_ptr_t                         result_damaged_ptr;
  logic                                result_grant;
  zf_seg_ptrs_t                        result_ptrs;
  logic                                result_close;
  zf_size_t                            result_size;
  logic                                result_cancel;
  logic                                write_valid;
  zf_seg_idx_t                         write_seg;
  zf_seg_ptr_t                         write_ptr;
  zf_seg_data_t                        write_data;
  logic                                write_fire;
  logic                                write_done;
  zf_recomp_slot_t                     write_done_job;

  // Compressor
  logic                                comp_in_valid;
  logic                                comp_in_ready;
  logic            [ CODEC_BEAT_W-1:0] comp_in_data;
  zf_codec_job_t                       comp_in_job;
  logic                                comp_out_valid;
  logic                                comp_out_ready;
  zf_size_t                            comp_out_size;
  logic            [CODEC_IMAGE_W-1:0] comp_out_image;
  zf_codec_job_t                       comp_out_job;

  // Events
  logic                                started;
  logic                                skipped;
  logic                                committed;
  logic                                aborted;
  logic                                dropped;
  logic                                damaged;
  logic                                errlog_valid_q;
  logic                                errlog_clk;
  zf_err_event_t                       errlog_q;
  zf_count_steps_t                     count_q;
  logic                                init_done_q;

  // Queue offers only while compression is on and no whole-slice operation runs
  assign offer.offer_ready = 1'b1;
  assign offer_fire = offer.offer_valid;
  assign accept_offer = offer_fire && ctrl.cfg.comp_enable && !ctrl.cmd.drain;
  assign dropped = accept_offer && queue_full;
  assign queue_flush = ctrl.cmd.drain || ctrl.cmd.reinit;
  assign hold = ctrl.cmd.pause || ctrl.cmd.defer || ctrl.cmd.drain || ctrl.cmd.reinit;

  // Cancel the jobs that have not yet reserved segments once the slice pauses. The raw
  // block stays valid, and a job left to run can take past the idle window.
  assign cancel = ctrl.cmd.pause;

  zf_recomp_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (queue_flush),
      .push       (accept_offer),
      .push_tag_id(offer.offer.tag_id),
      .push_tag   (offer.offer.tag),
      .full       (queue_full),
      .pop        (pop),
      .empty      (queue_empty),
      .head_tag_id(queue_tag_id),
      .head_tag   (queue_tag),
      .level      (queue_level)
  );

  assign result_active = !result_idle;

  zf_recomp_jobs u_jobs (
      .clk               (clk),
      .rst_n             (rst_n),
      .comp_enable       (ctrl.cfg.comp_enable),
      .hold              (hold),
      .queue_empty       (queue_empty),
      .queue_tag_id      (queue_tag_id),
      .queue_tag         (queue_tag),
      .pop               (pop),
      .start_load        (start_load),
      .idle              (jobs_idle),
      .recomp            (recomp),
      .read_valid        (read_valid),
      .read_job          (read_job),
      .read_ptrs         (read_ptrs),
      .read_taken        (read_taken),
      .read_skipped      (read_skipped),
      .damage_valid      (damage_valid),
      .damage_job        (damage_job),
      .damage_seg        (damage_seg),
      .result_job        (result_job),
      .result_damaged    (result_damaged),
      .result_block      (result_block),
      .result_damaged_ptr(result_damaged_ptr),
      .result_grant      (result_grant),
      .result_ptrs       (result_ptrs),
      .result_close      (result_close),
      .result_size       (result_size),
      .result_cancel     (result_cancel),
      .write_done        (write_done),
      .write_job         (write_done_job),
      .result_active     (result_active),
      .started           (started),
      .skipped           (skipped),
      .committed         (committed),
      .aborted           (aborted)
  );

  zf_recomp_feed u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_valid    (read_valid),
      .read_job      (read_job),
      .read_ptrs     (read_ptrs),
      .read_taken    (read_taken),
      .read_skipped  (read_skipped),
      .read_cancel   (cancel),
      .write_valid   (write_valid),
      .write_job     (result_job),
      .write_seg     (write_seg),
      .write_ptr     (write_ptr),
      .write_data    (write_data),
      .write_fire    (write_fire),
      .write_done    (write_done),
      .write_done_job(write_done_job),
      .damage_valid  (damage_valid),
      .damage_job    (damage_job),
      .damage_seg    (damage_seg),
      .data          (data),
      .comp_in_valid (comp_in_valid),
      .comp_in_ready (comp_in_ready),
      .comp_in_data  (comp_in_data),
      .comp_in_job   (comp_in_job),
      .idle          (feed_idle)
  );

  zf_compressor #(
      .TAG_W(CODEC_JOB_W)
  ) u_compressor (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_in_valid),
      .in_ready (comp_in_ready),
      .in_data  (comp_in_data),
      .in_tag   (comp_in_job),
      .out_valid(comp_out_valid),
      .out_ready(comp_out_ready),
      .out_size (comp_out_size),
      .out_image(comp_out_image),
      .out_tag  (comp_out_job)
  );

  zf_recomp_result u_result (
      .clk           (clk),
      .rst_n         (rst_n),
      .comp_out_valid(comp_out_valid),
      .comp_out_ready(comp_out_ready),
      .comp_out_size (comp_out_size),
      .comp_out_image(comp_out_image),
      .comp_out_job  (RECOMP_SLOT_W'(comp_out_job)),
      .result_job    (result_job),
      .result_damaged(result_damaged),
      .result_grant  (result_grant),
      .result_ptrs   (result_ptrs),
      .result_close  (result_close),
      .result_size   (result_size),
      .result_cancel (result_cancel),
      .alloc         (alloc),
      .write_valid   (write_valid),
      .write_seg     (write_seg),
      .write_ptr     (write_ptr),
      .write_data    (write_data),
      .write_fire    (write_fire),
      .cancel        (cancel),
      .damaged       (damaged),
      .damage_busy   (errlog_valid_q),
      .idle          (result_idle)
  );

  // Report damaged raw data
  always_ff @(posedge clk) begin
    if (!rst_n) errlog_valid_q <= 1'b0;
    else if (damaged) errlog_valid_q <= 1'b1;
    else if (ctrl.errlog_ready) errlog_valid_q <= 1'b0;
  end

  // Gate the error report, which loads only for a damaged result
  zf_clock_gate u_errlog_gate (
      .clk_i        (clk),
      .enable_i     (damaged),
      .test_enable_i(1'b0),
      .clk_o        (errlog_clk)
  );

  always_ff @(posedge errlog_clk) begin
    if (damaged) begin
      errlog_q.kind   <= ERR_DATA_UNCORRECTABLE;
      errlog_q.source <= UNIT_RECOMP;
      errlog_q.detail <= ERR_DETAIL_W'(result_damaged_ptr);
      errlog_q.addr   <= block_base(result_block);
    end
  end

  assign ctrl.errlog_valid = errlog_valid_q;
  assign ctrl.errlog = errlog_q;

  // Count events. The tag pipeline leaves the start and commit answers to this
  // count, because only the controller sees cancelled commits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= '0;
      count_q[CNT_RECOMP_STARTED] <= COUNT_STEP_W'(started);
      count_q[CNT_RECOMP_COMMITTED] <= COUNT_STEP_W'(committed);
      count_q[CNT_RECOMP_ABORTED] <= COUNT_STEP_W'(aborted);
      count_q[CNT_RECOMP_SKIPPED] <= COUNT_STEP_W'(skipped);
      count_q[CNT_RECOMP_DROPPED] <= COUNT_STEP_W'(dropped);
      count_q[CNT_UNCORRECTABLE_ERRORS] <= COUNT_STEP_W'(damaged);
    end
  end

  assign ctrl.count = count_q;

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= 1'b1;
  end

  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = init_done_q;
    ctrl.status.drained = queue_empty && jobs_idle && feed_idle && result_idle && !errlog_valid_q;
    ctrl.status.paused = ctrl.cmd.pause && jobs_idle && feed_idle && result_idle;
  end

endmodule
