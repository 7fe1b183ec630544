// Control unit

module zf_ctrl
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // APB4 register port
    input  logic                             apb_psel,
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic            [APB_ADDR_W-1:0] apb_paddr,
    input  logic            [APB_DATA_W-1:0] apb_pwdata,
    input  logic            [APB_STRB_W-1:0] apb_pstrb,
    // Protection attributes have no effect
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [APB_DATA_W-1:0] apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,
    output logic                             irq,
    // Units
           zf_ctrl_if.ctrl                   up_port_ctrl,
           zf_ctrl_if.ctrl                   tag_pipe_ctrl,
           zf_ctrl_if.ctrl                   alloc_ctrl,
           zf_ctrl_if.ctrl                   repl_ctrl,
           zf_ctrl_if.ctrl                   recomp_ctrl,
           zf_ctrl_if.ctrl                   miss_ctrl,
           zf_ctrl_if.ctrl                   store_ctrl,
           zf_ctrl_if.ctrl                   data_ctrl,
    // Maintenance steps and the store's metadata write-back
           zf_maint_if.ctrl                  maint_ctrl,
           zf_maint_if.ctrl                  store_maint_ctrl
);

  // Unit levels and channels
  logic            [     UNITS-1:0] unit_init_done;
  logic            [     UNITS-1:0] unit_drained;
  logic            [     UNITS-1:0] unit_heap_wait;
  logic            [     UNITS-1:0] unit_errlog_valid;
  logic            [     UNITS-1:0] unit_errlog_ready;
  zf_err_event_t                    unit_errlog           [UNITS];
  zf_count_steps_t                  unit_count            [UNITS];

  // Registered unit levels
  logic            [     UNITS-1:0] init_done_q;
  logic            [     UNITS-1:0] drained_q;
  logic                             heap_wait_q;
  logic                             request_seen_q;
  logic                             request_offered_q;
  logic             [UNOFFERED_W-1:0] unoffered_q;
  logic                             mshrs_empty_q;
  logic                             fills_unwritten_q;
  logic                             reservation_waiting_q;
  logic                             work_left_q;
  logic                             paused_ack_q;
  logic                             store_smt_cleared_q;
  logic                             store_smt_cleared;
  logic                             store_work_left;
  zf_pool_counts_t                  pool_count_q;

  // Register access
  zf_reg_sel_e                      sel;
  logic            [ REG_SUB_W-1:0] sub;
  logic            [APB_DATA_W-1:0] wdata;
  logic            [APB_STRB_W-1:0] strb;
  logic                             commit;
  logic                             refused;
  logic                             refuse;
  logic            [APB_DATA_W-1:0] rdata;
  logic            [APB_DATA_W-1:0] regs_rdata;
  logic            [APB_DATA_W-1:0] errlog_rdata;
  logic            [APB_DATA_W-1:0] counter_rdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq_line;

  // Register state
  logic                             enable;
  logic                             enable_next;
  logic                             comp_enable;
  logic            [  IRQ_BITS-1:0] irq_enable;
  logic            [  IRQ_BITS-1:0] irq_clear;
  logic            [  IRQ_BITS-1:0] irq_status;
  logic            [  IRQ_BITS-1:0] irq_cause;
  logic            [  IRQ_BITS-1:0] errlog_cause;
  logic                             counter_clear;
  logic                             errlog_pop;
  logic                             errlog_pop_q;
  zf_maint_op_e                     maint_op;
  zf_block_addr_t                   maint_block;
  logic                             maint_start;
  logic                             maint_start_whole;
  zf_addr_t                         smt_base;
  zf_addr_t                         smt_size;
  zf_addr_t                         heap_base;
  zf_addr_t                         heap_limit;
  zf_addr_t                         stack_base;

  // Sequencing
  logic                             init_done;
  logic                             ready;
  logic                             store_enable;
  logic                             quiet;
  logic                             paused;
  logic                             background_paused;
  logic                             maint_busy;
  logic                             maint_whole;
  logic                             walking;
  logic                             reinit;
  logic                             maint_complete;
  logic                             idle_levels;
  zf_cfg_t                          cfg;
  zf_ctrl_cmd_t                     cmd;

  // Unit status and channels
  assign unit_init_done[CU_UP_PORT] = up_port_ctrl.status.init_done;
  assign unit_drained[CU_UP_PORT] = up_port_ctrl.status.drained;
  assign unit_heap_wait[CU_UP_PORT] = up_port_ctrl.status.heap_wait;
  assign unit_errlog_valid[CU_UP_PORT] = up_port_ctrl.errlog_valid;
  assign unit_errlog[CU_UP_PORT] = up_port_ctrl.errlog;
  assign unit_count[CU_UP_PORT] = up_port_ctrl.count;
  assign up_port_ctrl.errlog_ready = unit_errlog_ready[CU_UP_PORT];

  assign unit_init_done[CU_TAG_PIPE] = tag_pipe_ctrl.status.init_done;
  assign unit_drained[CU_TAG_PIPE] = tag_pipe_ctrl.status.drained;
  assign unit_heap_wait[CU_TAG_PIPE] = tag_pipe_ctrl.status.heap_wait;
  assign unit_errlog_valid[CU_TAG_PIPE] = tag_pipe_ctrl.errlog_valid;
  assign unit_errlog[CU_TAG_PIPE] = tag_pipe_ctrl.errlog;
  assign unit_count[CU_TAG_PIPE] = tag_pipe_ctrl.count;
  assign tag_pipe_ctrl.errlog_ready = unit_errlog_ready[CU_TAG_PIPE];

  assign unit_init_done[CU_ALLOC] = alloc_ctrl.status.init_done;
  assign unit_drained[CU_ALLOC] = alloc_ctrl.status.drained;
  assign unit_heap_wait[CU_ALLOC] = alloc_ctrl.status.heap_wait;
  assign unit_errlog_valid[CU_ALLOC] = alloc_ctrl.errlog_valid;
  assign unit_errlog[CU_ALLOC] = alloc_ctrl.errlog;
  assign unit_count[CU_ALLOC] = alloc_ctrl.count;
  assign alloc_ctrl.errlog_ready = unit_errlog_ready[CU_ALLOC];

  assign unit_init_done[CU_REPL] = repl_ctrl.status.init_done;
  assign unit_drained[CU_REPL] = repl_ctrl.status.drained;
  assign unit_heap_wait[CU_REPL] = repl_ctrl.status.heap_wait;
  assign unit_errlog_valid[CU_REPL] = repl_ctrl.errlog_valid;
  assign unit_errlog[CU_REPL] = repl_ctrl.errlog;
  assign unit_count[CU_REPL] = repl_ctrl.count;
  assign repl_ctrl.errlog_ready = unit_errlog_ready[CU_REPL];

  assign unit_init_done[CU_RECOMP] = recomp_ctrl.status.init_done;
  assign unit_drained[CU_RECOMP] = recomp_ctrl.status.drained;
  assign unit_heap_wait[CU_RECOMP] = recomp_ctrl.status.heap_wait;
  assign unit_errlog_valid[CU_RECOMP] = recomp_ctrl.errlog_valid;
  assign unit_errlog[CU_RECOMP] = recomp_ctrl.errlog;
  assign unit_count[CU_RECOMP] = recomp_ctrl.count;
  assign recomp_ctrl.errlog_ready = unit_errlog_ready[CU_RECOMP];

  assign unit_init_done[CU_MISS] = miss_ctrl.status.init_done;
  assign unit_drained[CU_MISS] = miss_ctrl.status.drained;
  assign unit_heap_wait[CU_MISS] = miss_ctrl.status.heap_wait;
  assign unit_errlog_valid[CU_MISS] = miss_ctrl.errlog_valid;
  assign unit_errlog[CU_MISS] = miss_ctrl.errlog;
  assign unit_count[CU_MISS] = miss_ctrl.count;
  assign miss_ctrl.errlog_ready = unit_errlog_ready[CU_MISS];

  assign unit_init_done[CU_DATA] = data_ctrl.status.init_done;
  assign unit_drained[CU_DATA] = data_ctrl.status.drained;
  assign unit_heap_wait[CU_DATA] = data_ctrl.status.heap_wait;
  assign unit_errlog_valid[CU_DATA] = data_ctrl.errlog_valid;
  assign unit_errlog[CU_DATA] = data_ctrl.errlog;
  assign unit_count[CU_DATA] = data_ctrl.count;
  assign data_ctrl.errlog_ready = unit_errlog_ready[CU_DATA];

  // The store exists in variant U only
  if (VARIANT == VARIANT_U) begin : g_store
    assign unit_init_done[CU_STORE] = store_ctrl.status.init_done;
    assign unit_drained[CU_STORE] = store_ctrl.status.drained;
    assign unit_heap_wait[CU_STORE] = store_ctrl.status.heap_wait;
    assign unit_errlog_valid[CU_STORE] = store_ctrl.errlog_valid;
    assign unit_errlog[CU_STORE] = store_ctrl.errlog;
    assign unit_count[CU_STORE] = store_ctrl.count;
    assign store_ctrl.errlog_ready = unit_errlog_ready[CU_STORE];
    assign store_smt_cleared = store_ctrl.status.smt_cleared;
    assign store_work_left = store_ctrl.status.work_left;
  end else begin : g_no_store
    assign unit_init_done[CU_STORE] = 1'b1;
    assign unit_drained[CU_STORE] = 1'b1;
    assign unit_heap_wait[CU_STORE] = 1'b0;
    assign unit_errlog_valid[CU_STORE] = 1'b0;
    assign unit_errlog[CU_STORE] = '0;
    assign unit_count[CU_STORE] = '0;
    assign store_ctrl.errlog_ready = 1'b0;
    assign store_smt_cleared = 1'b0;
    assign store_work_left = 1'b0;
  end

  // Register the unit levels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= '0;
      drained_q <= '0;
      heap_wait_q <= 1'b0;
      request_seen_q <= 1'b0;
      request_offered_q <= 1'b0;
      mshrs_empty_q <= 1'b0;
      fills_unwritten_q <= 1'b0;
      reservation_waiting_q <= 1'b0;
      work_left_q <= 1'b0;
      paused_ack_q <= 1'b0;
      store_smt_cleared_q <= 1'b0;
      pool_count_q <= '0;
    end else begin
      init_done_q <= unit_init_done;
      drained_q <= unit_drained;
      heap_wait_q <= |unit_heap_wait;
      request_seen_q <= up_port_ctrl.status.request_seen;
      request_offered_q <= up_port_ctrl.status.request_offered;
      mshrs_empty_q <= miss_ctrl.status.mshrs_empty;
      fills_unwritten_q <= miss_ctrl.status.fills_unwritten;
      reservation_waiting_q <= alloc_ctrl.status.reservation_waiting;
      work_left_q <= miss_ctrl.status.work_left || store_work_left;
      paused_ack_q <= repl_ctrl.status.paused && recomp_ctrl.status.paused &&
          alloc_ctrl.status.paused;
      store_smt_cleared_q <= store_smt_cleared;
      pool_count_q <= repl_ctrl.status.pool_count;
    end
  end

  // APB front end
  zf_ctrl_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pready (pready),
      .prdata (apb_prdata),
      .pslverr(pslverr),
      .sel    (sel),
      .sub    (sub),
      .wdata  (wdata),
      .strb   (strb),
      .rdata  (rdata),
      .refuse (refuse),
      .refused(refused),
      .commit (commit)
  );

  assign rdata = regs_rdata | errlog_rdata | counter_rdata;

  // Registers
  zf_ctrl_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .sel              (sel),
      .sub              (sub),
      .wdata            (wdata),
      .strb             (strb),
      .commit           (commit),
      .refused          (refused),
      .init_done        (init_done),
      .ready            (ready),
      .maint_busy       (maint_busy),
      .heap_wait        (heap_wait_q),
      .background_paused(background_paused),
      .irq_status       (irq_status),
      .rdata            (regs_rdata),
      .refuse           (refuse),
      .enable           (enable),
      .enable_next      (enable_next),
      .comp_enable      (comp_enable),
      .irq_enable       (irq_enable),
      .irq_clear        (irq_clear),
      .counter_clear    (counter_clear),
      .errlog_pop       (errlog_pop),
      .maint_op         (maint_op),
      .maint_block      (maint_block),
      .maint_start      (maint_start),
      .maint_start_whole(maint_start_whole),
      .smt_base         (smt_base),
      .smt_size         (smt_size),
      .heap_base        (heap_base),
      .heap_limit       (heap_limit),
      .stack_base       (stack_base)
  );

  // Counters
  zf_ctrl_counters u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .steps     (unit_count),
      .clear     (counter_clear),
      .pool_count(pool_count_q),
      .sel       (sel),
      .sub       (sub),
      .rdata     (counter_rdata)
  );

  // Pop the error log one cycle after the write to ERRLOG_POP. The pop then
  // starts at a register instead of the APB select and enable pins, and the
  // next read of the head is at least two cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) errlog_pop_q <= 1'b0;
    else errlog_pop_q <= errlog_pop;
  end

  // Error log
  zf_ctrl_errlog u_errlog (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (unit_errlog_valid),
      .events(unit_errlog),
      .ready (unit_errlog_ready),
      .pop   (errlog_pop_q),
      .sel   (sel),
      .rdata (errlog_rdata),
      .cause (errlog_cause)
  );

  // Interrupt
  always_comb begin
    irq_cause = errlog_cause;
    irq_cause[IRQ_MAINT_DONE] = maint_complete;
  end

  zf_ctrl_irq u_irq (
      .clk   (clk),
      .rst_n (rst_n),
      .cause (irq_cause),
      .clear (irq_clear),
      .enable(irq_enable),
      .status(irq_status),
      .irq   (irq_line)
  );

  // Initialization, enable and pause
  assign idle_levels = drained_q[CU_UP_PORT] && mshrs_empty_q && !reservation_waiting_q;

  zf_ctrl_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .all_init_done  (&init_done_q),
      .store_init_done(init_done_q[CU_STORE]),
      .store_cleared  (store_smt_cleared_q),
      .idle_levels    (idle_levels),
      .request_seen   (request_seen_q),
      .enable_next    (enable_next),
      .maint_busy     (maint_busy),
      .maint_start    (maint_start),
      .whole_active   (maint_whole),
      .whole_start    (maint_start && maint_start_whole),
      .init_done      (init_done),
      .ready          (ready),
      .store_enable   (store_enable),
      .quiet          (quiet),
      .paused         (paused)
  );

  // Report an idle pause once every pausing unit has acknowledged it
  assign background_paused = paused && paused_ack_q;

  // Maintenance
  zf_ctrl_maint u_maint (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (maint_start),
      .start_whole  (maint_start_whole),
      .op           (maint_op),
      .block        (maint_block),
      .all_drained  (&drained_q),
      .all_init_done(&init_done_q),
      .step_valid   (maint_ctrl.maint_valid),
      .step_ready   (maint_ctrl.maint_ready),
      .step         (maint_ctrl.maint),
      .step_done    (maint_ctrl.maint_done_valid),
      .flush_valid  (store_maint_ctrl.maint_valid),
      .flush_ready  (store_maint_ctrl.maint_ready),
      .flush        (store_maint_ctrl.maint),
      .flush_done   (store_maint_ctrl.maint_done_valid),
      .busy         (maint_busy),
      .whole        (maint_whole),
      .walking      (walking),
      .reinit       (reinit),
      .complete     (maint_complete)
  );

  assign maint_ctrl.maint_done_ready = 1'b1;
  assign store_maint_ctrl.maint_done_ready = 1'b1;

  // Count the cycles without a request offered or taken. A full request table
  // keeps requests waiting without a handshake, and a master may pause for
  // tens of cycles within a stream, and the refill must go on in both.
  always_ff @(posedge clk) begin
    if (!rst_n) unoffered_q <= '0;
    else if (request_seen_q || request_offered_q) unoffered_q <= '0;
    else if (unoffered_q != UNOFFERED_W'(UNOFFERED_CYCLES)) unoffered_q <= unoffered_q + 1'b1;
  end

  // Configuration and requests to the units
  always_comb begin
    cfg = '0;
    cfg.enable = enable;
    cfg.comp_enable = comp_enable;
    cfg.smt_base = smt_base;
    cfg.smt_size = smt_size;
    cfg.heap_base = heap_base;
    cfg.heap_limit = heap_limit;
    cfg.stack_base = stack_base;
    cmd.pause = paused || walking;
    cmd.defer = fills_unwritten_q || quiet;
    cmd.quiet = unoffered_q == UNOFFERED_W'(UNOFFERED_CYCLES) && !request_seen_q &&
        !request_offered_q;
    cmd.drain = maint_whole;
    cmd.reinit = reinit;
    // Hold the last upstream answer while the miss engine or the store has work
    // left that waits on memory. No term may wait on an upstream answer, because
    // the answer waits on this one, so the MSHRs are left out. The tag pipeline
    // and the data array are left out as well: their ops in flight end within a
    // few cycles, and waiting for them would add two cycles to every lone hit.
    cmd.hold_answer = work_left_q;
  end

  // The upstream port sees READY as its enable, the store its SMT clear start
  always_comb begin
    up_port_ctrl.cfg = cfg;
    up_port_ctrl.cfg.enable = ready;
    store_ctrl.cfg = cfg;
    store_ctrl.cfg.enable = store_enable;
  end

  assign tag_pipe_ctrl.cfg = cfg;
  assign alloc_ctrl.cfg = cfg;
  assign repl_ctrl.cfg = cfg;
  assign recomp_ctrl.cfg = cfg;
  assign miss_ctrl.cfg = cfg;
  assign data_ctrl.cfg = cfg;

  assign up_port_ctrl.cmd = cmd;
  assign tag_pipe_ctrl.cmd = cmd;
  assign alloc_ctrl.cmd = cmd;
  assign repl_ctrl.cmd = cmd;
  assign recomp_ctrl.cmd = cmd;
  assign miss_ctrl.cmd = cmd;
  assign store_ctrl.cmd = cmd;
  assign data_ctrl.cmd = cmd;

  // Outputs are low in reset from its first cycle
  assign apb_pready = pready && rst_n;
  assign apb_pslverr = pslverr && rst_n;
  assign irq = irq_line && rst_n;

endmodule
