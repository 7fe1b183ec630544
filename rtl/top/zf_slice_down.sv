// Downstream side of the slice

module zf_slice_down
  import zf_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              init_done,
    // Block transfers from the miss engine
           zf_xfer_if.memory                  xfer,
    // Memory-side store control, variant U
           zf_ctrl_if.unit                    store_ctrl,
           zf_maint_if.unit                   store_maint,
    // Downstream AXI4 master
    output logic             [ DOWN_ID_W-1:0] m_axi_awid,
    output logic             [    ADDR_W-1:0] m_axi_awaddr,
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
    output logic             [    ADDR_W-1:0] m_axi_araddr,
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

  // Handshake outputs of the built master, before the reset gate
  logic awvalid;
  logic wvalid;
  logic bready;
  logic arvalid;
  logic rready;

  if (VARIANT == VARIANT_U) begin : g_store
    localparam int unsigned DISCARD_CYCLES = 256;
    localparam int unsigned DISCARD_W = $clog2(DISCARD_CYCLES + 1);

    logic                 discard_q;
    logic [DISCARD_W-1:0] discard_count_q;
    logic                 store_awvalid;
    logic                 store_awready;
    logic                 store_wvalid;
    logic                 store_wready;
    logic                 store_bvalid;
    logic                 store_bready;
    logic                 store_arvalid;
    logic                 store_arready;
    logic                 store_rvalid;
    logic                 store_rready;

    // Drop responses left over from before the reset
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        discard_q <= 1'b1;
        discard_count_q <= '0;
      end else if (discard_q) begin
        if (discard_count_q != DISCARD_W'(DISCARD_CYCLES)) begin
          discard_count_q <= discard_count_q + 1'b1;
        end else if (init_done) begin
          discard_q <= 1'b0;
        end
      end
    end

    // Hide the old responses from the store and take them. The store issues
    // nothing this early, and its requests are held back in the window as
    // well, so that no new response can be dropped.
    assign store_bvalid = m_axi_bvalid && !discard_q;
    assign store_rvalid = m_axi_rvalid && !discard_q;
    assign bready = store_bready || discard_q;
    assign rready = store_rready || discard_q;
    assign awvalid = store_awvalid && !discard_q;
    assign wvalid = store_wvalid && !discard_q;
    assign arvalid = store_arvalid && !discard_q;
    assign store_awready = m_axi_awready && !discard_q;
    assign store_wready = m_axi_wready && !discard_q;
    assign store_arready = m_axi_arready && !discard_q;

    zf_mem_store u_mem_store (
        .clk          (clk),
        .rst_n        (rst_n),
        .xfer         (xfer),
        .ctrl         (store_ctrl),
        .store_maint  (store_maint),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awlock (m_axi_awlock),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_awqos  (m_axi_awqos),
        .m_axi_awvalid(store_awvalid),
        .m_axi_awready(store_awready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wvalid (store_wvalid),
        .m_axi_wready (store_wready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_bvalid (store_bvalid),
        .m_axi_bready (store_bready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock (m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_arqos  (m_axi_arqos),
        .m_axi_arvalid(store_arvalid),
        .m_axi_arready(store_arready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_axi_rvalid (store_rvalid),
        .m_axi_rready (store_rready)
    );
  end else begin : g_adapter
    zf_miss_down_c u_down_c (
        .clk          (clk),
        .rst_n        (rst_n),
        .init_done    (init_done),
        .xfer         (xfer),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awlock (m_axi_awlock),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_awqos  (m_axi_awqos),
        .m_axi_awvalid(awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wvalid (wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (bready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock (m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_arqos  (m_axi_arqos),
        .m_axi_arvalid(arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (rready)
    );

    // Variant C has no store: it reports nothing and never takes a metadata write-back
    assign store_ctrl.status = '0;
    assign store_ctrl.count = '0;
    assign store_ctrl.errlog_valid = 1'b0;
    assign store_ctrl.errlog = '0;
    assign store_maint.maint_ready = 1'b0;
    assign store_maint.maint_done_valid = 1'b0;
    assign store_maint.maint_done = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_store;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_store = ^{
        store_ctrl.cfg,
        store_ctrl.cmd,
        store_ctrl.errlog_ready,
        store_maint.maint_valid,
        store_maint.maint,
        store_maint.maint_done_ready
    };
  end

  // Hold every valid and ready low from the first cycle of reset
  assign m_axi_awvalid = awvalid && rst_n;
  assign m_axi_wvalid  = wvalid && rst_n;
  assign m_axi_bready  = bready && rst_n;
  assign m_axi_arvalid = arvalid && rst_n;
  assign m_axi_rready  = rready && rst_n;

endmodule
