// Miss engine block uniqueness proof top

module zf_miss_unique_formal
  import zf_pkg::*;
#(
    parameter int unsigned RESET_CYCLES = 1
) (
    input logic clk,

    // Tag pipeline side
    input logic             query_valid,
    input zf_mshr_query_t   query,
    input logic             open_valid,
    input zf_mshr_open_t    open,
    input logic             block_data_valid,
    input zf_fill_beat_t    block_data,
    input logic             install_ready,
    input logic             install_resp_valid,
    input zf_install_resp_t install_resp,
    input logic             install_wake,

    // Upstream port side
    input logic          wbuf_req_ready,
    input logic          wbuf_data_valid,
    input zf_wbuf_data_t wbuf_data,
    input logic          fill_ready,
    input logic          target_done_ready,

    // Allocator and data array
    input logic         reserve_ready,
    input logic         grant_valid,
    input zf_grant_t    grant,
    input logic         free_ready,
    input logic         b_cmd_ready,
    input logic         b_rsp_valid,
    input zf_data_rsp_t b_rsp,
    input logic         d_cmd_ready,
    input logic         d_rsp_valid,
    input zf_data_rsp_t d_rsp,

    // Memory side and control
    input logic           req_ready,
    input logic           wdata_ready,
    input logic           rdata_valid,
    input zf_xfer_rdata_t rdata,
    input logic           wresp_valid,
    input zf_xfer_wresp_t wresp,
    input zf_cfg_t        cfg,
    input zf_ctrl_cmd_t   cmd,
    input logic           errlog_ready,

    // Watched block, held for the whole trace
    input zf_block_addr_t watch_block
);

  localparam int unsigned QUERY_DELAY = 3;
  localparam int unsigned MSHR_COUNT_W = $clog2(MSHRS + 1);
  localparam int unsigned TABLE_COUNT_W = $clog2(WB_ADDR_ENTRIES + 1);

  // The proof needs a known first cycle to place the reset
  /* verilator lint_off PROCASSINIT */
  logic [1:0] cycle_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    if (cycle_q != 2'd3) cycle_q <= cycle_q + 2'd1;
  end

  assign rst_n = cycle_q >= 2'(RESET_CYCLES);

  // Hold the watched block
  zf_block_addr_t watch_block_q;

  always_ff @(posedge clk) watch_block_q <= watch_block;

  always_comb begin
    if (cycle_q != '0) assume (watch_block == watch_block_q);
  end

  // Design under proof
  zf_tag_miss_if tag_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_up_miss_if up_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_alloc_if alloc_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_data_port_if install_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_data_port_if evict_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_xfer_if xfer_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if ctrl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // The tag pipeline takes every open answer at once
  assign tag_if.query_valid = query_valid;
  assign tag_if.query = query;
  assign tag_if.open_valid = open_valid;
  assign tag_if.open = open;
  assign tag_if.open_resp_ready = 1'b1;
  assign tag_if.block_data_valid = block_data_valid;
  assign tag_if.block_data = block_data;
  assign tag_if.install_ready = install_ready;
  assign tag_if.install_resp_valid = install_resp_valid;
  assign tag_if.install_resp = install_resp;
  assign tag_if.install_wake = install_wake;
  assign up_if.wbuf_req_ready = wbuf_req_ready;
  assign up_if.wbuf_data_valid = wbuf_data_valid;
  assign up_if.wbuf_data = wbuf_data;
  assign up_if.fill_ready = fill_ready;
  assign up_if.target_done_ready = target_done_ready;
  assign alloc_if.reserve_ready = reserve_ready;
  assign alloc_if.grant_valid = grant_valid;
  assign alloc_if.grant = grant;
  assign alloc_if.free_ready = free_ready;
  assign install_if.cmd_ready = b_cmd_ready;
  assign install_if.rsp_valid = b_rsp_valid;
  assign install_if.rsp = b_rsp;
  assign evict_if.cmd_ready = d_cmd_ready;
  assign evict_if.rsp_valid = d_rsp_valid;
  assign evict_if.rsp = d_rsp;
  assign xfer_if.req_ready = req_ready;
  assign xfer_if.wdata_ready = wdata_ready;
  assign xfer_if.rdata_valid = rdata_valid;
  assign xfer_if.rdata = rdata;
  assign xfer_if.wresp_valid = wresp_valid;
  assign xfer_if.wresp = wresp;
  assign ctrl_if.cfg = cfg;
  assign ctrl_if.cmd = cmd;
  assign ctrl_if.errlog_ready = errlog_ready;

  zf_miss u_miss (
      .clk         (clk),
      .rst_n       (rst_n),
      .tag         (tag_if.miss),
      .up          (up_if.miss),
      .alloc       (alloc_if.client),
      .install_port(install_if.client),
      .evict_port  (evict_if.client),
      .xfer        (xfer_if.miss),
      .ctrl        (ctrl_if.unit),
      .install_wake(install_wake)
  );

  // Tag-side rule: an open that makes an MSHR (miss, store-back, growth)
  // follows a query of its block whose answer named no MSHR, and no other
  // such open of the block is taken from the query's cycle until it is taken.
  // The open may come in the cycle of the answer. The tag pipeline keeps this
  // by querying at the set read and holding one operation per set, and a
  // block belongs to one set. Write-back opens are free, because the address
  // table refuses a block it holds.
  logic                   open_taken;
  logic                   open_counts;
  logic                   watch_open;
  logic [QUERY_DELAY-1:0] asked_q;
  logic [QUERY_DELAY-1:0] spoiled_q;
  logic                   answer_clear;
  logic                   clear_q;
  logic                   clear_now;

  assign open_taken = open_valid && tag_if.open_ready;
  assign open_counts = open.kind inside {OPEN_MISS, OPEN_STORE_BACK, OPEN_GROWTH};
  assign watch_open = open_taken && open_counts && open.block == watch_block;
  assign answer_clear = tag_if.query_resp_valid && asked_q[QUERY_DELAY-1] &&
      !spoiled_q[QUERY_DELAY-1] && !tag_if.query_resp.hit;
  assign clear_now = clear_q || answer_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q <= '0;
      spoiled_q <= '0;
      clear_q <= 1'b0;
    end else begin
      asked_q <= {asked_q[QUERY_DELAY-2:0], query_valid && query.block == watch_block};
      spoiled_q <= {spoiled_q[QUERY_DELAY-2:0] | {(QUERY_DELAY - 1) {watch_open}}, watch_open};
      clear_q <= clear_now && !watch_open;
    end
  end

  always_comb begin
    if (rst_n && open_valid && open_counts && open.block == watch_block) assume (clear_now);
  end

  // No two MSHRs and no two write-back table entries hold the watched block
  logic [ MSHR_COUNT_W-1:0] mshr_holders;
  logic [TABLE_COUNT_W-1:0] table_holders;

  always_comb begin
    mshr_holders = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (u_miss.mshr_valid[m] && u_miss.mshr_block[m] == watch_block) begin
        mshr_holders = mshr_holders + 1'b1;
      end
    end
    table_holders = '0;
    for (int unsigned e = 0; e < WB_ADDR_ENTRIES; e++) begin
      if (u_miss.table_valid[e] && u_miss.table_block[e] == watch_block) begin
        table_holders = table_holders + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (mshr_holders <= MSHR_COUNT_W'(1));
      assert (table_holders <= TABLE_COUNT_W'(1));
    end
  end

  // Facts for the induction. A query of the watched block is tracked through
  // the match stages, and while no open of the block has been taken since,
  // a compare or answer that found no MSHR still holds.
  logic pending_watch;
  logic none_held;

  assign pending_watch = u_miss.open_q_valid && u_miss.open_q.block == watch_block &&
      u_miss.open_q.kind inside {OPEN_MISS, OPEN_STORE_BACK, OPEN_GROWTH};
  assign none_held = mshr_holders == '0 && !pending_watch;

  always_comb begin
    if (rst_n) begin
      if (asked_q[0]) assert (u_miss.u_cam.query_valid_q && u_miss.u_cam.query_q.block == watch_block);
      if (asked_q[1]) assert (u_miss.u_cam.compare_valid_q);
      if (asked_q[2]) assert (tag_if.query_resp_valid);
      if (asked_q[1] && !spoiled_q[1] && u_miss.u_cam.compare_mshr_q == '0) assert (none_held);
      if (asked_q[2] && !spoiled_q[2] && !tag_if.query_resp.hit) assert (none_held);
      if (clear_q) assert (none_held);
      if (pending_watch) assert (mshr_holders == '0);
      if (mshr_holders != '0) assert (!pending_watch);
    end
  end

  // Reach an MSHR for the block, a write-back of the block beside it, and a
  // later query that finds the MSHR
  logic [1:0] opened_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_q <= '0;
    end else if (u_miss.u_mshr.open_apply && u_miss.mshr_accept && pending_watch && opened_q != 2'd3) begin
      opened_q <= opened_q + 2'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (mshr_holders == MSHR_COUNT_W'(1));
      cover (mshr_holders == MSHR_COUNT_W'(1) && table_holders == TABLE_COUNT_W'(1));
      cover (opened_q == 2'd1 && asked_q[QUERY_DELAY-1] && tag_if.query_resp.hit);
    end
  end

endmodule
