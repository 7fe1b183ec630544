// Slice checker bindings

// Interface checkers at their instances
bind zf_slice zf_lookup_if_checker u_lookup_checker (.bus(u_lookup));
bind zf_slice zf_complete_if_checker u_complete_checker (.bus(u_complete));
bind zf_slice zf_up_miss_if_checker u_up_miss_checker (.bus(u_up_miss));
bind zf_slice zf_tag_miss_if_checker u_tag_miss_checker (.bus(u_tag_miss));
bind zf_slice zf_alloc_if_checker u_alloc_miss_checker (.bus(u_alloc[ALLOC_MISS]));
bind zf_slice zf_alloc_if_checker u_alloc_recomp_checker (.bus(u_alloc[ALLOC_RECOMP]));
bind zf_slice zf_release_if_checker u_alloc_tag_pipe_checker (.bus(u_release[RELEASE_TAG_PIPE]));
bind zf_slice zf_node_if_checker u_node_checker (.bus(u_node));
bind zf_slice zf_fence_if_checker u_fence_checker (.bus(u_fence));
bind zf_slice zf_reclaim_if_checker u_reclaim_checker (.bus(u_reclaim));
bind zf_slice zf_repl_if_checker u_repl_checker (.bus(u_repl));
bind zf_slice zf_offer_if_checker u_offer_checker (.bus(u_offer));
bind zf_slice zf_recomp_if_checker u_recomp_checker (.bus(u_recomp));
bind zf_slice zf_xfer_if_checker u_xfer_checker (.bus(u_xfer));
bind zf_slice zf_data_port_if_checker u_data_hit_checker (.bus(u_data_hit));
bind zf_slice zf_data_port_if_checker u_data_install_checker (.bus(u_data_install));
bind zf_slice zf_data_port_if_checker u_data_recomp_checker (.bus(u_data_recomp));
bind zf_slice zf_data_port_if_checker u_data_evict_checker (.bus(u_data_evict));
bind zf_slice zf_ctrl_if_checker u_ctrl_up_port_checker (.bus(u_ctrl_up_port));
bind zf_slice zf_ctrl_if_checker u_ctrl_tag_pipe_checker (.bus(u_ctrl_tag_pipe));
bind zf_slice zf_ctrl_if_checker u_ctrl_alloc_checker (.bus(u_ctrl_alloc));
bind zf_slice zf_ctrl_if_checker u_ctrl_repl_checker (.bus(u_ctrl_repl));
bind zf_slice zf_ctrl_if_checker u_ctrl_recomp_checker (.bus(u_ctrl_recomp));
bind zf_slice zf_ctrl_if_checker u_ctrl_miss_checker (.bus(u_ctrl_miss));
bind zf_slice zf_ctrl_if_checker u_ctrl_store_checker (.bus(u_ctrl_store));
bind zf_slice zf_ctrl_if_checker u_ctrl_data_checker (.bus(u_ctrl_data));
bind zf_slice zf_maint_if_checker u_maint_checker (.bus(u_maint));
bind zf_slice zf_maint_if_checker u_store_maint_checker (.bus(u_store_maint));

// Slice port checks
bind zf_slice zf_slice_checker u_slice_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq          (irq),
    .apb_pready   (apb_pready),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready (s_axi_wready),
    .s_axi_arready(s_axi_arready),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready (m_axi_rready)
);
