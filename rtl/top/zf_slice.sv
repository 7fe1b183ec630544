// Zofingen-LLC slice

module zf_slice #(
    parameter int unsigned NUM_SETS = zf_pkg::NUM_SETS,
    parameter zf_pkg::zf_variant_e VARIANT = zf_pkg::VARIANT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          irq,
    // Upstream AXI4 slave
    input  logic [   zf_pkg::UP_ID_W-1:0] s_axi_awid,
    input  logic [    zf_pkg::ADDR_W-1:0] s_axi_awaddr,
    input  logic [                   7:0] s_axi_awlen,
    input  logic [                   2:0] s_axi_awsize,
    input  logic [                   1:0] s_axi_awburst,
    input  logic                          s_axi_awlock,
    input  logic [                   3:0] s_axi_awcache,
    input  logic [                   2:0] s_axi_awprot,
    input  logic [                   3:0] s_axi_awqos,
    input  logic                          s_axi_awvalid,
    output logic                          s_axi_awready,
    input  logic [zf_pkg::AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [zf_pkg::AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                          s_axi_wlast,
    input  logic                          s_axi_wvalid,
    output logic                          s_axi_wready,
    output logic [   zf_pkg::UP_ID_W-1:0] s_axi_bid,
    output logic [                   1:0] s_axi_bresp,
    output logic                          s_axi_bvalid,
    input  logic                          s_axi_bready,
    input  logic [   zf_pkg::UP_ID_W-1:0] s_axi_arid,
    input  logic [    zf_pkg::ADDR_W-1:0] s_axi_araddr,
    input  logic [                   7:0] s_axi_arlen,
    input  logic [                   2:0] s_axi_arsize,
    input  logic [                   1:0] s_axi_arburst,
    input  logic                          s_axi_arlock,
    input  logic [                   3:0] s_axi_arcache,
    input  logic [                   2:0] s_axi_arprot,
    input  logic [                   3:0] s_axi_arqos,
    input  logic                          s_axi_arvalid,
    output logic                          s_axi_arready,
    output logic [   zf_pkg::UP_ID_W-1:0] s_axi_rid,
    output logic [zf_pkg::AXI_DATA_W-1:0] s_axi_rdata,
    output logic [                   1:0] s_axi_rresp,
    output logic                          s_axi_rlast,
    output logic                          s_axi_rvalid,
    input  logic                          s_axi_rready,
    // Downstream AXI4 master
    output logic [ zf_pkg::DOWN_ID_W-1:0] m_axi_awid,
    output logic [    zf_pkg::ADDR_W-1:0] m_axi_awaddr,
    output logic [                   7:0] m_axi_awlen,
    output logic [                   2:0] m_axi_awsize,
    output logic [                   1:0] m_axi_awburst,
    output logic                          m_axi_awlock,
    output logic [                   3:0] m_axi_awcache,
    output logic [                   2:0] m_axi_awprot,
    output logic [                   3:0] m_axi_awqos,
    output logic                          m_axi_awvalid,
    input  logic                          m_axi_awready,
    output logic [zf_pkg::AXI_DATA_W-1:0] m_axi_wdata,
    output logic [zf_pkg::AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                          m_axi_wlast,
    output logic                          m_axi_wvalid,
    input  logic                          m_axi_wready,
    input  logic [ zf_pkg::DOWN_ID_W-1:0] m_axi_bid,
    input  logic [                   1:0] m_axi_bresp,
    input  logic                          m_axi_bvalid,
    output logic                          m_axi_bready,
    output logic [ zf_pkg::DOWN_ID_W-1:0] m_axi_arid,
    output logic [    zf_pkg::ADDR_W-1:0] m_axi_araddr,
    output logic [                   7:0] m_axi_arlen,
    output logic [                   2:0] m_axi_arsize,
    output logic [                   1:0] m_axi_arburst,
    output logic                          m_axi_arlock,
    output logic [                   3:0] m_axi_arcache,
    output logic [                   2:0] m_axi_arprot,
    output logic [                   3:0] m_axi_arqos,
    output logic                          m_axi_arvalid,
    input  logic                          m_axi_arready,
    input  logic [ zf_pkg::DOWN_ID_W-1:0] m_axi_rid,
    input  logic [zf_pkg::AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                   1:0] m_axi_rresp,
    input  logic                          m_axi_rlast,
    input  logic                          m_axi_rvalid,
    output logic                          m_axi_rready,
    // APB4 register port
    input  logic                          apb_psel,
    input  logic                          apb_penable,
    input  logic                          apb_pwrite,
    input  logic [zf_pkg::APB_ADDR_W-1:0] apb_paddr,
    input  logic [zf_pkg::APB_DATA_W-1:0] apb_pwdata,
    input  logic [                   3:0] apb_pstrb,
    input  logic [                   2:0] apb_pprot,
    output logic [zf_pkg::APB_DATA_W-1:0] apb_prdata,
    output logic                          apb_pready,
    output logic                          apb_pslverr
);

  // Allocator clients
  localparam int unsigned ALLOC_CLIENTS = 2;
  localparam int unsigned ALLOC_MISS = 0;
  localparam int unsigned ALLOC_RECOMP = 1;
  localparam int unsigned RELEASE_CLIENTS = 1;
  localparam int unsigned RELEASE_TAG_PIPE = 0;

  // The units size themselves from the package, so the parameters must match it
  if (NUM_SETS != zf_pkg::NUM_SETS) begin : g_num_sets_check
    $error("NUM_SETS %0d differs from ZF_NUM_SETS %0d", NUM_SETS, zf_pkg::NUM_SETS);
  end
  if (VARIANT != zf_pkg::VARIANT) begin : g_variant_check
    $error("VARIANT differs from ZF_VARIANT");
  end

  // Unit boundaries
  zf_lookup_if u_lookup (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_complete_if u_complete (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_up_miss_if u_up_miss (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_tag_miss_if u_tag_miss (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_alloc_if u_alloc[ALLOC_CLIENTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_release_if u_release[RELEASE_CLIENTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_node_if u_node (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_fence_if u_fence (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_reclaim_if u_reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_repl_if u_repl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_offer_if u_offer (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_recomp_if u_recomp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_xfer_if u_xfer (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Data-array ports A to D
  zf_data_port_if u_data_hit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_data_port_if u_data_install (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_data_port_if u_data_recomp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_data_port_if u_data_evict (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Control, one interface per unit
  zf_ctrl_if u_ctrl_up_port (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_tag_pipe (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_alloc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_repl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_recomp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_miss (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_store (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_data (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_maint_if u_maint (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_maint_if u_store_maint (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Side signals between units
  logic install_wake;
  logic init_done;

  // Upstream port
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
      .lookup         (u_lookup),
      .complete       (u_complete),
      .miss           (u_up_miss),
      .ctrl           (u_ctrl_up_port),
      .maint          (u_maint)
  );

  // Tag pipeline
  zf_tag_pipe u_tag_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (u_lookup),
      .complete       (u_complete),
      .miss           (u_tag_miss),
      .alloc          (u_release[RELEASE_TAG_PIPE]),
      .node           (u_node),
      .repl           (u_repl),
      .recomp         (u_recomp),
      .data           (u_data_hit),
      .ctrl           (u_ctrl_tag_pipe)
  );

  // Allocator
  zf_alloc #(
      .RESERVE_CLIENTS(ALLOC_CLIENTS),
      .RELEASE_CLIENTS(RELEASE_CLIENTS)
  ) u_alloc_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .client  (u_alloc),
      .releaser(u_release),
      .node    (u_node),
      .fence   (u_fence),
      .reclaim (u_reclaim),
      .ctrl    (u_ctrl_alloc)
  );

  // Replacement engine
  zf_repl u_repl_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .repl   (u_repl),
      .reclaim(u_reclaim),
      .offer  (u_offer),
      .ctrl   (u_ctrl_repl)
  );

  // Recompression controller
  zf_recomp u_recomp_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .offer (u_offer),
      .recomp(u_recomp),
      .data  (u_data_recomp),
      .alloc (u_alloc[ALLOC_RECOMP]),
      .ctrl  (u_ctrl_recomp)
  );

  // Miss engine
  zf_miss u_miss (
      .clk         (clk),
      .rst_n       (rst_n),
      .tag         (u_tag_miss),
      .up          (u_up_miss),
      .alloc       (u_alloc[ALLOC_MISS]),
      .install_port(u_data_install),
      .evict_port  (u_data_evict),
      .xfer        (u_xfer),
      .ctrl        (u_ctrl_miss),
      .install_wake(install_wake)
  );

  // Data array
  zf_data_array u_data_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .hit_port    (u_data_hit),
      .install_port(u_data_install),
      .recomp_port (u_data_recomp),
      .evict_port  (u_data_evict),
      .fence       (u_fence),
      .ctrl        (u_ctrl_data)
  );

  // Control unit
  zf_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .irq             (irq),
      .up_port_ctrl    (u_ctrl_up_port),
      .tag_pipe_ctrl   (u_ctrl_tag_pipe),
      .alloc_ctrl      (u_ctrl_alloc),
      .repl_ctrl       (u_ctrl_repl),
      .recomp_ctrl     (u_ctrl_recomp),
      .miss_ctrl       (u_ctrl_miss),
      .store_ctrl      (u_ctrl_store),
      .data_ctrl       (u_ctrl_data),
      .maint_ctrl      (u_maint),
      .store_maint_ctrl(u_store_maint)
  );

  assign install_wake = u_tag_miss.install_wake;

  // Tables initialized, which ends the downstream response drain after reset
  assign init_done = u_ctrl_up_port.status.init_done && u_ctrl_tag_pipe.status.init_done &&
      u_ctrl_alloc.status.init_done && u_ctrl_repl.status.init_done &&
      u_ctrl_recomp.status.init_done && u_ctrl_miss.status.init_done &&
      u_ctrl_data.status.init_done;

  // Downstream: variant C adapter or variant U memory-side store
  zf_slice_down u_down (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .xfer         (u_xfer),
      .store_ctrl   (u_ctrl_store),
      .store_maint  (u_store_maint),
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

endmodule
