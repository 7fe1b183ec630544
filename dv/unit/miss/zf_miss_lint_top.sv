// Miss engine lint top with plain ports

module zf_miss_lint_top
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tag_query_valid,
    input zf_mshr_query_t tag_query,
    output logic tag_query_resp_valid,
    output zf_mshr_match_t tag_query_resp,
    input logic tag_open_valid,
    output logic tag_open_ready,
    input zf_mshr_open_t tag_open,
    output logic tag_open_resp_valid,
    input logic tag_open_resp_ready,
    output zf_mshr_open_resp_t tag_open_resp,
    input logic tag_block_data_valid,
    output logic tag_block_data_ready,
    input zf_fill_beat_t tag_block_data,
    output logic tag_install_valid,
    input logic tag_install_ready,
    output zf_install_t tag_install,
    input logic tag_install_resp_valid,
    output logic tag_install_resp_ready,
    input zf_install_resp_t tag_install_resp,
    output logic up_wbuf_req_valid,
    input logic up_wbuf_req_ready,
    output zf_wbuf_req_t up_wbuf_req,
    input logic up_wbuf_data_valid,
    output logic up_wbuf_data_ready,
    input zf_wbuf_data_t up_wbuf_data,
    output logic up_fill_valid,
    input logic up_fill_ready,
    output zf_rbuf_beat_t up_fill,
    output logic up_target_done_valid,
    input logic up_target_done_ready,
    output zf_target_done_t up_target_done,
    output logic alloc_reserve_valid,
    input logic alloc_reserve_ready,
    output zf_reserve_t alloc_reserve,
    input logic alloc_grant_valid,
    output logic alloc_grant_ready,
    input zf_grant_t alloc_grant,
    output logic alloc_free_valid,
    input logic alloc_free_ready,
    output zf_seg_free_t alloc_free,
    output logic b_cmd_valid,
    input logic b_cmd_ready,
    output zf_data_cmd_t b_cmd,
    input logic b_rsp_valid,
    output logic b_rsp_ready,
    input zf_data_rsp_t b_rsp,
    output logic d_cmd_valid,
    input logic d_cmd_ready,
    output zf_data_cmd_t d_cmd,
    input logic d_rsp_valid,
    output logic d_rsp_ready,
    input zf_data_rsp_t d_rsp,
    output zf_wake_t up_wake,
    input zf_cfg_t cfg,
    input zf_ctrl_cmd_t ctrl_cmd,
    output zf_unit_status_t status,
    output zf_count_steps_t count,
    output logic errlog_valid,
    input logic errlog_ready,
    output zf_err_event_t errlog,
    input logic install_wake,
    output logic mshr_free_valid,
    output zf_mshr_idx_t mshr_free,

    // Variant C downstream port
    output logic [DOWN_ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [DOWN_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [DOWN_ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [DOWN_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic init_done,

    // Variant U block transfers to the memory-side store
    output logic xfer_req_valid,
    input logic xfer_req_ready,
    output zf_xfer_req_t xfer_req,
    output logic xfer_wdata_valid,
    input logic xfer_wdata_ready,
    output zf_xfer_wdata_t xfer_wdata,
    input logic xfer_rdata_valid,
    output logic xfer_rdata_ready,
    input zf_xfer_rdata_t xfer_rdata,
    input logic xfer_wresp_valid,
    output logic xfer_wresp_ready,
    input zf_xfer_wresp_t xfer_wresp
);

  zf_tag_miss_if u_tag (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Wake-up strobe of the tag pipeline, also seen by the interface checker
  assign u_tag.install_wake = install_wake;
  assign mshr_free_valid = u_tag.mshr_free_valid;
  assign mshr_free = u_tag.mshr_free;

  zf_up_miss_if u_up (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_alloc_if u_alloc (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_data_port_if u_install (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_data_port_if u_evict (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_xfer_if u_xfer (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the plain ports to the interfaces
  assign u_tag.query_valid = tag_query_valid;
  assign u_tag.query = tag_query;
  assign tag_query_resp_valid = u_tag.query_resp_valid;
  assign tag_query_resp = u_tag.query_resp;
  assign u_tag.open_valid = tag_open_valid;
  assign u_tag.open = tag_open;
  assign tag_open_ready = u_tag.open_ready;
  assign tag_open_resp_valid = u_tag.open_resp_valid;
  assign tag_open_resp = u_tag.open_resp;
  assign u_tag.open_resp_ready = tag_open_resp_ready;
  assign u_tag.block_data_valid = tag_block_data_valid;
  assign u_tag.block_data = tag_block_data;
  assign tag_block_data_ready = u_tag.block_data_ready;
  assign tag_install_valid = u_tag.install_valid;
  assign tag_install = u_tag.install;
  assign u_tag.install_ready = tag_install_ready;
  assign u_tag.install_resp_valid = tag_install_resp_valid;
  assign u_tag.install_resp = tag_install_resp;
  assign tag_install_resp_ready = u_tag.install_resp_ready;
  assign up_wbuf_req_valid = u_up.wbuf_req_valid;
  assign up_wbuf_req = u_up.wbuf_req;
  assign u_up.wbuf_req_ready = up_wbuf_req_ready;
  assign u_up.wbuf_data_valid = up_wbuf_data_valid;
  assign u_up.wbuf_data = up_wbuf_data;
  assign up_wbuf_data_ready = u_up.wbuf_data_ready;
  assign up_fill_valid = u_up.fill_valid;
  assign up_fill = u_up.fill;
  assign u_up.fill_ready = up_fill_ready;
  assign up_target_done_valid = u_up.target_done_valid;
  assign up_target_done = u_up.target_done;
  assign u_up.target_done_ready = up_target_done_ready;
  assign alloc_reserve_valid = u_alloc.reserve_valid;
  assign alloc_reserve = u_alloc.reserve;
  assign u_alloc.reserve_ready = alloc_reserve_ready;
  assign u_alloc.grant_valid = alloc_grant_valid;
  assign u_alloc.grant = alloc_grant;
  assign alloc_grant_ready = u_alloc.grant_ready;
  assign alloc_free_valid = u_alloc.free_valid;
  assign alloc_free = u_alloc.free;
  assign u_alloc.free_ready = alloc_free_ready;
  assign b_cmd_valid = u_install.cmd_valid;
  assign b_cmd = u_install.cmd;
  assign u_install.cmd_ready = b_cmd_ready;
  assign u_install.rsp_valid = b_rsp_valid;
  assign u_install.rsp = b_rsp;
  assign b_rsp_ready = u_install.rsp_ready;
  assign d_cmd_valid = u_evict.cmd_valid;
  assign d_cmd = u_evict.cmd;
  assign u_evict.cmd_ready = d_cmd_ready;
  assign u_evict.rsp_valid = d_rsp_valid;
  assign u_evict.rsp = d_rsp;
  assign d_rsp_ready = u_evict.rsp_ready;
  assign up_wake = u_up.wake;
  assign u_ctrl.cfg = cfg;
  assign u_ctrl.cmd = ctrl_cmd;
  assign u_ctrl.errlog_ready = errlog_ready;
  assign status = u_ctrl.status;
  assign count = u_ctrl.count;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign errlog = u_ctrl.errlog;

  // The adapter serves the transfers in variant C, the plain ports in variant U
  if (VARIANT == VARIANT_C) begin : g_down_c
    zf_miss_down_c u_down (
        .clk(clk),
        .rst_n(rst_n),
        .xfer(u_xfer),
        .m_axi_awid(m_axi_awid),
        .m_axi_awaddr(m_axi_awaddr),
        .m_axi_awlen(m_axi_awlen),
        .m_axi_awsize(m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awlock(m_axi_awlock),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot(m_axi_awprot),
        .m_axi_awqos(m_axi_awqos),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata(m_axi_wdata),
        .m_axi_wstrb(m_axi_wstrb),
        .m_axi_wlast(m_axi_wlast),
        .m_axi_wvalid(m_axi_wvalid),
        .m_axi_wready(m_axi_wready),
        .m_axi_bid(m_axi_bid),
        .m_axi_bresp(m_axi_bresp),
        .m_axi_bvalid(m_axi_bvalid),
        .m_axi_bready(m_axi_bready),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock(m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot(m_axi_arprot),
        .m_axi_arqos(m_axi_arqos),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid(m_axi_rid),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rready(m_axi_rready),
        .init_done(init_done)
    );
    assign xfer_req_valid = 1'b0;
    assign xfer_req = '0;
    assign xfer_wdata_valid = 1'b0;
    assign xfer_wdata = '0;
    assign xfer_rdata_ready = 1'b0;
    assign xfer_wresp_ready = 1'b0;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused = ^{xfer_req_ready, xfer_wdata_ready, xfer_rdata_valid, xfer_rdata, xfer_wresp_valid,
        xfer_wresp};
  end else begin : g_down_u
    assign xfer_req_valid = u_xfer.req_valid;
    assign xfer_req = u_xfer.req;
    assign u_xfer.req_ready = xfer_req_ready;
    assign xfer_wdata_valid = u_xfer.wdata_valid;
    assign xfer_wdata = u_xfer.wdata;
    assign u_xfer.wdata_ready = xfer_wdata_ready;
    assign u_xfer.rdata_valid = xfer_rdata_valid;
    assign u_xfer.rdata = xfer_rdata;
    assign xfer_rdata_ready = u_xfer.rdata_ready;
    assign u_xfer.wresp_valid = xfer_wresp_valid;
    assign u_xfer.wresp = xfer_wresp;
    assign xfer_wresp_ready = u_xfer.wresp_ready;
    assign m_axi_awid = '0;
    assign m_axi_awaddr = '0;
    assign m_axi_awlen = '0;
    assign m_axi_awsize = '0;
    assign m_axi_awburst = '0;
    assign m_axi_awlock = '0;
    assign m_axi_awcache = '0;
    assign m_axi_awprot = '0;
    assign m_axi_awqos = '0;
    assign m_axi_awvalid = '0;
    assign m_axi_wdata = '0;
    assign m_axi_wstrb = '0;
    assign m_axi_wlast = '0;
    assign m_axi_wvalid = '0;
    assign m_axi_bready = '0;
    assign m_axi_arid = '0;
    assign m_axi_araddr = '0;
    assign m_axi_arlen = '0;
    assign m_axi_arsize = '0;
    assign m_axi_arburst = '0;
    assign m_axi_arlock = '0;
    assign m_axi_arcache = '0;
    assign m_axi_arprot = '0;
    assign m_axi_arqos = '0;
    assign m_axi_arvalid = '0;
    assign m_axi_rready = '0;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused = ^{m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid, m_axi_arready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rvalid, init_done};
  end

  // Interface checks, which also read the interface clocks
  zf_tag_miss_if_checker u_tag_checker (.bus(u_tag));

  zf_up_miss_if_checker u_up_checker (.bus(u_up));

  zf_alloc_if_checker u_alloc_checker (.bus(u_alloc));

  zf_data_port_if_checker u_install_checker (.bus(u_install));

  zf_data_port_if_checker u_evict_checker (.bus(u_evict));

  zf_xfer_if_checker u_xfer_checker (.bus(u_xfer));

  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_miss u_miss (
      .clk         (clk),
      .rst_n       (rst_n),
      .tag         (u_tag),
      .up          (u_up),
      .alloc       (u_alloc),
      .install_port(u_install),
      .evict_port  (u_evict),
      .xfer        (u_xfer),
      .ctrl        (u_ctrl),
      .install_wake(install_wake)
  );

endmodule
