// Memory-side store checker binding

bind zf_mem_store zf_mem_store_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .awid     (m_axi_awid),
    .awaddr   (m_axi_awaddr),
    .awlen    (m_axi_awlen),
    .awsize   (m_axi_awsize),
    .awburst  (m_axi_awburst),
    .awvalid  (m_axi_awvalid),
    .awready  (m_axi_awready),
    .wdata    (m_axi_wdata),
    .wlast    (m_axi_wlast),
    .wvalid   (m_axi_wvalid),
    .wready   (m_axi_wready),
    .bid      (m_axi_bid),
    .bvalid   (m_axi_bvalid),
    .bready   (m_axi_bready),
    .arid     (m_axi_arid),
    .araddr   (m_axi_araddr),
    .arlen    (m_axi_arlen),
    .arsize   (m_axi_arsize),
    .arburst  (m_axi_arburst),
    .arvalid  (m_axi_arvalid),
    .arready  (m_axi_arready),
    .rid      (m_axi_rid),
    .rlast    (m_axi_rlast),
    .rvalid   (m_axi_rvalid),
    .rready   (m_axi_rready),
    .init_done(ctrl.status.init_done),
    .heap_wait(ctrl.status.heap_wait),
    .req_ready(xfer.req_ready)
);

bind zf_mem_store zf_mem_store_pipe_checker u_pipe_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .l3_valid       (u_pipe.u_lookup.lk_valid_q[3]),
    .result_valid   (md.result_valid),
    .read_last_valid(u_pipe.u_lineq.rd_stage_valid_q[2]),
    .data_valid     (md.data_valid),
    .line_push      (u_pipe.u_lineq.push),
    .line_tail_busy (u_pipe.u_lineq.lq_valid_q[u_pipe.u_lineq.lq_tail_q]),
    .heap_push      (hq.push),
    .heap_tail_busy (u_heapq.valid_q[u_heapq.tail_q]),
    .line_write     (down.wr_valid && down.wr_ready && down.wr_line),
    .line_busy      (down.line_busy),
    .x_valid        (u_pipe.x_valid),
    .x_fire         (u_pipe.x_fire),
    .block_taken    (slot.block_taken),
    .block_held     (slot.block_held),
    .prefetch_issue (u_pipe.issue && u_pipe.cand_prefetch),
    .prefetch_inside(u_pipe.cand_line < u_pipe.smt_lines)
);

bind zf_mem_store zf_mem_store_miss_checker u_miss_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (u_pipe.miss_busy),
    .entry_loc     (u_pipe.miss_loc),
    .alloc         (u_pipe.miss_alloc),
    .free_found    (u_pipe.miss_free_found),
    .alloc_prefetch(u_pipe.miss_alloc && u_pipe.l3_ref.prefetch),
    .spare         (u_pipe.miss_spare),
    .wake          (u_pipe.wake),
    .response      (u_pipe.u_lines.response),
    .response_known(u_pipe.u_lines.sent_valid_q[u_pipe.u_lines.response_slot])
);
