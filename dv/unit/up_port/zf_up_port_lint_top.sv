// Upstream port top with plain ports

module zf_up_port_lint_top
  import zf_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // Upstream AXI4 slave
    input  logic [     UP_ID_W-1:0] s_axi_awid,
    input  logic [      ADDR_W-1:0] s_axi_awaddr,
    input  logic [             7:0] s_axi_awlen,
    input  logic [             2:0] s_axi_awsize,
    input  logic [             1:0] s_axi_awburst,
    input  logic                    s_axi_awlock,
    input  logic [             3:0] s_axi_awcache,
    input  logic [             2:0] s_axi_awprot,
    input  logic [             3:0] s_axi_awqos,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [  AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [     UP_ID_W-1:0] s_axi_bid,
    output logic [             1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    input  logic [     UP_ID_W-1:0] s_axi_arid,
    input  logic [      ADDR_W-1:0] s_axi_araddr,
    input  logic [             7:0] s_axi_arlen,
    input  logic [             2:0] s_axi_arsize,
    input  logic [             1:0] s_axi_arburst,
    input  logic                    s_axi_arlock,
    input  logic [             3:0] s_axi_arcache,
    input  logic [             2:0] s_axi_arprot,
    input  logic [             3:0] s_axi_arqos,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [     UP_ID_W-1:0] s_axi_rid,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    // Lookups
    output logic                    lookup_valid,
    input  logic                    lookup_ready,
    output logic [       REQ_W-1:0] lookup_req,
    output logic [             2:0] lookup_kind,
    output logic [BLOCK_ADDR_W-1:0] lookup_block,
    output logic                    lookup_sector,
    output logic                    lookup_whole,
    output logic                    lookup_critical,
    // Write-buffer reads by the tag pipeline
    input  logic                    tag_wbuf_req_valid,
    output logic                    tag_wbuf_req_ready,
    input  logic [       REQ_W-1:0] tag_wbuf_req_entry,
    input  logic                    tag_wbuf_req_beat,
    output logic                    tag_wbuf_data_valid,
    input  logic                    tag_wbuf_data_ready,
    output logic [       REQ_W-1:0] tag_wbuf_data_entry,
    output logic                    tag_wbuf_data_beat,
    output logic [       SEG_W-1:0] tag_wbuf_data_data,
    output logic [   SEG_BYTES-1:0] tag_wbuf_data_strb,
    // Completions and hit data
    input  logic                    complete_valid,
    output logic                    complete_ready,
    input  logic [       REQ_W-1:0] complete_req,
    input  logic [             1:0] complete_outcome,
    input  logic [             1:0] complete_retry,
    input  logic [             1:0] complete_resp,
    input  logic [      MSHR_W-1:0] complete_mshr,
    input  logic                    hit_valid,
    output logic                    hit_ready,
    input  logic [       REQ_W-1:0] hit_req,
    input  logic                    hit_beat,
    input  logic [       SEG_W-1:0] hit_data,
    input  logic                    hit_error,
    input  logic                    hit_damaged,
    input  logic [   SEG_PTR_W-1:0] hit_ptr,
    // Miss engine
    input  logic                    miss_wbuf_req_valid,
    output logic                    miss_wbuf_req_ready,
    input  logic [       REQ_W-1:0] miss_wbuf_req_entry,
    input  logic                    miss_wbuf_req_beat,
    output logic                    miss_wbuf_data_valid,
    input  logic                    miss_wbuf_data_ready,
    output logic [       REQ_W-1:0] miss_wbuf_data_entry,
    output logic                    miss_wbuf_data_beat,
    output logic [       SEG_W-1:0] miss_wbuf_data_data,
    output logic [   SEG_BYTES-1:0] miss_wbuf_data_strb,
    input  logic                    fill_valid,
    output logic                    fill_ready,
    input  logic [       REQ_W-1:0] fill_req,
    input  logic                    fill_beat,
    input  logic [       SEG_W-1:0] fill_data,
    input  logic                    fill_error,
    input  logic                    target_done_valid,
    output logic                    target_done_ready,
    input  logic [       REQ_W-1:0] target_done_req,
    input  logic [             1:0] target_done_resp,
    input  logic [ RETRY_KINDS-1:0] wake,
    // Control
    input  logic                    cfg_enable,
    input  logic [      ADDR_W-1:0] cfg_smt_size,
    input  logic                    cmd_hold_answer,
    output logic                    status_init_done,
    output logic                    status_drained,
    output logic                    status_request_seen,
    output logic                    status_other,
    output logic                    errlog_valid,
    input  logic                    errlog_ready,
    output logic [  ERR_KIND_W-1:0] errlog_kind,
    output logic [ERR_SOURCE_W-1:0] errlog_source,
    output logic [ERR_DETAIL_W-1:0] errlog_detail,
    output logic [      ADDR_W-1:0] errlog_addr,
    output logic [COUNT_STEP_W-1:0] count_uncorrectable,
    input  logic                    maint_valid,
    output logic                    maint_ready,
    input  logic [             1:0] maint_op,
    input  logic                    maint_whole,
    input  logic [       SET_W-1:0] maint_set,
    input  logic [BLOCK_ADDR_W-1:0] maint_block,
    output logic                    maint_done_valid,
    input  logic                    maint_done_ready,
    output logic [             1:0] maint_done_resp
);

  zf_lookup_if u_lookup (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_complete_if u_complete (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_up_miss_if u_miss (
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

  // Lookup wiring
  assign lookup_valid = u_lookup.lookup_valid;
  assign u_lookup.lookup_ready = lookup_ready;
  assign lookup_req = u_lookup.lookup.req;
  assign lookup_kind = u_lookup.lookup.kind;
  assign lookup_block = u_lookup.lookup.block;
  assign lookup_sector = u_lookup.lookup.sector;
  assign lookup_whole = u_lookup.lookup_whole;
  assign lookup_critical = u_lookup.lookup_critical;

  assign u_lookup.wbuf_req_valid = tag_wbuf_req_valid;
  assign tag_wbuf_req_ready = u_lookup.wbuf_req_ready;
  assign u_lookup.wbuf_req.req = tag_wbuf_req_entry;
  assign u_lookup.wbuf_req.beat = tag_wbuf_req_beat;
  assign tag_wbuf_data_valid = u_lookup.wbuf_data_valid;
  assign u_lookup.wbuf_data_ready = tag_wbuf_data_ready;
  assign tag_wbuf_data_entry = u_lookup.wbuf_data.req;
  assign tag_wbuf_data_beat = u_lookup.wbuf_data.beat;
  assign tag_wbuf_data_data = u_lookup.wbuf_data.data;
  assign tag_wbuf_data_strb = u_lookup.wbuf_data.strb;

  // Completion wiring
  assign u_complete.complete_valid = complete_valid;
  assign complete_ready = u_complete.complete_ready;
  assign u_complete.complete.req = complete_req;
  assign u_complete.complete.outcome = zf_outcome_e'(complete_outcome);
  assign u_complete.complete.retry = zf_retry_e'(complete_retry);
  assign u_complete.complete.resp = zf_resp_e'(complete_resp);
  assign u_complete.complete.mshr = complete_mshr;
  assign u_complete.hit_data_valid = hit_valid;
  assign hit_ready = u_complete.hit_data_ready;
  assign u_complete.hit_data.req = hit_req;
  assign u_complete.hit_data.beat = hit_beat;
  assign u_complete.hit_data.data = hit_data;
  assign u_complete.hit_data.error = hit_error;
  assign u_complete.hit_data.damaged = hit_damaged;
  assign u_complete.hit_data.ptr = hit_ptr;

  // Miss wiring
  assign u_miss.wbuf_req_valid = miss_wbuf_req_valid;
  assign miss_wbuf_req_ready = u_miss.wbuf_req_ready;
  assign u_miss.wbuf_req.req = miss_wbuf_req_entry;
  assign u_miss.wbuf_req.beat = miss_wbuf_req_beat;
  assign miss_wbuf_data_valid = u_miss.wbuf_data_valid;
  assign u_miss.wbuf_data_ready = miss_wbuf_data_ready;
  assign miss_wbuf_data_entry = u_miss.wbuf_data.req;
  assign miss_wbuf_data_beat = u_miss.wbuf_data.beat;
  assign miss_wbuf_data_data = u_miss.wbuf_data.data;
  assign miss_wbuf_data_strb = u_miss.wbuf_data.strb;
  assign u_miss.fill_valid = fill_valid;
  assign fill_ready = u_miss.fill_ready;
  assign u_miss.fill.req = fill_req;
  assign u_miss.fill.beat = fill_beat;
  assign u_miss.fill.data = fill_data;
  assign u_miss.fill.error = fill_error;
  assign u_miss.fill.damaged = 1'b0;
  assign u_miss.fill.ptr = '0;
  assign u_miss.target_done_valid = target_done_valid;
  assign target_done_ready = u_miss.target_done_ready;
  assign u_miss.target_done.req = target_done_req;
  assign u_miss.target_done.resp = zf_resp_e'(target_done_resp);
  assign u_miss.wake = wake;

  // Control wiring
  always_comb begin
    u_ctrl.cfg = '0;
    u_ctrl.cfg.enable = cfg_enable;
    u_ctrl.cfg.smt_size = cfg_smt_size;
  end

  always_comb begin
    u_ctrl.cmd = '0;
    u_ctrl.cmd.hold_answer = cmd_hold_answer;
  end

  assign u_ctrl.errlog_ready = errlog_ready;
  assign status_init_done = u_ctrl.status.init_done;
  assign status_drained = u_ctrl.status.drained;
  assign status_request_seen = u_ctrl.status.request_seen;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign errlog_kind = u_ctrl.errlog.kind;
  assign errlog_source = u_ctrl.errlog.source;
  assign errlog_detail = u_ctrl.errlog.detail;
  assign errlog_addr = u_ctrl.errlog.addr;
  assign count_uncorrectable = u_ctrl.count[CNT_UNCORRECTABLE_ERRORS];

  // Counts other than UNCORRECTABLE_ERRORS must stay zero
  always_comb begin
    zf_count_steps_t others;
    others = u_ctrl.count;
    others[CNT_UNCORRECTABLE_ERRORS] = '0;
    status_other = |{others,
      u_ctrl.status.heap_wait, u_ctrl.status.mshrs_empty, u_ctrl.status.reservation_waiting,
      u_ctrl.status.paused, u_ctrl.status.smt_cleared, u_ctrl.status.free_segs,
        u_ctrl.status.fenced_segs, u_ctrl.status.pool_count};
  end

  assign u_maint.maint_valid = maint_valid;
  assign maint_ready = u_maint.maint_ready;
  assign u_maint.maint.op = zf_maint_op_e'(maint_op);
  assign u_maint.maint.whole = maint_whole;
  assign u_maint.maint.set = maint_set;
  assign u_maint.maint.block = maint_block;
  assign maint_done_valid = u_maint.maint_done_valid;
  assign u_maint.maint_done_ready = maint_done_ready;
  assign maint_done_resp = u_maint.maint_done.resp;

  zf_up_port u_up_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awqos    (s_axi_awqos),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .s_axi_arcache  (s_axi_arcache),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_arqos    (s_axi_arqos),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .lookup         (u_lookup.up_port),
      .complete       (u_complete.up_port),
      .miss           (u_miss.up_port),
      .ctrl           (u_ctrl.unit),
      .maint          (u_maint.unit)
  );

  // Interface checkers
  zf_lookup_if_checker u_lookup_checker (.bus(u_lookup.monitor));
  zf_complete_if_checker u_complete_checker (.bus(u_complete.monitor));
  zf_up_miss_if_checker u_miss_checker (.bus(u_miss.monitor));
  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl.monitor));
  zf_maint_if_checker u_maint_checker (.bus(u_maint.monitor));

endmodule
