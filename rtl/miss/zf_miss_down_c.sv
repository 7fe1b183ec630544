// Variant C downstream adapter

module zf_miss_down_c
  import zf_pkg::*;
#(
    localparam int unsigned DISCARD_CYCLES = 256,
    localparam int unsigned DISCARD_W = $clog2(DISCARD_CYCLES + 1),
    localparam int unsigned IDS = 2 ** XFER_ID_W,
    localparam int unsigned CREDIT_W = $clog2(WB_ADDR_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    zf_xfer_if.memory xfer,

    output logic [DOWN_ID_W-1:0] m_axi_awid,
    output logic [   ADDR_W-1:0] m_axi_awaddr,
    output logic [          7:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic                 m_axi_awlock,
    output logic [          3:0] m_axi_awcache,
    output logic [          2:0] m_axi_awprot,
    output logic [          3:0] m_axi_awqos,
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,

    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    input  logic [DOWN_ID_W-1:0] m_axi_bid,
    input  logic [          1:0] m_axi_bresp,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,

    output logic [DOWN_ID_W-1:0] m_axi_arid,
    output logic [   ADDR_W-1:0] m_axi_araddr,
    output logic [          7:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic                 m_axi_arlock,
    output logic [          3:0] m_axi_arcache,
    output logic [          2:0] m_axi_arprot,
    output logic [          3:0] m_axi_arqos,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,

    input  logic [ DOWN_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  localparam logic [7:0] BURST_LEN = 8'(SEGS_PER_BLOCK - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(SEG_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_BUFFERABLE = 4'h3;

  logic                                          discard_q;
  logic           [DISCARD_W-1:0]                discard_count_q;
  logic                                          ar_valid_q;
  zf_xfer_id_t                                   ar_id_q;
  zf_block_addr_t                                ar_block_q;
  logic                                          aw_valid_q;
  zf_xfer_id_t                                   aw_id_q;
  zf_block_addr_t                                aw_block_q;
  logic           [ CREDIT_W-1:0]                w_credit_q;
  zf_seg_idx_t                                   w_beat_q;
  logic           [      IDS-1:0][SEG_IDX_W-1:0] r_beat_q;
  zf_xfer_id_t                                   r_id;
  logic                                          r_take;
  logic                                          r_pop;
  logic                                          r_out_load;
  logic                                          r_out_valid_q;
  logic                                          r_skid_valid_q;
  zf_xfer_rdata_t                                r_in;
  zf_xfer_rdata_t                                r_out_q;
  zf_xfer_rdata_t                                r_skid_q;
  logic                                          take_read;
  logic                                          take_write;
  logic                                          w_fire;
  logic                                          w_burst_end;
  logic                                          aw_load;
  logic                                          b_take;
  logic                                          b_pop;
  logic                                          b_out_load;
  logic                                          b_out_valid_q;
  logic                                          b_skid_valid_q;
  zf_xfer_wresp_t                                b_in;
  zf_xfer_wresp_t                                b_out_q;
  zf_xfer_wresp_t                                b_skid_q;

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

  // Address channels from transfer requests
  assign take_read = !xfer.req.write && (!ar_valid_q || m_axi_arready);
  assign aw_load = xfer.req.write && (!aw_valid_q || m_axi_awready);
  assign take_write = aw_load;
  assign xfer.req_ready = !discard_q && (take_read || take_write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
    end else begin
      if (xfer.req_valid && xfer.req_ready && !xfer.req.write) begin
        ar_valid_q <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
      if (xfer.req_valid && xfer.req_ready && xfer.req.write) begin
        aw_valid_q <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xfer.req_valid && xfer.req_ready && !xfer.req.write) begin
      ar_id_q <= xfer.req.id;
      ar_block_q <= xfer.req.block;
    end
    if (xfer.req_valid && xfer.req_ready && xfer.req.write) begin
      aw_id_q <= xfer.req.id;
      aw_block_q <= xfer.req.block;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = DOWN_ID_W'(ar_id_q);
  assign m_axi_araddr = block_base(ar_block_q);
  assign m_axi_arlen = BURST_LEN;
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = CACHE_BUFFERABLE;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = DOWN_ID_W'(aw_id_q);
  assign m_axi_awaddr = block_base(aw_block_q);
  assign m_axi_awlen = BURST_LEN;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CACHE_BUFFERABLE;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;

  // W beats only for a write whose AW is shown or taken
  assign m_axi_wvalid = xfer.wdata_valid && (w_credit_q != '0);
  assign m_axi_wdata = xfer.wdata.data;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = w_beat_q == zf_seg_idx_t'(SEGS_PER_BLOCK - 1);
  assign xfer.wdata_ready = m_axi_wready && (w_credit_q != '0);
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign w_burst_end = w_fire && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_credit_q <= '0;
      w_beat_q   <= '0;
    end else begin
      w_credit_q <= w_credit_q + CREDIT_W'(xfer.req_valid && xfer.req_ready && xfer.req.write) -
          CREDIT_W'(w_burst_end);
      if (w_fire) w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // Read beats go straight to the fill path when it takes them, and otherwise
  // wait in an output register with a skid register behind it. Ready comes
  // from the skid register alone, so the fill buffer's bank grant never
  // reaches m_axi_rready.
  assign m_axi_rready = discard_q || !r_skid_valid_q;
  assign r_take = m_axi_rvalid && m_axi_rready && !discard_q;
  assign r_pop = xfer.rdata_valid && xfer.rdata_ready;
  assign r_out_load = r_out_valid_q ? r_pop : r_take && !r_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_out_valid_q  <= 1'b0;
      r_skid_valid_q <= 1'b0;
    end else begin
      if (r_out_load) r_out_valid_q <= r_skid_valid_q || r_take;
      if (r_skid_valid_q) r_skid_valid_q <= !r_pop;
      else r_skid_valid_q <= r_out_valid_q && r_take && !r_pop;
    end
  end

  // Hold a refused beat in the output register, or in the skid register
  // behind a waiting one
  always_ff @(posedge clk) begin
    if (r_out_valid_q && r_take && !r_pop) r_skid_q <= r_in;
    if (r_out_load && r_skid_valid_q) r_out_q <= r_skid_q;
    else if (r_out_load && r_take) r_out_q <= r_in;
  end

  // Count the beats of each ID as they are taken
  assign r_id = zf_xfer_id_t'(m_axi_rid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_beat_q <= '0;
    end else if (r_take) begin
      r_beat_q[r_id] <= r_beat_q[r_id] + 1'b1;
    end
  end

  assign r_in.id = r_id;
  assign r_in.size = SIZE_RAW;
  assign r_in.seg = r_beat_q[r_id];
  assign r_in.data = m_axi_rdata;
  assign r_in.last = r_beat_q[r_id] == zf_seg_idx_t'(SEGS_PER_BLOCK - 1);
  assign r_in.resp = zf_resp_e'(m_axi_rresp);
  assign xfer.rdata_valid = r_out_valid_q || r_take;
  assign xfer.rdata = r_out_valid_q ? r_out_q : r_in;

  // Write responses enter through an output register and a skid register.
  // Ready comes from the skid register alone, so nothing from the B pins
  // reaches the write-back table or the MSHR wake-ups in the same cycle.
  assign m_axi_bready = discard_q || !b_skid_valid_q;
  assign b_take = m_axi_bvalid && m_axi_bready && !discard_q;
  assign b_pop = b_out_valid_q && xfer.wresp_ready;
  assign b_out_load = !b_out_valid_q || b_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_out_valid_q  <= 1'b0;
      b_skid_valid_q <= 1'b0;
    end else begin
      if (b_out_load) b_out_valid_q <= b_skid_valid_q || b_take;
      if (b_skid_valid_q) b_skid_valid_q <= !b_out_load;
      else b_skid_valid_q <= b_take && !b_out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take && !b_skid_valid_q && !b_out_load) b_skid_q <= b_in;
    if (b_out_load && b_skid_valid_q) b_out_q <= b_skid_q;
    else if (b_out_load && b_take) b_out_q <= b_in;
  end

  assign b_in.id = zf_xfer_id_t'(m_axi_bid);
  assign b_in.resp = zf_resp_e'(m_axi_bresp);
  assign xfer.wresp_valid = b_out_valid_q;
  assign xfer.wresp = b_out_q;

  // Beats are counted, and the write size is always a whole block
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{m_axi_rlast, m_axi_rid, m_axi_bid, xfer.req.size, xfer.wdata.last};

endmodule
