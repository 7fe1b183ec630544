// Memory-side store

module zf_mem_store
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // Block transfers from the miss engine
           zf_xfer_if.memory                  xfer,
    // Control, status and the metadata write-back
           zf_ctrl_if.unit                    ctrl,
           zf_maint_if.unit                   store_maint,
    // Downstream AXI4 master
    output logic             [ DOWN_ID_W-1:0] m_axi_awid,
    output zf_addr_t                          m_axi_awaddr,
    output logic             [           7:0] m_axi_awlen,
    output logic             [           2:0] m_axi_awsize,
    output logic             [           1:0] m_axi_awburst,
    output logic                              m_axi_awlock,
    output logic             [           3:0] m_axi_awcache,
    output logic             [           2:0] m_axi_awprot,
    output logic             [           3:0] m_axi_awqos,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic             [AXI_DATA_W-1:0] m_axi_wdata,
    output logic             [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic             [ DOWN_ID_W-1:0] m_axi_bid,
    input  logic             [           1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    output logic             [ DOWN_ID_W-1:0] m_axi_arid,
    output zf_addr_t                          m_axi_araddr,
    output logic             [           7:0] m_axi_arlen,
    output logic             [           2:0] m_axi_arsize,
    output logic             [           1:0] m_axi_arburst,
    output logic                              m_axi_arlock,
    output logic             [           3:0] m_axi_arcache,
    output logic             [           2:0] m_axi_arprot,
    output logic             [           3:0] m_axi_arqos,
    output logic                              m_axi_arvalid,
    input  logic                              m_axi_arready,
    input  logic             [ DOWN_ID_W-1:0] m_axi_rid,
    input  logic             [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic             [           1:0] m_axi_rresp,
    input  logic                              m_axi_rlast,
    input  logic                              m_axi_rvalid,
    output logic                              m_axi_rready
);

  // Controls and requests this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  zf_ctrl_cmd_t   unused_cmd;
  zf_maint_cmd_t  unused_maint;
  zf_xfer_wdata_t unused_wdata;
  logic           unused_comp_enable;
  assign unused_cmd = ctrl.cmd;
  assign unused_maint = store_maint.maint;
  assign unused_wdata = xfer.wdata;
  assign unused_comp_enable = ctrl.cfg.comp_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // Metadata responses from the AXI master
  logic                         meta_r_valid;
  logic         [DOWN_ID_W-1:0] meta_r_id;
  zf_seg_data_t                 meta_r_data;
  logic                         meta_r_error;
  logic                         meta_b_valid;
  logic         [DOWN_ID_W-1:0] meta_b_id;
  logic                         meta_b_error;

  // SMT clear on the first enable after reset
  logic                         cleared_q;
  logic                         clear_start;
  logic                         clear_busy;
  logic                         md_init_done;

  assign clear_start = ctrl.cfg.enable && !cleared_q && md_init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) cleared_q <= 1'b0;
    else if (clear_start) cleared_q <= 1'b1;
  end

  // Heap limit in segments from the heap base
  zf_run_t            limit_q;
  logic    [ADDR_W:0] heap_span;

  assign heap_span = {1'b0, ctrl.cfg.heap_limit} - {1'b0, ctrl.cfg.heap_base};

  always_ff @(posedge clk) begin
    limit_q <= heap_span[ADDR_W] ? '0 : heap_span[RUN_W+4:5];
  end

  // Metadata cache
  logic         md_lookup;
  zf_line_num_t md_lookup_line;
  logic         md_result_valid;
  logic         md_result_hit;
  zf_md_way_t   md_result_way;
  zf_md_way_t   md_result_victim;
  zf_md_row_t   md_result_row;
  logic         md_result_corrected;
  logic         md_result_damaged;
  logic         md_data_read;
  zf_md_set_t   md_data_set;
  zf_md_way_t   md_data_way;
  logic         md_data_valid;
  zf_smt_line_t md_data_line;
  logic         md_data_corrected;
  logic         md_data_damaged;
  logic         md_write;
  logic         md_write_data;
  zf_md_set_t   md_write_set;
  zf_md_way_t   md_write_way;
  zf_md_row_t   md_write_row;
  zf_smt_line_t md_write_line;
  logic         md_touch;
  zf_md_set_t   md_touch_set;
  zf_md_way_t   md_touch_way;

  zf_mem_store_mdcache u_mdcache (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (md_init_done),
      .lookup_valid    (md_lookup),
      .lookup_line     (md_lookup_line),
      .result_valid    (md_result_valid),
      .result_hit      (md_result_hit),
      .result_way      (md_result_way),
      .result_victim   (md_result_victim),
      .result_row      (md_result_row),
      .result_corrected(md_result_corrected),
      .result_damaged  (md_result_damaged),
      .data_read       (md_data_read),
      .data_set        (md_data_set),
      .data_way        (md_data_way),
      .data_valid      (md_data_valid),
      .data_line       (md_data_line),
      .data_corrected  (md_data_corrected),
      .data_damaged    (md_data_damaged),
      .write_valid     (md_write),
      .write_data      (md_write_data),
      .write_set       (md_write_set),
      .write_way       (md_write_way),
      .write_row       (md_write_row),
      .write_line      (md_write_line),
      .touch_valid     (md_touch),
      .touch_set       (md_touch_set),
      .touch_way       (md_touch_way)
  );

  // Run allocator
  logic         run_valid;
  logic         run_ready;
  logic         run_take;
  zf_cap_t      run_capacity;
  zf_run_t      run_base;
  logic         run_done;
  logic         run_ok;
  zf_run_t      run_result;
  logic         spill_valid;
  logic         spill_ready;
  zf_addr_t     spill_addr;
  zf_seg_data_t spill_data;
  logic         spill_done;
  logic         refill_valid;
  logic         refill_ready;
  zf_addr_t     refill_addr;
  logic         refill_done;
  logic         refill_error;
  zf_run_t      bump;
  logic         runs_busy;

  zf_mem_store_runs u_runs (
      .clk         (clk),
      .rst_n       (rst_n),
      .stack_base  (ctrl.cfg.stack_base),
      .smt_size    (ctrl.cfg.smt_size),
      .limit       (limit_q),
      .clear       (clear_start),
      .op_valid    (run_valid),
      .op_ready    (run_ready),
      .op_take     (run_take),
      .op_capacity (run_capacity),
      .op_base     (run_base),
      .done_valid  (run_done),
      .done_ok     (run_ok),
      .done_base   (run_result),
      .spill_valid (spill_valid),
      .spill_ready (spill_ready),
      .spill_addr  (spill_addr),
      .spill_data  (spill_data),
      .spill_done  (spill_done),
      .refill_valid(refill_valid),
      .refill_ready(refill_ready),
      .refill_addr (refill_addr),
      .refill_done (refill_done),
      .refill_error(refill_error),
      .refill_data (meta_r_data),
      .bump        (bump),
      .busy        (runs_busy)
  );

  // Bump pointer is kept for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  zf_run_t unused_bump;
  assign unused_bump = bump;
  /* verilator lint_on UNUSEDSIGNAL */

  // SMT clear
  logic                     clear_wr_valid;
  logic                     clear_wr_ready;
  logic     [DOWN_ID_W-1:0] clear_wr_id;
  zf_addr_t                 clear_wr_addr;
  logic                     clear_error;

  zf_mem_store_clear u_clear (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (clear_start),
      .smt_base(ctrl.cfg.smt_base),
      .smt_size(ctrl.cfg.smt_size),
      .wr_valid(clear_wr_valid),
      .wr_ready(clear_wr_ready),
      .wr_id   (clear_wr_id),
      .wr_addr (clear_wr_addr),
      .b_valid (meta_b_valid),
      .b_id    (meta_b_id),
      .b_error (meta_b_error),
      .error   (clear_error),
      .busy    (clear_busy)
  );

  // Sequencer
  logic                                seq_rd_valid;
  logic                                seq_rd_ready;
  logic           [     DOWN_ID_W-1:0] seq_rd_id;
  zf_addr_t                            seq_rd_addr;
  logic           [     SEG_IDX_W-1:0] seq_rd_len;
  logic                                seq_rd_track;
  logic                                seq_wr_valid;
  logic                                seq_wr_ready;
  logic           [     DOWN_ID_W-1:0] seq_wr_id;
  zf_addr_t                            seq_wr_addr;
  logic           [     SEG_IDX_W-1:0] seq_wr_len;
  zf_seg_data_t   [SEGS_PER_BLOCK-1:0] seq_wr_data;
  logic                                seq_wr_track;
  zf_run_t                             check_base;
  zf_run_t                             check_end;
  logic                                check_write;
  zf_block_addr_t                      track_block;
  logic                                hazard;
  logic                                tracked_any;
  logic                                local_r_valid;
  logic                                local_r_ready;
  zf_xfer_rdata_t                      local_r;
  logic                                local_b_valid;
  logic                                local_b_ready;
  zf_xfer_wresp_t                      local_b;
  logic                                seq_event_valid;
  zf_err_kind_e                        seq_event_kind;
  zf_addr_t                            seq_event_addr;
  logic                                count_hit;
  logic                                count_miss;
  logic                                count_exhausted;
  logic                                count_corrected;
  logic                                count_uncorrectable;
  logic                                heap_wait;
  logic                                seq_idle;
  logic                                flush_done;
  logic                                flush_error;

  zf_mem_store_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .enabled            (cleared_q && !clear_busy),
      .smt_base           (ctrl.cfg.smt_base),
      .heap_base          (ctrl.cfg.heap_base),
      .heap_limit         (ctrl.cfg.heap_limit),
      .req_valid          (xfer.req_valid),
      .req_ready          (xfer.req_ready),
      .req                (xfer.req),
      .wdata_valid        (xfer.wdata_valid),
      .wdata_ready        (xfer.wdata_ready),
      .wdata              (xfer.wdata),
      .flush_valid        (store_maint.maint_valid),
      .flush_ready        (store_maint.maint_ready),
      .flush_done         (flush_done),
      .flush_done_ready   (store_maint.maint_done_ready),
      .flush_error        (flush_error),
      .md_lookup          (md_lookup),
      .md_lookup_line     (md_lookup_line),
      .md_result_valid    (md_result_valid),
      .md_result_hit      (md_result_hit),
      .md_result_way      (md_result_way),
      .md_result_victim   (md_result_victim),
      .md_result_row      (md_result_row),
      .md_result_corrected(md_result_corrected),
      .md_result_damaged  (md_result_damaged),
      .md_data_read       (md_data_read),
      .md_data_set        (md_data_set),
      .md_data_way        (md_data_way),
      .md_data_valid      (md_data_valid),
      .md_data_line       (md_data_line),
      .md_data_corrected  (md_data_corrected),
      .md_data_damaged    (md_data_damaged),
      .md_write           (md_write),
      .md_write_data      (md_write_data),
      .md_write_set       (md_write_set),
      .md_write_way       (md_write_way),
      .md_write_row       (md_write_row),
      .md_write_line      (md_write_line),
      .md_touch           (md_touch),
      .md_touch_set       (md_touch_set),
      .md_touch_way       (md_touch_way),
      .run_valid          (run_valid),
      .run_ready          (run_ready),
      .run_take           (run_take),
      .run_capacity       (run_capacity),
      .run_base           (run_base),
      .run_done           (run_done),
      .run_ok             (run_ok),
      .run_result         (run_result),
      .rd_valid           (seq_rd_valid),
      .rd_ready           (seq_rd_ready),
      .rd_id              (seq_rd_id),
      .rd_addr            (seq_rd_addr),
      .rd_len             (seq_rd_len),
      .rd_track           (seq_rd_track),
      .wr_valid           (seq_wr_valid),
      .wr_ready           (seq_wr_ready),
      .wr_id              (seq_wr_id),
      .wr_addr            (seq_wr_addr),
      .wr_len             (seq_wr_len),
      .wr_data            (seq_wr_data),
      .wr_track           (seq_wr_track),
      .check_base         (check_base),
      .check_end          (check_end),
      .check_write        (check_write),
      .track_block        (track_block),
      .hazard             (hazard),
      .meta_r_valid       (meta_r_valid),
      .meta_r_id          (meta_r_id),
      .meta_r_data        (meta_r_data),
      .meta_r_error       (meta_r_error),
      .meta_b_valid       (meta_b_valid),
      .meta_b_id          (meta_b_id),
      .meta_b_error       (meta_b_error),
      .local_r_valid      (local_r_valid),
      .local_r_ready      (local_r_ready),
      .local_r            (local_r),
      .local_b_valid      (local_b_valid),
      .local_b_ready      (local_b_ready),
      .local_b            (local_b),
      .event_valid        (seq_event_valid),
      .event_kind         (seq_event_kind),
      .event_addr         (seq_event_addr),
      .count_hit          (count_hit),
      .count_miss         (count_miss),
      .count_exhausted    (count_exhausted),
      .count_corrected    (count_corrected),
      .count_uncorrectable(count_uncorrectable),
      .heap_wait          (heap_wait),
      .idle               (seq_idle)
  );

  // Downstream command sources: stack beats while the allocator runs, the
  // clear before any request, the sequencer otherwise
  logic                              rd_valid;
  logic                              rd_ready;
  logic         [     DOWN_ID_W-1:0] rd_id;
  zf_addr_t                          rd_addr;
  logic         [     SEG_IDX_W-1:0] rd_len;
  logic                              wr_valid;
  logic                              wr_ready;
  logic         [     DOWN_ID_W-1:0] wr_id;
  zf_addr_t                          wr_addr;
  logic         [     SEG_IDX_W-1:0] wr_len;
  zf_seg_data_t [SEGS_PER_BLOCK-1:0] wr_data;
  logic                              wr_track;

  always_comb begin
    rd_valid = seq_rd_valid;
    rd_id = seq_rd_id;
    rd_addr = seq_rd_addr;
    rd_len = seq_rd_len;
    refill_ready = 1'b0;
    seq_rd_ready = rd_ready;
    if (refill_valid) begin
      rd_valid = 1'b1;
      rd_id = ID_STACK;
      rd_addr = refill_addr;
      rd_len = '0;
      refill_ready = rd_ready;
      seq_rd_ready = 1'b0;
    end
  end

  always_comb begin
    wr_valid = seq_wr_valid;
    wr_id = seq_wr_id;
    wr_addr = seq_wr_addr;
    wr_len = seq_wr_len;
    wr_data = seq_wr_data;
    wr_track = seq_wr_track;
    clear_wr_ready = 1'b0;
    spill_ready = 1'b0;
    seq_wr_ready = wr_ready;
    if (clear_busy) begin
      wr_valid = clear_wr_valid;
      wr_id = clear_wr_id;
      wr_addr = clear_wr_addr;
      wr_len = '0;
      wr_data = '0;
      wr_track = 1'b0;
      clear_wr_ready = wr_ready;
      seq_wr_ready = 1'b0;
    end else if (spill_valid) begin
      wr_valid = 1'b1;
      wr_id = ID_STACK;
      wr_addr = spill_addr;
      wr_len = '0;
      wr_data = '0;
      wr_data[0] = spill_data;
      wr_track = 1'b0;
      spill_ready = wr_ready;
      seq_wr_ready = 1'b0;
    end
  end

  assign refill_done  = meta_r_valid && meta_r_id == ID_STACK;
  assign refill_error = meta_r_error;
  assign spill_done   = meta_b_valid && meta_b_id == ID_STACK;

  // AXI master
  logic           read_fail;
  zf_block_addr_t read_fail_block;
  logic           write_fail;
  zf_block_addr_t write_fail_block;

  zf_mem_store_axi u_axi (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_id           (rd_id),
      .rd_addr         (rd_addr),
      .rd_len          (rd_len),
      .rd_track        (seq_rd_track && !refill_valid),
      .rd_base         (check_base),
      .rd_end          (check_end),
      .rd_block        (track_block),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_id           (wr_id),
      .wr_addr         (wr_addr),
      .wr_len          (wr_len),
      .wr_data         (wr_data),
      .wr_track        (wr_track),
      .wr_base         (check_base),
      .wr_end          (check_end),
      .wr_block        (track_block),
      .check_base      (check_base),
      .check_end       (check_end),
      .check_write     (check_write),
      .hazard          (hazard),
      .tracked_any     (tracked_any),
      .meta_r_valid    (meta_r_valid),
      .meta_r_id       (meta_r_id),
      .meta_r_data     (meta_r_data),
      .meta_r_error    (meta_r_error),
      .meta_b_valid    (meta_b_valid),
      .meta_b_id       (meta_b_id),
      .meta_b_error    (meta_b_error),
      .xfer_r_valid    (xfer.rdata_valid),
      .xfer_r_ready    (xfer.rdata_ready),
      .xfer_r          (xfer.rdata),
      .xfer_b_valid    (xfer.wresp_valid),
      .xfer_b_ready    (xfer.wresp_ready),
      .xfer_b          (xfer.wresp),
      .local_r_valid   (local_r_valid),
      .local_r_ready   (local_r_ready),
      .local_r         (local_r),
      .local_b_valid   (local_b_valid),
      .local_b_ready   (local_b_ready),
      .local_b         (local_b),
      .read_fail       (read_fail),
      .read_fail_block (read_fail_block),
      .write_fail      (write_fail),
      .write_fail_block(write_fail_block),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  // Error log
  zf_mem_store_events u_events (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_valid       (seq_event_valid),
      .seq_kind        (seq_event_kind),
      .seq_addr        (seq_event_addr),
      .read_fail       (read_fail),
      .read_fail_block (read_fail_block),
      .write_fail      (write_fail),
      .write_fail_block(write_fail_block),
      .clear_error     (clear_error),
      .smt_base        (ctrl.cfg.smt_base),
      .spill_error     (spill_done && meta_b_error),
      .spill_addr      (spill_addr),
      .refill_error    (refill_done && refill_error),
      .refill_addr     (refill_addr),
      .errlog_valid    (ctrl.errlog_valid),
      .errlog_ready    (ctrl.errlog_ready),
      .errlog          (ctrl.errlog)
  );

  // Counter steps
  always_comb begin
    ctrl.count = '0;
    ctrl.count[CNT_MDCACHE_HITS] = COUNT_STEP_W'(count_hit);
    ctrl.count[CNT_MDCACHE_MISSES] = COUNT_STEP_W'(count_miss);
    ctrl.count[CNT_HEAP_EXHAUSTION] = COUNT_STEP_W'(count_exhausted);
    ctrl.count[CNT_CORRECTED_ERRORS] = COUNT_STEP_W'(count_corrected);
    ctrl.count[CNT_UNCORRECTABLE_ERRORS] = COUNT_STEP_W'(count_uncorrectable);
  end

  // Status
  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = md_init_done && !clear_busy && !clear_start;
    ctrl.status.drained = seq_idle && !runs_busy && !tracked_any && !clear_busy
        && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid;
    ctrl.status.heap_wait = heap_wait;
    ctrl.status.smt_cleared = cleared_q && !clear_busy;
  end

  // Metadata write-back answer
  assign store_maint.maint_done_valid = flush_done;
  assign store_maint.maint_done.resp  = flush_error ? RESP_SLVERR : RESP_OKAY;

endmodule
