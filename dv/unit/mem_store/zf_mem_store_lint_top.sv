// Memory-side store top with plain ports

module zf_mem_store_lint_top
  import zf_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Block transfers
    input  logic                             req_valid,
    output logic                             req_ready,
    input  zf_xfer_req_t                     req,
    input  logic                             wdata_valid,
    output logic                             wdata_ready,
    input  zf_xfer_wdata_t                   wdata,
    output logic                             rdata_valid,
    input  logic                             rdata_ready,
    output zf_xfer_rdata_t                   rdata,
    output logic                             wresp_valid,
    input  logic                             wresp_ready,
    output zf_xfer_wresp_t                   wresp,
    // Control
    input  logic                             cfg_enable,
    input  zf_addr_t                         cfg_smt_base,
    input  zf_addr_t                         cfg_smt_size,
    input  zf_addr_t                         cfg_heap_base,
    input  zf_addr_t                         cfg_heap_limit,
    input  zf_addr_t                         cfg_stack_base,
    input  zf_ctrl_cmd_t                     ctrl_cmd,
    output zf_unit_status_t                  status,
    output logic                             status_init_done,
    output logic                             status_heap_wait,
    output logic                             status_smt_cleared,
    output logic                             status_drained,
    output logic                             status_work_left,
    output zf_count_steps_t                  count,
    output logic            [           2:0] count_mdcache_hits,
    output logic            [           2:0] count_mdcache_misses,
    output logic            [           2:0] count_heap_exhaustion,
    output logic                             errlog_valid,
    input  logic                             errlog_ready,
    output zf_err_event_t                    errlog,
    output logic            [           3:0] errlog_kind,
    // Metadata write-back (whole set) or write fence (whole clear)
    input  logic                             flush_valid,
    output logic                             flush_ready,
    input  logic                             flush_whole,
    output logic                             flush_done_valid,
    input  logic                             flush_done_ready,
    output zf_maint_done_t                   flush_done,
    // Downstream AXI4 master
    output logic            [ DOWN_ID_W-1:0] m_axi_awid,
    output zf_addr_t                         m_axi_awaddr,
    output logic            [           7:0] m_axi_awlen,
    output logic            [           2:0] m_axi_awsize,
    output logic            [           1:0] m_axi_awburst,
    output logic                             m_axi_awlock,
    output logic            [           3:0] m_axi_awcache,
    output logic            [           2:0] m_axi_awprot,
    output logic            [           3:0] m_axi_awqos,
    output logic                             m_axi_awvalid,
    input  logic                             m_axi_awready,
    output logic            [AXI_DATA_W-1:0] m_axi_wdata,
    output logic            [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                             m_axi_wlast,
    output logic                             m_axi_wvalid,
    input  logic                             m_axi_wready,
    input  logic            [ DOWN_ID_W-1:0] m_axi_bid,
    input  logic            [           1:0] m_axi_bresp,
    input  logic                             m_axi_bvalid,
    output logic                             m_axi_bready,
    output logic            [ DOWN_ID_W-1:0] m_axi_arid,
    output zf_addr_t                         m_axi_araddr,
    output logic            [           7:0] m_axi_arlen,
    output logic            [           2:0] m_axi_arsize,
    output logic            [           1:0] m_axi_arburst,
    output logic                             m_axi_arlock,
    output logic            [           3:0] m_axi_arcache,
    output logic            [           2:0] m_axi_arprot,
    output logic            [           3:0] m_axi_arqos,
    output logic                             m_axi_arvalid,
    input  logic                             m_axi_arready,
    input  logic            [ DOWN_ID_W-1:0] m_axi_rid,
    input  logic            [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic            [           1:0] m_axi_rresp,
    input  logic                             m_axi_rlast,
    input  logic                             m_axi_rvalid,
    output logic                             m_axi_rready
);

  zf_xfer_if u_xfer (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_maint_if u_maint (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Interface wiring
  assign u_xfer.req_valid = req_valid;
  assign req_ready = u_xfer.req_ready;
  assign u_xfer.req = req;
  assign u_xfer.wdata_valid = wdata_valid;
  assign wdata_ready = u_xfer.wdata_ready;
  assign u_xfer.wdata = wdata;
  assign rdata_valid = u_xfer.rdata_valid;
  assign u_xfer.rdata_ready = rdata_ready;
  assign rdata = u_xfer.rdata;
  assign wresp_valid = u_xfer.wresp_valid;
  assign u_xfer.wresp_ready = wresp_ready;
  assign wresp = u_xfer.wresp;

  // Configuration and levels as plain ports, so the testbench does not depend
  // on the record layouts
  always_comb begin
    u_ctrl.cfg = '0;
    u_ctrl.cfg.enable = cfg_enable;
    u_ctrl.cfg.smt_base = cfg_smt_base;
    u_ctrl.cfg.smt_size = cfg_smt_size;
    u_ctrl.cfg.heap_base = cfg_heap_base;
    u_ctrl.cfg.heap_limit = cfg_heap_limit;
    u_ctrl.cfg.stack_base = cfg_stack_base;
  end

  assign status_init_done = u_ctrl.status.init_done;
  assign status_heap_wait = u_ctrl.status.heap_wait;
  assign status_smt_cleared = u_ctrl.status.smt_cleared;
  assign status_drained = u_ctrl.status.drained;
  assign status_work_left = u_ctrl.status.work_left;
  assign count_mdcache_hits = u_ctrl.count[CNT_MDCACHE_HITS];
  assign count_mdcache_misses = u_ctrl.count[CNT_MDCACHE_MISSES];
  assign count_heap_exhaustion = u_ctrl.count[CNT_HEAP_EXHAUSTION];
  assign errlog_kind = u_ctrl.errlog.kind;
  assign u_ctrl.cmd = ctrl_cmd;
  assign status = u_ctrl.status;
  assign count = u_ctrl.count;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign u_ctrl.errlog_ready = errlog_ready;
  assign errlog = u_ctrl.errlog;

  assign u_maint.maint_valid = flush_valid;
  assign flush_ready = u_maint.maint_ready;
  always_comb begin
    u_maint.maint = '0;
    u_maint.maint.op = MAINT_CLEAN;
    u_maint.maint.whole = flush_whole;
  end
  assign flush_done_valid = u_maint.maint_done_valid;
  assign u_maint.maint_done_ready = flush_done_ready;
  assign flush_done = u_maint.maint_done;

  zf_mem_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .xfer         (u_xfer.memory),
      .ctrl         (u_ctrl.unit),
      .store_maint  (u_maint.unit),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Interface checkers
  zf_xfer_if_checker u_xfer_checker (.bus(u_xfer.monitor));
  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl.monitor));
  zf_maint_if_checker u_maint_checker (.bus(u_maint.monitor));

endmodule
