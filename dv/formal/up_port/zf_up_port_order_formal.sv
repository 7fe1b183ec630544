// Upstream port ordering proof top

module zf_up_port_order_formal
  import zf_pkg::*;
  import zf_up_port_pkg::*;
#(
    parameter int unsigned RESET_CYCLES = 1
) (
    input logic clk,

    // Upstream master
    input logic [   UP_ID_W-1:0] awid,
    input zf_addr_t              awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  bready,
    input logic [   UP_ID_W-1:0] arid,
    input zf_addr_t              araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arvalid,
    input logic                  rready,

    // Tag pipeline side
    input logic          lookup_ready,
    input logic          tag_wbuf_req_valid,
    input zf_wbuf_req_t  tag_wbuf_req,
    input logic          tag_wbuf_data_ready,
    input logic          complete_valid,
    input zf_complete_t  complete,
    input logic          hit_data_valid,
    input zf_rbuf_beat_t hit_data,

    // Miss engine side
    input logic            miss_wbuf_req_valid,
    input zf_wbuf_req_t    miss_wbuf_req,
    input logic            miss_wbuf_data_ready,
    input logic            fill_valid,
    input zf_rbuf_beat_t   fill,
    input logic            target_done_valid,
    input zf_target_done_t target_done,
    input zf_wake_t        wake,

    // Control
    input zf_cfg_t cfg,
    input logic    errlog_ready,
    input logic    maint_done_ready,

    // Marks of the two watched requests, taken at their handshakes
    input logic mark_read,
    input logic mark_write,

    // ID and direction whose answers are counted, held for the whole trace
    input logic [UP_ID_W-1:0] watch_id,
    input logic               watch_write
);

  localparam int unsigned OWED_W = REQ_W + 2;

  // The proof needs a known first cycle to place the reset
  /* verilator lint_off PROCASSINIT */
  logic [1:0] cycle_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    if (cycle_q != 2'd3) cycle_q <= cycle_q + 2'd1;
  end

  assign rst_n = cycle_q >= 2'(RESET_CYCLES);

  // Design under proof
  zf_lookup_if lookup_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_complete_if complete_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_up_miss_if miss_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if ctrl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_maint_if maint_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                  awready;
  logic                  wready;
  logic [   UP_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  arready;
  logic [   UP_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;

  assign lookup_if.lookup_ready = lookup_ready;
  assign lookup_if.wbuf_req_valid = tag_wbuf_req_valid;
  assign lookup_if.wbuf_req = tag_wbuf_req;
  assign lookup_if.wbuf_data_ready = tag_wbuf_data_ready;
  assign complete_if.complete_valid = complete_valid;
  assign complete_if.complete = complete;
  assign complete_if.hit_data_valid = hit_data_valid;
  assign complete_if.hit_data = hit_data;
  assign miss_if.wbuf_req_valid = miss_wbuf_req_valid;
  assign miss_if.wbuf_req = miss_wbuf_req;
  assign miss_if.wbuf_data_ready = miss_wbuf_data_ready;
  assign miss_if.fill_valid = fill_valid;
  assign miss_if.fill = fill;
  assign miss_if.target_done_valid = target_done_valid;
  assign miss_if.target_done = target_done;
  assign miss_if.wake = wake;
  assign ctrl_if.cfg = cfg;
  assign ctrl_if.cmd = '0;
  assign ctrl_if.errlog_ready = errlog_ready;
  assign maint_if.maint_valid = 1'b0;
  assign maint_if.maint = '0;
  assign maint_if.maint_done_ready = maint_done_ready;

  zf_up_port u_up_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot (3'd0),
      .s_axi_awqos  (4'd0),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot (3'd0),
      .s_axi_arqos  (4'd0),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .lookup       (lookup_if.up_port),
      .complete     (complete_if.up_port),
      .miss         (miss_if.up_port),
      .ctrl         (ctrl_if.unit),
      .maint        (maint_if.unit)
  );

  // Upstream master rules: a valid channel holds its payload until taken
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [UP_ID_W-1:0] arid_q;
  zf_addr_t araddr_q;
  logic [AXI_LEN_W-1:0] arlen_q;
  logic [2:0] arsize_q;
  logic [1:0] arburst_q;
  logic [UP_ID_W-1:0] awid_q;
  zf_addr_t awaddr_q;
  logic [AXI_LEN_W-1:0] awlen_q;
  logic [2:0] awsize_q;
  logic [1:0] awburst_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [AXI_STRB_W-1:0] wstrb_q;
  logic wlast_q;
  zf_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= arvalid && !arready;
      aw_wait_q <= awvalid && !awready;
      w_wait_q <= wvalid && !wready;
    end
    {arid_q, araddr_q, arlen_q, arsize_q, arburst_q} <= {arid, araddr, arlen, arsize, arburst};
    {awid_q, awaddr_q, awlen_q, awsize_q, awburst_q} <= {awid, awaddr, awlen, awsize, awburst};
    {wdata_q, wstrb_q, wlast_q} <= {wdata, wstrb, wlast};
    cfg_q <= cfg;
  end

  always_comb begin
    if (rst_n) begin
      if (ar_wait_q) begin
        assume (arvalid && {arid, araddr, arlen, arsize, arburst} ==
                {arid_q, araddr_q, arlen_q, arsize_q, arburst_q});
      end
      if (aw_wait_q) begin
        assume (awvalid && {awid, awaddr, awlen, awsize, awburst} ==
                {awid_q, awaddr_q, awlen_q, awsize_q, awburst_q});
      end
      if (w_wait_q) assume (wvalid && {wdata, wstrb, wlast} == {wdata_q, wstrb_q, wlast_q});
    end
    if (cycle_q != '0) assume (cfg == cfg_q);
  end

  // Tag pipeline and miss engine rules, stated on the table: a completion
  // names an entry in its pipeline pass, a target answer or fill beat an
  // entry in a pass or parked, hit beats a read in its pass, and a
  // write-buffer read a write whose data is in. Each holds until taken.
  logic complete_wait_q;
  logic hit_wait_q;
  logic fill_wait_q;
  logic done_wait_q;
  logic tag_wbuf_wait_q;
  logic miss_wbuf_wait_q;
  zf_complete_t complete_q;
  zf_rbuf_beat_t hit_data_q;
  zf_rbuf_beat_t fill_q;
  zf_target_done_t target_done_q;
  zf_wbuf_req_t tag_wbuf_req_q;
  zf_wbuf_req_t miss_wbuf_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_wait_q <= 1'b0;
      hit_wait_q <= 1'b0;
      fill_wait_q <= 1'b0;
      done_wait_q <= 1'b0;
      tag_wbuf_wait_q <= 1'b0;
      miss_wbuf_wait_q <= 1'b0;
    end else begin
      complete_wait_q <= complete_valid && !complete_if.complete_ready;
      hit_wait_q <= hit_data_valid && !complete_if.hit_data_ready;
      fill_wait_q <= fill_valid && !miss_if.fill_ready;
      done_wait_q <= target_done_valid && !miss_if.target_done_ready;
      tag_wbuf_wait_q <= tag_wbuf_req_valid && !lookup_if.wbuf_req_ready;
      miss_wbuf_wait_q <= miss_wbuf_req_valid && !miss_if.wbuf_req_ready;
    end
    complete_q <= complete;
    hit_data_q <= hit_data;
    fill_q <= fill;
    target_done_q <= target_done;
    tag_wbuf_req_q <= tag_wbuf_req;
    miss_wbuf_req_q <= miss_wbuf_req;
  end

  logic         [REQ_ENTRIES-1:0] entry_valid;
  logic         [REQ_ENTRIES-1:0] entry_read;
  logic         [REQ_ENTRIES-1:0] entry_wdata_done;
  zf_up_stage_e                   entry_stage      [REQ_ENTRIES];
  zf_req_kind_e                   entry_kind       [REQ_ENTRIES];

  assign entry_valid = u_up_port.u_table.entry_valid;
  assign entry_read = u_up_port.u_table.entry_read;
  assign entry_wdata_done = u_up_port.u_table.entry_wdata_done;
  assign entry_stage = u_up_port.u_table.entry_stage;
  assign entry_kind = u_up_port.u_table.entry_kind;

  always_comb begin
    if (rst_n) begin
      if (complete_wait_q) assume (complete_valid && complete == complete_q);
      if (hit_wait_q) assume (hit_data_valid && hit_data == hit_data_q);
      if (fill_wait_q) assume (fill_valid && fill == fill_q);
      if (done_wait_q) assume (target_done_valid && target_done == target_done_q);
      if (tag_wbuf_wait_q) assume (tag_wbuf_req_valid && tag_wbuf_req == tag_wbuf_req_q);
      if (miss_wbuf_wait_q) assume (miss_wbuf_req_valid && miss_wbuf_req == miss_wbuf_req_q);
      if (complete_valid) begin
        assume (entry_valid[complete.req] && entry_stage[complete.req] == ST_PIPE);
      end
      if (target_done_valid) begin
        assume (entry_valid[target_done.req] &&
                entry_stage[target_done.req] inside {ST_PIPE, ST_PARKED});
      end
      if (fill_valid) begin
        assume (entry_valid[fill.req] && entry_read[fill.req] &&
                entry_stage[fill.req] inside {ST_PIPE, ST_PARKED} && !fill.damaged);
      end
      if (hit_data_valid) begin
        assume (entry_valid[hit_data.req] && entry_read[hit_data.req] &&
                entry_stage[hit_data.req] == ST_PIPE && !hit_data.damaged);
      end
      if (tag_wbuf_req_valid) begin
        assume (entry_valid[tag_wbuf_req.req] && entry_kind[tag_wbuf_req.req] == REQ_WRITE &&
                entry_wdata_done[tag_wbuf_req.req]);
      end
      if (miss_wbuf_req_valid) begin
        assume (entry_valid[miss_wbuf_req.req] && entry_kind[miss_wbuf_req.req] == REQ_WRITE &&
                entry_wdata_done[miss_wbuf_req.req]);
      end
    end
  end

  // Watched requests. The first marked handshake is the older one and the
  // second, in a later cycle or as the write beside a marked read, the
  // younger one. The younger one shares the older one's block, or its ID
  // and direction.
  logic                 ar_fire;
  logic                 aw_fire;
  logic                 take_read;
  logic                 take_write;
  logic                 first_q;
  logic                 second_q;
  logic                 first_write_q;
  logic [  UP_ID_W-1:0] first_id_q;
  zf_block_addr_t       first_block_q;
  zf_req_idx_t          first_entry_q;
  logic                 second_write_q;
  logic [  UP_ID_W-1:0] second_id_q;
  zf_block_addr_t       second_block_q;
  zf_req_idx_t          second_entry_q;
  logic                 first_live_q;
  logic                 second_live_q;
  logic                 first_passed_q;
  logic                 first_answer;
  logic                 second_answer;
  logic                 second_lookup;
  logic [   OWED_W-1:0] owed_q;
  logic                 r_end;
  logic                 b_end;

  assign ar_fire = arvalid && arready;
  assign aw_fire = awvalid && awready;
  assign take_read = ar_fire && mark_read;
  assign take_write = aw_fire && mark_write;
  assign r_end = rvalid && rready && rlast;
  assign b_end = bvalid && bready;
  assign first_answer = first_live_q && (first_write_q ?
      u_up_port.b_free_valid && u_up_port.b_free_entry == first_entry_q :
      u_up_port.r_free_valid && u_up_port.r_free_entry == first_entry_q);
  assign second_answer = second_live_q && (second_write_q ?
      u_up_port.b_free_valid && u_up_port.b_free_entry == second_entry_q :
      u_up_port.r_free_valid && u_up_port.r_free_entry == second_entry_q);
  assign second_lookup = second_live_q && lookup_if.lookup_valid && lookup_ready &&
      lookup_if.lookup.req == second_entry_q;

  // Take at most one mark per cycle, and only a request that shares
  // something with the first after it
  always_comb begin
    if (rst_n) begin
      assume (!(take_read && take_write));
      if (first_q && !second_q && aw_fire && mark_write) begin
        assume (addr_block(awaddr) == first_block_q || (first_write_q && awid == first_id_q));
      end
      if (first_q && !second_q && ar_fire && mark_read) begin
        assume (addr_block(araddr) == first_block_q || (!first_write_q && arid == first_id_q));
      end
      if (second_q) assume (!mark_read && !mark_write);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
      second_q <= 1'b0;
      first_live_q <= 1'b0;
      second_live_q <= 1'b0;
      first_passed_q <= 1'b0;
    end else begin
      if (!first_q && (take_read || take_write)) begin
        first_q <= 1'b1;
        first_live_q <= 1'b1;
        first_write_q <= !take_read;
        first_id_q <= take_read ? arid : awid;
        first_block_q <= addr_block(take_read ? araddr : awaddr);
        first_entry_q <= take_read ? u_up_port.ins_a_entry : u_up_port.ins_b_entry;
      end else if (first_q && !second_q && (take_read || take_write)) begin
        second_q <= 1'b1;
        second_live_q <= 1'b1;
        second_write_q <= !take_read;
        second_id_q <= take_read ? arid : awid;
        second_block_q <= addr_block(take_read ? araddr : awaddr);
        second_entry_q <= take_read ? u_up_port.ins_a_entry : u_up_port.ins_b_entry;
      end
      if (first_answer) first_live_q <= 1'b0;
      if (second_answer) second_live_q <= 1'b0;
      if (first_live_q && complete_valid && complete_if.complete_ready &&
          complete.req == first_entry_q) begin
        first_passed_q <= complete.outcome != OUTCOME_RETRY;
      end
    end
  end

  // Answers owed on the watched ID and direction
  logic [UP_ID_W-1:0] watch_id_q;
  logic               watch_write_q;
  logic               owed_in;
  logic               owed_out;

  always_ff @(posedge clk) {watch_id_q, watch_write_q} <= {watch_id, watch_write};

  always_comb begin
    if (cycle_q != '0) assume ({watch_id, watch_write} == {watch_id_q, watch_write_q});
  end

  assign owed_in = watch_write ? aw_fire && awid == watch_id : ar_fire && arid == watch_id;
  assign owed_out = watch_write ? b_end && bid == watch_id : r_end && rid == watch_id;

  always_ff @(posedge clk) begin
    if (!rst_n) owed_q <= '0;
    else owed_q <= owed_q + OWED_W'(owed_in) - OWED_W'(owed_out);
  end

  always_comb begin
    if (rst_n) begin
      // Not lost: a live request keeps its entry
      if (first_live_q) assert (entry_valid[first_entry_q]);
      if (second_live_q) assert (entry_valid[second_entry_q]);

      // Answered once, on its own ID
      if (first_answer) begin
        assert (first_write_q ? b_end && bid == first_id_q : r_end && rid == first_id_q);
      end
      if (owed_out) assert (owed_q != '0);

      // Per-ID order
      if (second_answer && second_write_q == first_write_q && second_id_q == first_id_q) begin
        assert (!first_live_q);
      end

      // Same-block order. An unsupported request is answered without a
      // lookup, so it holds no block.
      if (second_lookup && second_block_q == first_block_q &&
          !u_up_port.u_table.entry_unsupported[first_entry_q]) begin
        assert (!first_live_q || first_passed_q);
      end
    end
  end

  // Reach an answer of the younger request after the older one on one ID,
  // and a younger lookup after the older one of its block has passed
  always_comb begin
    if (rst_n) begin
      cover (second_answer && second_write_q == first_write_q && second_id_q == first_id_q);
      cover (second_lookup && second_block_q == first_block_q && first_live_q && first_passed_q);
    end
  end

endmodule
