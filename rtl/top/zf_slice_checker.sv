// Slice port checks

module zf_slice_checker
  import zf_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  irq,
    input logic                  apb_pready,
    // Upstream handshakes
    input logic                  s_axi_awready,
    input logic                  s_axi_wready,
    input logic                  s_axi_arready,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [   UP_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [   UP_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    // Downstream requests
    input logic [ DOWN_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bready,
    input logic [ DOWN_ID_W-1:0] m_axi_arid,
    input logic [    ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rready
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [7:0] MAX_LEN = 8'd3;

  // Burst end within the 4 KiB page of its start
  function automatic logic in_page(logic [PAGE_W-1:0] offset, logic [7:0] len);
    return ({1'b0, offset} + ((PAGE_W + 1)'(len) + 1'b1) * (PAGE_W + 1)'(SEG_BYTES))
        <= (PAGE_W + 1)'(PAGE_BYTES);
  endfunction

  logic ar_in_page;
  logic aw_in_page;

  assign ar_in_page = in_page(m_axi_araddr[PAGE_W-1:0], m_axi_arlen);
  assign aw_in_page = in_page(m_axi_awaddr[PAGE_W-1:0], m_axi_awlen);

  // Ports closed from the first cycle of reset
  assert property (@(posedge clk) !rst_n |-> !(s_axi_awready || s_axi_wready || s_axi_arready ||
      s_axi_rvalid || s_axi_bvalid))
  else $error("%m: upstream valid or ready high in reset");

  assert property (@(posedge clk) !rst_n |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid ||
      m_axi_bready || m_axi_rready))
  else $error("%m: downstream valid or ready high in reset");

  assert property (@(posedge clk) !rst_n |-> !(apb_pready || irq))
  else $error("%m: pready or irq high in reset");

  // Downstream burst form
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == BEAT_SIZE && m_axi_arburst == BURST_INCR && m_axi_arlen <= MAX_LEN &&
      ar_in_page)
  else $error("%m: read burst outside the downstream subset");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == BEAT_SIZE && m_axi_awburst == BURST_INCR && m_axi_awlen <= MAX_LEN &&
      aw_in_page)
  else $error("%m: write burst outside the downstream subset");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("%m: write beat without all strobes");

  // Variant C moves whole blocks
  if (VARIANT == VARIANT_C) begin : g_variant_c
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
        m_axi_arlen == MAX_LEN && m_axi_araddr[BLOCK_OFF_W-1:0] == '0)
    else $error("%m: fill is not one aligned block");

    assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
        m_axi_awlen == MAX_LEN && m_axi_awaddr[BLOCK_OFF_W-1:0] == '0)
    else $error("%m: write-back is not one aligned block");
  end

  // Channel handshakes the slice drives
  zf_handshake_checker #(
      .PAYLOAD_W(DOWN_ID_W + ADDR_W + 8 + 3 + 2)
  ) u_m_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_arvalid),
      .ready  (m_axi_arready),
      .payload({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst})
  );

  zf_handshake_checker #(
      .PAYLOAD_W(DOWN_ID_W + ADDR_W + 8 + 3 + 2)
  ) u_m_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_awvalid),
      .ready  (m_axi_awready),
      .payload({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  zf_handshake_checker #(
      .PAYLOAD_W(AXI_DATA_W + AXI_STRB_W + 1)
  ) u_m_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_wvalid),
      .ready  (m_axi_wready),
      .payload({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  zf_handshake_checker #(
      .PAYLOAD_W(UP_ID_W + AXI_DATA_W + 2 + 1)
  ) u_s_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_rvalid),
      .ready  (s_axi_rready),
      .payload({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  );

  zf_handshake_checker #(
      .PAYLOAD_W(UP_ID_W + 2)
  ) u_s_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_bvalid),
      .ready  (s_axi_bready),
      .payload({s_axi_bid, s_axi_bresp})
  );

endmodule
