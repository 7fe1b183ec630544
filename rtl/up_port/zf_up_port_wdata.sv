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
  logic                        push_clk;
  zf_up_wjob_t                 queue_q [N];
  zf_req_idx_t                 head_q;
  zf_req_idx_t                 tail_q;
  logic        [  COUNT_W-1:0] count_q;
  zf_up_wjob_t                 head;
  logic        [AXI_LEN_W-1:0] beat_q;
  logic                        w_fire;
  logic                        w_last;

  // Buffer read
  localparam int unsigned READERS = 2;
  localparam int unsigned READER_TAG = 0;
  localparam int unsigned READER_MISS = 1;
  localparam int unsigned HOLD = 2;
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD + 1);

  logic                             read_q;
  logic                             read_miss_q;
  zf_wbuf_req_t                     read_req_q;
  zf_wbuf_data_t                    read_word;
  logic                             turn_miss_q;
  logic          [     READERS-1:0] room;
  logic          [     READERS-1:0] arriving;
  logic          [     READERS-1:0] data_valid;
  logic          [     READERS-1:0] data_ready;
  logic          [     READERS-1:0] take;
  logic          [     READERS-1:0] hold_push;
  logic          [     READERS-1:0] hold_pop;
  logic          [     READERS-1:0] hold_slot;
  zf_wbuf_data_t                    hold_q      [READERS] [HOLD];
  logic          [HOLD_COUNT_W-1:0] hold_count_q[READERS];
  zf_wbuf_data_t                    data_out    [READERS];
  logic                             grant_tag;
  logic                             grant_miss;
  logic                             hold_clk;
  logic          [  BUF_ADDR_W-1:0] rd_addr;
  logic          [      WBUF_W-1:0] rd_data;

  // Queue of accepted writes
  assign head   = queue_q[head_q];
  assign wready = count_q != '0;
  assign w_fire = wvalid && wready;
  assign w_last = head.unsupported ? beat_q == head.len : beat_q[0];

  // Gate the queue, which loads only with an accepted write
  zf_clock_gate u_push_gate (
      .clk_i        (clk),
      .enable_i     (push_valid),
      .test_enable_i(1'b0),
      .clk_o        (push_clk)
  );

  always_ff @(posedge push_clk) begin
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

  // One read port shared in turn. Each reader keeps up to two words, read or
  // held, because the tag pipeline asks for both beats of a sector before it
  // takes the first.
  assign data_ready[READER_TAG]  = tag_data_ready;
  assign data_ready[READER_MISS] = miss_data_ready;

  always_comb begin
    for (int unsigned r = 0; r < READERS; r++) begin
      arriving[r] = read_q && (read_miss_q == (r == READER_MISS));
      room[r] = 32'(hold_count_q[r]) + 32'(arriving[r]) < HOLD;
    end
  end

  assign grant_tag = room[READER_TAG] && tag_req_valid &&
      (!miss_req_valid || !room[READER_MISS] || !turn_miss_q);
  assign grant_miss = room[READER_MISS] && miss_req_valid && !grant_tag;
  assign tag_req_ready = grant_tag;
  assign miss_req_ready = grant_miss;
  assign rd_addr = grant_miss ? {miss_req.req, miss_req.beat} : {tag_req.req, tag_req.beat};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      read_miss_q <= 1'b0;
      turn_miss_q <= 1'b0;
    end else begin
      read_q <= grant_tag || grant_miss;
      read_miss_q <= grant_miss;
      if (grant_tag) turn_miss_q <= 1'b1;
      else if (grant_miss) turn_miss_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_tag) read_req_q <= tag_req;
    else if (grant_miss) read_req_q <= miss_req;
  end

  // Word read last cycle
  always_comb begin
    read_word = '0;
    read_word.req = read_req_q.req;
    read_word.beat = read_req_q.beat;
    read_word.data = rd_data[SEG_W-1:0];
    read_word.strb = rd_data[WBUF_W-1:SEG_W];
  end

  // Oldest word first; a word read last cycle passes straight through to an
  // empty reader
  always_comb begin
    for (int unsigned r = 0; r < READERS; r++) begin
      data_valid[r] = hold_count_q[r] != '0 || arriving[r];
      data_out[r] = (hold_count_q[r] != '0) ? hold_q[r][0] : read_word;
      take[r] = data_valid[r] && data_ready[r];
      hold_pop[r] = take[r] && hold_count_q[r] != '0;
      hold_push[r] = arriving[r] && !(take[r] && hold_count_q[r] == '0);
      hold_slot[r] = hold_count_q[r] != HOLD_COUNT_W'(hold_pop[r]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < READERS; r++) begin
      if (!rst_n) begin
        hold_count_q[r] <= '0;
      end else begin
        hold_count_q[r] <= hold_count_q[r] + HOLD_COUNT_W'(hold_push[r]) -
            HOLD_COUNT_W'(hold_pop[r]);
      end
    end
  end

  // Gate the held words, which move only on a push or a pop
  zf_clock_gate u_hold_gate (
      .clk_i        (clk),
      .enable_i     (hold_push != '0 || hold_pop != '0),
      .test_enable_i(1'b0),
      .clk_o        (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    for (int unsigned r = 0; r < READERS; r++) begin
      if (hold_pop[r]) hold_q[r][0] <= hold_q[r][1];
      if (hold_push[r]) begin
        hold_q[r][hold_slot[r]] <= read_word;
      end
    end
  end

  assign tag_data = data_out[READER_TAG];
  assign miss_data = data_out[READER_MISS];
  assign tag_data_valid = data_valid[READER_TAG];
  assign miss_data_valid = data_valid[READER_MISS];

endmodule
