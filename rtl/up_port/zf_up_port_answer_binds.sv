// Upstream port answer checker binding

bind zf_up_port zf_up_port_answer_checker u_answer_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .arid   (s_axi_arid),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .awid   (s_axi_awid),
    .rvalid (s_axi_rvalid),
    .rready (s_axi_rready),
    .rlast  (s_axi_rlast),
    .rid    (s_axi_rid),
    .bvalid (s_axi_bvalid),
    .bready (s_axi_bready),
    .bid    (s_axi_bid)
);
