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
  zf_recomp_slot_t                     queue_slot;
  logic            [      LEVEL_W-1:0] queue_level;
  logic                                pop;
  logic                                job_idle;
  logic                                hold;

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
  zf_block_addr_t                      damaged_block;
  zf_seg_ptr_t                         damaged_ptr;
  logic                                errlog_valid_q;
  zf_err_event_t                       errlog_q;
  zf_count_steps_t                     count_q;
  logic                                init_done_q;

  // Queue offers only while compression is on and no whole-slice operation runs
  assign offer.offer_ready = 1'b1;
  assign offer_fire = offer.offer_valid;
  assign accept_offer = offer_fire && ctrl.cfg.comp_enable && !ctrl.cmd.drain;
  assign dropped = accept_offer && queue_full;
  assign queue_flush = ctrl.cmd.drain || ctrl.cmd.reinit;
  assign hold = ctrl.cmd.pause || ctrl.cmd.drain || ctrl.cmd.reinit;

  zf_recomp_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (queue_flush),
      .push       (accept_offer),
      .push_tag_id(offer.offer.tag_id),
      .full       (queue_full),
      .pop        (pop),
      .empty      (queue_empty),
      .head_tag_id(queue_tag_id),
      .head_slot  (queue_slot),
      .level      (queue_level)
  );

  zf_recomp_job u_job (
      .clk           (clk),
      .rst_n         (rst_n),
      .comp_enable   (ctrl.cfg.comp_enable),
      .hold          (hold),
      .queue_empty   (queue_empty),
      .queue_tag_id  (queue_tag_id),
      .queue_slot    (queue_slot),
      .pop           (pop),
      .idle          (job_idle),
      .recomp        (recomp),
      .data          (data),
      .alloc         (alloc),
      .comp_in_valid (comp_in_valid),
      .comp_in_ready (comp_in_ready),
      .comp_in_data  (comp_in_data),
      .comp_in_job   (comp_in_job),
      .comp_out_valid(comp_out_valid),
      .comp_out_ready(comp_out_ready),
      .comp_out_size (comp_out_size),
      .comp_out_image(comp_out_image),
      .started       (started),
      .skipped       (skipped),
      .committed     (committed),
      .aborted       (aborted),
      .damaged       (damaged),
      .damaged_block (damaged_block),
      .damaged_ptr   (damaged_ptr),
      .damage_busy   (errlog_valid_q)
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

  // Report damaged raw data
  always_ff @(posedge clk) begin
    if (!rst_n) errlog_valid_q <= 1'b0;
    else if (damaged) errlog_valid_q <= 1'b1;
    else if (ctrl.errlog_ready) errlog_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (damaged) begin
      errlog_q.kind   <= ERR_DATA_UNCORRECTABLE;
      errlog_q.source <= UNIT_RECOMP;
      errlog_q.detail <= ERR_DETAIL_W'(damaged_ptr);
      errlog_q.addr   <= block_base(damaged_block);
    end
  end

  assign ctrl.errlog_valid = errlog_valid_q;
  assign ctrl.errlog = errlog_q;

  // Count events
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
    ctrl.status.drained = queue_empty && job_idle && !errlog_valid_q;
    ctrl.status.paused = ctrl.cmd.pause && job_idle;
  end

endmodule
