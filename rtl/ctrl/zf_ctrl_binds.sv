// Control unit checker binding

bind zf_ctrl zf_ctrl_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (apb_psel),
    .penable         (apb_penable),
    .pwrite          (apb_pwrite),
    .paddr           (apb_paddr),
    .pwdata          (apb_pwdata),
    .pstrb           (apb_pstrb),
    .pready          (apb_pready),
    .prdata          (apb_prdata),
    .pslverr         (apb_pslverr),
    .irq             (irq),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable),
    .ready           (ready),
    .maint_busy      (maint_busy),
    .maint_whole     (maint_whole),
    .fifo_count      (u_errlog.count_q),
    .fifo_overflow   (u_errlog.overflow_q),
    .fifo_push       (u_errlog.pushed),
    .fifo_pop        (u_errlog.pop_ok),
    .fifo_drop       (u_errlog.drop),
    .fifo_lost       (u_errlog.lost_q),
    .fifo_offer      (u_errlog.offered),
    .fifo_pop_request(errlog_pop_q),
    .fifo_head       (u_errlog.head)
);

bind zf_ctrl_maint zf_ctrl_maint_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .step_valid(step_valid),
    .step_state(state_q == M_ADDR_STEP || (state_q == M_WALK && issuing_q))
);
