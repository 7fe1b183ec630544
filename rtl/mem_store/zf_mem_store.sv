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
  zf_ctrl_cmd_t unused_cmd;
  logic         unused_comp_enable;
  assign unused_cmd = ctrl.cmd;
  assign unused_comp_enable = ctrl.cfg.comp_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // Metadata responses from the AXI master
  zf_meta_rsp_t meta;

  // SMT clear on the first enable after reset
  logic         cleared_q;
  logic         clear_start;
  logic         clear_busy;
  logic         md_init_done;

  assign clear_start = ctrl.cfg.enable && !cleared_q && md_init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) cleared_q <= 1'b0;
    else if (clear_start) cleared_q <= 1'b1;
  end

  // Heap limit in segments from the heap base. The register fields are
  // registered before the wide subtract, because the port budget leaves too
  // little of the cycle for it. The difference is registered again before
  // the clamp, because synthesis builds the subtract as a ripple adder whose
  // borrow would then drive every bit of the limit.
  zf_addr_t            heap_base_q;
  zf_addr_t            heap_limit_q;
  zf_run_t             limit_q;
  logic     [ADDR_W:0] heap_span_q;

  always_ff @(posedge clk) begin
    heap_base_q  <= ctrl.cfg.heap_base;
    heap_limit_q <= ctrl.cfg.heap_limit;
  end

  always_ff @(posedge clk) begin
    heap_span_q <= {1'b0, heap_limit_q} - {1'b0, heap_base_q};
    limit_q     <= heap_span_q[ADDR_W] ? '0 : heap_span_q[RUN_W+4:5];
  end

  // SMT lines covered, for the prefetch bound
  zf_line_num_t smt_lines_q;

  always_ff @(posedge clk) begin
    smt_lines_q <= zf_line_num_t'(ctrl.cfg.smt_size >> (BLOCK_OFF_W + ENTRY_IDX_W));
  end

  // Metadata cache
  zf_mem_store_md_if md ();

  zf_mem_store_mdcache u_mdcache (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(md_init_done),
      .md       (md.cache)
  );

  // Allocation queue port, also between the decision and the allocator
  zf_mem_store_hq_if hq ();

  // Run allocator
  logic                       run_valid;
  logic                       run_ready;
  logic                       run_take;
  zf_cap_t                    run_capacity;
  zf_run_t                    run_base;
  logic                       run_done;
  logic                       run_ok;
  zf_run_t                    run_result;
  logic                       spill_valid;
  logic                       spill_ready;
  zf_addr_t                   spill_addr;
  logic         [SPILL_W-1:0] spill_id;
  zf_seg_data_t               spill_data;
  logic                       spill_done;
  zf_addr_t                   spill_done_addr;
  logic                       refill_valid;
  logic                       refill_ready;
  zf_addr_t                   refill_addr;
  logic                       refill_done;
  logic                       refill_error;
  zf_addr_t                   refill_done_addr;
  zf_run_t                    bump;
  logic                       runs_busy;

  zf_mem_store_runs u_runs (
      .clk             (clk),
      .rst_n           (rst_n),
      .stack_base      (ctrl.cfg.stack_base),
      .smt_size        (ctrl.cfg.smt_size),
      .limit           (limit_q),
      .clear           (clear_start),
      .op_valid        (run_valid),
      .op_ready        (run_ready),
      .op_take         (run_take),
      .op_capacity     (run_capacity),
      .op_base         (run_base),
      .done_valid      (run_done),
      .done_ok         (run_ok),
      .done_base       (run_result),
      .ready           (hq.runs),
      .spill_valid     (spill_valid),
      .spill_ready     (spill_ready),
      .spill_addr      (spill_addr),
      .spill_id        (spill_id),
      .spill_data      (spill_data),
      .spill_done      (spill_done),
      .spill_done_id   (meta.b_id[SPILL_W-1:0]),
      .spill_done_error(meta.b_error),
      .spill_done_addr (spill_done_addr),
      .refill_valid    (refill_valid),
      .refill_ready    (refill_ready),
      .refill_addr     (refill_addr),
      .refill_done     (refill_done),
      .refill_error    (refill_error),
      .refill_done_addr(refill_done_addr),
      .refill_data     (meta.r_data),
      .bump            (bump),
      .busy            (runs_busy)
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
  zf_addr_t                 clear_error_addr;

  zf_mem_store_clear u_clear (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (clear_start),
      .smt_base  (ctrl.cfg.smt_base),
      .smt_size  (ctrl.cfg.smt_size),
      .wr_valid  (clear_wr_valid),
      .wr_ready  (clear_wr_ready),
      .wr_id     (clear_wr_id),
      .wr_addr   (clear_wr_addr),
      .b_valid   (meta.b_valid),
      .b_id      (meta.b_id),
      .b_error   (meta.b_error),
      .error     (clear_error),
      .error_addr(clear_error_addr),
      .busy      (clear_busy)
  );

  // Write data slots and local answers
  zf_mem_store_slot_if slot ();
  zf_seg_data_t   [SEGS_PER_BLOCK-1:0] write_data;
  logic                                local_r_valid;
  logic                                local_r_ready;
  zf_xfer_rdata_t                      local_r;
  logic                                local_b_valid;
  logic                                local_b_ready;
  zf_xfer_wresp_t                      local_b;
  logic                                slots_idle;

  zf_mem_store_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot         (slot.slots),
      .take_size    (xfer.req.size),
      .wdata_valid  (xfer.wdata_valid),
      .wdata_ready  (xfer.wdata_ready),
      .wdata        (xfer.wdata),
      .write_data   (write_data),
      .local_r_valid(local_r_valid),
      .local_r_ready(local_r_ready),
      .local_r      (local_r),
      .local_b_valid(local_b_valid),
      .local_b_ready(local_b_ready),
      .local_b      (local_b),
      .idle         (slots_idle)
  );

  // Allocation queue
  logic           heap_wait;
  logic           heap_exhausted;
  zf_block_addr_t heap_exhausted_block;
  zf_cap_t        heap_exhausted_cap;
  logic           heap_empty;

  zf_mem_store_heapq u_heapq (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_start),
      .limit          (limit_q),
      .hq             (hq.queue),
      .run_valid      (run_valid),
      .run_ready      (run_ready),
      .run_take       (run_take),
      .run_capacity   (run_capacity),
      .run_base       (run_base),
      .run_done       (run_done),
      .run_ok         (run_ok),
      .run_result     (run_result),
      .heap_wait      (heap_wait),
      .exhausted      (heap_exhausted),
      .exhausted_block(heap_exhausted_block),
      .exhausted_cap  (heap_exhausted_cap),
      .empty          (heap_empty)
  );

  // Request pipeline
  zf_mem_store_down_if down ();
  logic            tracked_any;
  zf_store_event_t front_event;
  logic            front_lost;
  zf_store_event_t lookup_event;
  zf_store_event_t line_event;
  zf_store_event_t write_event;
  zf_md_count_t    count;
  logic            pipe_idle;
  logic            pipe_work_left;

  zf_mem_store_pipe u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .enabled    (cleared_q && !clear_busy),
      .smt_base   (ctrl.cfg.smt_base),
      .smt_lines  (smt_lines_q),
      .heap_base  (ctrl.cfg.heap_base),
      .req_valid  (xfer.req_valid),
      .req_ready  (xfer.req_ready),
      .req        (xfer.req),
      .slot       (slot.user),
      .store_maint(store_maint),
      .md         (md.user),
      .hq         (hq.user),
      .down       (down.pipe),
      .meta       (meta),
      .front_event(front_event),
      .front_lost (front_lost),
      .lookup_event(lookup_event),
      .line_event (line_event),
      .write_event(write_event),
      .count      (count),
      .idle       (pipe_idle),
      .work_left  (pipe_work_left)
  );

  // Downstream command sources: stack beats while the allocator runs, the
  // clear before any request, the pipeline otherwise
  logic                              rd_valid;
  logic                              rd_ready;
  zf_down_cmd_t                      rd_cmd;
  logic                              wr_valid;
  logic                              wr_ready;
  zf_down_cmd_t                      wr_cmd;
  zf_seg_data_t [SEGS_PER_BLOCK-1:0] wr_data;

  always_comb begin
    rd_valid = down.rd_valid;
    rd_cmd = down.rd_cmd;
    refill_ready = 1'b0;
    down.rd_ready = rd_ready;
    if (refill_valid) begin
      rd_valid = 1'b1;
      rd_cmd = meta_cmd(ID_STACK, refill_addr);
      refill_ready = rd_ready;
      down.rd_ready = 1'b0;
    end
  end

  always_comb begin
    wr_valid = down.wr_valid;
    wr_cmd = down.wr_cmd;
    wr_data = down.wr_line ? {{(SEGS_PER_BLOCK - 1) * SEG_W{1'b0}}, down.wr_line_data} : write_data;
    clear_wr_ready = 1'b0;
    spill_ready = 1'b0;
    down.wr_ready = wr_ready;
    if (clear_busy) begin
      wr_valid = clear_wr_valid;
      wr_cmd = meta_cmd(clear_wr_id, clear_wr_addr);
      wr_data = '0;
      clear_wr_ready = wr_ready;
      down.wr_ready = 1'b0;
    end else if (spill_valid) begin
      wr_valid = 1'b1;
      wr_cmd = meta_cmd(ID_STACK | DOWN_ID_W'(spill_id), spill_addr);
      wr_data = '0;
      wr_data[0] = spill_data;
      spill_ready = wr_ready;
      down.wr_ready = 1'b0;
    end
  end

  assign refill_done = meta.r_valid && meta.r_id == ID_STACK;
  assign refill_error = meta.r_error;
  assign spill_done   = meta.b_valid && meta.b_id[DOWN_ID_W-1:SPILL_W] == ID_STACK[DOWN_ID_W-1:SPILL_W];

  // AXI master
  logic     read_fail;
  zf_addr_t read_fail_addr;
  logic     read_fail_decerr;
  logic     write_fail;
  zf_addr_t write_fail_addr;
  logic     write_fail_decerr;

  zf_mem_store_axi u_axi (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_cmd           (rd_cmd),
      .rd_base          (down.check_base),
      .rd_end           (down.check_end),
      .rd_block         (down.track_block),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready),
      .wr_cmd           (wr_cmd),
      .wr_data          (wr_data),
      .wr_base          (down.check_base),
      .wr_end           (down.check_end),
      .wr_block         (down.track_block),
      .check_base       (down.check_base),
      .check_end        (down.check_end),
      .check_write      (down.check_write),
      .hazard           (down.hazard),
      .tracked_any      (tracked_any),
      .query_line       (down.query_line),
      .line_busy        (down.line_busy),
      .fence_start      (down.fence_start),
      .fence_clear      (down.fence_clear),
      .meta_r_valid     (meta.r_valid),
      .meta_r_id        (meta.r_id),
      .meta_r_data      (meta.r_data),
      .meta_r_error     (meta.r_error),
      .meta_r_decerr    (meta.r_decerr),
      .meta_b_valid     (meta.b_valid),
      .meta_b_id        (meta.b_id),
      .meta_b_error     (meta.b_error),
      .meta_b_decerr    (meta.b_decerr),
      .xfer_r_valid     (xfer.rdata_valid),
      .xfer_r_ready     (xfer.rdata_ready),
      .xfer_r           (xfer.rdata),
      .xfer_b_valid     (xfer.wresp_valid),
      .xfer_b_ready     (xfer.wresp_ready),
      .xfer_b           (xfer.wresp),
      .local_r_valid    (local_r_valid),
      .local_r_ready    (local_r_ready),
      .local_r          (local_r),
      .local_b_valid    (local_b_valid),
      .local_b_ready    (local_b_ready),
      .local_b          (local_b),
      .read_fail        (read_fail),
      .read_fail_addr   (read_fail_addr),
      .read_fail_decerr (read_fail_decerr),
      .write_fail       (write_fail),
      .write_fail_addr  (write_fail_addr),
      .write_fail_decerr(write_fail_decerr),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );

  // Error log
  zf_mem_store_events u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .front            (front_event),
      .front_lost       (front_lost),
      .lookup           (lookup_event),
      .line             (line_event),
      .line_write       (write_event),
      .heap_valid       (heap_exhausted),
      .heap_addr        (block_base(heap_exhausted_block)),
      .heap_cap         (heap_exhausted_cap),
      .read_fail        (read_fail),
      .read_fail_addr   (read_fail_addr),
      .read_fail_decerr (read_fail_decerr),
      .write_fail       (write_fail),
      .write_fail_addr  (write_fail_addr),
      .write_fail_decerr(write_fail_decerr),
      .clear_error      (clear_error),
      .clear_addr       (clear_error_addr),
      .clear_decerr     (meta.b_decerr),
      .spill_error      (spill_done && meta.b_error),
      .spill_addr       (spill_done_addr),
      .spill_decerr     (meta.b_decerr),
      .refill_error     (refill_done && refill_error),
      .refill_addr      (refill_done_addr),
      .refill_decerr    (meta.r_decerr),
      .errlog_valid     (ctrl.errlog_valid),
      .errlog_ready     (ctrl.errlog_ready),
      .errlog           (ctrl.errlog)
  );

  // Counter steps. The pipeline registers its own steps, and the heap
  // exhaustion step is registered here to stay in the same cycle.
  logic exhausted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) exhausted_q <= 1'b0;
    else exhausted_q <= heap_exhausted;
  end

  always_comb begin
    ctrl.count = '0;
    ctrl.count[CNT_MDCACHE_HITS] = COUNT_STEP_W'(count.hit);
    ctrl.count[CNT_MDCACHE_MISSES] = COUNT_STEP_W'(count.miss);
    ctrl.count[CNT_HEAP_EXHAUSTION] = COUNT_STEP_W'(exhausted_q);
    ctrl.count[CNT_CORRECTED_ERRORS] = COUNT_STEP_W'(count.corrected);
    ctrl.count[CNT_UNCORRECTABLE_ERRORS] = COUNT_STEP_W'(count.uncorrectable);
  end

  // Status
  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = md_init_done && !clear_busy && !clear_start;
    ctrl.status.drained = pipe_idle && slots_idle && heap_empty && !runs_busy && !tracked_any && !clear_busy
        && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid;
    ctrl.status.heap_wait = heap_wait;
    ctrl.status.smt_cleared = cleared_q && !clear_busy;

    // Block writes already issued, with their data and responses, are
    // write-backs on their way and are left out
    ctrl.status.work_left = pipe_work_left || !heap_empty || runs_busy || clear_busy || clear_start;
  end

endmodule
