// Upstream port write buffer and W channel

module zf_up_port_wdata
  import zf_pkg::*;
  import zf_up_port_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Writes accepted, in AW order
    input  logic                           push_valid,
    input  zf_up_wjob_t                    push,
    // W channel
    input  logic          [AXI_DATA_W-1:0] wdata,
    input  logic          [AXI_STRB_W-1:0] wstrb,
    input  logic                           wvalid,
    output logic                           wready,
    // Last beat of a write
    output logic                           wdone_valid,
    output zf_req_idx_t                    wdone_entry,
    // Buffer reads by the tag pipeline
    input  logic                           tag_req_valid,
    output logic                           tag_req_ready,
    input  zf_wbuf_req_t                   tag_req,
    output logic                           tag_data_valid,
    input  logic                           tag_data_ready,
    output zf_wbuf_data_t                  tag_data,
    // Buffer reads by the miss engine
    input  logic                           miss_req_valid,
    output logic                           miss_req_ready,
    input  zf_wbuf_req_t                   miss_req,
    output logic                           miss_data_valid,
    input  logic                           miss_data_ready,
    output zf_wbuf_data_t                  miss_data,
    // Writes still owed data
    output logic                           owed_any
);

  localparam int unsigned N = REQ_ENTRIES;
  localparam int unsigned COUNT_W = REQ_W + 1;

  // Writes waiting for data
  zf_up_wjob_t                   queue_q       [N];
  zf_req_idx_t                   head_q;
  zf_req_idx_t                   tail_q;
  logic         [   COUNT_W-1:0] count_q;
  zf_up_wjob_t                   head;
  logic         [ AXI_LEN_W-1:0] beat_q;
  logic                          w_fire;
  logic                          w_last;

  // Buffer read
  logic                          pending_q;
  logic                          owner_miss_q;
  zf_wbuf_req_t                  pending_req_q;
  logic                          turn_miss_q;
  logic                          consume;
  logic                          can_read;
  logic                          grant_tag;
  logic                          grant_miss;
  logic         [BUF_ADDR_W-1:0] rd_addr;
  logic         [    WBUF_W-1:0] rd_data;

  // Queue of accepted writes
  assign head   = queue_q[head_q];
  assign wready = count_q != '0;
  assign w_fire = wvalid && wready;
  assign w_last = head.unsupported ? beat_q == head.len : beat_q[0];

  always_ff @(posedge clk) begin
    if (push_valid) queue_q[tail_q] <= push;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      beat_q  <= '0;
    end else begin
      if (push_valid) tail_q <= tail_q + 1'b1;
      if (w_fire && w_last) head_q <= head_q + 1'b1;
      count_q <= count_q + COUNT_W'(push_valid) - COUNT_W'(w_fire && w_last);
      if (w_fire) beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  assign wdone_valid = w_fire && w_last;
  assign wdone_entry = head.entry;
  assign owed_any = count_q != '0;

  // Beats of unsupported writes are dropped
  zf_ram_1r1w #(
      .DEPTH(N * SECTOR_SEGS),
      .WIDTH(WBUF_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (w_fire && !head.unsupported),
      .wr_addr({head.entry, head.critical ^ beat_q[0]}),
      .wr_data({wstrb, wdata}),
      .rd_en  (grant_tag || grant_miss),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // One read port shared in turn; the read register holds until its reader takes it
  assign consume = pending_q && (owner_miss_q ? miss_data_ready : tag_data_ready);
  assign can_read = !pending_q || consume;
  assign grant_tag = can_read && tag_req_valid && (!miss_req_valid || !turn_miss_q);
  assign grant_miss = can_read && miss_req_valid && !grant_tag;
  assign tag_req_ready = grant_tag;
  assign miss_req_ready = grant_miss;
  assign rd_addr = grant_miss ? {miss_req.req, miss_req.beat} : {tag_req.req, tag_req.beat};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      owner_miss_q <= 1'b0;
      turn_miss_q <= 1'b0;
    end else begin
      if (grant_tag || grant_miss) begin
        pending_q <= 1'b1;
        owner_miss_q <= grant_miss;
      end else if (consume) begin
        pending_q <= 1'b0;
      end
      if (tag_req_valid && miss_req_valid && can_read) turn_miss_q <= !turn_miss_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_tag) pending_req_q <= tag_req;
    else if (grant_miss) pending_req_q <= miss_req;
  end

  always_comb begin
    tag_data = '0;
    tag_data.req = pending_req_q.req;
    tag_data.beat = pending_req_q.beat;
    tag_data.data = rd_data[SEG_W-1:0];
    tag_data.strb = rd_data[WBUF_W-1:SEG_W];
  end

  assign miss_data = tag_data;
  assign tag_data_valid = pending_q && !owner_miss_q;
  assign miss_data_valid = pending_q && owner_miss_q;

endmodule
