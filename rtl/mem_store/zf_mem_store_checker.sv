// Memory-side store checks

module zf_mem_store_checker
  import zf_pkg::*;
#(
    localparam int unsigned IDS = 2 ** DOWN_ID_W,
    localparam int unsigned PAGE_BYTES = 4096
) (
    input logic                      clk,
    input logic                      rst_n,
    // Write address and data
    input logic     [ DOWN_ID_W-1:0] awid,
    input zf_addr_t                  awaddr,
    input logic     [           7:0] awlen,
    input logic     [           2:0] awsize,
    input logic     [           1:0] awburst,
    input logic                      awvalid,
    input logic                      awready,
    input logic     [AXI_DATA_W-1:0] wdata,
    input logic                      wlast,
    input logic                      wvalid,
    input logic                      wready,
    input logic     [ DOWN_ID_W-1:0] bid,
    input logic                      bvalid,
    input logic                      bready,
    // Read address and data
    input logic     [ DOWN_ID_W-1:0] arid,
    input zf_addr_t                  araddr,
    input logic     [           7:0] arlen,
    input logic     [           2:0] arsize,
    input logic     [           1:0] arburst,
    input logic                      arvalid,
    input logic                      arready,
    input logic     [ DOWN_ID_W-1:0] rid,
    input logic                      rlast,
    input logic                      rvalid,
    input logic                      rready,
    // Unit state
    input logic                      init_done,
    input logic                      heap_wait,
    input logic                      req_ready
);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // Channel handshakes: valid and payload held until ready
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen}
  ))
  else $error("%m: AW dropped or changed before awready");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wlast}
  ))
  else $error("%m: W dropped or changed before wready");

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ))
  else $error("%m: AR dropped or changed before arready");

  handshakes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ))
  else $error("%m: downstream valid or ready unknown");

  // Burst shape: INCR of 1 to 4 beats of 32 bytes inside one 4 KiB page
  function automatic logic inside_page(logic [11:0] offset, logic [7:0] len);
    return 32'(offset) + (32'(len) + 1) * SEG_BYTES <= PAGE_BYTES;
  endfunction

  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awlen < 8'd4 && awsize == 3'd5 && awburst == 2'd1 && awaddr[4:0] == '0)
  else $error("%m: write burst shape");

  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arlen < 8'd4 && arsize == 3'd5 && arburst == 2'd1 && araddr[4:0] == '0)
  else $error("%m: read burst shape");

  aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> inside_page(awaddr[11:0], awlen))
  else $error("%m: write burst crosses a 4 KiB boundary");

  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> inside_page(araddr[11:0], arlen))
  else $error("%m: read burst crosses a 4 KiB boundary");

  // Outstanding transactions by ID
  logic     [IDS-1:0] reads_q;
  logic     [IDS-1:0] writes_q;
  zf_addr_t           read_addr_q [IDS];
  logic     [    7:0] read_len_q  [IDS];
  zf_addr_t           write_addr_q[IDS];
  logic     [    7:0] write_len_q [IDS];
  logic     [    2:0] aw_ahead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      if (r_fire && rlast) reads_q[rid] <= 1'b0;
      if (b_fire) writes_q[bid] <= 1'b0;
      if (ar_fire) begin
        reads_q[arid] <= 1'b1;
        read_addr_q[arid] <= araddr;
        read_len_q[arid] <= arlen;
      end
      if (aw_fire) begin
        writes_q[awid] <= 1'b1;
        write_addr_q[awid] <= awaddr;
        write_len_q[awid] <= awlen;
      end
    end
  end

  function automatic logic overlaps(zf_addr_t addr_a, logic [7:0] len_a, zf_addr_t addr_b,
                                    logic [7:0] len_b);
    return addr_a < addr_b + (ADDR_W'(len_b) + 1) * SEG_BYTES
        && addr_b < addr_a + (ADDR_W'(len_a) + 1) * SEG_BYTES;
  endfunction

  logic read_clash;
  logic write_clash;

  always_comb begin
    read_clash  = 1'b0;
    write_clash = 1'b0;
    for (int unsigned id = 0; id < IDS; id++) begin
      if (writes_q[id] && overlaps(araddr, arlen, write_addr_q[id], write_len_q[id]))
        read_clash = 1'b1;
      if (writes_q[id] && overlaps(awaddr, awlen, write_addr_q[id], write_len_q[id]))
        write_clash = 1'b1;
      if (reads_q[id] && overlaps(awaddr, awlen, read_addr_q[id], read_len_q[id]))
        write_clash = 1'b1;
    end
  end

  ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !reads_q[arid])
  else $error("%m: read ID %0d reused while outstanding", arid);

  aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !writes_q[awid])
  else $error("%m: write ID %0d reused while outstanding", awid);

  read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_clash)
  else $error("%m: read of 0x%0h before the response of a write to it", araddr);

  write_after_access :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !write_clash)
  else $error("%m: write to 0x%0h overlaps an outstanding transfer", awaddr);

  // Responses only for outstanding transactions
  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> writes_q[bid])
  else $error("%m: write response for idle ID %0d", bid);

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> reads_q[rid])
  else $error("%m: read data for idle ID %0d", rid);

  // W beats follow their AW, no earlier than its valid
  always_ff @(posedge clk) begin
    if (!rst_n) aw_ahead_q <= '0;
    else aw_ahead_q <= aw_ahead_q + 3'(aw_fire) - 3'(w_fire && wlast);
  end

  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> awvalid || aw_ahead_q != '0)
  else $error("%m: write data before its address");

  // Requests are taken only after the SMT clear, and never while the heap waits
  // for a block of the same request
  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> init_done)
  else $error("%m: request accepted before initialization and SMT clear");

  heap_wait_seen :
  cover property (@(posedge clk) disable iff (!rst_n) heap_wait);

endmodule
