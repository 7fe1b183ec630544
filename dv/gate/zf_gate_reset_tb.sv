// Netlist reset from unknown state

`timescale 1ns / 10ps

module zf_gate_reset_tb;

  localparam int unsigned UP_ID_W = 6;
  localparam int unsigned DOWN_ID_W = 6;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned RESET_CYCLES = 16;
  // Past the set sweep of INIT_DONE at 128 sets (4 * 128 + 256 cycles)
  localparam int unsigned CHECK_CYCLES = 1500;
  localparam int unsigned MAX_REPORTS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Upstream AXI
  logic irq;
  logic s_axi_awready;
  logic s_axi_wready;
  logic [UP_ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_arready;
  logic [UP_ID_W-1:0] s_axi_rid;
  logic [DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;

  // Downstream AXI
  logic [DOWN_ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [DOWN_ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_rready;

  // APB
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // Control outputs that must be known out of reset
  typedef struct {
    string name;
    logic  value;
  } control_t;

  zf_slice u_slice (
      .clk          (clk),
      .rst_n        (rst_n),
      .irq          (irq),
      .s_axi_awid   ('0),
      .s_axi_awaddr ('0),
      .s_axi_awlen  ('0),
      .s_axi_awsize ('0),
      .s_axi_awburst('0),
      .s_axi_awlock ('0),
      .s_axi_awcache('0),
      .s_axi_awprot ('0),
      .s_axi_awqos  ('0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  ('0),
      .s_axi_wstrb  ('0),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_arid   ('0),
      .s_axi_araddr ('0),
      .s_axi_arlen  ('0),
      .s_axi_arsize ('0),
      .s_axi_arburst('0),
      .s_axi_arlock ('0),
      .s_axi_arcache('0),
      .s_axi_arprot ('0),
      .s_axi_arqos  ('0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (1'b1),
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
      .m_axi_awready(1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    ('0),
      .m_axi_bresp  ('0),
      .m_axi_bvalid (1'b0),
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
      .m_axi_arready(1'b1),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  ('0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .apb_psel     (1'b0),
      .apb_penable  (1'b0),
      .apb_pwrite   (1'b0),
      .apb_paddr    ('0),
      .apb_pwdata   ('0),
      .apb_pstrb    ('0),
      .apb_pprot    ('0),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr)
  );

  always #5 clk = !clk;

  // Gather the control outputs
  function automatic void gather(ref control_t controls[$]);
    controls = {};
    controls.push_back('{"irq", irq});
    controls.push_back('{"s_axi_awready", s_axi_awready});
    controls.push_back('{"s_axi_wready", s_axi_wready});
    controls.push_back('{"s_axi_bvalid", s_axi_bvalid});
    controls.push_back('{"s_axi_bresp[0]", s_axi_bresp[0]});
    controls.push_back('{"s_axi_bresp[1]", s_axi_bresp[1]});
    controls.push_back('{"s_axi_arready", s_axi_arready});
    controls.push_back('{"s_axi_rvalid", s_axi_rvalid});
    controls.push_back('{"s_axi_rresp[0]", s_axi_rresp[0]});
    controls.push_back('{"s_axi_rresp[1]", s_axi_rresp[1]});
    controls.push_back('{"m_axi_awvalid", m_axi_awvalid});
    controls.push_back('{"m_axi_wvalid", m_axi_wvalid});
    controls.push_back('{"m_axi_bready", m_axi_bready});
    controls.push_back('{"m_axi_arvalid", m_axi_arvalid});
    controls.push_back('{"m_axi_rready", m_axi_rready});
    controls.push_back('{"apb_pready", apb_pready});
    controls.push_back('{"apb_pslverr", apb_pslverr});
  endfunction

  // Hold reset, then check every control output on each cycle after it
  initial begin
    control_t controls[$];
    int unsigned unknown_count;
    int unsigned checked_count;

    unknown_count = 0;
    checked_count = 0;
    $display("gate_reset: reset for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate_reset: checking %0d cycles after reset", CHECK_CYCLES);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      gather(controls);
      foreach (controls[index]) begin
        checked_count++;
        if ($isunknown(controls[index].value)) begin
          unknown_count++;
          if (unknown_count <= MAX_REPORTS) begin
            $error("gate_reset: %s is %b at cycle %0d after reset", controls[index].name,
                   controls[index].value, cycle);
          end
        end
      end
      @(negedge clk);
    end
    $display("gate_reset: %0d checks, %0d unknown", checked_count, unknown_count);
    $display("gate_reset: %0d passed, %0d failed", unknown_count == 0, unknown_count != 0);
    $finish;
  end

endmodule
